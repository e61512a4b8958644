// Per-path CRC and RNTI tracking

`include "cb_assert.svh"

module cb_path_crc
  import cb_pkg::*;
#(
    parameter int unsigned Lanes = 8,
    localparam int unsigned ResidueW = $clog2(UciPcRegW)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_i,
    input  logic                                pbch_i,
    input  logic  [         7:0]                a_len_i,
    input  logic                                uci_i,
    input  logic  [SegALenW-1:0]                seg_a_len_i,
    input  logic  [         3:0]                rnti_count_i,
    input  logic  [MaxRntis-1:0][    RntiW-1:0] rnti_i,
    input  logic                                fork_valid_i,
    input  logic  [    MaxL-1:0][ PathIdxW-1:0] fork_parent_i,
    input  logic                                update_valid_i,
    input  logic  [    MaxL-1:0]                path_active_i,
    input  logic  [   Lanes-1:0]                lane_valid_i,
    input  logic  [   Lanes-1:0]                next_lane_last_i,
    input  info_t [   Lanes-1:0]                lane_info_i,
    input  logic  [    MaxL-1:0][    Lanes-1:0] lane_bit_i,
    input  logic  [ResidueW-1:0]                lane_residue_i,
    output logic  [    MaxL-1:0]                fail_o,
    output logic  [    MaxL-1:0][ MaxRntis-1:0] mask_o,
    output logic  [    MaxL-1:0][UciPcRegW-1:0] parity_o
);

  localparam int unsigned ALenW = 8;
  localparam int unsigned TermW = UciCrcW + Lanes;

  typedef logic [2*Lanes-1:0][UciCrcW-1:0][TermW-1:0] term_table_t;
  localparam int unsigned NumLengths = 2 ** ALenW;

  // Fold the 24 leading ones of a DCI payload of each length into the start value
  function automatic logic [NumLengths-1:0][CrcW-1:0] start_values();
    logic [NumLengths-1:0][CrcW-1:0] values;
    values = '0;
    for (int unsigned a = 0; a < NumLengths; a++) begin
      for (int unsigned m = 0; m < CrcW; m++) begin
        if (a + m < MaxK) begin
          values[a] ^= cb_rom_pkg::CRC_COL[a+m];
        end
      end
    end
    return values;
  endfunction

  localparam logic [NumLengths-1:0][CrcW-1:0] StartAcc = start_values();

  logic [MaxL-1:0][CrcW-1:0] acc_d, acc_q;
  logic [MaxL-1:0] fail_d, fail_q;
  logic [MaxL-1:0][MaxRntis-1:0] mask_d, mask_q;
  logic [MaxL-1:0][UciPcRegW-1:0] parity_d, parity_q;
  logic seed_q;
  logic pbch_q;
  logic uci_q;
  logic crc6_q;
  logic [UciCrcW-1:0][TermW-1:0] uci_select_d, uci_select_q;
  logic [Lanes-1:0][UciPcRegW-1:0] lane_parity_hot;
  logic [MaxL-1:0][Lanes-1:0] uci_bit;
  logic [MaxL-1:0][UciCrcW-1:0] uci_crc;
  logic [MaxL-1:0][UciPcRegW-1:0] uci_toggle;
  logic [MaxL-1:0] uci_fail;
  logic [ALenW-1:0] a_len_q;
  logic [3:0] rnti_count_q;
  logic [CrcW-1:0] start_acc;
  logic [MaxRntis-1:0] start_mask;
  logic [Lanes-1:0] lane_feeds;
  logic [Lanes-1:0] lane_parity;
  logic [Lanes-1:0] lane_rnti;
  logic [Lanes-1:0][MaxRntis-1:0] rnti_bit;
  logic [Lanes-1:0][Lanes-1:0] feeds_bit;

  // Hold the code fields of the decode
  // The fields are taken at init and the paths are seeded one cycle later, so that the plan's
  // code register and its fan-out stay off the flags. The first commit or fork comes many
  // cycles after init.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= 1'b0;
      pbch_q <= 1'b0;
      uci_q <= 1'b0;
      crc6_q <= 1'b0;
      a_len_q <= '0;
      rnti_count_q <= '0;
    end else begin
      seed_q <= init_i;
      if (init_i) begin
        pbch_q <= pbch_i;
        uci_q <= uci_i;
        crc6_q <= uci_crc6(seg_a_len_i);
        a_len_q <= a_len_i;
        rnti_count_q <= rnti_count_i;
      end
    end
  end

  // Look up the start value of the payload length
  // A single table by length replaces 24 lookups of the CRC columns, which synthesis built as
  // separate banks on the seed path.
  always_comb begin
    start_acc = '0;
    if (!pbch_q && !uci_q) begin
      start_acc = StartAcc[a_len_q];
    end
  end

  always_comb begin
    start_mask = '0;
    for (int unsigned r = 0; r < MaxRntis; r++) begin
      start_mask[r] = !pbch_q && !uci_q && (r < 32'(rnti_count_q));
    end
  end

  // Decode each lane of the window, apart from the decisions. A CRC lane holds the one-hot
  // of its accumulator bit, and the RNTI covers the low 16 bits.
  always_comb begin
    for (int unsigned q = 0; q < Lanes; q++) begin
      logic parity_only;
      parity_only = pbch_q || |lane_info_i[q].col[CrcW-1:RntiW];
      lane_feeds[q] = !uci_q && lane_valid_i[q] && !lane_info_i[q].is_crc;
      lane_parity[q] = !uci_q && lane_valid_i[q] && lane_info_i[q].is_crc && parity_only;
      lane_rnti[q] = !uci_q && lane_valid_i[q] && lane_info_i[q].is_crc && !parity_only;
      for (int unsigned r = 0; r < MaxRntis; r++) begin
        rnti_bit[q][r] = |(rnti_i[r] & lane_info_i[q].col[RntiW-1:0]);
      end
    end
  end

  // Pick the column bit that each earlier lane adds at a lane's CRC position
  always_comb begin
    for (int unsigned q = 0; q < Lanes; q++) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        feeds_bit[q][j] = j < q && lane_feeds[j] && |(lane_info_i[j].col & lane_info_i[q].col);
      end
    end
  end

  // Find the register bits and window bits that each UCI CRC bit takes after a window
  // A window of c bits is c division steps. Every step is linear, so bit j of the result is
  // the parity of a fixed set of the old register bits (terms 0 to 10) and the window's
  // bits (terms 11 up), one set for each CRC and bit count. The CRC6 register keeps its
  // upper five bits at zero, so one 11-bit register serves both.
  function automatic term_table_t uci_terms();
    term_table_t table_value;
    logic [UciCrcW-1:0][TermW-1:0] reg_terms;
    logic [TermW-1:0] feedback;
    logic [UciCrcW-1:0] poly;
    int unsigned width;
    table_value = '0;
    for (int unsigned crc6 = 0; crc6 < 2; crc6++) begin
      width = (crc6 == 1) ? UciCrc6W : UciCrcW;
      poly  = (crc6 == 1) ? UciCrc6Poly : UciCrc11Poly;
      for (int unsigned count = 1; count <= Lanes; count++) begin
        reg_terms = '0;
        for (int unsigned j = 0; j < width; j++) begin
          reg_terms[j][j] = 1'b1;
        end
        for (int unsigned q = 0; q < count; q++) begin
          feedback = reg_terms[width-1];
          feedback[UciCrcW+q] = ~feedback[UciCrcW+q];
          for (int j = int'(width) - 1; j >= 1; j--) begin
            reg_terms[j] = reg_terms[j-1] ^ (poly[j] ? feedback : '0);
          end
          reg_terms[0] = poly[0] ? feedback : '0;
        end
        table_value[crc6*Lanes+count-1] = reg_terms;
      end
    end
    return table_value;
  endfunction

  localparam term_table_t UciTerms = uci_terms();

  // Pick the terms of the next window's bit count, since the valid lanes are always its
  // first ones
  // The choice is registered, so the lane flags and their fan-out into every path's trees
  // stay off the bits.
  always_comb begin
    uci_select_d = '0;
    for (int unsigned q = 0; q < Lanes; q++) begin
      uci_select_d |= next_lane_last_i[q] ? UciTerms[(crc6_q?Lanes : 0)+q] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    uci_select_q <= uci_select_d;
  end

  // Gate the bits of the UCI terms with the UCI flag
  // The gate keeps the parity trees of the UCI terms off the lane bits, which come late
  // from the partial sums and feed the DCI fail flags in the same cycle.
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      uci_bit[p] = uci_q ? lane_bit_i[p] : '0;
    end
  end

  // Divide the UCI bits of one window into each path's CRC register
  // Each bit is one parity tree, because a chain of conditional steps did not fit the clock
  // behind the partial sums.
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned j = 0; j < UciCrcW; j++) begin
        uci_crc[p][j] = ^({uci_bit[p], acc_q[p][UciCrcW-1:0]} & uci_select_q[j]);
      end
    end
  end

  // Toggle the parity bit of each lane's leaf position modulo 5
  // The lanes are consecutive leaves, so lane q sits at the window's residue plus q.
  always_comb begin
    for (int unsigned q = 0; q < Lanes; q++) begin
      for (int unsigned r = 0; r < UciPcRegW; r++) begin
        lane_parity_hot[q][r] = 32'(lane_residue_i) + q == r ||
            32'(lane_residue_i) + q == r + UciPcRegW ||
            32'(lane_residue_i) + q == r + 2 * UciPcRegW;
      end
    end
    for (int unsigned p = 0; p < MaxL; p++) begin
      uci_toggle[p] = '0;
      for (int unsigned q = 0; q < Lanes; q++) begin
        if (lane_valid_i[q] && uci_bit[p][q]) begin
          uci_toggle[p] = uci_toggle[p] ^ lane_parity_hot[q];
        end
      end
    end
  end

  // Apply the info bits of one window. Each CRC lane is checked against the accumulator
  // bit plus the parity of the earlier lanes that feed it, to keep the lanes side by side
  // and not in a chain.
  always_comb begin
    logic rnti_seen;
    logic expected;
    rnti_seen = 1'b0;
    expected = 1'b0;
    acc_d = acc_q;
    fail_d = fail_q;
    mask_d = mask_q;
    parity_d = parity_q;

    if (seed_q) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        acc_d[p] = start_acc;
        fail_d[p] = 1'b0;
        mask_d[p] = start_mask;
        parity_d[p] = '0;
      end
    end else if (fork_valid_i) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        acc_d[p] = acc_q[fork_parent_i[p]];
        fail_d[p] = fail_q[fork_parent_i[p]];
        mask_d[p] = mask_q[fork_parent_i[p]];
        parity_d[p] = parity_q[fork_parent_i[p]];
      end
    end else if (update_valid_i && uci_q) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        if (path_active_i[p]) begin
          acc_d[p] = CrcW'(uci_crc[p]);
          parity_d[p] = parity_q[p] ^ uci_toggle[p];
        end
      end
    end else if (update_valid_i) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        rnti_seen = 1'b0;
        for (int unsigned q = 0; q < Lanes; q++) begin
          expected = |(acc_q[p] & lane_info_i[q].col) ^ ^(lane_bit_i[p] & feeds_bit[q]);
          if (path_active_i[p]) begin
            if (lane_feeds[q] && lane_bit_i[p][q]) begin
              acc_d[p] = acc_d[p] ^ lane_info_i[q].col;
            end
            if (lane_parity[q] && lane_bit_i[p][q] != expected) begin
              fail_d[p] = 1'b1;
            end
            if (lane_rnti[q]) begin
              rnti_seen = 1'b1;
              for (int unsigned r = 0; r < MaxRntis; r++) begin
                if (lane_bit_i[p][q] != (expected ^ rnti_bit[q][r])) begin
                  mask_d[p][r] = 1'b0;
                end
              end
            end
          end
        end
        if (rnti_seen && mask_d[p] == '0) begin
          fail_d[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
      mask_q <= '0;
    end else begin
      fail_q <= fail_d;
      mask_q <= mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
    parity_q <= parity_d;
  end

  // Fail a UCI path whose CRC register is not zero, which counts only after the last bit
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      uci_fail[p] = acc_q[p][UciCrcW-1:0] != '0;
    end
  end

  assign fail_o   = uci_q ? uci_fail : fail_q;
  assign mask_o   = mask_q;
  assign parity_o = parity_q;

`ifndef CB_ASSERT_OFF
  logic [Lanes-1:0] crc_lanes;
  logic [Lanes-1:0] one_hot;

  for (genvar q = 0; q < Lanes; q++) begin : g_lane_check
    assign crc_lanes[q] = lane_info_i[q].is_crc;
    assign one_hot[q]   = $onehot(lane_info_i[q].col);
  end

  `CB_ASSERT(crc_one_operation, $onehot0({init_i, fork_valid_i, update_valid_i}))
  `CB_ASSERT(crc_seed_alone, seed_q |-> !init_i && !fork_valid_i && !update_valid_i)
  `CB_ASSERT(crc_fail_sticky, !seed_q && !fork_valid_i |=> ($past(fail_q) & ~fail_q) == '0)
  `CB_ASSERT(
      crc_lane_one_hot,
      update_valid_i && !uci_q |-> (lane_valid_i & crc_lanes) == (lane_valid_i & crc_lanes & one_hot))
  `CB_ASSERT(crc_a_len_range, seed_q |-> a_len_q <= 8'(MaxA))
  `CB_ASSERT(crc_code_held,
             update_valid_i |-> pbch_q == pbch_i && a_len_q == a_len_i && uci_q == uci_i)
  `CB_ASSERT(crc_uci_upper_clear,
             !seed_q && uci_q && crc6_q |-> (acc_q[0][UciCrcW-1:UciCrc6W] == '0))
  logic [UciCrcW-1:0][TermW-1:0] lane_select;

  always_comb begin
    logic last;
    lane_select = '0;
    for (int unsigned q = 0; q < Lanes; q++) begin
      last = lane_valid_i[q] && (q == Lanes - 1 || !lane_valid_i[(q+1)%Lanes]);
      lane_select |= last ? UciTerms[(crc6_q?Lanes : 0)+q] : '0;
    end
  end

  `CB_ASSERT(crc_uci_terms, update_valid_i && uci_q |-> uci_select_q == lane_select)
  `CB_ASSERT(crc_lanes_first, update_valid_i |-> ((32'(lane_valid_i) + 1) & 32'(lane_valid_i)) == 0)
  `CB_ASSERT(crc_uci_no_fail_flag, uci_q && !seed_q |-> fail_q == '0 && mask_q == '0)
`endif

endmodule
