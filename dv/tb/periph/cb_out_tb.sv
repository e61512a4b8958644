// Record writer unit test

module cb_out_tb;
  import cb_pkg::*;

  localparam int unsigned RecordBytes = RecordW / 8;
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned QuietEdges = 4;
  localparam int unsigned HoldLimit = 12;

  logic clk;
  logic rst_n;

  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic rec_last;
  logic [AxiAddrW-1:5] ring_base;
  logic [3:0] ring_size_log2;
  logic [RingIdxW-1:0] ring_rd;
  logic ring_reset;
  logic [RingIdxW-1:0] ring_thresh;
  logic [RingIdxW-1:0] ring_wr;
  logic busy;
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
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (rec),
      .rec_last_i      (rec_last),
      .ring_base_i     (ring_base),
      .ring_size_log2_i(ring_size_log2),
      .ring_rd_i       (ring_rd),
      .ring_reset_i    (ring_reset),
      .ring_thresh_i   (ring_thresh),
      .ring_wr_o       (ring_wr),
      .busy_o          (busy),
      .stop_i          (stop),
      .evt_job_done_o  (evt_job_done),
      .evt_write_err_o (evt_write_err),
      .thresh_o        (thresh),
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

  // Reference state
  record_t expected[$];
  bit expected_last[$];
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
  int unsigned open_bursts;
  int unsigned held_cycles;
  int unsigned burst_log[$];

  // Write slave state
  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned beats;
    int unsigned first_record;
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
    expected_last.delete();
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
    @(negedge clk);
    ring_reset = 1'b0;
  endtask

  // Read the record at the host read index and compare it
  task automatic host_read();
    logic [AxiAddrW-1:0] addr;
    record_t got;
    addr = ring_start() + AxiAddrW'((host_rd % ring_records()) * RecordBytes);
    got  = {memory[addr[AxiAddrW-1:4]+1], memory[addr[AxiAddrW-1:4]]};
    if (expected.size() == 0) begin
      fail("host reads a record that was never sent");
    end else begin
      if (got !== expected[0]) begin
        fail($sformatf("record %0d at %h differs", read_count, addr));
      end
      void'(expected.pop_front());
      void'(expected_last.pop_front());
    end
    host_rd++;
    read_count++;
    if (ring_wr == host_rd) host_woken = 1'b0;
  endtask

  // Drive inputs for the next cycle
  task automatic drive();
    if (!rec_valid || rec_ready) begin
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

    int unsigned free_entries;

    if (rec_valid && rec_ready) begin
      expected.push_back(rec);
      expected_last.push_back(rec_last);
      sent++;
      accepted_total++;
    end

    // Flag a buffered record that waits while the ring has a free entry
    free_entries = ring_records() - int'(RingIdxW'(model_issue - host_rd));
    if (!awvalid && open_bursts == 0 && accepted_total != issued_total && !stop &&
        free_entries > 0) begin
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
        b_due.push_back(cycle + $urandom_range(b_latency_max));
        b_burst.push_back(aw_queue.pop_front());
        beat_in_burst = 0;
      end
    end

    if (bvalid && bready) begin
      int unsigned records;
      records = b_burst[0].beats / 2;
      lasts   = 0;
      for (int unsigned index = 0; index < records; index++) begin
        int unsigned queue_pos;
        queue_pos = int'(RingIdxW'(model_wr + RingIdxW'(index) - host_rd));
        if (queue_pos < expected_last.size() && expected_last[queue_pos]) lasts++;
      end
      if (lasts > 1) fail("one response covers two job ends");
      pending_done += lasts;
      if (bresp != 2'b00) pending_err++;
      model_wr += RingIdxW'(records);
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
    if (ring_wr !== model_wr) fail($sformatf("ring_wr %0d, expected %0d", ring_wr, model_wr));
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
    if (irq_host && thresh) host_woken = 1'b1;
  endtask

  // Run traffic until every record has been read
  task automatic run_phase(input string name, input int unsigned records);
    logic [RingIdxW-1:0] prev_wr;
    logic [RingIdxW-1:0] prev_rd;
    logic [RingIdxW-1:0] prev_thresh;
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
    while (read_count < records || busy || pending_done != 0 || pending_err != 0) begin
      drive();
      prev_wr = ring_wr;
      prev_rd = ring_rd;
      prev_thresh = ring_thresh;
      @(posedge clk);
      sample ();
      @(negedge clk);
      cycle++;
      check_outputs(prev_wr, prev_rd, prev_thresh);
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
    if (host_woken && (ring_wr != host_rd)) host_read();
    ring_rd = host_rd;
    prev_wr = ring_wr;
    prev_rd = ring_rd;
    prev_thresh = ring_thresh;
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
    if (awvalid || wvalid || bready || busy || ring_wr != 0) fail("state left after reset");

    // Offer a record in the first cycle after reset
    program_ring(40'h00_0002_0000, 4, 3);
    set_traffic(100, 80, 80, 60, 10, 0, 10);
    run_phase("after reset", 120);

    $display("cb_out_tb: %0d bursts, %0d split at 4 KB, %0d split at the ring end", bursts,
             page_splits, ring_splits);
    if (page_splits == 0) fail("no burst was split at a 4 KB boundary");
    if (ring_splits == 0) fail("no burst was split at the ring end");
    if (errors != 0) begin
      $fatal(1, "cb_out_tb: FAIL, %0d errors", errors);
    end
    $display("cb_out_tb: PASS");
    $finish;
  end

endmodule
