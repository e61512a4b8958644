// Record writer unit test

module cb_out_tb #(
    parameter int unsigned NumCores   = 4,
    parameter int unsigned RobEntries = 16
);
  import cb_pkg::*;

  import "DPI-C" function void out_uci_job(input int header0, input int header1);
  import "DPI-C" function void out_uci_codeword(input int c, input int word0, input int word1);
  import "DPI-C" function void out_uci_segment(input int r, input int status, input int set,
                                               input int metric, input int generation);
  import "DPI-C" function void out_uci_payload(input int r, input int w, input int value);
  import "DPI-C" function int out_uci_assemble(input int c);
  import "DPI-C" function int out_uci_record_word(input int w);

  localparam int unsigned RecordBytes = RecordW / 8;
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned QuietEdges = 4;
  localparam int unsigned HoldLimit = 12;

  // Codewords at the edges: A out of range, CRC6 sizes, each payload slot count, two
  // segments with odd and even A from E >= 1,088 or A >= 1,013, and the longest segment
  // payloads (1,012 bits alone, 853 with and without the filler)
  localparam int unsigned UciEdgeCount = 21;
  localparam int unsigned UciEdgeA[UciEdgeCount] = '{
      11, 12, 19, 256, 257, 359, 361, 512, 513, 768, 1012, 1013, 1280, 1537, 1706, 1707, 1012,
      1012, 1705, 1705, 1706
  };
  localparam int unsigned UciEdgeE[UciEdgeCount] = '{
      500, 40, 8192, 900, 1087, 2000, 1088, 1500, 5000, 3001, 1200, 500, 8000, 6000, 8192, 3000,
      1024, 1087, 1728, 2000, 1728
  };

  logic clk;
  logic rst_n;

  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic rec_last;
  logic use_rob;
  logic dut_rec_valid;
  record_t dut_rec;
  logic dut_rec_uci;
  logic dut_rec_last;
  logic pay_rd;
  logic pay_rd_seg;
  logic pay_rd_row;
  logic [PayloadW-1:0] pay_data;
  logic stall;
  logic [AxiAddrW-1:5] ring_base;
  logic [3:0] ring_size_log2;
  logic [RingIdxW-1:0] ring_rd;
  logic ring_reset;
  logic [RingIdxW-1:0] ring_thresh;
  logic [RingIdxW-1:0] ring_wr;
  logic busy;
  logic burst_active;
  logic stop;
  logic evt_job_done;
  logic evt_write_err;
  logic thresh;
  logic awvalid;
  logic awready;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;

  cb_out u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rec_valid_i     (dut_rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (dut_rec),
      .rec_uci_i       (dut_rec_uci),
      .rec_last_i      (dut_rec_last),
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
      .busy_o          (busy),
      .burst_active_o  (burst_active),
      .stop_i          (stop),
      .evt_job_done_o  (evt_job_done),
      .evt_write_err_o (evt_write_err),
      .thresh_o        (thresh),
      .stall_o         (stall),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_bresp_i   (bresp)
  );

  // Reorder buffer in front of the writer in the UCI phases, with made-up core results
  logic rob_free;
  logic [3:0] alloc_idx;
  logic alloc;
  logic alloc_invalid;
  logic alloc_skipped;
  logic [JobTagW-1:0] alloc_job_tag;
  logic [PairIdxW-1:0] alloc_pair_num;
  logic [CandIdxW-1:0] alloc_cand_idx;
  logic [1:0] alloc_size_idx;
  list_e alloc_list_size;
  logic [7:0] alloc_a_len;
  logic alloc_last;
  logic alloc_uci;
  logic [UciCwIdxW-1:0] alloc_cw_idx;
  logic alloc_seg;
  logic alloc_two_seg;
  logic [UciAW-1:0] alloc_uci_a;
  logic [MaxRobEntries-1:0] kill_mask;
  logic probe_hit;
  logic [NumCores-1:0] result_valid;
  logic [NumCores-1:0] result_ready;
  logic [NumCores-1:0][3:0] result_rob_idx;
  core_result_t [NumCores-1:0] result;
  logic rob_rec_valid;
  logic rob_rec_ready;
  record_t rob_rec;
  logic rob_rec_uci;
  logic rob_rec_last;
  logic rob_pending;
  logic rob_waiting;

  cb_sched_rob #(
      .NumCores  (NumCores),
      .RobEntries(RobEntries)
  ) u_rob (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .free_o           (rob_free),
      .alloc_idx_o      (alloc_idx),
      .alloc_i          (alloc),
      .alloc_invalid_i  (alloc_invalid),
      .alloc_job_tag_i  (alloc_job_tag),
      .alloc_pair_num_i (alloc_pair_num),
      .alloc_cand_idx_i (alloc_cand_idx),
      .alloc_size_idx_i (alloc_size_idx),
      .alloc_list_size_i(alloc_list_size),
      .alloc_a_len_i    (alloc_a_len),
      .alloc_last_i     (alloc_last),
      .alloc_uci_i      (alloc_uci),
      .alloc_cw_idx_i   (alloc_cw_idx),
      .alloc_seg_i      (alloc_seg),
      .alloc_two_seg_i  (alloc_two_seg),
      .alloc_uci_a_i    (alloc_uci_a),
      .alloc_skipped_i  (alloc_skipped),
      .alloc_expires_i  (1'b0),
      .alloc_expiry_i   ('0),
      .alloc_expired_i  (1'b0),
      .now_i            ('0),
      .abort_i          (1'b0),
      .abort_tag_i      ('0),
      .kill_mask_o      (kill_mask),
      .probe_tag_i      ('0),
      .probe_hit_o      (probe_hit),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_rob_idx_i (result_rob_idx),
      .result_i         (result),
      .rec_valid_o      (rob_rec_valid),
      .rec_ready_i      (rob_rec_ready),
      .rec_o            (rob_rec),
      .rec_uci_o        (rob_rec_uci),
      .rec_last_o       (rob_rec_last),
      .pay_rd_i         (pay_rd),
      .pay_rd_seg_i     (pay_rd_seg),
      .pay_rd_row_i     (pay_rd_row),
      .pay_data_o       (pay_data),
      .pending_o        (rob_pending),
      .waiting_o        (rob_waiting)
  );

  // The writer takes its records from the testbench or from the reorder buffer
  assign dut_rec_valid = use_rob ? rob_rec_valid : rec_valid;
  assign dut_rec = use_rob ? rob_rec : rec;
  assign dut_rec_uci = use_rob ? rob_rec_uci : 1'b0;
  assign dut_rec_last = use_rob ? rob_rec_last : rec_last;
  assign rob_rec_ready = use_rob && rec_ready;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Traffic settings of the running phase
  int unsigned rec_percent;
  int unsigned aw_percent;
  int unsigned w_percent;
  int unsigned read_percent;
  int unsigned b_latency_max;
  int unsigned error_percent;
  int unsigned last_percent;
  int unsigned stop_percent;
  bit irq_host;
  int unsigned records_to_send;

  // Reference state: records in ring order, for the host, the write index and the issue
  typedef struct packed {
    logic [UciMaxSlots-1:0][RecordW-1:0] slot;
    int unsigned slots;
    bit uci;
    bit last;
  } expected_t;

  expected_t expected[$];
  int unsigned ack_slots[$];
  bit ack_last[$];
  int unsigned issue_slots[$];
  bit issue_uci[$];
  int unsigned issue_left;
  bit issue_left_uci;
  logic [AxiDataW-1:0] memory[logic [AxiAddrW-5:0]];
  logic [RingIdxW-1:0] model_issue;
  logic [RingIdxW-1:0] model_wr;
  logic [RingIdxW-1:0] host_rd;
  int unsigned sent;
  int unsigned read_count;
  int unsigned pending_done;
  int unsigned pending_err;
  int unsigned bursts;
  int unsigned page_splits;
  int unsigned ring_splits;
  int unsigned errors;
  bit host_woken;
  bit stop_q;
  bit awvalid_q;
  int unsigned accepted_total;
  int unsigned issued_total;
  int unsigned uci_page_splits;
  int unsigned uci_ring_splits;
  int unsigned split_waits;
  int unsigned stall_cycles;
  int unsigned split_delay;
  bit track_ends_split;
  int unsigned next_need;
  int unsigned pre_need;
  logic [RingIdxW-1:0] pre_issue;
  int unsigned open_bursts;
  int unsigned held_cycles;
  int unsigned quiet_waits;
  int unsigned burst_log[$];

  // Write slave state
  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned beats;
    int unsigned first_record;
    bit ends_split;
  } burst_t;

  burst_t aw_queue[$];
  logic [AxiDataW-1:0] w_data_queue[$];
  bit w_last_queue[$];
  int unsigned b_due[$];
  burst_t b_burst[$];
  int unsigned beat_in_burst;
  int unsigned cycle;
  int unsigned edges_after_reset;

  function automatic logic [AxiAddrW-1:0] ring_start();
    return {ring_base, 5'd0};
  endfunction

  function automatic int unsigned ring_records();
    return 1 << ring_size_log2;
  endfunction

  function automatic record_t random_record();
    record_t value;
    for (int unsigned word = 0; word < RecordW / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  task automatic fail(input string message);
    $error("cb_out_tb: %s", message);
    errors++;
  endtask

  // Check a burst address against the ring, the 4 KB rule and the space rule
  task automatic check_address(input logic [AxiAddrW-1:0] addr, input logic [7:0] len);
    int unsigned records;
    int unsigned slot;
    logic [AxiAddrW-1:0] ring_end;
    records  = (int'(len) + 1) / 2;
    ring_end = ring_start() + AxiAddrW'(ring_records() * RecordBytes);
    if (len[0] != 1'b1 || len > 8'd15) fail($sformatf("burst length %0d", len));
    if (awsize != 3'd4 || awburst != 2'd1) fail("burst size or type");
    if (addr < ring_start() || addr + AxiAddrW'((len + 1) * 16) > ring_end) begin
      fail($sformatf("burst at %h len %0d outside the ring", addr, len));
    end
    if ((addr % 4096) + (len + 1) * 16 > 4096) fail($sformatf("burst at %h crosses 4 KB", addr));
    slot = int'((addr - ring_start()) / RecordBytes);
    if (slot != (model_issue % ring_records())) begin
      fail($sformatf("burst at slot %0d, issue index %0d", slot, model_issue));
    end
    if (RingIdxW'(model_issue - host_rd + RingIdxW'(records)) > RingIdxW'(ring_records())) begin
      fail($sformatf("burst of %0d records with issue %0d, read %0d", records, model_issue, host_rd
           ));
    end
    if ((addr % 4096) + (len + 1) * 16 == 4096 && records < 8) page_splits++;
    if (addr + AxiAddrW'((len + 1) * 16) == ring_end && records < 8) ring_splits++;
    track_issue(addr, records, ring_end);
  endtask

  // Follow the records through the bursts: a record starts only with room for all its
  // slots, and a UCI record is alone in its bursts, split only at the ring end or 4 KB
  task automatic track_issue(input logic [AxiAddrW-1:0] addr, input int unsigned records,
                             input logic [AxiAddrW-1:0] ring_end);
    int unsigned remaining;
    int unsigned taken;
    bit at_boundary;
    bit started_inside;
    started_inside = issue_left != 0;
    remaining = records;
    at_boundary = ((addr + AxiAddrW'(records * RecordBytes)) % 4096 == 0)
        || (addr + AxiAddrW'(records * RecordBytes) == ring_end);
    if (issue_left != 0 && !issue_left_uci) fail("burst starts inside a DCI record");
    while (remaining != 0) begin
      if (issue_left == 0) begin
        if (issue_slots.size() == 0) begin
          fail("burst beyond the records handed over");
          return;
        end
        issue_left = issue_slots.pop_front();
        issue_left_uci = issue_uci.pop_front();
        if (int'(RingIdxW'(model_issue + RingIdxW'(records - remaining) - host_rd)) + issue_left
            > ring_records()) begin
          fail($sformatf("record of %0d slots at issue %0d with read %0d", issue_left,
                         model_issue + RingIdxW'(records - remaining), host_rd));
        end
        if (issue_left_uci && remaining != records) fail("UCI record behind another in a burst");
      end
      taken = (issue_left < remaining) ? issue_left : remaining;
      issue_left -= taken;
      remaining -= taken;
      if (issue_left_uci && remaining != 0) fail("UCI record ahead of another in a burst");
    end
    if (issue_left != 0) begin
      if (!at_boundary) fail($sformatf("UCI burst at %h split away from ring end and 4 KB", addr));
      if ((addr + AxiAddrW'(records * RecordBytes)) % 4096 == 0) uci_page_splits++;
      else uci_ring_splits++;
    end
    track_ends_split = started_inside && issue_left_uci && (issue_left == 0);
  endtask

  // Check that no event fires in reset or in the first edges after it. A burst
  // needs a record, its address, two beats and a response, so none can be sooner.
  always @(posedge clk) begin
    string when;
    if (rst_n !== 1'b1) edges_after_reset = 0;
    when = (rst_n === 1'b1) ? $sformatf("at edge %0d after reset", edges_after_reset) : "in reset";
    if (rst_n !== 1'b1 || edges_after_reset < QuietEdges) begin
      if (evt_job_done !== 1'b0 || evt_write_err !== 1'b0) fail({"event output high ", when});
    end
    if (rst_n !== 1'b1 || edges_after_reset == 0) begin
      if (thresh !== 1'b0) fail({"thresh high ", when});
    end
    if (rst_n === 1'b1 && edges_after_reset < QuietEdges) edges_after_reset++;
  end

  // Apply reset to the block and its peers together
  task automatic apply_reset();
    rst_n = 1'b0;
    rec_valid = 1'b0;
    ring_reset = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    stop = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    ack_slots.delete();
    ack_last.delete();
    issue_slots.delete();
    issue_uci.delete();
    issue_left = 0;
    issue_left_uci = 1'b0;
    rob_reset();
    aw_queue.delete();
    w_data_queue.delete();
    w_last_queue.delete();
    b_due.delete();
    b_burst.delete();
    memory.delete();
    beat_in_burst = 0;
    model_issue = '0;
    model_wr = '0;
    host_rd = '0;
    pending_done = 0;
    pending_err = 0;
    accepted_total = 0;
    issued_total = 0;
    open_bursts = 0;
    held_cycles = 0;
    rst_n = 1'b1;
  endtask

  // Program the ring as a RING_SIZE write does
  task automatic program_ring(input logic [AxiAddrW-1:0] base, input int unsigned size_log2,
                              input int unsigned threshold);
    ring_base = base[AxiAddrW-1:5];
    ring_size_log2 = 4'(size_log2);
    ring_thresh = RingIdxW'(threshold);
    ring_reset = 1'b1;
    host_rd = '0;
    model_issue = '0;
    model_wr = '0;
    issue_left = 0;
    @(negedge clk);
    ring_reset = 1'b0;
  endtask

  // Read the record at the host read index and compare it
  task automatic host_read();
    logic [AxiAddrW-1:0] addr;
    logic [RecordW-1:0] got;
    int unsigned slots;
    if (expected.size() == 0) begin
      fail("host reads a record that was never sent");
      host_rd++;
      read_count++;
      return;
    end
    slots = expected[0].slots;
    if (int'(RingIdxW'(ring_wr - host_rd)) < slots) begin
      fail($sformatf("write index %0d inside the %0d-slot record at %0d", ring_wr, slots, host_rd));
    end
    for (int unsigned slot = 0; slot < slots; slot++) begin
      addr = ring_start() + AxiAddrW'(((host_rd + RingIdxW'(slot)) % ring_records()) * RecordBytes);
      got  = {memory[addr[AxiAddrW-1:4]+1], memory[addr[AxiAddrW-1:4]]};
      if (got !== expected[0].slot[slot]) begin
        fail($sformatf("record %0d slot %0d at %h differs", read_count, slot, addr));
        if (expected[0].uci) begin
          $display("cb_out_tb:   got      %h", got);
          $display("cb_out_tb:   expected %h", expected[0].slot[slot]);
        end
      end
    end
    void'(expected.pop_front());
    host_rd += RingIdxW'(slots);
    read_count++;
    if (ring_wr == host_rd) host_woken = 1'b0;
  endtask

  // Pairs waiting for a reorder entry, and results waiting for a core
  typedef struct packed {
    bit uci;
    bit invalid;
    bit skipped;
    bit last;
    logic [JobTagW-1:0] job_tag;
    logic [PairIdxW-1:0] pair_num;
    logic [CandIdxW-1:0] cand_idx;
    logic [1:0] size_idx;
    list_e list_size;
    logic [7:0] a_len;
    logic [UciCwIdxW-1:0] cw_idx;
    bit seg;
    bit two_seg;
    logic [UciAW-1:0] uci_a;
    core_result_t result;
    // Payload bits 512 to 1,023 of a segment above 512 bits, handed over as a second beat
    bit two_beat;
    logic [PayloadW-1:0] payload_high;
  } pair_t;

  typedef struct packed {
    logic [3:0] rob_idx;
    core_result_t result;
    bit two_beat;
    logic [PayloadW-1:0] payload_high;
  } work_t;

  pair_t pairs[$];
  work_t work[$];
  int unsigned alloc_percent;
  int unsigned core_percent;
  bit [NumCores-1:0] core_busy;
  bit [NumCores-1:0] second_owed;
  core_result_t second_beat[NumCores];
  int unsigned two_beat_results;
  int unsigned two_beat_filler_records;
  int unsigned uci_records;
  int unsigned two_seg_records;
  int unsigned filler_records;
  int unsigned payload_slot_seen[UciMaxSlots];
  int unsigned mixed_status_records;
  int unsigned refused_results;

  // Slots that the next record needs before its first burst, 0 once it has started
  function automatic int unsigned record_need();
    if (issue_left != 0) return 0;
    if (issue_slots.size() != 0) return issue_slots[0];
    if (!use_rob && rec_valid) return 1;
    return 0;
  endfunction

  task automatic rob_reset();
    pairs.delete();
    work.delete();
    core_busy = '0;
    second_owed = '0;
    alloc = 1'b0;
    result_valid = '0;
  endtask

  // Offer the next pair to the reorder buffer and results from idle cores
  task automatic rob_drive();
    alloc = 1'b0;
    if (pairs.size() != 0 && rob_free && $urandom_range(99) < alloc_percent) begin
      alloc = 1'b1;
      alloc_invalid = pairs[0].invalid;
      alloc_skipped = pairs[0].skipped;
      alloc_job_tag = pairs[0].job_tag;
      alloc_pair_num = pairs[0].pair_num;
      alloc_cand_idx = pairs[0].cand_idx;
      alloc_size_idx = pairs[0].size_idx;
      alloc_list_size = pairs[0].list_size;
      alloc_a_len = pairs[0].a_len;
      alloc_last = pairs[0].last;
      alloc_uci = pairs[0].uci;
      alloc_cw_idx = pairs[0].cw_idx;
      alloc_seg = pairs[0].seg;
      alloc_two_seg = pairs[0].two_seg;
      alloc_uci_a = pairs[0].uci_a;
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (second_owed[core]) begin
        result[core] = second_beat[core];
      end else if (!core_busy[core] && work.size() != 0 && $urandom_range(99) < core_percent) begin
        int unsigned pick;
        pick = $urandom_range(work.size() - 1);
        core_busy[core] = 1'b1;
        result_rob_idx[core] = work[pick].rob_idx;
        result[core] = work[pick].result;
        result[core].pay_more = work[pick].two_beat;
        second_beat[core] = work[pick].result;
        second_beat[core].pay_second = 1'b1;
        second_beat[core].payload = work[pick].payload_high;
        work.delete(pick);
      end
      result_valid[core] = core_busy[core];
    end
  endtask

  // Account allocations and result hand-overs of this edge
  task automatic rob_sample();
    if (alloc) begin
      if (!pairs[0].invalid && !pairs[0].skipped) begin
        work_t item;
        item.rob_idx = alloc_idx;
        item.result = pairs[0].result;
        item.two_beat = pairs[0].two_beat;
        item.payload_high = pairs[0].payload_high;
        work.push_back(item);
      end
      void'(pairs.pop_front());
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (second_owed[core] && !(result_valid[core] && result_ready[core])) begin
        fail($sformatf("second beat of core %0d not taken in the cycle after the first", core));
      end
      if (result_valid[core] && result_ready[core] && result[core].pay_more) begin
        second_owed[core] = 1'b1;
      end else if (result_valid[core] && result_ready[core]) begin
        if (second_owed[core]) two_beat_results++;
        second_owed[core] = 1'b0;
        core_busy[core] = 1'b0;
      end
      if (result_valid[core] && !result_ready[core]) refused_results++;
    end
  endtask

  function automatic core_result_t random_result(input status_e status);
    core_result_t value;
    value = '0;
    value.status = status;
    value.rnti_idx = RntiIdxNone;
    value.rnti_value = 16'($urandom);
    value.metric = 16'($urandom);
    value.cycles = 12'($urandom);
    value.set = 4'($urandom);
    value.generation = 16'($urandom);
    for (int unsigned word = 0; word < PayloadW / 32; word++) begin
      value.payload[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Queue a downlink job of random pairs, its records built from context and result
  task automatic add_dci_job(input int unsigned count);
    logic [JobTagW-1:0] tag;
    list_e list_size;
    tag = 16'($urandom);
    list_size = list_e'($urandom_range(3, 1));
    for (int unsigned pair = 0; pair < count; pair++) begin
      pair_t item;
      expected_t record;
      record_t value;
      int unsigned kind;
      item = '0;
      kind = $urandom_range(9);
      item.invalid = kind == 0;
      item.skipped = kind == 1;
      item.last = pair + 1 == count;
      item.job_tag = tag;
      item.pair_num = 8'(pair);
      item.cand_idx = 8'($urandom);
      item.size_idx = 2'($urandom);
      item.list_size = list_size;
      item.a_len = 8'($urandom_range(140, 12));
      item.result = random_result(($urandom_range(1) == 0) ? STATUS_OK : STATUS_CRC_FAIL);
      pairs.push_back(item);

      value = '0;
      value.job_tag = tag;
      value.pair_num = item.pair_num;
      value.cand_idx = item.cand_idx;
      value.size_idx = item.size_idx;
      value.list_size = list_size;
      value.rnti_idx = RntiIdxNone;
      if (item.invalid || item.skipped) begin
        value.status = item.invalid ? STATUS_INVALID : STATUS_SKIPPED;
      end else begin
        value.status = item.result.status;
        value.rnti_idx = item.result.rnti_idx;
        value.rnti_value = item.result.rnti_value;
        value.metric = item.result.metric;
        value.cycles = item.result.cycles;
        value.set = item.result.set;
        value.generation = item.result.generation;
        value.a_len = item.a_len;
        value.payload = item.result.payload[MaxA-1:0];
      end
      record = '0;
      record.slot[0] = value;
      record.slots = 1;
      record.last = item.last;
      push_record(record);
    end
  endtask

  task automatic push_record(input expected_t record);
    expected.push_back(record);
    ack_slots.push_back(record.slots);
    ack_last.push_back(record.last);
    issue_slots.push_back(record.slots);
    issue_uci.push_back(record.uci);
  endtask

  // Segment statuses of a codeword: both decoded, both invalid, or a job end
  typedef enum int unsigned {
    ENDING_DECODED,
    ENDING_INVALID,
    ENDING_NO_TABLE,
    ENDING_ABORTED,
    ENDING_SKIPPED,
    ENDING_ALL_SKIPPED
  } ending_e;

  function automatic status_e segment_status(input ending_e ending, input int unsigned seg);
    unique case (ending)
      ENDING_INVALID: return STATUS_INVALID;
      ENDING_NO_TABLE: return (seg == 0) ? STATUS_NO_TABLE : STATUS_OK;
      ENDING_ABORTED: return (seg == 0) ? STATUS_OK : STATUS_ABORTED;
      ENDING_SKIPPED: return (seg == 0) ? STATUS_ABORTED : STATUS_SKIPPED;
      ENDING_ALL_SKIPPED: return STATUS_SKIPPED;
      default: return ($urandom_range(3) == 0) ? STATUS_CRC_FAIL : STATUS_OK;
    endcase
  endfunction

  // Queue a UCI job: A and E of each codeword from the lists, the expected records from
  // the model's assembly of the made-up segment results
  task automatic add_uci_job(input int unsigned a_list[$], input int unsigned e_list[$],
                             input ending_e ending_list[$]);
    logic [JobTagW-1:0] tag;
    list_e list_size;
    int unsigned count;
    int unsigned pair_num;
    tag = 16'($urandom);
    list_size = list_e'($urandom_range(3, 1));
    count = a_list.size();
    out_uci_job(int'({1'b1, 5'd0, list_size, 8'd0, tag}), int'(count));
    for (int unsigned c = 0; c < count; c++) begin
      out_uci_codeword(int'(c), int'(e_list[c] << 16), int'(a_list[c]));
    end
    pair_num = 0;
    for (int unsigned c = 0; c < count; c++) begin
      int unsigned a;
      int unsigned segments;
      int unsigned seg_a;
      int slots;
      expected_t record;
      status_e status[2];
      core_result_t seg_result[2];
      logic [PayloadW-1:0] seg_high[2];
      a = a_list[c];
      segments = (a >= 1013 || (a >= 360 && e_list[c] >= 1088)) ? 2 : 1;
      seg_a = (a + segments - 1) / segments;
      for (int unsigned seg = 0; seg < segments; seg++) begin
        pair_t item;
        status[seg] = segment_status(ending_list[c], seg);
        if (segments == 1 && ending_list[c] == ENDING_ABORTED) status[seg] = STATUS_ABORTED;
        if (segments == 1 && ending_list[c] == ENDING_SKIPPED) status[seg] = STATUS_SKIPPED;
        seg_result[seg] = random_result(status[seg]);
        for (int unsigned word = 0; word < PayloadW / 32; word++) begin
          seg_high[seg][word*32+:32] = $urandom;
        end
        item = '0;
        item.uci = 1'b1;
        item.invalid = status[seg] == STATUS_INVALID;
        item.skipped = status[seg] == STATUS_SKIPPED;
        item.last = (c + 1 == count) && (seg + 1 == segments);
        item.job_tag = tag;
        item.pair_num = 8'(pair_num);
        item.list_size = list_size;
        item.cw_idx = 7'(c);
        item.seg = seg == 1;
        item.two_seg = segments == 2;
        item.uci_a = 11'(a);
        item.result = seg_result[seg];
        item.two_beat = (status[seg] inside {STATUS_OK, STATUS_CRC_FAIL}) && (seg_a > PayloadW);
        item.payload_high = seg_high[seg];
        pairs.push_back(item);
        pair_num++;

        // Give the model what the record will carry: the reorder buffer's own
        // result for an invalid or skipped pair, else the core's, with the second beat's bits
        // only where the core sends one
        if (item.invalid || item.skipped) seg_result[seg] = '0;
        if (!item.two_beat) seg_high[seg] = '0;
        out_uci_segment(int'(seg), int'(status[seg]), int'(seg_result[seg].set),
                        int'(seg_result[seg].metric), int'(seg_result[seg].generation));
        for (int unsigned word = 0; word < PayloadW / 32; word++) begin
          out_uci_payload(int'(seg), int'(word), int'(seg_result[seg].payload[word*32+:32]));
          out_uci_payload(int'(seg), int'(word + PayloadW / 32), int'(seg_high[seg][word*32+:32]));
        end
      end
      slots = out_uci_assemble(int'(c));
      if (slots < 1 || slots > UciMaxSlots) begin
        fail($sformatf("model gives %0d slots for A = %0d", slots, a));
        slots = 1;
      end
      record = '0;
      for (int unsigned word = 0; word < UciMaxSlots * RecordW / 32; word++) begin
        record.slot[word/8][(word%8)*32+:32] = out_uci_record_word(int'(word));
      end

      // Add the decoder cycles, which the model leaves to the reorder buffer
      for (int unsigned seg = 0; seg < segments; seg++) begin
        if (status[seg] inside {STATUS_OK, STATUS_CRC_FAIL, STATUS_ABORTED}) begin
          record.slot[0][64+64*seg+8+:CyclesW] = seg_result[seg].cycles;
        end
      end
      record.slots = slots;
      record.uci = 1'b1;
      record.last = c + 1 == count;
      push_record(record);
      uci_records++;
      if (segments == 2) two_seg_records++;
      if (segments == 2 && a % 2 == 1 && slots > 1) filler_records++;
      if (segments == 2 && a % 2 == 1 && seg_a > PayloadW
          && (status[0] inside {STATUS_OK, STATUS_CRC_FAIL})) begin
        two_beat_filler_records++;
      end
      payload_slot_seen[slots-1]++;
      if (segments == 2 && status[0] != status[1]) mixed_status_records++;
    end
  endtask

  // Drive inputs for the next cycle
  task automatic drive();
    if (use_rob) begin
      rob_drive();
    end else if (!rec_valid || rec_ready) begin
      rec_valid = 1'b0;
      if (sent < records_to_send && $urandom_range(99) < rec_percent) begin
        rec_valid = 1'b1;
        rec = random_record();
        rec_last = (sent + 1 == records_to_send) || ($urandom_range(99) < last_percent);
      end
    end
    awready = $urandom_range(99) < aw_percent;
    wready = $urandom_range(99) < w_percent;
    stop = $urandom_range(99) < stop_percent;
    bvalid = 1'b0;
    bresp = 2'b00;
    if (b_due.size() != 0 && cycle >= b_due[0]) begin
      bvalid = 1'b1;
      bresp  = ($urandom_range(99) < error_percent) ? 2'b10 : 2'b00;
    end
    next_need = record_need();

    // Read one record per cycle at most, only when woken if interrupt driven
    if ((ring_wr != host_rd) && $urandom_range(
            99
        ) < read_percent && (!irq_host || host_woken)) begin
      host_read();
    end
    ring_rd = host_rd;
  endtask

  // Account the transfers of this edge
  task automatic sample ();
    int unsigned lasts;
    int free_entries;
    int unsigned need;
    uci_header_t header;
    bit window;

    // Compare the burst window with the write traffic: open from the first cycle of an
    // address to the response of its burst
    window = awvalid || (open_bursts != 0);
    if (burst_active !== window) begin
      fail($sformatf("burst_active %b, expected %b with %0d bursts open", burst_active, window,
                     open_bursts));
    end
    if (!window && accepted_total != issued_total) quiet_waits++;

    if (use_rob) rob_sample();

    if (dut_rec_valid && rec_ready) begin
      if (!use_rob) begin
        expected_t record;
        record = '0;
        record.slot[0] = rec;
        record.slots = 1;
        record.last = rec_last;
        expected.push_back(record);
        ack_slots.push_back(1);
        ack_last.push_back(rec_last);
        issue_slots.push_back(1);
        issue_uci.push_back(1'b0);
        sent++;
      end
      header = uci_header_t'(dut_rec);
      accepted_total += dut_rec_uci ? int'(header.slots) : 1;
    end

    // Flag a handed-over record that waits while the ring has room for it
    free_entries = int'(ring_records()) - int'(RingIdxW'(model_issue - host_rd));
    need = (issue_left != 0) ? 0 : ((issue_slots.size() != 0) ? issue_slots[0] : 1);
    if (!awvalid && open_bursts == 0 && accepted_total != issued_total && !stop &&
        free_entries >= int'(need)) begin
      held_cycles++;
      if (held_cycles == HoldLimit) begin
        fail($sformatf(
             "%0d records held back for %0d cycles with %0d free entries",
             accepted_total - issued_total,
             HoldLimit,
             free_entries
             ));
      end
    end else begin
      held_cycles = 0;
    end

    if (awvalid && awready) begin
      burst_t burst;
      check_address(awaddr, awlen);
      burst.ends_split = track_ends_split;
      burst.addr = awaddr;
      burst.beats = awlen + 1;
      burst.first_record = model_issue;
      aw_queue.push_back(burst);
      model_issue += RingIdxW'(burst.beats / 2);
      bursts++;
      issued_total += burst.beats / 2;
      open_bursts++;
      burst_log.push_back(burst.beats / 2);
    end

    if (wvalid && wready) begin
      if (wstrb !== '1) fail("write strobes not all ones");
      w_data_queue.push_back(wdata);
      w_last_queue.push_back(wlast);
    end

    // Store data beats once their address is known
    while (aw_queue.size() != 0 && w_data_queue.size() != 0) begin
      logic [AxiAddrW-1:0] addr;
      addr = aw_queue[0].addr + AxiAddrW'(beat_in_burst * 16);
      memory[addr[AxiAddrW-1:4]] = w_data_queue.pop_front();
      if (w_last_queue.pop_front() != (beat_in_burst + 1 == aw_queue[0].beats)) begin
        fail("wlast misplaced");
      end
      beat_in_burst++;
      if (beat_in_burst == aw_queue[0].beats) begin
        if (aw_queue[0].ends_split && split_delay != 0) b_due.push_back(cycle + split_delay);
        else b_due.push_back(cycle + $urandom_range(b_latency_max));
        b_burst.push_back(aw_queue.pop_front());
        beat_in_burst = 0;
      end
    end

    if (bvalid && bready) begin
      logic [RingIdxW-1:0] burst_end;
      burst_end = RingIdxW'(b_burst[0].first_record + b_burst[0].beats / 2);
      lasts = 0;

      // Move the write index over every record whose last slot this burst holds
      while (ack_slots.size() != 0 && int'(RingIdxW'(burst_end - model_wr)) >= ack_slots[0]
             && int'(RingIdxW'(burst_end - model_wr)) <= UciMaxSlots) begin
        model_wr += RingIdxW'(ack_slots.pop_front());
        if (ack_last.pop_front()) lasts++;
      end
      if (lasts > 1) fail("one response covers two job ends");
      pending_done += lasts;
      if (bresp != 2'b00) pending_err++;
      open_bursts--;
      void'(b_due.pop_front());
      void'(b_burst.pop_front());
    end else if (bvalid && !bready) begin
      fail("response offered with no burst outstanding in the block");
    end
    if (awvalid && !awvalid_q && stop_q) fail("burst started while stopped");
    stop_q = stop;
    awvalid_q = awvalid;
  endtask

  // Check outputs that follow the transfers of the previous edge
  task automatic check_outputs(input logic [RingIdxW-1:0] prev_wr,
                               input logic [RingIdxW-1:0] prev_rd,
                               input logic [RingIdxW-1:0] prev_thresh);
    bit expected_thresh;
    int pre_free;
    if (ring_wr !== model_wr) fail($sformatf("ring_wr %0d, expected %0d", ring_wr, model_wr));
    pre_free = int'(ring_records()) - int'(RingIdxW'(pre_issue - prev_rd));
    if (stall === 1'b1) begin
      stall_cycles++;
      if (pre_need == 0 || int'(pre_need) <= pre_free) begin
        fail($sformatf("ring stall with %0d free slots for a record of %0d", pre_free, pre_need));
      end
    end else if (stall !== 1'b0) begin
      fail("ring stall unknown");
    end
    if (issue_left != 0 || (b_burst.size() != 0 && b_burst[0].ends_split)) split_waits++;
    expected_thresh = (prev_thresh != 0) && (RingIdxW'(prev_wr - prev_rd) >= prev_thresh);
    if (thresh !== expected_thresh)
      fail($sformatf("thresh %b, expected %b", thresh, expected_thresh));
    if (evt_job_done) begin
      if (pending_done == 0) fail("job-done event without a job end");
      else pending_done--;
      if (irq_host) host_woken = 1'b1;
    end
    if (evt_write_err) begin
      if (pending_err == 0) fail("write-error event without an error response");
      else pending_err--;
    end
    if (irq_host && (thresh || stall)) host_woken = 1'b1;
  endtask

  // Drive, sample and check one cycle
  task automatic step();
    logic [RingIdxW-1:0] prev_wr;
    logic [RingIdxW-1:0] prev_rd;
    logic [RingIdxW-1:0] prev_thresh;
    drive();
    prev_wr = ring_wr;
    prev_rd = ring_rd;
    prev_thresh = ring_thresh;
    pre_issue = model_issue;
    pre_need = next_need;
    @(posedge clk);
    sample ();
    @(negedge clk);
    cycle++;
    check_outputs(prev_wr, prev_rd, prev_thresh);
  endtask

  // Run traffic until every record has been read
  task automatic run_phase(input string name, input int unsigned records);
    int unsigned start_cycle;
    int unsigned start_bursts;
    $display("cb_out_tb: phase %s, ring of %0d at %h, %0d records", name, ring_records(),
             ring_start(), records);
    sent = 0;
    read_count = 0;
    records_to_send = records;
    host_woken = 1'b0;
    start_cycle = cycle;
    start_bursts = bursts;
    while (read_count < records || busy || pending_done != 0 || pending_err != 0
           || (use_rob && (rob_pending || pairs.size() != 0))) begin
      step();
      if (cycle - start_cycle > MaxCycles) begin
        $fatal(1, "cb_out_tb: FAIL, phase %s hangs with %0d of %0d records read, %0d errors before",
               name, read_count, records, errors);
      end
    end
    rec_valid = 1'b0;
    stop = 1'b0;
    $display("cb_out_tb: phase %s done in %0d cycles, %0d bursts", name, cycle - start_cycle,
             bursts - start_bursts);
  endtask

  // Drive one cycle of the ring-space case: records up to a limit, a held or
  // free write response and a host that reads only when woken
  task automatic space_cycle(input int unsigned offer_limit, input bit hold_response);
    logic [RingIdxW-1:0] prev_wr;
    logic [RingIdxW-1:0] prev_rd;
    logic [RingIdxW-1:0] prev_thresh;
    if (!rec_valid || rec_ready) begin
      rec_valid = 1'b0;
      if (sent < offer_limit) begin
        rec_valid = 1'b1;
        rec = random_record();
        rec_last = sent + 1 == records_to_send;
      end
    end
    awready = 1'b1;
    wready = 1'b1;
    stop = 1'b0;
    bvalid = !hold_response && (b_due.size() != 0);
    bresp = 2'b00;
    next_need = record_need();
    if (host_woken && (ring_wr != host_rd)) host_read();
    ring_rd = host_rd;
    prev_wr = ring_wr;
    prev_rd = ring_rd;
    prev_thresh = ring_thresh;
    pre_issue = model_issue;
    pre_need = next_need;
    @(posedge clk);
    sample ();
    @(negedge clk);
    cycle++;
    check_outputs(prev_wr, prev_rd, prev_thresh);
  endtask

  // Ring of 16 with threshold 12 and nine records unread: the next eight ready
  // records must leave as a burst of seven, or no interrupt ever comes
  task automatic run_space_case();
    int unsigned steps;
    int unsigned expected_bursts[4] = '{1, 8, 7, 1};
    $display("cb_out_tb: phase ring space, ring of 16, threshold 12");
    program_ring(40'h00_0004_0000, 4, 12);
    sent = 0;
    read_count = 0;
    records_to_send = 17;
    host_woken = 1'b0;
    irq_host = 1'b1;
    burst_log.delete();

    // Send the first record alone
    steps = 0;
    while (open_bursts == 0 && steps < 50) begin
      space_cycle(1, 1'b1);
      steps++;
    end

    // Let eight more collect behind its held response
    steps = 0;
    while (sent < 9 && steps < 50) begin
      space_cycle(9, 1'b1);
      steps++;
    end
    repeat (4) space_cycle(9, 1'b1);
    steps = 0;
    while (burst_log.size() < 2 && steps < 50) begin
      space_cycle(9, 1'b0);
      steps++;
    end

    // Offer eight more while the burst of eight waits for its response
    steps = 0;
    while ((sent < 17 || b_due.size() == 0) && steps < 80) begin
      space_cycle(17, 1'b1);
      steps++;
    end
    repeat (4) space_cycle(17, 1'b1);
    $display("cb_out_tb: %0d records issued, %0d unread, responses released", issued_total,
             int'(RingIdxW'(model_issue - host_rd)));

    // Release the responses and let the host read when woken
    steps = 0;
    while ((read_count < records_to_send || busy || pending_done != 0) && steps < 400) begin
      space_cycle(17, 1'b0);
      steps++;
    end
    if (read_count < records_to_send) begin
      fail($sformatf(
           "ring-space case hangs with %0d of %0d records read, %0d unread",
           read_count,
           records_to_send,
           int'(RingIdxW'(ring_wr - host_rd))
           ));
    end
    if (burst_log.size() != 4) begin
      fail($sformatf("ring-space case made %0d bursts, expected 4", burst_log.size()));
    end
    for (int unsigned index = 0; index < burst_log.size() && index < 4; index++) begin
      if (burst_log[index] != expected_bursts[index]) begin
        fail($sformatf(
             "ring-space burst %0d has %0d records, expected %0d",
             index,
             burst_log[index],
             expected_bursts[index]
             ));
      end
    end
    rec_valid = 1'b0;
    irq_host  = 1'b0;
    begin
      string sizes;
      sizes = "";
      foreach (burst_log[index]) sizes = {sizes, $sformatf(" %0d", burst_log[index])};
      $display("cb_out_tb: phase ring space done, bursts of%s records", sizes);
    end
  endtask

  // Hold stop from the first burst on: that burst ends at its response and no other starts,
  // while the records behind it wait in the writer
  task automatic run_quiesce_case();
    int unsigned steps;
    int unsigned first_waits;
    $display("cb_out_tb: phase quiesce, ring of 16, stop from the first burst");
    program_ring(40'h00_0006_0000, 4, 0);
    set_traffic(100, 80, 80, 100, 10, 0, 0);
    sent = 0;
    read_count = 0;
    records_to_send = 12;
    host_woken = 1'b0;
    first_waits = quiet_waits;

    // Start the first burst
    steps = 0;
    while (!awvalid && open_bursts == 0 && steps < 100) begin
      step();
      steps++;
    end
    if (!awvalid && open_bursts == 0) fail("quiesce case starts no burst");

    // Stop and let the open burst finish
    stop_percent = 100;
    repeat (100) step();
    if (awvalid || open_bursts != 0) fail("burst still open after 100 stopped cycles");
    if (accepted_total == issued_total) fail("no record waits in the writer under stop");
    if (busy !== 1'b1) fail("busy low while records wait in the writer");
    $display("cb_out_tb: quiesced with %0d records waiting, %0d cycles without a burst",
             accepted_total - issued_total, quiet_waits - first_waits);

    // Release stop and drain
    stop_percent = 0;
    steps = 0;
    while ((read_count < records_to_send || busy || pending_done != 0) && steps < 2000) begin
      step();
      steps++;
    end
    if (read_count < records_to_send) begin
      fail($sformatf("quiesce case drains %0d of %0d records", read_count, records_to_send));
    end
    rec_valid = 1'b0;
    stop = 1'b0;
    $display("cb_out_tb: phase quiesce done");
  endtask

  task automatic set_traffic(input int unsigned rec_p, input int unsigned aw_p,
                             input int unsigned w_p, input int unsigned read_p,
                             input int unsigned b_max, input int unsigned error_p,
                             input int unsigned last_p);
    rec_percent = rec_p;
    aw_percent = aw_p;
    w_percent = w_p;
    read_percent = read_p;
    b_latency_max = b_max;
    error_percent = error_p;
    last_percent = last_p;
    stop_percent = 0;
    irq_host = 1'b0;
  endtask

  // Run a phase of records through the reorder buffer
  task automatic run_rob_phase(input string name);
    int unsigned records;
    int unsigned first_stall;
    records = expected.size();
    first_stall = stall_cycles;
    run_phase(name, records);
    $display("cb_out_tb: phase %s had %0d stalled cycles", name, stall_cycles - first_stall);
  endtask

  // Codeword lists of one UCI job
  int unsigned a_list[$];
  int unsigned e_list[$];
  ending_e ending_list[$];

  task automatic add_codeword(input int unsigned a, input int unsigned e, input ending_e ending);
    a_list.push_back(a);
    e_list.push_back(e);
    ending_list.push_back(ending);
  endtask

  task automatic flush_uci_job();
    add_uci_job(a_list, e_list, ending_list);
    a_list.delete();
    e_list.delete();
    ending_list.delete();
  endtask

  task automatic run_uci_phases();
    int unsigned mark;
    use_rob = 1'b1;
    alloc_percent = 70;
    core_percent = 40;

    // Every payload slot count, one and two segments, odd A with the filler, and
    // A out of range, with downlink jobs around them
    program_ring(40'h00_0003_0F00, 7, 0);
    set_traffic(0, 70, 70, 60, 20, 5, 0);
    add_dci_job(3);
    foreach (UciEdgeA[index]) add_codeword(UciEdgeA[index], UciEdgeE[index], ENDING_DECODED);
    flush_uci_job();
    add_dci_job(1);
    for (int unsigned c = 0; c < 24; c++) begin
      add_codeword($urandom_range(UciMaxA, UciMinA), $urandom_range(UciMaxE, UciMinE),
                   ending_e'($urandom_range(2)));
    end
    flush_uci_job();
    for (int unsigned c = 0; c < 12; c++) begin
      add_codeword($urandom_range(UciMaxA, 1013), $urandom_range(UciMaxE, UciMinE),
                   (c < 8) ? ENDING_DECODED : ((c == 8) ? ENDING_ABORTED : ((c == 9) ? ENDING_SKIPPED
                   : ENDING_ALL_SKIPPED)));
    end
    flush_uci_job();
    add_dci_job(9);
    run_rob_phase("uci mix");

    // Ring of 16 slots, threshold 16, records of 3 slots: the sixth record finds one
    // free slot with 15 unread, so only the ring-stall cause wakes the host
    program_ring(40'h00_0000_2000, 4, 16);
    set_traffic(0, 100, 100, 100, 4, 0, 0);
    irq_host = 1'b1;
    mark = stall_cycles;
    for (int unsigned c = 0; c < 12; c++) begin
      add_codeword($urandom_range(359, 257), $urandom_range(1000, 400), ENDING_DECODED);
    end
    flush_uci_job();
    run_rob_phase("uci ring stall");
    if (stall_cycles == mark) fail("no ring stall with 3-slot records in a 16-slot ring");
    irq_host = 1'b0;

    // Records split at the ring end and at a 4 KB boundary, the response of each
    // record's last burst delayed, the write index checked every cycle
    program_ring(40'h00_0005_0F00, 5, 0);
    set_traffic(0, 90, 90, 70, 3, 0, 0);
    split_delay = 40;
    mark = split_waits;
    for (int unsigned c = 0; c < 30; c++) begin
      add_codeword($urandom_range(UciMaxA, 769), $urandom_range(UciMaxE, 1100), ENDING_DECODED);
    end
    flush_uci_job();
    run_rob_phase("uci split");
    split_delay = 0;
    if (uci_page_splits == 0) fail("no UCI record split at a 4 KB boundary");
    if (uci_ring_splits == 0) fail("no UCI record split at the ring end");
    if (split_waits == mark) fail("no cycle with a split record partly acknowledged");

    // Write backpressure, slow responses and stop toggling
    program_ring(40'h00_0007_1FA0, 6, 20);
    set_traffic(0, 25, 25, 40, 30, 5, 0);
    stop_percent = 20;
    for (int unsigned job = 0; job < 3; job++) begin
      for (int unsigned c = 0; c < 10; c++) begin
        add_codeword($urandom_range(UciMaxA, UciMinA), $urandom_range(UciMaxE, UciMinE),
                     ending_e'($urandom_range(3)));
      end
      flush_uci_job();
      add_dci_job($urandom_range(6, 1));
    end
    run_rob_phase("uci backpressure");
    use_rob = 1'b0;

    $display("cb_out_tb: %0d UCI records, %0d of two segments, %0d with the filler, %0d mixed",
             uci_records, two_seg_records, filler_records, mixed_status_records);
    $display("cb_out_tb: %0d UCI bursts split at 4 KB, %0d at the ring end, %0d stalled cycles",
             uci_page_splits, uci_ring_splits, stall_cycles);
    for (int unsigned slots = 1; slots <= UciMaxSlots; slots++) begin
      $display("cb_out_tb: %0d UCI records of %0d slots", payload_slot_seen[slots-1], slots);
      if (payload_slot_seen[slots-1] == 0) fail($sformatf("no UCI record of %0d slots", slots));
    end
    $display("cb_out_tb: %0d result offers waited for the payload write port", refused_results);
    if (NumCores > 1 && refused_results == 0) fail("no two UCI results offered together");
    if (filler_records == 0) fail("no two-segment record with the filler");
    $display("cb_out_tb: %0d two-beat results, %0d joins of two segments above 512 bits with the filler",
             two_beat_results, two_beat_filler_records);
    if (two_beat_results == 0) fail("no two-beat result");
    if (two_beat_filler_records == 0) fail("no join of two segments above 512 bits with the filler");
    if (mixed_status_records == 0) fail("no codeword with segments of two statuses");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    bursts = 0;
    page_splits = 0;
    ring_splits = 0;
    stop_q = 1'b0;
    awvalid_q = 1'b0;
    ring_base = '0;
    ring_size_log2 = 4'd3;
    ring_thresh = '0;
    ring_rd = '0;
    rec = '0;
    rec_last = 1'b0;
    use_rob = 1'b0;
    split_delay = 0;
    uci_records = 0;
    two_seg_records = 0;
    filler_records = 0;
    mixed_status_records = 0;
    refused_results = 0;
    two_beat_results = 0;
    two_beat_filler_records = 0;
    second_owed = '0;
    uci_page_splits = 0;
    uci_ring_splits = 0;
    split_waits = 0;
    stall_cycles = 0;
    quiet_waits = 0;
    foreach (payload_slot_seen[index]) payload_slot_seen[index] = 0;
    alloc = 1'b0;
    result_valid = '0;
    result_rob_idx = '0;
    result = '0;
    {alloc_invalid, alloc_skipped, alloc_last, alloc_uci, alloc_seg, alloc_two_seg} = '0;
    {alloc_job_tag, alloc_pair_num, alloc_cand_idx, alloc_size_idx, alloc_a_len} = '0;
    {alloc_cw_idx, alloc_uci_a} = '0;
    alloc_list_size = LIST_2;

    // Drop reset after time zero, so that registers started from random contents see the
    // falling edge of their asynchronous reset
    rst_n = 1'b1;
    #0.5;
    apply_reset();

    // Review case of the space rule
    run_space_case();

    // Small ring across a 4 KB boundary with a slow reader
    program_ring(40'h12_3456_7FC0, 3, 0);
    set_traffic(70, 60, 70, 8, 20, 10, 10);
    run_phase("slow reader", 300);

    // Larger ring, fast reader, long responses
    program_ring(40'h00_8000_0A00, 7, 0);
    set_traffic(90, 80, 90, 90, 40, 5, 3);
    run_phase("fast reader", 800);

    // Job larger than the ring, host woken by the threshold and by job done
    program_ring(40'h00_0000_1F00, 6, 40);
    set_traffic(95, 90, 90, 100, 8, 0, 0);
    irq_host = 1'b1;
    run_phase("threshold", 256);

    // Stop toggling during traffic
    program_ring(40'hFF_FFFF_F000, 4, 5);
    set_traffic(60, 70, 70, 50, 10, 10, 15);
    stop_percent = 40;
    run_phase("stop", 200);

    // Stop held with records waiting
    run_quiesce_case();

    // Reset during a burst with the slave reset too
    program_ring(40'h00_0001_0000, 5, 0);
    set_traffic(90, 50, 30, 50, 20, 0, 5);
    records_to_send = 200;
    sent = 0;
    begin
      int unsigned beats_seen;
      int unsigned start_cycle;
      beats_seen  = 0;
      start_cycle = cycle;
      while (beats_seen < 5) begin
        if (cycle - start_cycle > MaxCycles) begin
          $fatal(1, "cb_out_tb: FAIL, no five write beats before the reset");
        end
        drive();
        @(posedge clk);
        sample ();
        if (wvalid && wready) beats_seen++;
        @(negedge clk);
        cycle++;
      end
    end
    $display("cb_out_tb: reset after %0d beats of a burst", beat_in_burst);
    apply_reset();
    if (awvalid || wvalid || bready || busy || burst_active || ring_wr != 0) begin
      fail("state left after reset");
    end

    // Offer a record in the first cycle after reset
    program_ring(40'h00_0002_0000, 4, 3);
    set_traffic(100, 80, 80, 60, 10, 0, 10);
    run_phase("after reset", 120);

    $display("cb_out_tb: %0d bursts, %0d split at 4 KB, %0d split at the ring end", bursts,
             page_splits, ring_splits);
    if (page_splits == 0) fail("no burst was split at a 4 KB boundary");
    if (ring_splits == 0) fail("no burst was split at the ring end");

    run_uci_phases();
    $display("cb_out_tb: %0d cycles with records waiting and no burst open", quiet_waits);
    if (errors != 0) begin
      $fatal(1, "cb_out_tb: FAIL, %0d errors", errors);
    end
    $display("cb_out_tb: PASS");
    $finish;
  end

endmodule
