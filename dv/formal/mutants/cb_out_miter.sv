// Record writer against its mutant

module cb_out_miter
  import cb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rec_valid_i,
    input record_t rec_i,
    input logic rec_uci_i,
    input logic rec_last_i,
    input logic [PayloadW-1:0] pay_data_i,
    input logic [AxiAddrW-1:5] ring_base_i,
    input logic [3:0] ring_size_log2_i,
    input logic [RingIdxW-1:0] ring_rd_i,
    input logic ring_reset_i,
    input logic [RingIdxW-1:0] ring_thresh_i,
    input logic stop_i,
    input logic m_axi_awready_i,
    input logic m_axi_wready_i,
    input logic m_axi_bvalid_i,
    input logic [1:0] m_axi_bresp_i
);

  // Outputs of one copy, in port order
  typedef struct packed {
    logic rec_ready_o;
    logic pay_rd_o;
    logic pay_rd_seg_o;
    logic pay_rd_row_o;
    logic [RingIdxW-1:0] ring_wr_o;
    logic busy_o;
    logic burst_active_o;
    logic evt_job_done_o;
    logic evt_write_err_o;
    logic thresh_o;
    logic stall_o;
    logic m_axi_awvalid_o;
    logic [AxiAddrW-1:0] m_axi_awaddr_o;
    logic [7:0] m_axi_awlen_o;
    logic [2:0] m_axi_awsize_o;
    logic [1:0] m_axi_awburst_o;
    logic m_axi_wvalid_o;
    logic [AxiDataW-1:0] m_axi_wdata_o;
    logic [AxiDataW/8-1:0] m_axi_wstrb_o;
    logic m_axi_wlast_o;
    logic m_axi_bready_o;
  } out_t;

  out_t gold_out;
  out_t gate_out;

  // Original
  cb_out gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rec_valid_i(rec_valid_i),
      .rec_ready_o(gold_out.rec_ready_o),
      .rec_i(rec_i),
      .rec_uci_i(rec_uci_i),
      .rec_last_i(rec_last_i),
      .pay_rd_o(gold_out.pay_rd_o),
      .pay_rd_seg_o(gold_out.pay_rd_seg_o),
      .pay_rd_row_o(gold_out.pay_rd_row_o),
      .pay_data_i(pay_data_i),
      .ring_base_i(ring_base_i),
      .ring_size_log2_i(ring_size_log2_i),
      .ring_rd_i(ring_rd_i),
      .ring_reset_i(ring_reset_i),
      .ring_thresh_i(ring_thresh_i),
      .ring_wr_o(gold_out.ring_wr_o),
      .busy_o(gold_out.busy_o),
      .burst_active_o(gold_out.burst_active_o),
      .stop_i(stop_i),
      .evt_job_done_o(gold_out.evt_job_done_o),
      .evt_write_err_o(gold_out.evt_write_err_o),
      .thresh_o(gold_out.thresh_o),
      .stall_o(gold_out.stall_o),
      .m_axi_awvalid_o(gold_out.m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awaddr_o(gold_out.m_axi_awaddr_o),
      .m_axi_awlen_o(gold_out.m_axi_awlen_o),
      .m_axi_awsize_o(gold_out.m_axi_awsize_o),
      .m_axi_awburst_o(gold_out.m_axi_awburst_o),
      .m_axi_wvalid_o(gold_out.m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(gold_out.m_axi_wdata_o),
      .m_axi_wstrb_o(gold_out.m_axi_wstrb_o),
      .m_axi_wlast_o(gold_out.m_axi_wlast_o),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(gold_out.m_axi_bready_o),
      .m_axi_bresp_i(m_axi_bresp_i)
  );

  // Mutant
  cb_out_mutant gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rec_valid_i(rec_valid_i),
      .rec_ready_o(gate_out.rec_ready_o),
      .rec_i(rec_i),
      .rec_uci_i(rec_uci_i),
      .rec_last_i(rec_last_i),
      .pay_rd_o(gate_out.pay_rd_o),
      .pay_rd_seg_o(gate_out.pay_rd_seg_o),
      .pay_rd_row_o(gate_out.pay_rd_row_o),
      .pay_data_i(pay_data_i),
      .ring_base_i(ring_base_i),
      .ring_size_log2_i(ring_size_log2_i),
      .ring_rd_i(ring_rd_i),
      .ring_reset_i(ring_reset_i),
      .ring_thresh_i(ring_thresh_i),
      .ring_wr_o(gate_out.ring_wr_o),
      .busy_o(gate_out.busy_o),
      .burst_active_o(gate_out.burst_active_o),
      .stop_i(stop_i),
      .evt_job_done_o(gate_out.evt_job_done_o),
      .evt_write_err_o(gate_out.evt_write_err_o),
      .thresh_o(gate_out.thresh_o),
      .stall_o(gate_out.stall_o),
      .m_axi_awvalid_o(gate_out.m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awaddr_o(gate_out.m_axi_awaddr_o),
      .m_axi_awlen_o(gate_out.m_axi_awlen_o),
      .m_axi_awsize_o(gate_out.m_axi_awsize_o),
      .m_axi_awburst_o(gate_out.m_axi_awburst_o),
      .m_axi_wvalid_o(gate_out.m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(gate_out.m_axi_wdata_o),
      .m_axi_wstrb_o(gate_out.m_axi_wstrb_o),
      .m_axi_wlast_o(gate_out.m_axi_wlast_o),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(gate_out.m_axi_bready_o),
      .m_axi_bresp_i(m_axi_bresp_i)
  );
  // Start both copies in reset, with one power-up value of the storage that has no reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
      for (int unsigned entry = 0; entry < MaxBurstRecords; entry++) begin
        assume (gold.rec_mem_q[entry] == gate.rec_mem_q[entry]);
      end
      assume (gold.header_q == gate.header_q);
      assume (gold.seg0_q == gate.seg0_q);
      assume (gold.seg1_q == gate.seg1_q);
      assume (gold.stage_header_q == gate.stage_header_q);
      assume (gold.stage_high_q == gate.stage_high_q);
      assume (gold.stage_lim0_q == gate.stage_lim0_q);
      assume (gold.stage_lim_a_q == gate.stage_lim_a_q);
      assume (gold.stage_sel0_high_q == gate.stage_sel0_high_q);
      assume (gold.stage_sel0_low_q == gate.stage_sel0_low_q);
      assume (gold.stage_sel1_high_q == gate.stage_sel1_high_q);
      assume (gold.stage_sel1_low_q == gate.stage_sel1_low_q);
      assume (gold.out_data_q == gate.out_data_q);
    end
  end

  // Compare the outputs in every cycle. Write data and wlast are compared only with
  // wvalid, because AXI gives them no meaning without it.
  out_t gold_seen;
  out_t gate_seen;

  always_comb begin
    gold_seen = gold_out;
    gate_seen = gate_out;
    if (!gold_out.m_axi_wvalid_o) begin
      gold_seen.m_axi_wdata_o = '0;
      gold_seen.m_axi_wlast_o = 1'b0;
      gate_seen.m_axi_wdata_o = '0;
      gate_seen.m_axi_wlast_o = 1'b0;
    end
    fv_outputs_equal : assert (gold_seen == gate_seen);
  end

  // Help the induction with the equality of the whole state. The mutated register may
  // differ while the writer is idle, where only the write data and wlast read it. A
  // control run leaves these out, so that it must reach a difference at the outputs.
`ifndef MITER_OUTPUTS_ONLY
  always_comb begin
    fv_aw_pending_q : assert (gold.aw_pending_q == gate.aw_pending_q);
    fv_base_seen_q : assert (gold.base_seen_q == gate.base_seen_q);
    fv_beat_q : assert (gold.beat_q == gate.beat_q);
    fv_burst_addr_q : assert (gold.burst_addr_q == gate.burst_addr_q);
    fv_burst_end_q : assert (gold.burst_end_q == gate.burst_end_q);
    fv_burst_final_q : assert (gold.burst_final_q == gate.burst_final_q);
    fv_burst_records_q : assert (gold.burst_records_q == gate.burst_records_q);
    fv_burst_wr_add_q : assert (gold.burst_wr_add_q == gate.burst_wr_add_q);
    fv_cap_state_q : assert (gold.cap_state_q == gate.cap_state_q);
    fv_count_q : assert (gold.count_q == gate.count_q);
    fv_gen_q : assert (gold.gen_q == gate.gen_q);
    fv_has_last_q : assert (gold.has_last_q == gate.has_last_q);
    fv_header_q : assert (gold.header_q == gate.header_q);
    fv_issue_q : assert (gold.issue_q == gate.issue_q);
    fv_job_done_q : assert (gold.job_done_q == gate.job_done_q);
    fv_last_q : assert (gold.last_q == gate.last_q);
    fv_next_addr_q : assert (gold.next_addr_q == gate.next_addr_q);
    fv_out_data_q : assert (gold.out_data_q == gate.out_data_q);
    fv_out_valid_q : assert (gold.out_valid_q == gate.out_valid_q);
    fv_page_room_q : assert (gold.page_room_q == gate.page_room_q);
    fv_rd_ptr_q : assert (gold.rd_ptr_q == gate.rd_ptr_q);
    fv_record_beats_left_q : assert (gold.record_beats_left_q == gate.record_beats_left_q);
    fv_records_left_q : assert (gold.records_left_q == gate.records_left_q);
    fv_ring_room_q : assert (gold.ring_room_q == gate.ring_room_q);
    fv_seg0_q : assert (gold.seg0_q == gate.seg0_q);
    fv_seg1_q : assert (gold.seg1_q == gate.seg1_q);
    fv_settle_q : assert (gold.settle_q == gate.settle_q);
    fv_size_seen_q : assert (gold.size_seen_q == gate.size_seen_q);
    fv_space_q : assert (gold.space_q == gate.space_q);
    fv_stage_header_q : assert (gold.stage_header_q == gate.stage_header_q);
    fv_stage_high_q : assert (gold.stage_high_q == gate.stage_high_q);
    fv_stage_lim0_q : assert (gold.stage_lim0_q == gate.stage_lim0_q);
    fv_stage_lim_a_q : assert (gold.stage_lim_a_q == gate.stage_lim_a_q);
    fv_stage_sel0_high_q : assert (gold.stage_sel0_high_q == gate.stage_sel0_high_q);
    fv_stage_sel0_low_q : assert (gold.stage_sel0_low_q == gate.stage_sel0_low_q);
    fv_stage_sel1_high_q : assert (gold.stage_sel1_high_q == gate.stage_sel1_high_q);
    fv_stage_sel1_low_q : assert (gold.stage_sel1_low_q == gate.stage_sel1_low_q);
    fv_stage_valid_q : assert (gold.stage_valid_q == gate.stage_valid_q);
    fv_stall_q : assert (gold.stall_q == gate.stall_q);
    fv_state_q : assert (gold.state_q == gate.state_q);
    fv_thresh_q : assert (gold.thresh_q == gate.thresh_q);
    fv_uci_a_q : assert (gold.uci_a_q == gate.uci_a_q);
    fv_uci_beats_left_q : assert (gold.uci_beats_left_q == gate.uci_beats_left_q);
    fv_uci_filler_q : assert (gold.uci_filler_q == gate.uci_filler_q);
    fv_uci_held_q : assert (gold.uci_held_q == gate.uci_held_q);
    fv_uci_last_q : assert (gold.uci_last_q == gate.uci_last_q);
    fv_uci_left_q : assert (gold.uci_left_q == gate.uci_left_q);
    fv_uci_seg0_end_q : assert (gold.uci_seg0_end_q == gate.uci_seg0_end_q);
    fv_uci_shift_bits_q : assert (gold.uci_shift_bits_q == gate.uci_shift_bits_q);
    fv_uci_shift_chunks_q : assert (gold.uci_shift_chunks_q == gate.uci_shift_chunks_q);
    fv_uci_slots_q : assert (gold.uci_slots_q == gate.uci_slots_q);
    fv_uci_started_q : assert (gold.uci_started_q == gate.uci_started_q);
    fv_uci_two_q : assert (gold.uci_two_q == gate.uci_two_q);
    fv_wr_ptr_q : assert (gold.wr_ptr_q == gate.wr_ptr_q);
    fv_wr_q : assert (gold.wr_q == gate.wr_q);
    fv_write_err_q : assert (gold.write_err_q == gate.write_err_q);
    for (int unsigned entry = 0; entry < MaxBurstRecords; entry++) begin
      assert (gold.rec_mem_q[entry] == gate.rec_mem_q[entry]);
    end
    // State encoding 0 is OUT_IDLE
    fv_burst_uci_q : assert (gold.state_q == '0 || gold.burst_uci_q == gate.burst_uci_q);
  end
`endif

endmodule
