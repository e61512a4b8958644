// Core slice against its mutant

module cb_core_slice_miter
  import cb_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           online_i,
    input logic          [         15:0]                  kill_mask_i,
    input logic                                           pair_valid_i,
    input pair_desc_t                                     pair_i,
    input logic                                           gather_gnt_i,
    input logic                                           gather_rvalid_i,
    input logic          [ LlrBeatW-1:0]                  gather_rdata_i,
    input logic                                           tbl_gnt_i,
    input logic                                           tbl_rvalid_i,
    input logic          [ LlrBeatW-1:0]                  tbl_rdata_i,
    input logic          [ NumBanks-1:0][LoadSerialW-1:0] bank_serial_i,
    input logic                                           result_ready_i,
    // outputs of the cut core, shared by both copies
    input logic                                           core_pair_ready_i,
    input logic                                           core_gather_req_i,
    input logic                                           core_gather_slot_i,
    input logic          [    UnitW-1:0]                  core_gather_unit_i,
    input logic          [          2:0]                  core_gather_beat_i,
    input logic                                           core_gather_done_i,
    input logic                                           core_gather_done_slot_i,
    input logic                                           core_tbl_req_i,
    input logic          [ BankIdxW-1:0]                  core_tbl_bank_i,
    input logic          [ImageRowW-1:0]                  core_tbl_row_i,
    input logic                                           core_result_valid_i,
    input logic          [          3:0]                  core_result_rob_idx_i,
    input core_result_t                                   core_result_i,
    input logic                                           core_release_valid_i,
    input tbl_snapshot_t                                  core_release_snap_i,
    input logic                                           core_busy_i
);

  // Outputs of one copy, in port order
  typedef struct packed {
    logic [1:0]           state;
    logic                 pair_ready;
    logic                 gather_req;
    logic                 gather_slot;
    logic [UnitW-1:0]     gather_unit;
    logic [2:0]           gather_beat;
    logic                 gather_done;
    logic                 gather_done_slot;
    logic                 tbl_req;
    logic [BankIdxW-1:0]  tbl_bank;
    logic [ImageRowW-1:0] tbl_row;
    logic                 result_valid;
    logic [3:0]           result_rob_idx;
    core_result_t         result;
    logic                 release_valid;
    tbl_snapshot_t        release_snap;
    logic                 busy;
  } slice_out_t;

  // Inputs of the cut core in one copy
  typedef struct packed {
    logic                                 clk;
    logic                                 rst_n;
    logic [15:0]                          kill_mask;
    logic                                 pair_valid;
    pair_desc_t                           pair;
    logic                                 gather_gnt;
    logic                                 gather_rvalid;
    logic [LlrBeatW-1:0]                  gather_rdata;
    logic                                 tbl_gnt;
    logic                                 tbl_rvalid;
    logic [LlrBeatW-1:0]                  tbl_rdata;
    logic [NumBanks-1:0][LoadSerialW-1:0] bank_serial;
    logic                                 result_ready;
  } core_in_t;

  slice_out_t gold_out;
  slice_out_t gate_out;
  core_in_t   gold_core_in;
  core_in_t   gate_core_in;

  // Original
  cb_core_slice gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .online_i          (online_i),
      .state_o           (gold_out.state),
      .kill_mask_i       (kill_mask_i),
      .pair_valid_i      (pair_valid_i),
      .pair_ready_o      (gold_out.pair_ready),
      .pair_i            (pair_i),
      .gather_req_o      (gold_out.gather_req),
      .gather_gnt_i      (gather_gnt_i),
      .gather_slot_o     (gold_out.gather_slot),
      .gather_unit_o     (gold_out.gather_unit),
      .gather_beat_o     (gold_out.gather_beat),
      .gather_rvalid_i   (gather_rvalid_i),
      .gather_rdata_i    (gather_rdata_i),
      .gather_done_o     (gold_out.gather_done),
      .gather_done_slot_o(gold_out.gather_done_slot),
      .tbl_req_o         (gold_out.tbl_req),
      .tbl_gnt_i         (tbl_gnt_i),
      .tbl_bank_o        (gold_out.tbl_bank),
      .tbl_row_o         (gold_out.tbl_row),
      .tbl_rvalid_i      (tbl_rvalid_i),
      .tbl_rdata_i       (tbl_rdata_i),
      .bank_serial_i     (bank_serial_i),
      .result_valid_o    (gold_out.result_valid),
      .result_ready_i    (result_ready_i),
      .result_rob_idx_o  (gold_out.result_rob_idx),
      .result_o          (gold_out.result),
      .release_valid_o   (gold_out.release_valid),
      .release_snap_o    (gold_out.release_snap),
      .busy_o            (gold_out.busy)
  );

  // Mutant
  cb_core_slice_mutant gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .online_i          (online_i),
      .state_o           (gate_out.state),
      .kill_mask_i       (kill_mask_i),
      .pair_valid_i      (pair_valid_i),
      .pair_ready_o      (gate_out.pair_ready),
      .pair_i            (pair_i),
      .gather_req_o      (gate_out.gather_req),
      .gather_gnt_i      (gather_gnt_i),
      .gather_slot_o     (gate_out.gather_slot),
      .gather_unit_o     (gate_out.gather_unit),
      .gather_beat_o     (gate_out.gather_beat),
      .gather_rvalid_i   (gather_rvalid_i),
      .gather_rdata_i    (gather_rdata_i),
      .gather_done_o     (gate_out.gather_done),
      .gather_done_slot_o(gate_out.gather_done_slot),
      .tbl_req_o         (gate_out.tbl_req),
      .tbl_gnt_i         (tbl_gnt_i),
      .tbl_bank_o        (gate_out.tbl_bank),
      .tbl_row_o         (gate_out.tbl_row),
      .tbl_rvalid_i      (tbl_rvalid_i),
      .tbl_rdata_i       (tbl_rdata_i),
      .bank_serial_i     (bank_serial_i),
      .result_valid_o    (gate_out.result_valid),
      .result_ready_i    (result_ready_i),
      .result_rob_idx_o  (gate_out.result_rob_idx),
      .result_o          (gate_out.result),
      .release_valid_o   (gate_out.release_valid),
      .release_snap_o    (gate_out.release_snap),
      .busy_o            (gate_out.busy)
  );

  // Collect what each copy drives into its cut core
  assign gold_core_in = '{
          clk: gold.u_core.clk_i,
          rst_n: gold.u_core.rst_ni,
          kill_mask: gold.u_core.kill_mask_i,
          pair_valid: gold.u_core.pair_valid_i,
          pair: gold.u_core.pair_i,
          gather_gnt: gold.u_core.gather_gnt_i,
          gather_rvalid: gold.u_core.gather_rvalid_i,
          gather_rdata: gold.u_core.gather_rdata_i,
          tbl_gnt: gold.u_core.tbl_gnt_i,
          tbl_rvalid: gold.u_core.tbl_rvalid_i,
          tbl_rdata: gold.u_core.tbl_rdata_i,
          bank_serial: gold.u_core.bank_serial_i,
          result_ready: gold.u_core.result_ready_i
      };
  assign gate_core_in = '{
          clk: gate.u_core.clk_i,
          rst_n: gate.u_core.rst_ni,
          kill_mask: gate.u_core.kill_mask_i,
          pair_valid: gate.u_core.pair_valid_i,
          pair: gate.u_core.pair_i,
          gather_gnt: gate.u_core.gather_gnt_i,
          gather_rvalid: gate.u_core.gather_rvalid_i,
          gather_rdata: gate.u_core.gather_rdata_i,
          tbl_gnt: gate.u_core.tbl_gnt_i,
          tbl_rvalid: gate.u_core.tbl_rvalid_i,
          tbl_rdata: gate.u_core.tbl_rdata_i,
          bank_serial: gate.u_core.bank_serial_i,
          result_ready: gate.u_core.result_ready_i
      };

  // Mark the first step of the proof, on the solver's own clock
  (* gclk *)logic step_clk;
  logic first_step_q = 1'b1;

  always_ff @(posedge step_clk) begin
    first_step_q <= 1'b0;
  end

  // Start both copies in reset with one power-up value of the gate's latch. The
  // gated clocks are compared, because the latch's own wire is not its output once
  // the latch is rewritten for the solver.
  always_comb begin
    if (first_step_q) begin
      assume (!rst_ni);
      assume (gold.core_clk == gate.core_clk);
    end
  end

  // Compare the outputs and the cut core's inputs at every step
  always_comb begin
    fv_outputs_equal : assert (gold_out == gate_out);
    fv_core_inputs_equal : assert (gold_core_in == gate_core_in);
  end

endmodule
