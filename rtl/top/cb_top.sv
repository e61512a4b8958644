// Castlebar-SCL top level

`include "cb_assert.svh"

module cb_top
  import cb_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 1,
    parameter int unsigned SLOT_UNITS  = 64,
    parameter int unsigned ROB_ENTRIES = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // LLR stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [  LlrBeatW-1:0] s_axis_tdata,
    input  logic [  FillTagW-1:0] s_axis_tuser,
    input  logic                  s_axis_tlast,
    // host registers
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          15:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [          15:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    // host memory
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AxiAddrW-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [  AxiDataW-1:0] m_axi_wdata,
    output logic [AxiDataW/8-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AxiAddrW-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AxiDataW-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    // interrupt
    output logic                  irq_o
);

  logic                                               rst_n;
  logic                                               unused_control;

  // Control and status
  logic                                               stop;
  logic                                               fill_active;
  logic                                               dma_active;
  logic                                               out_busy;
  logic                                               burst_active;
  logic                                               idle;
  logic                                               sched_busy;
  logic                                               rec_pending;
  logic          [    NUM_CORES-1:0]                  core_busy;
  logic          [    NUM_CORES-1:0]                  core_online;
  logic          [    NUM_CORES-1:0][            1:0] core_state;
  logic                                               owed_clear;
  logic                                               doorbell_stage_err;
  logic                                               abort;
  logic          [      JobTagW-1:0]                  abort_tag;

  // Staging and doorbell
  logic                                               stage_we;
  logic          [              9:0]                  stage_word;
  logic          [             31:0]                  stage_wdata;
  logic                                               queue_full;
  logic                                               doorbell;
  logic                                               doorbell_done;
  logic          [              2:0]                  doorbell_result;
  logic          [              7:0]                  doorbell_pairs_m1;
  logic          [              2:0]                  queue_count;

  // Fill binding
  logic          [              1:0]                  slot_full;
  logic          [              1:0]                  slot_bound;
  logic          [              1:0][   FillTagW-1:0] slot_tag;
  logic          [              1:0][      UnitW-1:0] slot_units;
  logic                                               slot_older;
  logic                                               head_wait;
  logic          [     FillTagW-1:0]                  head_tag;
  logic                                               bind_req;
  logic                                               bind_slot;
  logic                                               slot_release;
  logic                                               slot_release_slot;
  logic                                               err_overflow;
  logic                                               err_partial;
  logic                                               err_orphan;
  logic                                               claim_valid;
  logic          [     FillTagW-1:0]                  claim_tag;
  logic          [  ClaimCountW-1:0]                  claim_ahead;
  logic          [    QueueIdxW-1:0]                  claim_pos;
  logic          [   QueueDepth-1:0]                  claim_behind;
  logic          [    OwedDepth-1:0]                  owed_valid;
  logic          [    OwedDepth-1:0][   FillTagW-1:0] owed_tag;
  logic          [MaxRobEntries-1:0]                  kill_mask;
  logic                                               owed_nonempty;
  logic                                               uci_live;
  logic                                               evt_aborted;

  // Table store
  logic          [    AxiAddrW-1:10]                  load_addr;
  logic          [      SetIdxW-1:0]                  load_set;
  logic                                               load_start;
  logic                                               load_nobank;
  logic                                               load_busy;
  logic                                               load_bank_free;
  logic          [             31:0]                  tbl_status;
  logic                                               commit;
  logic          [      NumSets-1:0]                  commit_mask;
  logic          [NumBoundaries-1:0][  BoundaryW-1:0] boundary_shadow;
  tbl_snapshot_t                                      snap;
  logic                                               snap_take;
  logic                                               evt_loaded;
  logic                                               evt_read_err;
  logic                                               evt_crc_err;
  logic          [     NumBanks-1:0][LoadSerialW-1:0] bank_serial;

  // Ring
  logic          [     AxiAddrW-1:5]                  ring_base;
  logic          [              3:0]                  ring_size_log2;
  logic          [     RingIdxW-1:0]                  ring_rd;
  logic                                               ring_reset;
  logic          [     RingIdxW-1:0]                  ring_thresh;
  logic          [     RingIdxW-1:0]                  ring_wr;
  logic                                               evt_job_done;
  logic                                               evt_write_err;
  logic                                               ring_thresh_hit;
  logic                                               ring_stall;

  // Reorder head
  logic                                               rec_valid;
  logic                                               rec_ready;
  record_t                                            rec;
  logic                                               rec_uci;
  logic                                               rec_last;
  logic                                               pay_rd;
  logic                                               pay_rd_seg;
  logic                                               pay_rd_row;
  logic          [     PayloadW-1:0]                  pay_data;

  // Cores
  logic          [    NUM_CORES-1:0]                  pair_valid;
  logic          [    NUM_CORES-1:0]                  pair_ready;
  pair_desc_t                                         pair;
  logic          [    NUM_CORES-1:0]                  gather_req;
  logic          [    NUM_CORES-1:0]                  gather_gnt;
  logic          [    NUM_CORES-1:0]                  gather_slot;
  logic          [    NUM_CORES-1:0][      UnitW-1:0] gather_unit;
  logic          [    NUM_CORES-1:0][            2:0] gather_beat;
  logic          [    NUM_CORES-1:0]                  gather_rvalid;
  logic          [     LlrBeatW-1:0]                  gather_rdata;
  logic          [    NUM_CORES-1:0]                  gather_done;
  logic          [    NUM_CORES-1:0]                  gather_done_slot;
  logic          [    NUM_CORES-1:0]                  tbl_req;
  logic          [    NUM_CORES-1:0]                  tbl_gnt;
  logic          [    NUM_CORES-1:0][   BankIdxW-1:0] tbl_bank;
  logic          [    NUM_CORES-1:0][  ImageRowW-1:0] tbl_row;
  logic          [    NUM_CORES-1:0]                  tbl_rvalid;
  logic          [     AxiDataW-1:0]                  tbl_rdata;
  logic          [    NUM_CORES-1:0]                  result_valid;
  logic          [    NUM_CORES-1:0]                  result_ready;
  logic          [    NUM_CORES-1:0][            3:0] result_rob_idx;
  core_result_t  [    NUM_CORES-1:0]                  result;
  logic          [    NUM_CORES-1:0]                  release_valid;
  tbl_snapshot_t [    NUM_CORES-1:0]                  release_snap;

  // Synchronize reset release
  cb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register block
  cb_csr #(
      .NumCores  (NUM_CORES),
      .SlotUnits (SLOT_UNITS),
      .RobEntries(ROB_ENTRIES)
  ) u_csr (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .s_axil_awvalid_i    (s_axil_awvalid),
      .s_axil_awready_o    (s_axil_awready),
      .s_axil_awaddr_i     (s_axil_awaddr),
      .s_axil_wvalid_i     (s_axil_wvalid),
      .s_axil_wready_o     (s_axil_wready),
      .s_axil_wdata_i      (s_axil_wdata),
      .s_axil_wstrb_i      (s_axil_wstrb),
      .s_axil_bvalid_o     (s_axil_bvalid),
      .s_axil_bready_i     (s_axil_bready),
      .s_axil_bresp_o      (s_axil_bresp),
      .s_axil_arvalid_i    (s_axil_arvalid),
      .s_axil_arready_o    (s_axil_arready),
      .s_axil_araddr_i     (s_axil_araddr),
      .s_axil_rvalid_o     (s_axil_rvalid),
      .s_axil_rready_i     (s_axil_rready),
      .s_axil_rdata_o      (s_axil_rdata),
      .s_axil_rresp_o      (s_axil_rresp),
      .stop_o              (stop),
      .idle_i              (idle),
      .queue_count_i       (queue_count),
      .queue_full_i        (queue_full),
      .core_busy_i         (core_busy),
      .core_state_i        (core_state),
      .rec_pending_i       (rec_pending || out_busy),
      .owed_nonempty_i     (owed_nonempty),
      .uci_live_i          (uci_live),
      .core_online_o       (core_online),
      .abort_o             (abort),
      .abort_tag_o         (abort_tag),
      .owed_clear_o        (owed_clear),
      .stage_we_o          (stage_we),
      .stage_word_o        (stage_word),
      .stage_wdata_o       (stage_wdata),
      .doorbell_o          (doorbell),
      .doorbell_stage_err_o(doorbell_stage_err),
      .doorbell_done_i     (doorbell_done),
      .doorbell_result_i   (doorbell_result),
      .doorbell_pairs_m1_i (doorbell_pairs_m1),
      .ring_base_o         (ring_base),
      .ring_size_log2_o    (ring_size_log2),
      .ring_rd_o           (ring_rd),
      .ring_reset_o        (ring_reset),
      .ring_thresh_o       (ring_thresh),
      .ring_wr_i           (ring_wr),
      .load_addr_o         (load_addr),
      .load_set_o          (load_set),
      .load_start_o        (load_start),
      .load_nobank_o       (load_nobank),
      .load_busy_i         (load_busy),
      .load_bank_free_i    (load_bank_free),
      .tbl_status_i        (tbl_status),
      .commit_o            (commit),
      .commit_mask_o       (commit_mask),
      .boundary_shadow_o   (boundary_shadow),
      .snap_i              (snap),
      .evt_job_done_i      (evt_job_done),
      .ring_thresh_hit_i   (ring_thresh_hit),
      .ring_stall_i        (ring_stall),
      .evt_overflow_i      (err_overflow),
      .evt_partial_i       (err_partial),
      .evt_orphan_i        (err_orphan),
      .evt_loaded_i        (evt_loaded),
      .evt_read_err_i      (evt_read_err),
      .evt_crc_err_i       (evt_crc_err),
      .evt_write_err_i     (evt_write_err),
      .evt_aborted_i       (evt_aborted),
      .irq_o               (irq_o)
  );

  // Stream ingest and LLR slots
  cb_llr_in #(
      .NumCores (NUM_CORES),
      .SlotUnits(SLOT_UNITS)
  ) u_llr_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .stop_i         (stop),
      .fill_active_o  (fill_active),
      .slot_full_o    (slot_full),
      .slot_bound_o   (slot_bound),
      .slot_tag_o     (slot_tag),
      .slot_units_o   (slot_units),
      .slot_older_o   (slot_older),
      .head_wait_i    (head_wait),
      .head_tag_i     (head_tag),
      .bind_i         (bind_req),
      .bind_slot_i    (bind_slot),
      .release_i      (slot_release),
      .release_slot_i (slot_release_slot),
      .claim_valid_i  (claim_valid),
      .claim_tag_i    (claim_tag),
      .claim_ahead_i  (claim_ahead),
      .claim_pos_i    (claim_pos),
      .claim_behind_i (claim_behind),
      .owed_clear_i   (owed_clear),
      .owed_valid_o   (owed_valid),
      .owed_tag_o     (owed_tag),
      .owed_nonempty_o(owed_nonempty),
      .err_overflow_o (err_overflow),
      .err_partial_o  (err_partial),
      .err_orphan_o   (err_orphan),
      .gather_req_i   (gather_req),
      .gather_gnt_o   (gather_gnt),
      .gather_slot_i  (gather_slot),
      .gather_unit_i  (gather_unit),
      .gather_beat_i  (gather_beat),
      .gather_rvalid_o(gather_rvalid),
      .gather_rdata_o (gather_rdata)
  );

  // Job queue, dispatch and reorder buffer
  cb_sched #(
      .NumCores  (NUM_CORES),
      .RobEntries(ROB_ENTRIES)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .stage_we_i         (stage_we),
      .stage_word_i       (stage_word),
      .stage_wdata_i      (stage_wdata),
      .queue_full_o       (queue_full),
      .doorbell_i         (doorbell),
      .stage_err_i        (doorbell_stage_err),
      .doorbell_done_o    (doorbell_done),
      .doorbell_result_o  (doorbell_result),
      .doorbell_pairs_m1_o(doorbell_pairs_m1),
      .queue_count_o      (queue_count),
      .ring_size_log2_i   (ring_size_log2),
      .uci_live_o         (uci_live),
      .slot_full_i        (slot_full),
      .slot_bound_i       (slot_bound),
      .slot_tag_i         (slot_tag),
      .slot_units_i       (slot_units),
      .slot_older_i       (slot_older),
      .head_wait_o        (head_wait),
      .head_tag_o         (head_tag),
      .bind_o             (bind_req),
      .bind_slot_o        (bind_slot),
      .release_o          (slot_release),
      .release_slot_o     (slot_release_slot),
      .claim_valid_o      (claim_valid),
      .claim_tag_o        (claim_tag),
      .claim_ahead_o      (claim_ahead),
      .claim_pos_o        (claim_pos),
      .claim_behind_o     (claim_behind),
      .owed_valid_i       (owed_valid),
      .owed_tag_i         (owed_tag),
      .abort_i            (abort),
      .abort_tag_i        (abort_tag),
      .kill_mask_o        (kill_mask),
      .snap_i             (snap),
      .snap_take_o        (snap_take),
      .pair_valid_o       (pair_valid),
      .pair_ready_i       (pair_ready),
      .pair_o             (pair),
      .gather_done_i      (gather_done),
      .gather_done_slot_i (gather_done_slot),
      .result_valid_i     (result_valid),
      .result_ready_o     (result_ready),
      .result_rob_idx_i   (result_rob_idx),
      .result_i           (result),
      .core_online_i      (core_online),
      .rec_valid_o        (rec_valid),
      .rec_ready_i        (rec_ready),
      .rec_o              (rec),
      .rec_uci_o          (rec_uci),
      .rec_last_o         (rec_last),
      .pay_rd_i           (pay_rd),
      .pay_rd_seg_i       (pay_rd_seg),
      .pay_rd_row_i       (pay_rd_row),
      .pay_data_o         (pay_data),
      .job_done_i         (evt_job_done),
      .evt_aborted_o      (evt_aborted),
      .pending_o          (rec_pending),
      .busy_o             (sched_busy)
  );

  // Table store
  cb_tbl #(
      .NumCores(NUM_CORES)
  ) u_tbl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .load_addr_i      (load_addr),
      .load_set_i       (load_set),
      .load_start_i     (load_start),
      .load_nobank_i    (load_nobank),
      .load_busy_o      (load_busy),
      .load_bank_free_o (load_bank_free),
      .status_o         (tbl_status),
      .commit_i         (commit),
      .commit_mask_i    (commit_mask),
      .boundary_shadow_i(boundary_shadow),
      .snap_o           (snap),
      .evt_loaded_o     (evt_loaded),
      .evt_read_err_o   (evt_read_err),
      .evt_crc_err_o    (evt_crc_err),
      .stop_i           (stop),
      .dma_active_o     (dma_active),
      .snap_take_i      (snap_take),
      .release_valid_i  (release_valid),
      .release_snap_i   (release_snap),
      .m_axi_arvalid_o  (m_axi_arvalid),
      .m_axi_arready_i  (m_axi_arready),
      .m_axi_araddr_o   (m_axi_araddr),
      .m_axi_arlen_o    (m_axi_arlen),
      .m_axi_arsize_o   (m_axi_arsize),
      .m_axi_arburst_o  (m_axi_arburst),
      .m_axi_rvalid_i   (m_axi_rvalid),
      .m_axi_rready_o   (m_axi_rready),
      .m_axi_rdata_i    (m_axi_rdata),
      .m_axi_rresp_i    (m_axi_rresp),
      .m_axi_rlast_i    (m_axi_rlast),
      .rd_req_i         (tbl_req),
      .rd_gnt_o         (tbl_gnt),
      .rd_bank_i        (tbl_bank),
      .rd_row_i         (tbl_row),
      .rd_rvalid_o      (tbl_rvalid),
      .rd_rdata_o       (tbl_rdata),
      .bank_serial_o    (bank_serial)
  );

  // Result records
  cb_out u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (rec),
      .rec_uci_i       (rec_uci),
      .rec_last_i      (rec_last),
      .pay_rd_o        (pay_rd),
      .pay_rd_seg_o    (pay_rd_seg),
      .pay_rd_row_o    (pay_rd_row),
      .pay_data_i      (pay_data),
      .ring_base_i     (ring_base),
      .ring_size_log2_i(ring_size_log2),
      .ring_rd_i       (ring_rd),
      .ring_reset_i    (ring_reset),
      .ring_thresh_i   (ring_thresh),
      .ring_wr_o       (ring_wr),
      .busy_o          (out_busy),
      .burst_active_o  (burst_active),
      .stop_i          (stop),
      .evt_job_done_o  (evt_job_done),
      .evt_write_err_o (evt_write_err),
      .thresh_o        (ring_thresh_hit),
      .stall_o         (ring_stall),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bresp_i   (m_axi_bresp)
  );

  assign unused_control = sched_busy;

  // Report idle while no AXI transaction is outstanding and no fill is open
  assign idle = !fill_active && !dma_active && !burst_active;

  // Decoder cores, each with its drain states and clock gate
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    cb_core_slice u_core (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .online_i          (core_online[core]),
        .state_o           (core_state[core]),
        .kill_mask_i       (kill_mask),
        .pair_valid_i      (pair_valid[core]),
        .pair_ready_o      (pair_ready[core]),
        .pair_i            (pair),
        .gather_req_o      (gather_req[core]),
        .gather_gnt_i      (gather_gnt[core]),
        .gather_slot_o     (gather_slot[core]),
        .gather_unit_o     (gather_unit[core]),
        .gather_beat_o     (gather_beat[core]),
        .gather_rvalid_i   (gather_rvalid[core]),
        .gather_rdata_i    (gather_rdata),
        .gather_done_o     (gather_done[core]),
        .gather_done_slot_o(gather_done_slot[core]),
        .tbl_req_o         (tbl_req[core]),
        .tbl_gnt_i         (tbl_gnt[core]),
        .tbl_bank_o        (tbl_bank[core]),
        .tbl_row_o         (tbl_row[core]),
        .tbl_rvalid_i      (tbl_rvalid[core]),
        .tbl_rdata_i       (tbl_rdata),
        .bank_serial_i     (bank_serial),
        .result_valid_o    (result_valid[core]),
        .result_ready_i    (result_ready[core]),
        .result_rob_idx_o  (result_rob_idx[core]),
        .result_o          (result[core]),
        .release_valid_o   (release_valid[core]),
        .release_snap_o    (release_snap[core]),
        .busy_o            (core_busy[core])
    );
  end

  // Port checks
`ifndef CB_ASSERT_OFF
  logic       axis_fire;
  logic       axis_in_fill_q;
  logic       axil_aw_fire;
  logic       axil_w_fire;
  logic       axil_b_fire;
  logic       axil_ar_fire;
  logic       axil_r_fire;
  logic [1:0] axil_aw_owed_q;
  logic [1:0] axil_w_owed_q;
  logic [1:0] axil_ar_owed_q;
  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;
  logic       ar_fire;
  logic       r_fire;
  logic       aw_taken_q;
  logic       w_taken_q;
  logic [7:0] aw_len_q;
  logic [7:0] w_beats_q;
  logic [7:0] w_burst_len;
  logic       ar_taken_q;
  logic       any_ready;
  logic       any_valid;

  assign axis_fire = s_axis_tvalid && s_axis_tready;
  assign axil_aw_fire = s_axil_awvalid && s_axil_awready;
  assign axil_w_fire = s_axil_wvalid && s_axil_wready;
  assign axil_b_fire = s_axil_bvalid && s_axil_bready;
  assign axil_ar_fire = s_axil_arvalid && s_axil_arready;
  assign axil_r_fire = s_axil_rvalid && s_axil_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;

  assign any_ready = s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready
      || m_axi_bready || m_axi_rready;
  assign any_valid = s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid
      || m_axi_arvalid;

  // Data beats count against the accepted address, or the offered one when data leads
  assign w_burst_len = aw_taken_q ? aw_len_q : m_axi_awlen;

  // Count requests that still owe a response
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      axis_in_fill_q <= 1'b0;
      axil_aw_owed_q <= '0;
      axil_w_owed_q <= '0;
      axil_ar_owed_q <= '0;
      aw_taken_q <= 1'b0;
      w_taken_q <= 1'b0;
      aw_len_q <= '0;
      w_beats_q <= '0;
      ar_taken_q <= 1'b0;
    end else begin
      if (axis_fire) begin
        axis_in_fill_q <= !s_axis_tlast;
      end
      axil_aw_owed_q <= axil_aw_owed_q + 2'(axil_aw_fire) - 2'(axil_b_fire);
      axil_w_owed_q  <= axil_w_owed_q + 2'(axil_w_fire) - 2'(axil_b_fire);
      axil_ar_owed_q <= axil_ar_owed_q + 2'(axil_ar_fire) - 2'(axil_r_fire);
      if (aw_fire) begin
        aw_taken_q <= 1'b1;
        aw_len_q   <= m_axi_awlen;
      end
      if (w_fire) begin
        w_beats_q <= m_axi_wlast ? '0 : w_beats_q + 8'd1;
        w_taken_q <= w_taken_q || m_axi_wlast;
      end
      if (b_fire) begin
        aw_taken_q <= 1'b0;
        w_taken_q  <= 1'b0;
      end
      if (ar_fire) begin
        ar_taken_q <= 1'b1;
      end else if (r_fire && m_axi_rlast) begin
        ar_taken_q <= 1'b0;
      end
    end
  end
