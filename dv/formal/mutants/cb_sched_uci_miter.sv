// UCI walk against its mutant

module cb_sched_uci_miter
  import cb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              enable_i,
    input logic              hold_i,
    input logic [CandIdxW:0] cw_count_i,
    input logic [PairIdxW:0] pair_count_i,
    input logic [ UnitW-1:0] bound_units_i,
    input logic [      31:0] rdata_i,
    input logic              pair_free_i
);

  // Outputs of one copy, in port order
  typedef struct packed {
    logic                  fetch_o;
    logic [CandIdxW-1:0]   fetch_idx_o;
    logic                  emit_o;
    logic                  job_end_o;
    logic [PairIdxW-1:0]   pair_num_o;
    logic [6:0]            cw_idx_o;
    logic                  seg_o;
    logic                  two_seg_o;
    logic [UciAW-1:0]      uci_a_o;
    logic [SegALenW-1:0]   seg_a_len_o;
    logic                  filler_o;
    logic [UciEW-1:0]      e_len_o;
    logic [UciOffsetW-1:0] llr_offset_o;
    logic [UnitW-1:0]      first_unit_o;
    logic                  invalid_o;
  } uci_out_t;

  uci_out_t gold_out;
  uci_out_t gate_out;

  // Original
  cb_sched_uci gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .hold_i       (hold_i),
      .cw_count_i   (cw_count_i),
      .pair_count_i (pair_count_i),
      .bound_units_i(bound_units_i),
      .rdata_i      (rdata_i),
      .pair_free_i  (pair_free_i),
      .fetch_o      (gold_out.fetch_o),
      .fetch_idx_o  (gold_out.fetch_idx_o),
      .emit_o       (gold_out.emit_o),
      .job_end_o    (gold_out.job_end_o),
      .pair_num_o   (gold_out.pair_num_o),
      .cw_idx_o     (gold_out.cw_idx_o),
      .seg_o        (gold_out.seg_o),
      .two_seg_o    (gold_out.two_seg_o),
      .uci_a_o      (gold_out.uci_a_o),
      .seg_a_len_o  (gold_out.seg_a_len_o),
      .filler_o     (gold_out.filler_o),
      .e_len_o      (gold_out.e_len_o),
      .llr_offset_o (gold_out.llr_offset_o),
      .first_unit_o (gold_out.first_unit_o),
      .invalid_o    (gold_out.invalid_o)
  );

  // Mutant
  cb_sched_uci_mutant gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .hold_i       (hold_i),
      .cw_count_i   (cw_count_i),
      .pair_count_i (pair_count_i),
      .bound_units_i(bound_units_i),
      .rdata_i      (rdata_i),
      .pair_free_i  (pair_free_i),
      .fetch_o      (gate_out.fetch_o),
      .fetch_idx_o  (gate_out.fetch_idx_o),
      .emit_o       (gate_out.emit_o),
      .job_end_o    (gate_out.job_end_o),
      .pair_num_o   (gate_out.pair_num_o),
      .cw_idx_o     (gate_out.cw_idx_o),
      .seg_o        (gate_out.seg_o),
      .two_seg_o    (gate_out.two_seg_o),
      .uci_a_o      (gate_out.uci_a_o),
      .seg_a_len_o  (gate_out.seg_a_len_o),
      .filler_o     (gate_out.filler_o),
      .e_len_o      (gate_out.e_len_o),
      .llr_offset_o (gate_out.llr_offset_o),
      .first_unit_o (gate_out.first_unit_o),
      .invalid_o    (gate_out.invalid_o)
  );

  // Start both copies in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_ni);
  end

  // Compare the outputs in every cycle
  always_comb begin
    fv_outputs_equal : assert (gold_out == gate_out);
  end

endmodule
