// Record writer proof harness

`include "cb_assert.svh"

module cb_out_fv
  import cb_pkg::*;
#(
    parameter int unsigned RingSizeLog2 = 3
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                offer_i,
    input logic                offer_uci_i,
    input logic                offer_last_i,
    input logic                offer_two_i,
    input logic [   UciAW-1:0] offer_a_len_i,
    input logic [PayloadW-1:0] pay_data_i,
    input logic                stop_i,
    input logic                rd_advance_i,
    input logic [RingIdxW-1:0] rd_step_i,
    input logic                base_write_i,
    input logic [AxiAddrW-1:5] base_i,
    input logic                ring_reset_req_i,
    input logic [RingIdxW-1:0] ring_thresh_i,
    input logic                awready_i,
    input logic                wready_i,
    input logic                bgive_i,
    input logic [         1:0] bresp_i
);

  localparam int unsigned SlotW = SlotCountW + 1;
  localparam logic [RingIdxW-1:0] RingSize = RingIdxW'(1) << RingSizeLog2;
  localparam logic [RingIdxW-1:0] RingMask = RingSize - 1'b1;
  localparam int unsigned TrackDepth = 2;
  localparam bit UciRing = RingSizeLog2 >= 3;
  localparam int unsigned CountW = $clog2(MaxBurstRecords + 1);
  localparam int unsigned RecordBeatW = SlotCountW + 1;

  // Unit ports
  logic                                         rec_valid;
  logic                                         rec_ready;
  record_t                                      rec;
  uci_header_t                                  header;
  logic                                         pay_rd;
  logic                                         pay_rd_seg;
  logic                                         pay_rd_row;
  logic        [  RingIdxW-1:0]                 ring_wr;
  logic                                         busy;
  logic                                         burst_active;
  logic                                         job_done;
  logic                                         write_err;
  logic                                         thresh;
  logic                                         stall;
  logic                                         ring_reset;
  logic                                         awvalid;
  logic        [  AxiAddrW-1:0]                 awaddr;
  logic        [           7:0]                 awlen;
  logic        [           2:0]                 awsize;
  logic        [           1:0]                 awburst;
  logic                                         wvalid;
  logic        [  AxiDataW-1:0]                 wdata;
  logic        [AxiDataW/8-1:0]                 wstrb;
  logic                                         wlast;
  logic                                         bvalid_q;
  logic                                         bready;
  logic        [           1:0]                 bresp_q;

  // Record source, which holds a refused record as the reorder buffer does
  logic                                         offer_valid_q;
  logic                                         offer_uci_q;
  logic                                         offer_last_q;
  logic                                         offer_two_q;
  logic        [     UciAW-1:0]                 offer_a_len_q;
  logic        [SlotCountW-1:0]                 offer_slots;
  logic                                         accept;
  logic                                         offer_next;

  // Host side of the ring
  logic        [  RingIdxW-1:0]                 rd_q;
  logic        [  AxiAddrW-1:5]                 base_q;
  logic                                         quiet;

  // Slot indices of the harness: accepted, issued at the address handshake, acknowledged
  logic        [  RingIdxW-1:0]                 accepted_q;
  logic        [  RingIdxW-1:0]                 issued_q;
  logic        [  RingIdxW-1:0]                 acked_q;

  // Burst in flight and the slave's response
  logic                                         aw_fire;
  logic                                         w_fire;
  logic                                         b_fire;
  logic                                         open_q;
  logic                                         aw_done_q;
  logic                                         wlast_done_q;
  logic        [  RingIdxW-1:0]                 burst_start_q;
  logic        [     SlotW-1:0]                 burst_slots_q;
  logic        [           7:0]                 burst_len_q;
  logic        [  AxiAddrW-1:0]                 burst_addr_q;
  logic        [           5:0]                 beats_q;
  logic                                         burst_open;
  logic        [  RingIdxW-1:0]                 burst_start;
  logic        [     SlotW-1:0]                 burst_slots;
  logic        [  RingIdxW-1:0]                 burst_end;
  logic        [  RingIdxW-1:0]                 rd_to_burst_end;
  logic        [           5:0]                 last_beat;
  logic        [  RingIdxW-1:0]                 burst_pos;
  logic        [  AxiAddrW-1:0]                 expected_addr;
  logic        [          12:0]                 page_end;

  // UCI records accepted and not yet fully acknowledged, oldest first
  logic        [TrackDepth-1:0]                 track_valid_q;
  logic        [TrackDepth-1:0][  RingIdxW-1:0] track_start_q;
  logic        [TrackDepth-1:0][SlotCountW-1:0] track_slots_q;
  logic        [TrackDepth-1:0][  RingIdxW-1:0] track_end;
  logic        [TrackDepth-1:0][  RingIdxW-1:0] track_to_acked;
  logic        [TrackDepth-1:0][  RingIdxW-1:0] acked_to_track;
  logic        [TrackDepth-1:0]                 track_done;
  logic        [TrackDepth-1:0]                 track_burst_ok;
  logic                                         track_push;
  logic        [  RingIdxW-1:0]                 expected_wr;

  // Slot count of a UCI record from its payload length
  function automatic logic [SlotCountW-1:0] slots_of(input logic [UciAW-1:0] a_len);
    if (a_len < UciAW'(12) || a_len > UciAW'(1706)) begin
      return SlotCountW'(1);
    end
    return SlotCountW'(1) + SlotCountW'((a_len + UciAW'(255)) >> 8);
  endfunction

  // Distance from one slot index up to another
  function automatic logic [RingIdxW-1:0] ahead(input logic [RingIdxW-1:0] from,
                                                input logic [RingIdxW-1:0] upto);
    return upto - from;
  endfunction

  // Record boundary at or below an index: the start of the tracked record that holds it
  function automatic logic [RingIdxW-1:0] boundary(
      input logic [TrackDepth-1:0] valid, input logic [TrackDepth-1:0][RingIdxW-1:0] start,
      input logic [TrackDepth-1:0][SlotCountW-1:0] slots, input logic [RingIdxW-1:0] index);
    logic [RingIdxW-1:0] value;
    value = index;
    for (int entry = TrackDepth - 1; entry >= 0; entry--) begin
      if (valid[entry] && ahead(
              start[entry], index
          ) != '0 && ahead(
              start[entry], index
          ) < RingIdxW'(slots[entry])) begin
        value = start[entry];
      end
    end
    return value;
  endfunction

  cb_out u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (rec),
      .rec_uci_i       (offer_uci_q),
      .rec_last_i      (offer_last_q),
      .pay_rd_o        (pay_rd),
      .pay_rd_seg_o    (pay_rd_seg),
      .pay_rd_row_o    (pay_rd_row),
      .pay_data_i      (pay_data_i),
      .ring_base_i     (base_q),
      .ring_size_log2_i(4'(RingSizeLog2)),
      .ring_rd_i       (rd_q),
      .ring_reset_i    (ring_reset),
      .ring_thresh_i   (ring_thresh_i),
      .ring_wr_o       (ring_wr),
      .busy_o          (busy),
      .burst_active_o  (burst_active),
      .stop_i          (stop_i),
      .evt_job_done_o  (job_done),
      .evt_write_err_o (write_err),
      .thresh_o        (thresh),
      .stall_o         (stall),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready_i),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready_i),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (bvalid_q),
      .m_axi_bready_o  (bready),
      .m_axi_bresp_i   (bresp_q)
  );

  // Build the offered record: a UCI header, or a downlink record with only its tag set
  assign offer_slots = slots_of(offer_a_len_q);

  always_comb begin
    header = '0;
    if (offer_uci_q) begin
      header.a_len = offer_a_len_q;
      header.slots = offer_slots;
      header.segments = offer_two_q ? 2'd2 : 2'd1;
    end
    header.job_tag = JobTagW'(accepted_q);
    rec = record_t'(header);
  end

  assign rec_valid = offer_valid_q;
  assign accept = offer_valid_q && rec_ready;
  assign offer_next = !offer_valid_q || accept;

  // Offer downlink records only on a ring below 8 slots, where UCI jobs are refused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_uci_q   <= 1'b0;
      offer_last_q  <= 1'b0;
      offer_two_q   <= 1'b0;
      offer_a_len_q <= '0;
    end else if (offer_next) begin
      offer_valid_q <= offer_i;
      offer_uci_q   <= offer_uci_i && UciRing;
      offer_last_q  <= offer_last_i;
      offer_two_q   <= offer_two_i;
      offer_a_len_q <= offer_a_len_i;
    end
  end

  // Move the read index forward, never past the write index, and change the ring only
  // while no record is pending, as the register block does
  assign quiet = !busy && !offer_valid_q;
  assign ring_reset = ring_reset_req_i && quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q   <= '0;
      base_q <= '0;
    end else begin
      if (ring_reset) begin
        rd_q <= '0;
      end else if (rd_advance_i && (rd_step_i <= ahead(rd_q, ring_wr))) begin
        rd_q <= rd_q + rd_step_i;
      end
      if (base_write_i && quiet) begin
        base_q <= base_i;
      end
    end
  end

  // Follow each burst from its first address cycle to its response
  assign aw_fire = awvalid && awready_i;
  assign w_fire = wvalid && wready_i;
  assign b_fire = bvalid_q && bready;
  assign burst_open = open_q || awvalid;
  assign burst_start = open_q ? burst_start_q : issued_q;
  assign burst_slots = open_q ? burst_slots_q : SlotW'(awlen[7:1]) + 1'b1;
  assign burst_end = burst_start + RingIdxW'(burst_slots);
  assign burst_pos = burst_start & RingMask;
  assign rd_to_burst_end = ahead(rd_q, burst_end);
  assign last_beat = {burst_slots, 1'b0} - 1'b1;
  assign expected_addr = {base_q + (AxiAddrW - 5)'(burst_pos), 5'd0};
  assign page_end = {1'b0, awaddr[11:0]} + {1'b0, awlen, 4'd0} + 13'd16;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      aw_done_q <= 1'b0;
      wlast_done_q <= 1'b0;
      burst_start_q <= '0;
      burst_slots_q <= '0;
      burst_len_q <= '0;
      burst_addr_q <= '0;
      beats_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= '0;
    end else begin
      if (awvalid && !open_q) begin
        open_q <= 1'b1;
        burst_start_q <= burst_start;
        burst_slots_q <= burst_slots;
        burst_len_q <= awlen;
        burst_addr_q <= awaddr;
      end
      if (aw_fire) begin
        aw_done_q <= 1'b1;
      end
      if (w_fire) begin
        beats_q <= beats_q + 1'b1;
        if (wlast) begin
          wlast_done_q <= 1'b1;
        end
      end

      // Respond after the address and the last beat, at a cycle of the slave's choosing
      if (bvalid_q) begin
        if (bready) begin
          bvalid_q <= 1'b0;
          open_q <= 1'b0;
          aw_done_q <= 1'b0;
          wlast_done_q <= 1'b0;
          beats_q <= '0;
        end
      end else if (aw_done_q && wlast_done_q && bgive_i) begin
        bvalid_q <= 1'b1;
        bresp_q  <= bresp_i;
      end
    end
  end

  // Count slots accepted, issued and acknowledged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
    end else if (ring_reset) begin
      accepted_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
    end else begin
      if (accept) begin
        accepted_q <= accepted_q + (offer_uci_q ? RingIdxW'(offer_slots) : RingIdxW'(1));
      end
      if (aw_fire) begin
        issued_q <= issued_q + RingIdxW'(burst_slots);
      end
      if (b_fire) begin
        acked_q <= acked_q + RingIdxW'(burst_slots_q);
      end
    end
  end

  // Track the UCI records whose slots are not all acknowledged
  always_comb begin
    for (int unsigned entry = 0; entry < TrackDepth; entry++) begin
      track_end[entry] = track_start_q[entry] + RingIdxW'(track_slots_q[entry]);
      track_to_acked[entry] = ahead(track_start_q[entry], acked_q);
      acked_to_track[entry] = ahead(acked_q, track_start_q[entry]);
      track_done[entry] = track_valid_q[entry]
          && track_to_acked[entry] >= RingIdxW'(track_slots_q[entry])
          && track_to_acked[entry] <= RingSize;
      track_burst_ok[entry] = !track_valid_q[entry] ||
          (ahead(track_start_q[entry], burst_start) >= RingIdxW'(track_slots_q[entry]) &&
           ahead(burst_start, track_start_q[entry]) >= RingIdxW'(burst_slots)) ||
          (ahead(track_start_q[entry], burst_start) < RingIdxW'(track_slots_q[entry]) &&
           ahead(track_start_q[entry], burst_end) <= RingIdxW'(track_slots_q[entry]));
    end
  end

  assign expected_wr = boundary(track_valid_q, track_start_q, track_slots_q, acked_q);

  assign track_push  = accept && offer_uci_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
      track_start_q <= '0;
      track_slots_q <= '0;
    end else if (ring_reset) begin
      track_valid_q <= '0;
    end else begin
      logic [TrackDepth-1:0] valid;
      logic [TrackDepth-1:0][RingIdxW-1:0] start;
      logic [TrackDepth-1:0][SlotCountW-1:0] slots;
      valid = track_valid_q;
      start = track_start_q;
      slots = track_slots_q;

      // Drop the oldest once all its slots are acknowledged
      if (track_done[0]) begin
        valid = {1'b0, valid[TrackDepth-1:1]};
        start = {RingIdxW'(0), start[TrackDepth-1:1]};
        slots = {SlotCountW'(0), slots[TrackDepth-1:1]};
      end

      // Append a newly accepted UCI record
      if (track_push) begin
        if (!valid[0]) begin
          valid[0] = 1'b1;
          start[0] = accepted_q;
          slots[0] = offer_slots;
        end else begin
          valid[1] = 1'b1;
          start[1] = accepted_q;
          slots[1] = offer_slots;
        end
      end
      track_valid_q <= valid;
      track_start_q <= start;
      track_slots_q <= slots;
    end
  end

  // Unit state seen by the invariants
  logic unit_idle;
  logic unit_resp;
  logic unit_dci_burst;
  logic unit_uci_burst;
  logic [RingIdxW-1:0] burst_issued;
  logic [RecordBeatW-1:0] uci_beats_owed;
  logic [RingIdxW-1:0] newest_to_accepted;
  logic [RingIdxW-1:0] rd_to_wr;
  logic [RingIdxW-1:0] rd_to_acked;
  logic [RingIdxW-1:0] rd_to_issued;
  logic [RingIdxW-1:0] rd_to_accepted;
  logic [RingIdxW-1:0] acked_to_issued;
  logic [RingIdxW-1:0] issued_to_accepted;
  logic [5:0] expected_beats;
  logic [RingIdxW-1:0] unissued;
  logic newest;
  logic [TrackDepth-1:0] track_holds_burst;
  logic [RingIdxW-1:0] acked_next;
  logic [RingIdxW-1:0] expected_wr_next;

  assign unit_idle = u_dut.state_q == 2'd0;
  assign unit_resp = u_dut.state_q == 2'd2;
  assign unit_dci_burst = (u_dut.state_q == 2'd1) && !u_dut.burst_uci_q;
  assign expected_beats = u_dut.burst_uci_q
      ? 6'({u_dut.burst_records_q, 1'b0}) - 6'(u_dut.uci_beats_left_q)
      : 6'({u_dut.burst_records_q - u_dut.records_left_q, 1'b0}) + 6'(u_dut.beat_q);
  assign unissued = RingIdxW'(u_dut.uci_left_q) + RingIdxW'(u_dut.count_q)
      - RingIdxW'(u_dut.records_left_q) + ((u_dut.state_q == 2'd1) && u_dut.aw_pending_q
      ? RingIdxW'(u_dut.burst_records_q) : '0);
  assign newest = track_valid_q[1];
  assign unit_uci_burst = (u_dut.state_q == 2'd1) && u_dut.burst_uci_q;
  assign burst_issued = (open_q && aw_done_q) ? RingIdxW'(burst_slots_q) : '0;
  assign uci_beats_owed = {u_dut.uci_left_q, 1'b0} + (unit_uci_burst ? u_dut.uci_beats_left_q : '0);
  assign newest_to_accepted = ahead(track_start_q[newest], accepted_q);
  assign rd_to_wr = ahead(rd_q, ring_wr);
  assign rd_to_acked = ahead(rd_q, acked_q);
  assign rd_to_issued = ahead(rd_q, issued_q);
  assign rd_to_accepted = ahead(rd_q, accepted_q);
  assign acked_to_issued = ahead(acked_q, issued_q);
  assign issued_to_accepted = ahead(issued_q, accepted_q);
  assign acked_next = acked_q + RingIdxW'(burst_slots_q);
  assign expected_wr_next = boundary(track_valid_q, track_start_q, track_slots_q, acked_next);

  always_comb begin
    for (int unsigned entry = 0; entry < TrackDepth; entry++) begin
      track_holds_burst[entry] = track_valid_q[entry] &&
          ahead(track_start_q[entry], burst_start) < RingIdxW'(track_slots_q[entry]);
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  fv_reset_start :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
`endif

  // Proof properties, one expression each
  fv_no_overwrite :
  assert property (@(posedge clk_i) !rst_ni || !burst_open || rd_to_burst_end <= RingSize);
  fv_wr_record :
  assert property (@(posedge clk_i) !rst_ni || ring_wr == expected_wr);
  fv_addr :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || awaddr == expected_addr);
  fv_ring_end :
  assert property (@(posedge clk_i)
      !rst_ni || !awvalid || (burst_pos + RingIdxW'(burst_slots)) <= RingSize);
  fv_page :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || page_end <= 13'd4096);
  fv_burst_form :
  assert property (@(posedge clk_i)
      !rst_ni || !awvalid || (awlen[0] && awlen < 8'(2 * MaxBurstRecords) && awsize == 3'd4
      && awburst == 2'd1));
  fv_aw_stable :
  assert property (@(posedge clk_i)
      !rst_ni || !awvalid || !open_q || (!aw_done_q && awaddr == burst_addr_q
      && awlen == burst_len_q));
  fv_uci_own_burst :
  assert property (@(posedge clk_i) !rst_ni || !burst_open || &track_burst_ok);
  fv_w_in_burst :
  assert property (@(posedge clk_i) !rst_ni || !w_fire || (burst_open && !wlast_done_q));
  fv_wlast :
  assert property (@(posedge clk_i) !rst_ni || !w_fire || wlast == (beats_q == last_beat));
  fv_b_after_burst :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || !bvalid_q);
  fv_burst_active :
  assert property (@(posedge clk_i) !rst_ni || burst_active == burst_open);
  fv_track_room :
  assert property (@(posedge clk_i) !rst_ni || !track_push || !track_valid_q[1] || track_done[0]);
  fv_issue_order :
  assert property (@(posedge clk_i)
      !rst_ni || (acked_to_issued <= RingSize && issued_to_accepted <= RingIdxW'(2 * UciMaxSlots)));

`ifndef FV_PROPERTIES_ONLY
  // Tie the shadow to the unit's state so that induction closes
  fv_inv_issue :
  assert property (@(posedge clk_i) !rst_ni || u_dut.issue_q == issued_q);
  fv_inv_host :
  assert property (@(posedge clk_i)
      !rst_ni || (rd_to_issued <= RingSize && rd_to_wr <= rd_to_acked && rd_to_acked <= rd_to_issued));
  fv_inv_state :
  assert property (@(posedge clk_i)
      !rst_ni || (unit_idle == !burst_open && unit_resp == (open_q && aw_done_q && wlast_done_q)
      && (!bvalid_q || unit_resp) && (!burst_open || aw_done_q == !u_dut.aw_pending_q)
      && (open_q || (beats_q == '0 && !aw_done_q && !wlast_done_q))));
  fv_inv_burst :
  assert property (@(posedge clk_i)
      !rst_ni || !open_q || (burst_slots_q == SlotW'(u_dut.burst_records_q)
      && burst_addr_q == awaddr && burst_start_q == issued_q - burst_issued
      && u_dut.burst_uci_q == |track_holds_burst));
  fv_inv_wr_add :
  assert property (@(posedge clk_i)
      !rst_ni || !open_q || ring_wr + RingIdxW'(u_dut.burst_wr_add_q) == expected_wr_next);
  fv_inv_acked :
  assert property (@(posedge clk_i) !rst_ni || acked_to_issued == burst_issued);
  fv_inv_burst_size :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.burst_records_q <= CountW'(MaxBurstRecords)
      && (!burst_open || u_dut.burst_records_q != '0)
      && u_dut.uci_beats_left_q <= {u_dut.burst_records_q, 1'b0}));
  fv_inv_beats :
  assert property (@(posedge clk_i)
      !rst_ni || !burst_open || (beats_q == expected_beats
      && wlast_done_q == (beats_q == {burst_slots, 1'b0})));
  fv_inv_idle :
  assert property (@(posedge clk_i)
      !rst_ni || !unit_idle || (u_dut.records_left_q == '0 && u_dut.uci_beats_left_q == '0
      && !u_dut.beat_q));
  fv_pay_read_of_record :
  assert property (@(posedge clk_i)
      !rst_ni || !pay_rd || (offer_valid_q && offer_uci_q && (!pay_rd_seg || offer_two_q)
      && (!pay_rd_seg || !pay_rd_row || u_dut.cap_state_q == 3'd3)));
  fv_inv_cap :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.state_q != 2'd3 && u_dut.cap_state_q <= 3'd4 && (u_dut.cap_state_q == 3'd0
      || (offer_valid_q && offer_uci_q && u_dut.count_q == '0 && !u_dut.uci_held_q
      && (u_dut.cap_state_q <= 3'd2 || offer_two_q)))));
  fv_inv_dci :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.count_q <= CountW'(MaxBurstRecords)
      && u_dut.records_left_q <= u_dut.burst_records_q && u_dut.records_left_q <= u_dut.count_q
      && (unit_dci_burst || (u_dut.records_left_q == '0 && !u_dut.beat_q))
      && (!u_dut.beat_q || u_dut.records_left_q != '0)
      && (unit_uci_burst || u_dut.uci_beats_left_q == '0)
      && !(u_dut.uci_held_q && u_dut.count_q != '0)));
  fv_inv_accepted :
  assert property (@(posedge clk_i) !rst_ni || issued_to_accepted == unissued);
  fv_inv_uci_held :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.uci_held_q || (track_valid_q[newest] && track_slots_q[newest]
      == u_dut.uci_slots_q && newest_to_accepted == RingIdxW'(u_dut.uci_slots_q)
      && u_dut.uci_left_q <= CountW'(u_dut.uci_slots_q)
      && (u_dut.uci_started_q || u_dut.uci_left_q == CountW'(u_dut.uci_slots_q))
      && (!u_dut.uci_started_q || rd_to_accepted <= RingSize)
      && u_dut.record_beats_left_q == uci_beats_owed && u_dut.record_beats_left_q != '0));
  fv_inv_uci_free :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.uci_held_q || (u_dut.uci_left_q == '0 && u_dut.uci_beats_left_q == '0
      && !track_valid_q[1]));
  fv_inv_old :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_dut.uci_held_q ? track_valid_q[1] : track_valid_q[0]) || track_done[0]
      || (burst_open && u_dut.burst_uci_q && burst_end == track_end[0]));
  fv_inv_track :
  assert property (@(posedge clk_i)
      !rst_ni || ((!track_valid_q[1] || (track_valid_q[0] && track_start_q[1] == track_end[0]))
      && (!track_valid_q[0] || acked_to_track[0] <= RingSize
      || track_to_acked[0] <= RingIdxW'(track_slots_q[0]))));
  for (genvar entry = 0; entry < TrackDepth; entry++) begin : g_track
    fv_inv_track_slots :
    assert property (@(posedge clk_i)
        !rst_ni || !track_valid_q[entry] || (track_slots_q[entry] != '0
        && track_slots_q[entry] <= SlotCountW'(UciMaxSlots)));
  end
`endif

`ifdef FORMAL
  // Reach a record split at the ring end and a record split at a 4 KB boundary
  fv_cover_wrap :
  cover property (@(posedge clk_i)
      rst_ni && b_fire && track_valid_q[0] && track_slots_q[0] > SlotCountW'(2)
      && ahead(
      track_start_q[0], acked_q + RingIdxW'(burst_slots_q)
  ) == RingIdxW'(track_slots_q[0]) &&
      (track_start_q[0] & RingMask) + RingIdxW'(track_slots_q[0]) > RingSize);
  fv_cover_page :
  cover property (@(posedge clk_i)
      rst_ni && aw_fire && page_end == 13'd4096 && ((burst_end & RingMask) != '0)
      && track_valid_q[0] && ahead(
      track_start_q[0], burst_end
  ) < RingIdxW'(track_slots_q[0]) && ahead(
      track_start_q[0], burst_start
  ) < RingIdxW'(track_slots_q[0]));
  fv_cover_full_uci :
  cover property (@(posedge clk_i)
      rst_ni && accept && offer_uci_q && offer_slots == SlotCountW'(UciMaxSlots));
  fv_cover_dci_after_uci :
  cover property (@(posedge clk_i) rst_ni && accept && !offer_uci_q && track_valid_q[0]);
  fv_cover_stall :
  cover property (@(posedge clk_i) rst_ni && stall && track_valid_q[0]);
`endif

`ifndef FORMAL
  // Same rules as sequences
  sva_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid && !open_q |-> (rd_to_burst_end <= RingSize) [*1:$] ##0 b_fire)
  else
    $error(
        "burst at slot %0d of %0d slots reaches an unread slot, read index %0d",
        burst_start,
        burst_slots,
        rd_q
    );
  sva_wr_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |=> ring_wr == expected_wr)
  else $error("write index %0d after a response, expected %0d", ring_wr, expected_wr);
  sva_wr_at_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_fire && !ring_reset |=> $stable(
      ring_wr
  ))
  else $error("write index moved to %0d without a response", ring_wr);
  sva_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid && !open_q |-> awaddr == expected_addr
      && (burst_pos + RingIdxW'(burst_slots)) <= RingSize && page_end <= 13'd4096)
  else $error("burst address %0h for slot %0d", awaddr, burst_start);
  sva_burst_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid |-> awlen[0] && awlen < 8'(2 * MaxBurstRecords) && awsize == 3'd4 && awburst == 2'd1);
  sva_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid && !awready_i |=> awvalid && $stable(
      {awaddr, awlen}
  ));
  sva_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |=> !awvalid throughout (b_fire [->1]));
  sva_uci_own_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid && !open_q |-> &track_burst_ok)
  else $error("burst at slot %0d mixes a UCI record with other slots", burst_start);
  sva_w_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> burst_open && !wlast_done_q);
  sva_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> wlast == (beats_q == last_beat));
  sva_b_after_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> aw_done_q && wlast_done_q && !awvalid);
  sva_burst_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid && !open_q |-> burst_active [*1:$] ##0 b_fire ##1 !burst_active)
  else $error("burst window not open from the first address cycle to the response");
  sva_burst_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !burst_open |-> !burst_active)
  else $error("burst window open with no burst");
  sva_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_push |-> !track_valid_q[1] || track_done[0]);
  sva_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acked_to_issued <= RingSize && issued_to_accepted <= RingIdxW'(2 * UciMaxSlots));
  sva_inv_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.issue_q == issued_q);
`endif

endmodule
