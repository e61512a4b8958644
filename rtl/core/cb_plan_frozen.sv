// Info set from the reliability sequence

`include "cb_assert.svh"

module cb_plan_frozen
  import cb_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    localparam int unsigned RankW = 10,
    localparam int unsigned NumRanks = 1 << RankW,
    localparam int unsigned Beats = NumRanks / Lanes,
    localparam int unsigned BeatW = $clog2(Beats),
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned LaneCountW = $clog2(Lanes + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic     [     3:0] n_log2_i,
    input  rm_mode_e            rm_mode_i,
    input  logic     [     2:0] al_log2_i,
    input  logic     [  KW-1:0] k_i,
    output logic                done_o,
    output logic     [MaxN-1:0] info_mask_o
);

  localparam int unsigned BlockW = 5;
  localparam int unsigned NumBlocks = 1 << BlockW;
  localparam int unsigned PosW = LogMaxN + 1;
  localparam int unsigned LimitW = EW + 2;
  localparam int unsigned CodedPerCce = LlrsPerUnit;
  localparam int unsigned NLog2W = 4;
  localparam int unsigned AlLog2W = 3;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned NumLimitSets = 1 << (NLog2W + AlLog2W);

  typedef struct packed {
    logic [PosW-1:0]    code_size;
    logic [LimitW-1:0]  coded_size;
    logic [ShiftW-1:0]  block_shift;
    logic [LogMaxN-1:0] offset_mask;
    logic [LimitW-1:0]  punctured;
    logic [LimitW-1:0]  low_limit;
  } limits_t;

  // Inverse of the sub-block pattern of 3GPP TS 38.212, 5.4.1.1
  function automatic logic [NumBlocks-1:0][BlockW-1:0] subblock_inverse();
    logic [NumBlocks-1:0][BlockW-1:0] inverse;
    inverse = '0;
    for (int unsigned block = 0; block < NumBlocks; block++) begin
      inverse[cb_rom_pkg::SUBBLOCK_PERM[block]] = BlockW'(block);
    end
    return inverse;
  endfunction

  localparam logic [NumBlocks-1:0][BlockW-1:0] SubblockInverse = subblock_inverse();

  // Code lengths and pre-freezing limits of 3GPP TS 38.212, 5.3.1.2
  function automatic limits_t code_limits(input logic [NLog2W-1:0] n_log2,
                                          input logic [AlLog2W-1:0] al_log2);
    limits_t limits;
    logic [LimitW-1:0] code_size_x3;
    limits.code_size = PosW'(1) << n_log2;
    limits.coded_size = LimitW'(CodedPerCce) << al_log2;
    code_size_x3 = LimitW'(limits.code_size) * LimitW'(3);
    limits.block_shift = n_log2 - 4'(BlockW);
    limits.offset_mask = LogMaxN'((limits.code_size >> BlockW) - PosW'(1));
    limits.punctured = LimitW'(limits.code_size) - limits.coded_size;

    // Only used while puncturing, where E < N and both terms stay positive
    if (limits.coded_size << 2 >= code_size_x3) begin
      limits.low_limit = (code_size_x3 >> 2) - (limits.coded_size >> 1);
    end else begin
      limits.low_limit = ((LimitW'(limits.code_size) * LimitW'(9)) >> 4) - (limits.coded_size >> 2);
    end
    return limits;
  endfunction

  // Tabulate the limits over every n and aggregation level code
  function automatic limits_t [NumLimitSets-1:0] limit_table();
    limits_t [NumLimitSets-1:0] table_entries;
    for (int unsigned index = 0; index < NumLimitSets; index++) begin
      table_entries[index] = code_limits(NLog2W'(index >> AlLog2W), AlLog2W'(index));
    end
    return table_entries;
  endfunction

  localparam limits_t [NumLimitSets-1:0] LimitTable = limit_table();

  logic busy_q;
  logic issue_q;
  logic [BeatW-1:0] beat_q;
  logic fetch_valid_q;
  logic [Lanes-1:0][RankW-1:0] fetch_index_q;
  logic check_valid_q;
  logic [Lanes-1:0] check_eligible_q;
  logic [Lanes-1:0][LogMaxN-1:0] check_index_q;
  logic [Lanes-1:0][LaneCountW-1:0] check_ahead_q;
  logic [KW-1:0] remaining_q;
  logic [MaxN-1:0] mask_q;
  logic done_q;

  logic [NLog2W-1:0] n_log2_q;
  logic [AlLog2W-1:0] al_log2_q;
  limits_t limits_q;
  logic last_beat;
  logic [Lanes-1:0] eligible;
  logic [Lanes-1:0] take;
  logic [Lanes-1:0][LaneCountW-1:0] ahead;
  logic [LaneCountW-1:0] taken;

  // Copy the request fields, then look the limits up a cycle later. The plan's build
  // register fans out to about 300 loads, and the scan reads the limits no earlier
  // than two cycles after start_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_log2_q  <= '0;
      al_log2_q <= '0;
      limits_q  <= '0;
    end else begin
      n_log2_q  <= n_log2_i;
      al_log2_q <= al_log2_i;
      limits_q  <= LimitTable[{n_log2_q, al_log2_q}];
    end
  end

  // Issue ranks from the most reliable down, until K are taken
  assign last_beat = beat_q == BeatW'(Beats - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      issue_q <= 1'b0;
      beat_q  <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      issue_q <= 1'b1;
      beat_q  <= '0;
    end else begin
      if (issue_q) begin
        beat_q <= beat_q + BeatW'(1);
        if (last_beat || remaining_q == '0) begin
          issue_q <= 1'b0;
        end
      end
      if (done_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Read the sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_index_q <= '0;
    end else begin
      fetch_valid_q <= issue_q && !start_i;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        fetch_index_q[lane] <= cb_rom_pkg::REL_SEQ[RankW'(NumRanks-1)-{beat_q, LaneW'(lane)}];
      end
    end
  end

  // Drop channels beyond N and pre-frozen channels
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    logic [BlockW-1:0] block;
    logic [LimitW-1:0] coded_position;
    logic prefrozen;

    // Map u index J(n) back to n, the position it is sent at
    assign block = BlockW'(fetch_index_q[lane] >> limits_q.block_shift);
    assign coded_position = (LimitW'(SubblockInverse[block]) << limits_q.block_shift)
        | LimitW'(LogMaxN'(fetch_index_q[lane]) & limits_q.offset_mask);

    always_comb begin
      unique case (rm_mode_i)
        RM_PUNCTURE:
        prefrozen = coded_position < limits_q.punctured
            || LimitW'(fetch_index_q[lane]) < limits_q.low_limit;
        RM_SHORTEN: prefrozen = coded_position >= limits_q.coded_size;
        default: prefrozen = 1'b0;
      endcase
    end

    assign eligible[lane] = fetch_index_q[lane] < RankW'(limits_q.code_size) && !prefrozen;
  end

  // Count the eligible lanes ahead of each lane
  always_comb begin
    logic [LaneCountW-1:0] running;
    running = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      ahead[lane] = running;
      if (eligible[lane]) begin
        running = running + LaneCountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_eligible_q <= '0;
      check_ahead_q <= '0;
      check_index_q <= '0;
    end else begin
      check_valid_q <= fetch_valid_q && !start_i;
      check_eligible_q <= eligible;
      check_ahead_q <= ahead;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        check_index_q[lane] <= LogMaxN'(fetch_index_q[lane]);
      end
    end
  end

  // Take the eligible channels in rank order while fewer than K are taken
  always_comb begin
    take  = '0;
    taken = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (check_valid_q && check_eligible_q[lane] && KW'(check_ahead_q[lane]) < remaining_q) begin
        take[lane] = 1'b1;
        taken = taken + LaneCountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      mask_q <= '0;
    end else if (start_i) begin
      remaining_q <= k_i;
      mask_q <= '0;
    end else begin
      remaining_q <= remaining_q - KW'(taken);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (take[lane]) begin
          mask_q[check_index_q[lane]] <= 1'b1;
        end
      end
    end
  end

  // Finish once the pipeline has drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && !done_q && !start_i && !issue_q && !fetch_valid_q && !check_valid_q;
    end
  end

  assign done_o = done_q;
  assign info_mask_o = mask_q;

  `CB_ASSERT_INIT(LanesDivideRanks, (NumRanks % Lanes) == 0 && Lanes >= 1)
  `CB_ASSERT(CodeSizeInRange, busy_q |-> n_log2_i >= 4'd5 && n_log2_i <= 4'(LogMaxN))
  `CB_ASSERT(LimitsStable, fetch_valid_q |-> $stable({n_log2_i, al_log2_i}))
  `CB_ASSERT(LimitsLoaded, fetch_valid_q |-> limits_q == LimitTable[{n_log2_i, al_log2_i}])
  `CB_ASSERT(KFound, done_o |-> remaining_q == '0)
  `CB_ASSERT(NoStartWhileBusy, start_i |-> !busy_q || done_q)
  `CB_ASSERT_KNOWN(DoneKnown, done_o)
  `CB_ASSERT(DonePulse, done_o |=> !done_o)
  `CB_ASSERT(DoneWhileBusy, done_o |-> busy_q)

endmodule
