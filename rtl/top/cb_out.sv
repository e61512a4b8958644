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
    input  logic                     rec_uci_i,
    input  logic                     rec_last_i,
    output logic                     pay_rd_o,
    output logic                     pay_rd_seg_o,
    output logic                     pay_rd_row_o,
    input  logic    [  PayloadW-1:0] pay_data_i,
    input  logic    [  AxiAddrW-1:5] ring_base_i,
    input  logic    [           3:0] ring_size_log2_i,
    input  logic    [  RingIdxW-1:0] ring_rd_i,
    input  logic                     ring_reset_i,
    input  logic    [  RingIdxW-1:0] ring_thresh_i,
    output logic    [  RingIdxW-1:0] ring_wr_o,
    output logic                     busy_o,
    output logic                     burst_active_o,
    input  logic                     stop_i,
    output logic                     evt_job_done_o,
    output logic                     evt_write_err_o,
    output logic                     thresh_o,
    output logic                     stall_o,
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

  // UCI payload beats: 128 bits each, eight per segment payload of two rows
  localparam int unsigned BeatW = AxiDataW;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned BeatBitW = $clog2(BeatW + 1);
  localparam int unsigned SegChunks = SegPayloadW / BeatW;
  localparam logic [UciAW-1:0] RowBits = UciAW'(PayloadW);
  localparam int unsigned RecordBeatW = SlotCountW + 1;
  localparam int unsigned ShiftW = $clog2(BeatW);
  localparam int unsigned ChunkSelW = 3;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_BURST,
    OUT_RESP
  } out_state_e;

  // Payload row whose read data arrives in the state
  typedef enum logic [2:0] {
    CAP_IDLE,
    CAP_SEG0_LOW,
    CAP_SEG0_HIGH,
    CAP_SEG1_LOW,
    CAP_SEG1_HIGH
  } cap_state_e;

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

  // UCI record capture
  cap_state_e cap_state_q;
  uci_header_t rec_header;
  logic rec_is_uci;
  logic cap_start;
  logic cap_pop;
  logic rec_two_seg;
  logic [UciAW-1:0] rec_seg_a_len;
  logic seg_high;
  logic [1:0] seg_decoded;
  logic [SegPayloadW-1:0] seg0_q;
  logic [SegPayloadW-1:0] seg1_q;
  logic [RecordW-1:0] header_q;
  logic uci_held_q;
  logic unused_header_fields;
  logic uci_last_q;
  logic uci_two_q;
  logic uci_filler_q;
  logic [SlotCountW-1:0] uci_slots_q;
  logic [UciAW-1:0] uci_a_q;
  logic [UciAW-1:0] uci_seg0_end_q;
  logic [ChunkSelW-1:0] uci_shift_chunks_q;
  logic [ShiftW-1:0] uci_shift_bits_q;

  // UCI bursts
  logic [CountW-1:0] uci_left_q;
  logic uci_started_q;
  logic [CountW-1:0] uci_burst;
  logic uci_start;
  logic burst_uci_q;
  logic burst_final_q;
  logic burst_end_q;
  logic [CountW-1:0] burst_wr_add_q;
  logic [RecordBeatW-1:0] uci_beats_left_d, uci_beats_left_q;
  logic [RecordBeatW-1:0] record_beats_left_q;
  logic uci_w_fire;

  // UCI beat pipeline: beat scalars, then the assembled beat
  logic [RecordBeatW-1:0] gen_q;
  logic gen_valid;
  logic advance;
  logic [BeatIdxW-1:0] gen_beat;
  logic [UciAW-1:0] gen_base;
  logic signed [BeatIdxW+1:0] gen_chunk1;
  logic stage_valid_q;
  logic stage_header_q;
  logic stage_high_q;
  logic [SegChunks-1:0] stage_sel0_low_q;
  logic [SegChunks-1:0] stage_sel0_high_q;
  logic [SegChunks-1:0] stage_sel1_low_q;
  logic [SegChunks-1:0] stage_sel1_high_q;
  logic [BeatBitW-1:0] stage_lim0_q;
  logic [BeatBitW-1:0] stage_lim_a_q;
  logic [2*BeatW-1:0] window0;
  logic [2*BeatW-1:0] window1;
  logic [BeatW-1:0] part0;
  logic [BeatW-1:0] part1;
  logic [BeatW-1:0] mask0;
  logic [BeatW-1:0] mask1;
  logic [BeatW-1:0] beat_data;
  logic out_valid_q;
  logic [BeatW-1:0] out_data_q;

  // Ring stall
  logic dci_unissued;
  logic [RingIdxW:0] stall_limit;
  logic [SlotCountW-1:0] next_slots;
  logic stall_q;

  function automatic logic [CountW-1:0] clip(input logic [RingIdxW-1:0] value);
    return (value > RingIdxW'(BufferDepth)) ? FullCount : CountW'(value);
  endfunction

  function automatic logic [CountW-1:0] min_count(input logic [CountW-1:0] left,
                                                  input logic [CountW-1:0] right);
    return (left < right) ? left : right;
  endfunction

  // Bits of a beat below a limit, from 0 to BeatW
  function automatic logic [BeatBitW-1:0] beat_limit(input logic [UciAW-1:0] limit,
                                                     input logic [UciAW-1:0] base);
    logic [UciAW-1:0] span;
    span = limit - base;
    if (limit <= base) begin
      return '0;
    end
    return (span >= UciAW'(BeatW)) ? BeatBitW'(BeatW) : BeatBitW'(span);
  endfunction

  // Accept and buffer DCI records. A UCI record waits in the reorder buffer until
  // the buffered records have left and its payloads have been read.
  assign rec_header = uci_header_t'(rec_i);
  assign rec_is_uci = rec_valid_i && rec_uci_i;
  assign unused_header_fields = ^{rec_header.reserved_top, rec_header.reserved_a,
      rec_header.reserved_slots, rec_header.list_size, rec_header.status, rec_header.cw_idx,
      rec_header.pair_num, rec_header.job_tag, rec_header.segment[0][63:4],
      rec_header.segment[1][63:4]};
  assign rec_ready_o = rec_is_uci ? cap_pop : ((count_q != FullCount) && !uci_held_q);
  assign push = rec_valid_i && !rec_uci_i && (count_q != FullCount) && !uci_held_q;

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

  // Read the payload rows of a UCI record, both rows of each segment, one a cycle,
  // then take the record
  assign cap_start = (cap_state_q == CAP_IDLE) && rec_is_uci && (count_q == '0) && !uci_held_q;
  assign rec_two_seg = rec_header.segments == 2'd2;
  assign cap_pop = ((cap_state_q == CAP_SEG0_HIGH) && !rec_two_seg)
      || (cap_state_q == CAP_SEG1_HIGH);
  assign pay_rd_o = cap_start || (cap_state_q == CAP_SEG0_LOW)
      || ((cap_state_q == CAP_SEG0_HIGH) && rec_two_seg) || (cap_state_q == CAP_SEG1_LOW);
  assign pay_rd_seg_o = (cap_state_q == CAP_SEG0_HIGH) || (cap_state_q == CAP_SEG1_LOW);
  assign pay_rd_row_o = (cap_state_q == CAP_SEG0_LOW) || (cap_state_q == CAP_SEG1_LOW);

  // Find the segments that were decoded, and whether their payload reaches the second row
  always_comb begin
    logic [UciAW:0] a_round;
    a_round = (UciAW + 1)'(rec_header.a_len) + (UciAW + 1)'(rec_two_seg);
    rec_seg_a_len = rec_two_seg ? UciAW'(a_round >> 1) : rec_header.a_len;
    seg_high = rec_seg_a_len > RowBits;
    for (int unsigned seg = 0; seg < 2; seg++) begin
      seg_decoded[seg] = (rec_header.segment[seg].status == STATUS_OK)
          || (rec_header.segment[seg].status == STATUS_CRC_FAIL);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_state_q <= CAP_IDLE;
    end else begin
      unique case (cap_state_q)
        CAP_IDLE: begin
          if (cap_start) begin
            cap_state_q <= CAP_SEG0_LOW;
          end
        end
        CAP_SEG0_LOW: begin
          cap_state_q <= CAP_SEG0_HIGH;
        end
        CAP_SEG0_HIGH: begin
          cap_state_q <= rec_two_seg ? CAP_SEG1_LOW : CAP_IDLE;
        end
        CAP_SEG1_LOW: begin
          cap_state_q <= CAP_SEG1_HIGH;
        end
        default: begin
          cap_state_q <= CAP_IDLE;
        end
      endcase
    end
  end

  // Keep the payload bits of decoded segments only. A second row that the segment does not
  // reach was never written for this entry, so it is replaced by zeros.
  always_ff @(posedge clk_i) begin
    unique case (cap_state_q)
      CAP_SEG0_LOW: begin
        seg0_q[PayloadW-1:0] <= seg_decoded[0] ? pay_data_i : '0;
        seg1_q <= '0;
      end
      CAP_SEG0_HIGH: begin
        seg0_q[SegPayloadW-1:PayloadW] <= (seg_decoded[0] && seg_high) ? pay_data_i : '0;
      end
      CAP_SEG1_LOW: begin
        seg1_q[PayloadW-1:0] <= seg_decoded[1] ? pay_data_i : '0;
      end
      CAP_SEG1_HIGH: begin
        seg1_q[SegPayloadW-1:PayloadW] <= (seg_decoded[1] && seg_high) ? pay_data_i : '0;
      end
      default: begin
      end
    endcase
    if (cap_pop) begin
      header_q <= rec_i;
    end
  end

  // Split the join at A_s - F = floor(A/2) for two segments: segment 0 gives the bits
  // below it from bit F on, and segment 1 the bits from there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uci_last_q <= 1'b0;
      uci_two_q <= 1'b0;
      uci_filler_q <= 1'b0;
      uci_slots_q <= '0;
      uci_a_q <= '0;
      uci_seg0_end_q <= '0;
      uci_shift_chunks_q <= '0;
      uci_shift_bits_q <= '0;
    end else if (cap_pop) begin
      uci_last_q <= rec_last_i;
      uci_two_q <= rec_header.segments == 2'd2;
      uci_filler_q <= (rec_header.segments == 2'd2) && rec_header.a_len[0];
      uci_slots_q <= rec_header.slots;
      uci_a_q <= rec_header.a_len;
      uci_seg0_end_q <= (rec_header.segments == 2'd2) ? (rec_header.a_len >> 1) : rec_header.a_len;
      uci_shift_chunks_q <= ChunkSelW'(rec_header.a_len >> (ShiftW + 1));
      uci_shift_bits_q <= ShiftW'(rec_header.a_len >> 1);
    end
  end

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

  // Size the next DCI burst. A partial burst goes out when no record is offered,
  // or at the end of a job, so that the job-done event is never held back.
  // The job end is taken last because it comes from the read pointer through the record
  // rotation, and the other limits are registers.
  always_comb begin
    room_size  = min_count(count_q, space_q);
    room_size  = min_count(room_size, ring_room_q);
    room_size  = min_count(room_size, page_room_q);
    burst_size = min_count(room_size, to_job_end);
  end

  assign start = (state_q == OUT_IDLE) && !settle_q && !stop_i && !uci_held_q
      && (burst_size != '0) && ((count_q == FullCount) || !rec_valid_i || rec_uci_i
      || job_end_buffered);

  // Size the next UCI burst. The whole record must fit before its first burst.
  always_comb begin
    uci_burst = min_count(uci_left_q, ring_room_q);
    uci_burst = min_count(uci_burst, page_room_q);
  end

  assign uci_start = (state_q == OUT_IDLE) && !settle_q && !stop_i && uci_held_q
      && (uci_left_q != '0) && (uci_started_q || (space_q >= CountW'(uci_slots_q)));

  // Burst state
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign pop = w_fire && beat_q && !burst_uci_q;
  assign uci_w_fire = w_fire && burst_uci_q;

  always_comb begin
    state_d = state_q;
    aw_pending_d = aw_pending_q;
    records_left_d = records_left_q;
    uci_beats_left_d = uci_beats_left_q;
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
        end else if (uci_start) begin
          state_d = OUT_BURST;
          aw_pending_d = 1'b1;
          uci_beats_left_d = {uci_burst, 1'b0};
        end
      end
      OUT_BURST: begin
        if (aw_fire) begin
          aw_pending_d = 1'b0;
        end
        if (w_fire && !burst_uci_q) begin
          beat_d = !beat_q;
          if (beat_q) begin
            records_left_d = records_left_q - 1'b1;
            has_last_d = has_last_q || last_q[rd_ptr_q];
          end
        end
        if (uci_w_fire) begin
          uci_beats_left_d = uci_beats_left_q - 1'b1;
        end
        if (!aw_pending_d && (burst_uci_q ? (uci_beats_left_d == '0) : (records_left_d == '0)))
        begin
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
      uci_beats_left_q <= '0;
      beat_q <= 1'b0;
      has_last_q <= 1'b0;
      burst_records_q <= '0;
      burst_addr_q <= '0;
      burst_uci_q <= 1'b0;
      burst_final_q <= 1'b0;
      burst_end_q <= 1'b0;
      burst_wr_add_q <= '0;
    end else begin
      state_q <= state_d;
      aw_pending_q <= aw_pending_d;
      records_left_q <= records_left_d;
      uci_beats_left_q <= uci_beats_left_d;
      beat_q <= beat_d;
      has_last_q <= has_last_d;
      if (start) begin
        burst_records_q <= burst_size;
        burst_addr_q <= next_addr_q;
        burst_uci_q <= 1'b0;
        burst_final_q <= 1'b1;
        burst_end_q <= 1'b0;
        burst_wr_add_q <= burst_size;
      end else if (uci_start) begin
        burst_records_q <= uci_burst;
        burst_addr_q <= next_addr_q;
        burst_uci_q <= 1'b1;
        burst_final_q <= uci_burst == uci_left_q;
        burst_end_q <= (uci_burst == uci_left_q) && uci_last_q;
        burst_wr_add_q <= (uci_burst == uci_left_q) ? CountW'(uci_slots_q) : '0;
      end
    end
  end

  // Track the slots and beats of the held UCI record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uci_held_q <= 1'b0;
      uci_left_q <= '0;
      uci_started_q <= 1'b0;
      record_beats_left_q <= '0;
    end else begin
      if (cap_pop) begin
        uci_held_q <= 1'b1;
        uci_left_q <= CountW'(rec_header.slots);
        uci_started_q <= 1'b0;
        record_beats_left_q <= {rec_header.slots, 1'b0};
      end else begin
        if (uci_start) begin
          uci_left_q <= uci_left_q - uci_burst;
          uci_started_q <= 1'b1;
        end
        if (uci_w_fire) begin
          record_beats_left_q <= record_beats_left_q - 1'b1;
          if (record_beats_left_q == RecordBeatW'(1)) begin
            uci_held_q <= 1'b0;
          end
        end
      end
    end
  end

  // Derive the chunk selects and bit limits of the next beat
  assign gen_valid = uci_held_q && (gen_q != {uci_slots_q, 1'b0});
  assign advance = !out_valid_q || uci_w_fire;
  assign gen_beat = BeatIdxW'(gen_q - RecordBeatW'(2));
  assign gen_base = UciAW'(gen_beat) << ShiftW;
  assign gen_chunk1 = $signed({2'b00, gen_beat}) - $signed({3'b000, uci_shift_chunks_q}) - 6'sd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      stage_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (cap_pop) begin
      gen_q <= '0;
      stage_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q   <= stage_valid_q;
      stage_valid_q <= gen_valid;
      if (gen_valid) begin
        gen_q <= gen_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && gen_valid) begin
      stage_header_q <= gen_q < RecordBeatW'(2);
      stage_high_q   <= gen_q[0];
      for (int unsigned chunk = 0; chunk < SegChunks; chunk++) begin
        stage_sel0_low_q[chunk]  <= 32'(gen_beat) == chunk;
        stage_sel0_high_q[chunk] <= 32'(gen_beat) + 1 == chunk;
        stage_sel1_low_q[chunk]  <= gen_chunk1 == $signed(6'(chunk));
        stage_sel1_high_q[chunk] <= gen_chunk1 + 6'sd1 == $signed(6'(chunk));
      end
      stage_lim0_q  <= beat_limit(uci_seg0_end_q, gen_base);
      stage_lim_a_q <= beat_limit(uci_a_q, gen_base);
    end
  end

  // Assemble a payload beat: two 128-bit chunks of each segment, segment 0 moved
  // down by the filler bit and segment 1 up to the join, each masked to its bits
  always_comb begin
    window0 = '0;
    window1 = '0;
    for (int unsigned chunk = 0; chunk < SegChunks; chunk++) begin
      window0[BeatW-1:0] |= stage_sel0_low_q[chunk] ? seg0_q[chunk*BeatW+:BeatW] : '0;
      window0[2*BeatW-1:BeatW] |= stage_sel0_high_q[chunk] ? seg0_q[chunk*BeatW+:BeatW] : '0;
      window1[BeatW-1:0] |= stage_sel1_low_q[chunk] ? seg1_q[chunk*BeatW+:BeatW] : '0;
      window1[2*BeatW-1:BeatW] |= stage_sel1_high_q[chunk] ? seg1_q[chunk*BeatW+:BeatW] : '0;
    end
    part0 = uci_filler_q ? window0[BeatW:1] : window0[BeatW-1:0];
    part1 = BeatW'((window1 << uci_shift_bits_q) >> BeatW);
    for (int unsigned bit_idx = 0; bit_idx < BeatW; bit_idx++) begin
      mask0[bit_idx] = BeatBitW'(bit_idx) < stage_lim0_q;
      mask1[bit_idx] = uci_two_q && (BeatBitW'(bit_idx) >= stage_lim0_q)
          && (BeatBitW'(bit_idx) < stage_lim_a_q);
    end
    beat_data = (part0 & mask0) | (part1 & mask1);
    if (stage_header_q) begin
      beat_data = stage_high_q ? header_q[RecordW-1:BeatW] : header_q[BeatW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && stage_valid_q && !cap_pop) begin
      out_data_q <= beat_data;
    end
  end

  // Advance the issue and write indices. The write index moves by a whole record at
  // the response of the burst that holds its last slot.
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
        wr_d = wr_q + RingIdxW'(burst_wr_add_q);
      end
    end
  end

  // Find whether the next record to be written waits for ring space
  assign dci_unissued = count_q != (((state_q == OUT_BURST) && !burst_uci_q) ? records_left_q : '0);

  // Compare the used slots with the ring size less the record, both sides in parallel
  assign stall_limit = {1'b0, ring_size} - (RingIdxW + 1)'(next_slots);

  always_comb begin
    next_slots = '0;
    if (uci_held_q && (uci_left_q != '0)) begin
      next_slots = uci_started_q ? '0 : uci_slots_q;
    end else if (dci_unissued) begin
      next_slots = SlotCountW'(1);
    end else if (rec_valid_i) begin
      next_slots = rec_uci_i ? rec_header.slots : SlotCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      wr_q <= '0;
      job_done_q <= 1'b0;
      write_err_q <= 1'b0;
      thresh_q <= 1'b0;
      stall_q <= 1'b0;
    end else begin
      issue_q <= issue_d;
      wr_q <= wr_d;
      job_done_q <= b_fire && (burst_uci_q ? burst_end_q : has_last_q);
      write_err_q <= b_fire && (m_axi_bresp_i != 2'b00);
      thresh_q <= (ring_thresh_i != '0) && ((wr_q - ring_rd_i) >= ring_thresh_i);
      stall_q <= (next_slots != '0) && (stall_limit[RingIdxW] || ({1'b0, used} > stall_limit));
    end
  end

  // Drive the AXI4 write channels
  assign m_axi_awvalid_o = (state_q == OUT_BURST) && aw_pending_q;
  assign m_axi_awaddr_o = {burst_addr_q, RecordOffsetW'(0)};
  assign m_axi_awlen_o = 8'({burst_records_q, 1'b0} - 1'b1);
  assign m_axi_awsize_o = BeatSize16;
  assign m_axi_awburst_o = BurstIncr;

  assign m_axi_wvalid_o = (state_q == OUT_BURST) && (burst_uci_q
      ? ((uci_beats_left_q != '0) && out_valid_q) : (records_left_q != '0));
  assign m_axi_wdata_o = burst_uci_q ? out_data_q
      : (beat_q ? rec_mem_q[rd_ptr_q][RecordW-1:AxiDataW] : rec_mem_q[rd_ptr_q][AxiDataW-1:0]);
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = burst_uci_q ? (uci_beats_left_q == RecordBeatW'(1))
      : (beat_q && (records_left_q == CountW'(1)));
  assign m_axi_bready_o = state_q == OUT_RESP;

  // Status and events
  assign ring_wr_o = wr_q;
  assign busy_o = (count_q != '0) || (state_q != OUT_IDLE) || uci_held_q
      || (cap_state_q != CAP_IDLE);
  assign burst_active_o = state_q != OUT_IDLE;
  assign evt_job_done_o = job_done_q;
  assign evt_write_err_o = write_err_q;
  assign thresh_o = thresh_q;
  assign stall_o = stall_q;

  // Check the AXI4 handshakes
  `CB_ASSERT(AwStable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                       (m_axi_awaddr_o) && $stable(m_axi_awlen_o))
  `CB_ASSERT(WStable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                      (m_axi_wdata_o) && $stable(m_axi_wlast_o))
  `CB_ASSERT(BurstLength, m_axi_awvalid_o |-> m_axi_awlen_o < 8'(2 * MaxBurstRecords))
  `CB_ASSERT(
      NoPageCross,
      m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:0]} + {1'b0, m_axi_awlen_o, 4'd0} + 13'd16) <= 13'd4096)
  `CB_ASSERT(WHasData, m_axi_wvalid_o && !burst_uci_q |-> count_q != '0)
  `CB_ASSERT(NoUnexpectedResponse, m_axi_bvalid_i |-> state_q == OUT_RESP)
  `CB_ASSERT(IssueAheadOfWrite, (issue_q - wr_q) <= RingIdxW'(MaxBurstRecords))
  `CB_ASSERT(CountInRange, count_q <= FullCount)
  `CB_ASSERT(RecordsLeftInBurst, records_left_q <= burst_records_q)
  `CB_ASSERT(BurstFromBuffer, m_axi_wvalid_o && !burst_uci_q |-> records_left_q <= count_q)
  `CB_ASSERT_KNOWN(BReadyKnown, m_axi_bready_o)
  `CB_ASSERT_KNOWN(RecReadyKnown, rec_ready_o)
  `CB_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `CB_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)
  `CB_ASSERT_KNOWN(BValidKnown, m_axi_bvalid_i)
  `CB_COVER(PageSplit, start && (burst_size == page_room_q) && (page_room_q < count_q))
  `CB_COVER(RingEndSplit, start && (burst_size == ring_room_q) && (ring_room_q < count_q))
  `CB_COVER(SpaceLimited, start && (burst_size == space_q) && (space_q < count_q))

  // Check the UCI record path
  `CB_ASSERT_INIT(TwoRowsASegment, SegPayloadW == 2 * PayloadW)
  `CB_ASSERT(OneRecordKind, !(uci_held_q && (count_q != '0)))
  `CB_ASSERT(RecordHeldWhileRead, (cap_state_q != CAP_IDLE) |-> rec_is_uci)
  `CB_ASSERT(OneStart, !(start && uci_start))
  `CB_ASSERT(RecordSlotsInRange,
             cap_pop |-> (rec_header.slots != '0) && (rec_header.slots <= SlotCountW'(UciMaxSlots)))
  `CB_ASSERT(UciBeatsLeftInBurst, uci_beats_left_q <= {burst_records_q, 1'b0})
  `CB_ASSERT(
      PipelineEmptyAtRelease,
      uci_w_fire && (record_beats_left_q == RecordBeatW'(1)) |-> !stage_valid_q && (gen_q == {uci_slots_q, 1'b0}))
  `CB_ASSERT(UciBurstWithinRecord, uci_start |-> uci_burst != '0)
  `CB_COVER(UciPageSplit, uci_start && (uci_burst == page_room_q) && (page_room_q < uci_left_q))
  `CB_COVER(UciRingEndSplit, uci_start && (uci_burst == ring_room_q) && (ring_room_q < uci_left_q))
  `CB_COVER(UciWaitsForSpace, stall_q && uci_held_q && !uci_started_q)
  `CB_COVER(UciHeaderOnlyRecord, cap_pop && (rec_header.slots == SlotCountW'(1)))
  `CB_COVER(UciTwoSlotRecord, cap_pop && (rec_header.slots == SlotCountW'(2)))
  `CB_COVER(UciFiveSlotRecord, cap_pop && (rec_header.slots == SlotCountW'(5)))
  `CB_COVER(UciLongestRecord, cap_pop && (rec_header.slots == SlotCountW'(UciMaxSlots)))

`ifndef CB_ASSERT_OFF
  // Keep the read index that the space check of the burst in flight saw
  logic [RingIdxW-1:0] rd_seen_q;
  logic [RingIdxW-1:0] rd_check_q;
  logic [  RingIdxW:0] reserved_end;

  always_ff @(posedge clk_i) begin
    rd_seen_q <= ring_rd_i;
    if (start || (uci_start && !uci_started_q)) begin
      rd_check_q <= rd_seen_q;
    end
  end

  assign reserved_end = (RingIdxW + 1)'(RingIdxW'(issue_q - rd_check_q))
      + (RingIdxW + 1)'(burst_records_q);

  // No burst writes a slot that was unread at its record's space check
  `CB_ASSERT(NoWriteOverUnread, aw_fire |-> reserved_end <= (RingIdxW + 1)'(ring_size))
  `CB_ASSERT(NoWriteOverUnreadNow, !aw_fire || (reserved_end <= (RingIdxW + 1)'(ring_size)))

  // The write index moves only at the response of a record's last burst
  `CB_ASSERT(WriteIndexAtRecordEnd, (wr_d != wr_q) && !ring_reset_i |-> b_fire && burst_final_q)
  `CB_ASSERT(WriteIndexAtRecordEndNow, (wr_d == wr_q) || ring_reset_i || (b_fire && burst_final_q))

  // While a record is partly issued the write index stays at its first slot
  logic uci_partly_issued;
  logic [RingIdxW-1:0] uci_issued_slots;

  assign uci_partly_issued = uci_held_q && uci_started_q && (uci_left_q != '0);
  assign uci_issued_slots = RingIdxW'(uci_slots_q) - RingIdxW'(uci_left_q)
      - ((aw_pending_q && burst_uci_q) ? RingIdxW'(burst_records_q) : '0);

  `CB_ASSERT(WriteIndexBeforeRecord, uci_partly_issued |-> (issue_q - wr_q) == uci_issued_slots)
  `CB_ASSERT(WriteIndexBeforeRecordNow,
             !uci_partly_issued || ((issue_q - wr_q) == uci_issued_slots))

  // Follow each burst from its first handshake to its response
  logic burst_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
    end else if (b_fire) begin
      burst_open_q <= 1'b0;
    end else if (aw_fire || w_fire) begin
      burst_open_q <= 1'b1;
    end
  end

  // Check the burst window against the write channels
  `CB_ASSERT(
      NoBurstOutsideWindow,
      !burst_active_o |-> !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_bready_o && !burst_open_q)
  `CB_ASSERT(WindowOpensWithAddress, burst_active_o && !$past(burst_active_o) |-> m_axi_awvalid_o)
  `CB_ASSERT(WindowClosesAtResponse, !burst_active_o && $past(burst_active_o) |-> $past(b_fire))
`endif

endmodule
