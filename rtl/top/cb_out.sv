// Result record writer

`include "cb_assert.svh"

module cb_out
  import cb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     rec_valid_i,
    output logic                     rec_ready_o,
    input  record_t                  rec_i,
    input  logic                     rec_last_i,
    input  logic    [  AxiAddrW-1:5] ring_base_i,
    input  logic    [           3:0] ring_size_log2_i,
    input  logic    [  RingIdxW-1:0] ring_rd_i,
    input  logic                     ring_reset_i,
    input  logic    [  RingIdxW-1:0] ring_thresh_i,
    output logic    [  RingIdxW-1:0] ring_wr_o,
    output logic                     busy_o,
    input  logic                     stop_i,
    output logic                     evt_job_done_o,
    output logic                     evt_write_err_o,
    output logic                     thresh_o,
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic    [  AxiAddrW-1:0] m_axi_awaddr_o,
    output logic    [           7:0] m_axi_awlen_o,
    output logic    [           2:0] m_axi_awsize_o,
    output logic    [           1:0] m_axi_awburst_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic    [  AxiDataW-1:0] m_axi_wdata_o,
    output logic    [AxiDataW/8-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    input  logic    [           1:0] m_axi_bresp_i
);

  localparam int unsigned BufferDepth = MaxBurstRecords;
  localparam int unsigned PtrW = $clog2(BufferDepth);
  localparam int unsigned CountW = $clog2(BufferDepth + 1);
  localparam int unsigned RecordOffsetW = $clog2(RecordW / 8);
  localparam int unsigned PageRecords = 4096 / (RecordW / 8);
  localparam int unsigned PageIdxW = $clog2(PageRecords);
  localparam int unsigned RingAddrW = AxiAddrW - RecordOffsetW;
  localparam logic [CountW-1:0] FullCount = CountW'(BufferDepth);
  localparam logic [2:0] BeatSize16 = 3'd4;
  localparam logic [1:0] BurstIncr = 2'd1;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_BURST,
    OUT_RESP
  } out_state_e;

  // Record buffer
  record_t rec_mem_q[BufferDepth];
  logic [BufferDepth-1:0] last_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_d, count_q;
  logic push;
  logic pop;

  // Ring indices and precomputed room
  logic [RingIdxW-1:0] issue_d, issue_q;
  logic [RingIdxW-1:0] wr_d, wr_q;
  logic [RingIdxW-1:0] ring_size;
  logic [RingIdxW-1:0] ring_mask;
  logic [RingIdxW-1:0] ring_pos;
  logic [RingIdxW-1:0] used;
  logic [RingIdxW-1:0] ring_room;
  logic [PageIdxW-1:0] page_pos;
  logic [PageIdxW:0] page_room;
  logic [CountW-1:0] space_q;
  logic [CountW-1:0] ring_room_q;
  logic [CountW-1:0] page_room_q;
  logic [RingAddrW-1:0] next_addr_q;
  logic [AxiAddrW-1:5] base_seen_q;
  logic [3:0] size_seen_q;
  logic settle_q;

  // Burst control
  out_state_e state_d, state_q;
  logic aw_pending_d, aw_pending_q;
  logic [RingAddrW-1:0] burst_addr_q;
  logic [CountW-1:0] burst_records_q;
  logic [CountW-1:0] records_left_d, records_left_q;
  logic beat_d, beat_q;
  logic has_last_d, has_last_q;
  logic [BufferDepth-1:0] last_ahead;
  logic [CountW-1:0] to_job_end;
  logic job_end_buffered;
  logic [CountW-1:0] room_size;
  logic [CountW-1:0] burst_size;
  logic start;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic job_done_q;
  logic write_err_q;
  logic thresh_q;

  function automatic logic [CountW-1:0] clip(input logic [RingIdxW-1:0] value);
    return (value > RingIdxW'(BufferDepth)) ? FullCount : CountW'(value);
  endfunction

  function automatic logic [CountW-1:0] min_count(input logic [CountW-1:0] left,
                                                  input logic [CountW-1:0] right);
    return (left < right) ? left : right;
  endfunction

  // Accept and buffer records
  assign rec_ready_o = count_q != FullCount;
  assign push = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_i) begin
    if (push) begin
      rec_mem_q[wr_ptr_q] <= rec_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        last_q[wr_ptr_q] <= rec_last_i;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_d;
    end
  end

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // Find the first job end among the buffered records
  always_comb begin
    for (int unsigned ahead = 0; ahead < BufferDepth; ahead++) begin
      last_ahead[ahead] = last_q[PtrW'(rd_ptr_q+PtrW'(ahead))] && (CountW'(ahead) < count_q);
    end
  end

  always_comb begin
    to_job_end = FullCount;
    for (int ahead = BufferDepth - 1; ahead >= 0; ahead--) begin
      if (last_ahead[ahead]) begin
        to_job_end = CountW'(ahead + 1);
      end
    end
  end

  assign job_end_buffered = |last_ahead;

  // Precompute ring room one cycle ahead of the burst decision
  assign ring_size = RingIdxW'(1) << ring_size_log2_i;
  assign ring_mask = ring_size - 1'b1;
  assign ring_pos = issue_q & ring_mask;
  assign used = issue_q - ring_rd_i;
  assign ring_room = ring_size - ring_pos;
  assign page_pos = ring_base_i[PageIdxW+4:5] + ring_pos[PageIdxW-1:0];
  assign page_room = (PageIdxW + 1)'(PageRecords) - (PageIdxW + 1)'(page_pos);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= '0;
      ring_room_q <= '0;
      page_room_q <= '0;
      next_addr_q <= '0;
      base_seen_q <= '0;
      size_seen_q <= '0;
      settle_q <= 1'b1;
    end else begin
      space_q <= (used > ring_size) ? '0 : clip(ring_size - used);
      ring_room_q <= clip(ring_room);
      page_room_q <= clip(RingIdxW'(page_room));
      next_addr_q <= ring_base_i + RingAddrW'(ring_pos);
      base_seen_q <= ring_base_i;
      size_seen_q <= ring_size_log2_i;
      settle_q <= aw_fire || ring_reset_i || (ring_base_i != base_seen_q)
          || (ring_size_log2_i != size_seen_q);
    end
  end

  // Size the next burst. A partial burst goes out when no record is offered,
  // or at the end of a job, so that the job-done event is never held back.
  // The job end is taken last because it comes from the read pointer through the record
  // rotation, and the other limits are registers.
  always_comb begin
    room_size  = min_count(count_q, space_q);
    room_size  = min_count(room_size, ring_room_q);
    room_size  = min_count(room_size, page_room_q);
    burst_size = min_count(room_size, to_job_end);
  end

  assign start = (state_q == OUT_IDLE) && !settle_q && !stop_i && (burst_size != '0)
      && ((count_q == FullCount) || !rec_valid_i || job_end_buffered);

  // Burst state
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign pop = w_fire && beat_q;

  always_comb begin
    state_d = state_q;
    aw_pending_d = aw_pending_q;
    records_left_d = records_left_q;
    beat_d = beat_q;
    has_last_d = has_last_q;

    unique case (state_q)
      OUT_IDLE: begin
        if (start) begin
          state_d = OUT_BURST;
          aw_pending_d = 1'b1;
          records_left_d = burst_size;
          beat_d = 1'b0;
          has_last_d = 1'b0;
        end
      end
      OUT_BURST: begin
        if (aw_fire) begin
          aw_pending_d = 1'b0;
        end
        if (w_fire) begin
          beat_d = !beat_q;
          if (beat_q) begin
            records_left_d = records_left_q - 1'b1;
            has_last_d = has_last_q || last_q[rd_ptr_q];
          end
        end
        if (!aw_pending_d && (records_left_d == '0)) begin
          state_d = OUT_RESP;
        end
      end
      OUT_RESP: begin
        if (b_fire) begin
          state_d = OUT_IDLE;
        end
      end
      default: begin
        state_d = OUT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OUT_IDLE;
      aw_pending_q <= 1'b0;
      records_left_q <= '0;
      beat_q <= 1'b0;
      has_last_q <= 1'b0;
      burst_records_q <= '0;
      burst_addr_q <= '0;
    end else begin
      state_q <= state_d;
      aw_pending_q <= aw_pending_d;
      records_left_q <= records_left_d;
      beat_q <= beat_d;
      has_last_q <= has_last_d;
      if (start) begin
        burst_records_q <= burst_size;
        burst_addr_q <= next_addr_q;
      end
    end
  end

  // Advance the issue and write indices
  always_comb begin
    issue_d = issue_q;
    wr_d = wr_q;
    if (ring_reset_i) begin
      issue_d = '0;
      wr_d = '0;
    end else begin
      if (aw_fire) begin
        issue_d = issue_q + RingIdxW'(burst_records_q);
      end
      if (b_fire) begin
        wr_d = wr_q + RingIdxW'(burst_records_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      wr_q <= '0;
      job_done_q <= 1'b0;
      write_err_q <= 1'b0;
      thresh_q <= 1'b0;
    end else begin
      issue_q <= issue_d;
      wr_q <= wr_d;
      job_done_q <= b_fire && has_last_q;
      write_err_q <= b_fire && (m_axi_bresp_i != 2'b00);
      thresh_q <= (ring_thresh_i != '0) && ((wr_q - ring_rd_i) >= ring_thresh_i);
    end
  end

  // Drive the AXI4 write channels
  assign m_axi_awvalid_o = (state_q == OUT_BURST) && aw_pending_q;
  assign m_axi_awaddr_o = {burst_addr_q, RecordOffsetW'(0)};
  assign m_axi_awlen_o = 8'({burst_records_q, 1'b0} - 1'b1);
  assign m_axi_awsize_o = BeatSize16;
  assign m_axi_awburst_o = BurstIncr;

  assign m_axi_wvalid_o = (state_q == OUT_BURST) && (records_left_q != '0);
  assign m_axi_wdata_o = beat_q ? rec_mem_q[rd_ptr_q][RecordW-1:AxiDataW]
                                : rec_mem_q[rd_ptr_q][AxiDataW-1:0];
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = beat_q && (records_left_q == CountW'(1));
  assign m_axi_bready_o = state_q == OUT_RESP;

  // Status and events
  assign ring_wr_o = wr_q;
  assign busy_o = (count_q != '0) || (state_q != OUT_IDLE);
  assign evt_job_done_o = job_done_q;
  assign evt_write_err_o = write_err_q;
  assign thresh_o = thresh_q;

  // Check the AXI4 handshakes
  `CB_ASSERT(AwStable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                       (m_axi_awaddr_o) && $stable(m_axi_awlen_o))
  `CB_ASSERT(WStable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                      (m_axi_wdata_o) && $stable(m_axi_wlast_o))
  `CB_ASSERT(BurstLength, m_axi_awvalid_o |-> m_axi_awlen_o < 8'(2 * MaxBurstRecords))
  `CB_ASSERT(
      NoPageCross,
      m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:0]} + {1'b0, m_axi_awlen_o, 4'd0} + 13'd16) <= 13'd4096)
  `CB_ASSERT(WHasData, m_axi_wvalid_o |-> count_q != '0)
  `CB_ASSERT(NoUnexpectedResponse, m_axi_bvalid_i |-> state_q == OUT_RESP)
  `CB_ASSERT(IssueAheadOfWrite, (issue_q - wr_q) <= RingIdxW'(MaxBurstRecords))
  `CB_ASSERT(CountInRange, count_q <= FullCount)
  `CB_ASSERT(RecordsLeftInBurst, records_left_q <= burst_records_q)
  `CB_ASSERT(BurstFromBuffer, m_axi_wvalid_o |-> records_left_q <= count_q)
  `CB_ASSERT_KNOWN(BReadyKnown, m_axi_bready_o)
  `CB_ASSERT_KNOWN(RecReadyKnown, rec_ready_o)
  `CB_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `CB_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)
  `CB_ASSERT_KNOWN(BValidKnown, m_axi_bvalid_i)
  `CB_COVER(PageSplit, start && (burst_size == page_room_q) && (page_room_q < count_q))
  `CB_COVER(RingEndSplit, start && (burst_size == ring_room_q) && (ring_room_q < count_q))
  `CB_COVER(SpaceLimited, start && (burst_size == space_q) && (space_q < count_q))

endmodule
