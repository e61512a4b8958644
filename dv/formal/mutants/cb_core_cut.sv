// Decoder core cut to free outputs

module cb_core
  import cb_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic          [         15:0]                  kill_mask_i,
    input  logic                                           pair_valid_i,
    output logic                                           pair_ready_o,
    input  pair_desc_t                                     pair_i,
    output logic                                           gather_req_o,
    input  logic                                           gather_gnt_i,
    output logic                                           gather_slot_o,
    output logic          [    UnitW-1:0]                  gather_unit_o,
    output logic          [          2:0]                  gather_beat_o,
    input  logic                                           gather_rvalid_i,
    input  logic          [ LlrBeatW-1:0]                  gather_rdata_i,
    output logic                                           gather_done_o,
    output logic                                           gather_done_slot_o,
    output logic                                           tbl_req_o,
    input  logic                                           tbl_gnt_i,
    output logic          [ BankIdxW-1:0]                  tbl_bank_o,
    output logic          [ImageRowW-1:0]                  tbl_row_o,
    input  logic                                           tbl_rvalid_i,
    input  logic          [ LlrBeatW-1:0]                  tbl_rdata_i,
    input  logic          [ NumBanks-1:0][LoadSerialW-1:0] bank_serial_i,
    output logic                                           result_valid_o,
    input  logic                                           result_ready_i,
    output logic          [          3:0]                  result_rob_idx_o,
    output core_result_t                                   result_o,
    output logic                                           release_valid_o,
    output tbl_snapshot_t                                  release_snap_o,
    output logic                                           busy_o
);

  // Drive both copies from the miter's free inputs
  assign pair_ready_o       = cb_core_slice_miter.core_pair_ready_i;
  assign gather_req_o       = cb_core_slice_miter.core_gather_req_i;
  assign gather_slot_o      = cb_core_slice_miter.core_gather_slot_i;
  assign gather_unit_o      = cb_core_slice_miter.core_gather_unit_i;
  assign gather_beat_o      = cb_core_slice_miter.core_gather_beat_i;
  assign gather_done_o      = cb_core_slice_miter.core_gather_done_i;
  assign gather_done_slot_o = cb_core_slice_miter.core_gather_done_slot_i;
  assign tbl_req_o          = cb_core_slice_miter.core_tbl_req_i;
  assign tbl_bank_o         = cb_core_slice_miter.core_tbl_bank_i;
  assign tbl_row_o          = cb_core_slice_miter.core_tbl_row_i;
  assign result_valid_o     = cb_core_slice_miter.core_result_valid_i;
  assign result_rob_idx_o   = cb_core_slice_miter.core_result_rob_idx_i;
  assign result_o           = cb_core_slice_miter.core_result_i;
  assign release_valid_o    = cb_core_slice_miter.core_release_valid_i;
  assign release_snap_o     = cb_core_slice_miter.core_release_snap_i;
  assign busy_o             = cb_core_slice_miter.core_busy_i;

endmodule