`endif

  // Quiet ports through reset and the synchronizer cycles
  `CB_ASSERT_AT(NoReadyInReset, !rst_n |-> !any_ready, clk_i, 1'b1)
  `CB_ASSERT_AT(NoValidInReset, !rst_n |-> !any_valid, clk_i, 1'b1)
  `CB_ASSERT_AT(NoIrqInReset, !rst_n |-> !irq_o, clk_i, 1'b1)

  // Known control outputs
  `CB_ASSERT_KNOWN(TreadyKnown, s_axis_tready)
  `CB_ASSERT_KNOWN(AxilAwreadyKnown, s_axil_awready)
  `CB_ASSERT_KNOWN(AxilWreadyKnown, s_axil_wready)
  `CB_ASSERT_KNOWN(AxilBvalidKnown, s_axil_bvalid)
  `CB_ASSERT_KNOWN(AxilArreadyKnown, s_axil_arready)
  `CB_ASSERT_KNOWN(AxilRvalidKnown, s_axil_rvalid)
  `CB_ASSERT_KNOWN(AwvalidKnown, m_axi_awvalid)
  `CB_ASSERT_KNOWN(WvalidKnown, m_axi_wvalid)
  `CB_ASSERT_KNOWN(BreadyKnown, m_axi_bready)
  `CB_ASSERT_KNOWN(ArvalidKnown, m_axi_arvalid)
  `CB_ASSERT_KNOWN(RreadyKnown, m_axi_rready)
  `CB_ASSERT_KNOWN(IrqKnown, irq_o)
  `CB_ASSERT(AxilBPayloadKnown, s_axil_bvalid |-> !$isunknown(s_axil_bresp))
  `CB_ASSERT(AxilRPayloadKnown, s_axil_rvalid |-> !$isunknown({s_axil_rresp, s_axil_rdata}))
  `CB_ASSERT(AwPayloadKnown, m_axi_awvalid |-> !$isunknown({m_axi_awaddr, m_axi_awlen,
                                                            m_axi_awsize, m_axi_awburst}))
  `CB_ASSERT(WPayloadKnown, m_axi_wvalid |-> !$isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  `CB_ASSERT(ArPayloadKnown, m_axi_arvalid |-> !$isunknown({m_axi_araddr, m_axi_arlen,
                                                            m_axi_arsize, m_axi_arburst}))

  // Register port responses
  `CB_ASSERT(AxilBHeld, s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  `CB_ASSERT(AxilRHeld, s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata)
                        && $stable(s_axil_rresp))
  `CB_ASSERT(AxilBAfterWrite, s_axil_bvalid |-> axil_aw_owed_q != '0 && axil_w_owed_q != '0)
  `CB_ASSERT(AxilRAfterRead, s_axil_rvalid |-> axil_ar_owed_q != '0)
  `CB_ASSERT(AxilWritesOwed, axil_aw_owed_q <= 2'd2 && axil_w_owed_q <= 2'd2)
  `CB_ASSERT(AxilReadsOwed, axil_ar_owed_q <= 2'd1)

  // Record writes
  `CB_ASSERT(AwHeld, m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr)
                     && $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst))
  `CB_ASSERT(WHeld, m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
                    && $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  `CB_ASSERT(
      AwShape,
      m_axi_awvalid |-> m_axi_awburst == 2'd1 && m_axi_awsize == 3'd4 && m_axi_awlen <= 8'd15)
  `CB_ASSERT(
      AwInPage,
      m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen, 4'd0}) + 13'd16 <= 13'd4096)
  `CB_ASSERT(WStrobeFull, m_axi_wvalid |-> &m_axi_wstrb)
  `CB_ASSERT(AwOneOutstanding, m_axi_awvalid |-> !aw_taken_q)
  `CB_ASSERT(WOneOutstanding, m_axi_wvalid |-> !w_taken_q)
  `CB_ASSERT(WHasAddress, m_axi_wvalid |-> aw_taken_q || m_axi_awvalid)
  `CB_ASSERT(WLastOnLastBeat, m_axi_wvalid |-> m_axi_wlast == (w_beats_q == w_burst_len))
  `CB_ASSERT(BAfterBurst, b_fire |-> aw_taken_q && w_taken_q)
  `CB_ASSERT(AwNotWhenStopped, m_axi_awvalid && !$past(m_axi_awvalid) |-> !$past(stop))

  // Image reads
  `CB_ASSERT(ArHeld, m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr)
                     && $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst))
  `CB_ASSERT(
      ArShape,
      m_axi_arvalid |-> m_axi_arburst == 2'd1 && m_axi_arsize == 3'd4 && m_axi_arlen <= 8'd15)
  `CB_ASSERT(
      ArInPage,
      m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen, 4'd0}) + 13'd16 <= 13'd4096)
  `CB_ASSERT(ArOneOutstanding, m_axi_arvalid |-> !ar_taken_q)
  `CB_ASSERT(RAfterRead, r_fire |-> ar_taken_q)
  `CB_ASSERT(ArNotWhenStopped, m_axi_arvalid && !$past(m_axi_arvalid) |-> !$past(stop))

  // LLR stream
  `CB_ASSERT(FillNotWhenStopped, axis_fire && !axis_in_fill_q |-> !stop)

  // Idle status
  `CB_ASSERT(IdleNoWrite, idle |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  `CB_ASSERT(IdleNoWriteOwed, idle |-> !aw_taken_q && !w_taken_q && (w_beats_q == '0))
  `CB_ASSERT(IdleNoRead, idle |-> !m_axi_arvalid && !m_axi_rready && !ar_taken_q)
  `CB_ASSERT(IdleNoFill, idle |-> !axis_in_fill_q)
  `CB_ASSERT(IdleHeldWhenStopped, stop && idle |=> idle)

endmodule
