// Candidate fetch and pair walk of the head job

`include "cb_assert.svh"

module cb_sched_walk
  import cb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic                       hold_i,
    input  logic        [  CandIdxW:0] cand_count_i,
    input  logic        [  PairIdxW:0] pair_count_i,
    input  size_entry_t [NumSizes-1:0] sizes_i,
    input  logic        [   UnitW-1:0] bound_units_i,
    input  cand_entry_t                rdata_i,
    input  logic                       pair_free_i,
    output logic                       fetch_o,
    output logic        [CandIdxW-1:0] fetch_idx_o,
    output logic                       emit_o,
    output logic                       job_end_o,
    output logic        [PairIdxW-1:0] pair_num_o,
    output logic        [CandIdxW-1:0] cand_idx_o,
    output logic        [         1:0] size_idx_o,
    output logic                       pbch_o,
    output logic        [         7:0] a_len_o,
    output logic        [         2:0] al_log2_o,
    output logic        [   UnitW-1:0] first_unit_o,
    output logic                       invalid_o
);

  localparam logic [7:0] PbchALen = 8'd32;
  localparam logic [7:0] MaxALenLevel1 = 8'(LlrsPerUnit - CrcW);

  // Candidate fetch
  logic fetch;
  logic [CandIdxW:0] fetch_idx_q;
  logic inflight_q;
  logic [CandIdxW-1:0] inflight_idx_q;
  logic [1:0] buffer_valid_q;
  cand_entry_t [1:0] buffer_cand_q;
  logic [1:0][CandIdxW-1:0] buffer_idx_q;
  logic buffer_push;
  logic buffer_pop;
  logic [1:0] buffer_count;

  // Pair enumeration
  logic cand_valid_q;
  logic [UnitW-1:0] cand_first_unit_q;
  logic [4:0] cand_level_q;
  logic [CandIdxW-1:0] cand_idx_q;
  logic [NumSizes-1:0] mask_left_q;
  logic [PairIdxW-1:0] pair_num_q;
  logic [1:0] size_idx;
  logic emit;
  logic cand_finished;
  logic job_end;
  size_entry_t size_entry;
  logic [7:0] a_len;
  logic [2:0] al_log2;
  logic level_ok;

  // Fetch while the buffer has room, after the staging writes
  assign fetch = enable_i && !job_end && (fetch_idx_q < cand_count_i) && !hold_i
      && ((buffer_count + 2'(inflight_q)) < 2'd2);

  // Hold up to two fetched candidates ahead of the enumeration
  assign buffer_count = 2'(buffer_valid_q[0]) + 2'(buffer_valid_q[1]);
  assign buffer_push = inflight_q;
  assign buffer_pop = buffer_valid_q[0] && (!cand_valid_q || cand_finished);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_idx_q <= '0;
      inflight_q <= 1'b0;
      inflight_idx_q <= '0;
      buffer_valid_q <= '0;
      buffer_cand_q <= '0;
      buffer_idx_q <= '0;
    end else if (job_end) begin
      fetch_idx_q <= '0;
      inflight_q <= 1'b0;
      buffer_valid_q <= '0;
    end else begin
      inflight_q <= fetch;
      if (fetch) begin
        fetch_idx_q <= fetch_idx_q + 1'b1;
        inflight_idx_q <= CandIdxW'(fetch_idx_q);
      end
      unique case ({
        buffer_push, buffer_pop
      })
        2'b10: begin
          buffer_valid_q[buffer_valid_q[0]] <= 1'b1;
          buffer_cand_q[buffer_valid_q[0]]  <= rdata_i;
          buffer_idx_q[buffer_valid_q[0]]   <= inflight_idx_q;
        end
        2'b01: begin
          buffer_valid_q   <= {1'b0, buffer_valid_q[1]};
          buffer_cand_q[0] <= buffer_cand_q[1];
          buffer_idx_q[0]  <= buffer_idx_q[1];
        end
        2'b11: begin
          if (buffer_valid_q[1]) begin
            buffer_cand_q[0] <= buffer_cand_q[1];
            buffer_idx_q[0]  <= buffer_idx_q[1];
            buffer_cand_q[1] <= rdata_i;
            buffer_idx_q[1]  <= inflight_idx_q;
          end else begin
            buffer_cand_q[0] <= rdata_i;
            buffer_idx_q[0]  <= inflight_idx_q;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Walk the size mask of the current candidate, lowest size first
  always_comb begin
    size_idx = 2'd3;
    for (int size = NumSizes - 1; size >= 0; size--) begin
      if (mask_left_q[size]) begin
        size_idx = 2'(size);
      end
    end
  end

  assign emit = cand_valid_q && (mask_left_q != '0) && pair_free_i;
  assign cand_finished = (mask_left_q == '0)
      || (emit && ((mask_left_q & ~(NumSizes'(1) << size_idx)) == '0));
  assign job_end = emit && ((PairIdxW + 1)'(pair_num_q) == pair_count_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_first_unit_q <= '0;
      cand_level_q <= '0;
      cand_idx_q <= '0;
      mask_left_q <= '0;
      pair_num_q <= '0;
    end else if (job_end) begin
      cand_valid_q <= 1'b0;
      mask_left_q  <= '0;
      pair_num_q   <= '0;
    end else begin
      if (emit) begin
        mask_left_q <= mask_left_q & ~(NumSizes'(1) << size_idx);
        pair_num_q  <= pair_num_q + 1'b1;
      end
      if (buffer_pop) begin
        cand_valid_q <= 1'b1;
        cand_first_unit_q <= buffer_cand_q[0].first_unit;
        cand_level_q <= buffer_cand_q[0].level;
        cand_idx_q <= buffer_idx_q[0];
        mask_left_q <= buffer_cand_q[0].size_mask;
      end else if (cand_valid_q && cand_finished) begin
        cand_valid_q <= 1'b0;
      end
    end
  end

  // Check the pair against the rules for invalid pairs
  assign size_entry = sizes_i[size_idx];
  assign a_len = size_entry.pbch ? PbchALen : ((size_entry.a_len < 8'(MinA)) ? 8'(MinA)
                                                                              : size_entry.a_len);

  always_comb begin
    level_ok = 1'b1;
    al_log2  = 3'd0;
    unique case (cand_level_q)
      5'd1: al_log2 = 3'd0;
      5'd2: al_log2 = 3'd1;
      5'd4: al_log2 = 3'd2;
      5'd8: al_log2 = 3'd3;
      5'd16: al_log2 = 3'd4;
      default: level_ok = 1'b0;
    endcase
  end

  assign invalid_o = !size_entry.valid
      || (!size_entry.pbch && ((size_entry.a_len == '0) || (size_entry.a_len > 8'(MaxA))))
      || !level_ok
      || ((9'(cand_first_unit_q) + 9'(cand_level_q)) > 9'(bound_units_i))
      || (size_entry.pbch && (cand_level_q != 5'd8))
      || (!size_entry.pbch && (cand_level_q == 5'd1) && (a_len > MaxALenLevel1));

  // Outputs
  assign fetch_o = fetch;
  assign fetch_idx_o = CandIdxW'(fetch_idx_q);
  assign emit_o = emit;
  assign job_end_o = job_end;
  assign pair_num_o = pair_num_q;
  assign cand_idx_o = cand_idx_q;
  assign size_idx_o = size_idx;
  assign pbch_o = size_entry.pbch;
  assign a_len_o = a_len;
  assign al_log2_o = al_log2;
  assign first_unit_o = cand_first_unit_q;

  // Check the buffer and the walk
  `CB_ASSERT(BufferInOrder, buffer_valid_q[1] |-> buffer_valid_q[0])
  `CB_ASSERT(NoBufferOverrun, buffer_push |-> !(&buffer_valid_q) || buffer_pop)
  `CB_ASSERT(EmitOneSize, emit |-> mask_left_q[size_idx])
  `CB_ASSERT(NoFetchAtJobEnd, job_end |=> !inflight_q && buffer_valid_q == '0)

endmodule
