// Decoder core with drain and clock gate

`include "cb_assert.svh"

module cb_core_slice
  import cb_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // drain control
    input  logic                                           online_i,
    output logic          [          1:0]                  state_o,
    input  logic          [         15:0]                  kill_mask_i,
    // pair input
    input  logic                                           pair_valid_i,
    output logic                                           pair_ready_o,
    input  pair_desc_t                                     pair_i,
    // LLR gather port
    output logic                                           gather_req_o,
    input  logic                                           gather_gnt_i,
    output logic                                           gather_slot_o,
    output logic          [    UnitW-1:0]                  gather_unit_o,
    output logic          [          2:0]                  gather_beat_o,
    input  logic                                           gather_rvalid_i,
    input  logic          [ LlrBeatW-1:0]                  gather_rdata_i,
    output logic                                           gather_done_o,
    output logic                                           gather_done_slot_o,
    // table read port
    output logic                                           tbl_req_o,
    input  logic                                           tbl_gnt_i,
    output logic          [ BankIdxW-1:0]                  tbl_bank_o,
    output logic          [ImageRowW-1:0]                  tbl_row_o,
    input  logic                                           tbl_rvalid_i,
    input  logic          [ LlrBeatW-1:0]                  tbl_rdata_i,
    input  logic          [ NumBanks-1:0][LoadSerialW-1:0] bank_serial_i,
    // result to the reorder buffer
    output logic                                           result_valid_o,
    input  logic                                           result_ready_i,
    output logic          [          3:0]                  result_rob_idx_o,
    output core_result_t                                   result_o,
    // snapshot release
    output logic                                           release_valid_o,
    output tbl_snapshot_t                                  release_snap_o,
    output logic                                           busy_o
);

  typedef enum logic [1:0] {
    StOnline   = 2'd0,
    StDraining = 2'd1,
    StOffline  = 2'd2,
    StWaking   = 2'd3
  } drain_state_e;

  drain_state_e        state_q;
  drain_state_e        state_d;
  logic                clock_en_q;
  logic                clock_en_d;
  logic                core_clk;
  logic                wake_ack_q;
  logic                outputs_on;
  logic                quiet;

  // Core signals before the masks
  logic                core_pair_valid;
  logic                core_pair_ready;
  logic                core_gather_req;
  logic                core_gather_done;
  logic                core_tbl_req;
  logic                core_result_valid;
  logic                core_result_ready;
  logic                core_release_valid;
  logic                core_busy;
  logic         [15:0] core_kill_mask;

  // Step through the drain states
  always_comb begin
    state_d    = state_q;
    clock_en_d = clock_en_q;
    unique case (state_q)
      StOnline: begin
        if (!online_i) begin
          state_d = StDraining;
        end
      end
      StDraining: begin
        if (online_i) begin
          state_d = StOnline;
        end else if (quiet) begin
          state_d    = StOffline;
          clock_en_d = 1'b0;
        end
      end
      StOffline: begin
        if (online_i) begin
          state_d    = StWaking;
          clock_en_d = 1'b1;
        end
      end
      StWaking: begin
        if (wake_ack_q) begin
          state_d = StOnline;
        end
      end
      default: begin
        state_d = StOnline;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StOnline;
      clock_en_q <= 1'b1;
    end else begin
      state_q    <= state_d;
      clock_en_q <= clock_en_d;
    end
  end

  // The core may stop only when it holds no pair and every output handshake is low,
  // because a gate closed during a hand-over would freeze it with the valid high.
  assign quiet = !core_busy && !core_gather_req && !core_gather_done && !core_tbl_req
               && !core_result_valid && !core_release_valid;

  cb_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clock_en_q),
      .test_en_i(1'b0),
      .clk_o    (core_clk)
  );

  // Acknowledge the wake-up from the gated clock, so that the first pair after it
  // meets a clock that is known to run.
  always_ff @(posedge core_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_ack_q <= 1'b0;
    end else begin
      wake_ack_q <= (state_q == StWaking);
    end
  end

  // Mask the core while its clock is stopped or not yet acknowledged
  assign outputs_on        = (state_q == StOnline) || (state_q == StDraining);
  assign core_pair_valid   = pair_valid_i && (state_q == StOnline);
  assign core_result_ready = result_ready_i && outputs_on;
  assign core_kill_mask    = outputs_on ? kill_mask_i : '0;

  assign state_o           = state_q;
  assign pair_ready_o      = core_pair_ready && (state_q == StOnline);
  assign gather_req_o      = core_gather_req && outputs_on;
  assign gather_done_o     = core_gather_done && outputs_on;
  assign tbl_req_o         = core_tbl_req && outputs_on;
  assign result_valid_o    = core_result_valid && outputs_on;
  assign release_valid_o   = core_release_valid && outputs_on;
  assign busy_o            = core_busy && outputs_on;

  cb_core u_core (
      .clk_i             (core_clk),
      .rst_ni            (rst_ni),
      .kill_mask_i       (core_kill_mask),
      .pair_valid_i      (core_pair_valid),
      .pair_ready_o      (core_pair_ready),
      .pair_i            (pair_i),
      .gather_req_o      (core_gather_req),
      .gather_gnt_i      (gather_gnt_i),
      .gather_slot_o     (gather_slot_o),
      .gather_unit_o     (gather_unit_o),
      .gather_beat_o     (gather_beat_o),
      .gather_rvalid_i   (gather_rvalid_i),
      .gather_rdata_i    (gather_rdata_i),
      .gather_done_o     (core_gather_done),
      .gather_done_slot_o(gather_done_slot_o),
      .tbl_req_o         (core_tbl_req),
      .tbl_gnt_i         (tbl_gnt_i),
      .tbl_bank_o        (tbl_bank_o),
      .tbl_row_o         (tbl_row_o),
      .tbl_rvalid_i      (tbl_rvalid_i),
      .tbl_rdata_i       (tbl_rdata_i),
      .bank_serial_i     (bank_serial_i),
      .result_valid_o    (core_result_valid),
      .result_ready_i    (core_result_ready),
      .result_rob_idx_o  (result_rob_idx_o),
      .result_o          (result_o),
      .release_valid_o   (core_release_valid),
      .release_snap_o    (release_snap_o),
      .busy_o            (core_busy)
  );

  // Gating and hand-over checks
`ifndef CB_ASSERT_OFF
  logic any_handshake;
  logic any_output;

  assign any_handshake = (gather_req_o && gather_gnt_i) || gather_rvalid_i
                       || (tbl_req_o && tbl_gnt_i) || tbl_rvalid_i
                       || (result_valid_o && result_ready_i) || (pair_valid_i && pair_ready_o);
  assign any_output = gather_req_o || gather_done_o || tbl_req_o || result_valid_o
                    || release_valid_o || busy_o || pair_ready_o;
`endif

  `CB_ASSERT(GateOnlyWhenQuiet, clock_en_q && !clock_en_d |-> quiet && !core_pair_valid)
  `CB_ASSERT(GatedCoreSeesNoHandshake, !clock_en_q |-> !any_handshake)
  `CB_ASSERT(GatedOutputsMasked, (state_q == StOffline) || (state_q == StWaking) |-> !any_output)
  `CB_ASSERT(PairOnlyWhenOnline,
             pair_valid_i && pair_ready_o |-> (state_q == StOnline) && clock_en_q)
  `CB_ASSERT(OnlineAfterAck,
             (state_q == StWaking) && (state_d == StOnline) |-> wake_ack_q && clock_en_q)
  `CB_ASSERT(ClockOnUnlessOffline, (state_q != StOffline) == clock_en_q)
  `CB_ASSERT(NoPairHeldWhileGated, !clock_en_q |-> !core_busy)
  `CB_ASSERT_KNOWN(StateKnown, state_q)
  `CB_ASSERT_KNOWN(PairReadyKnown, pair_ready_o)

endmodule
