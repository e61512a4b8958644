// Live-tag and ring-page tests

  // Fill source of the live-tag test
  int live_fill = -1;
  int live_fill_tags[$];
  bit live_stream_on = 0;
  bit live_stream_running = 0;

  // Send the queued fills in job order until the test stops the source
  task automatic live_stream();
    int my_epoch = epoch;
    live_stream_running = 1;
    while ((live_stream_on || live_fill_tags.size() != 0) && epoch == my_epoch) begin
      if (live_fill_tags.size() != 0) send_fill(live_fill, live_fill_tags.pop_front(), 2);
      else @(posedge clk);
    end
    live_stream_running = 0;
  endtask

  // One-pair job on the two-unit fill: a frame in either unit, or a pair past the fill
  function automatic job_desc live_job(int index);
    job_desc desc = new_job(1 + index % 200, 1 + index % 3, 1 + index % 8, index % 8);
    desc.size_word[0] = size_word(12);
    desc.size_word[1] = size_word(23);
    case (index % 3)
      0: desc.cand.push_back(cand_word(0, 1, 4'b0001));
      1: desc.cand.push_back(cand_word(1, 1, 4'b0010));
      default: desc.cand.push_back(cand_word(2, 1, 4'b0001));
    endcase
    return desc;
  endfunction

  // Every live job tag in use behind held write responses
  task automatic test_live_tags();
    int job;
    int live;
    logic [31:0] status;
    longint unsigned settled;
    job_desc desc;
    job_desc posted[$];
    start_block(0, 40'h06_0000_0000, 6);
    live_fill = new_fill(2, 4, 10);
    place(live_fill, 0, frame(0, 12, 1, 0));
    place(live_fill, 1, frame(0, 23, 1, 0));
    live_fill_tags.delete();
    live_stream_on = 1;
    fork
      live_stream();
    join_none
    #0;

    // Post one-pair jobs whenever the queue has room, until it stays full
    note("write responses held, one-pair jobs posted while the queue has room");
    u_mem.b_hold = 1;
    settled = cycle;
    while (cycle - settled < 3000 && posted.size() < 64) begin
      reg_read(RegStatus, status);
      if (status[7]) begin
        idle_cycles(16);
        continue;
      end
      desc = live_job(posted.size());
      stage(desc);
      post(live_fill, job);
      if (job < 0) break;
      posted.push_back(desc);
      live_fill_tags.push_back(desc.fill_tag);
      settled = cycle;
    end
    live = posted.size();
    note($sformatf("%0d jobs live, the first record burst waits for its response", live));
    if (live >= 64) fail("the queue never stayed full with the write responses held");
    if (u_mem.b_pending == 0) fail("no record burst waits for its write response");
    reg_check(RegStatus, 32'h0000_04C0, 32'h0000_04F0);
    reg_check(RegRingWr, 32'h0, 32'hFFFF);
    reg_check(RegJobsDone, 32'h0, 32'hFFFF);
    reg_check(RegJobStatus, 32'(live) << 16, 32'hFFFF_0000);

    // Refuse a new tag on the full queue, with the staging write rejected first
    note("a new tag refused on the full queue");
    desc = live_job(live);
    reg_write(RegStaging + 16'h000, desc.header0(), SlvErr);
    refused_doorbell(2);

    // Free the first job's tag alone, then refuse every tag still live
    note("one write response released");
    u_mem.b_hold = 0;
    while (!(m_axi_bvalid && m_axi_bready)) @(posedge clk);
    u_mem.b_hold = 1;
    poll(RegStatus, 32'h80, 32'h0, 20000);
    reg_check(RegRingWr, 32'h1, 32'hFFFF);
    reg_check(RegJobsDone, 32'h1, 32'hFFFF);
    note($sformatf("tags of jobs 1 to %0d refused as live", live - 1));
    for (int j = 1; j < live; j++) begin
      desc = live_job(j);
      desc.tag = posted[j].tag;
      stage(desc);
      refused_doorbell(4);
    end

    // Post the first job's tag again, now free
    note($sformatf("tag %h of the written job posted again", posted[0].tag));
    desc = live_job(live);
    desc.tag = posted[0].tag;
    stage(desc);
    post(live_fill, job);
    if (job >= 0) live_fill_tags.push_back(desc.fill_tag);

    // Let every response go and check every record
    u_mem.b_hold = 0;
    live_stream_on = 0;
    wait_records(400000);
    while (live_stream_running) @(posedge clk);
    expect_min("records", records_checked, live + 1);
    expect_min("ok records", status_count[StatusOk], 2);
    expect_min("invalid records", status_count[StatusInvalid], 2);
  endtask

  // Ring of 16 records at 0x05_0000_0F00, whose slot 8 starts a 4 KB page
  localparam logic [39:0] PageRingBase = 40'h05_0000_0F00;
  localparam int unsigned PageRingLog2 = 4;
  localparam int unsigned PageSlot = 8;
  localparam int unsigned PagePairs = 160;

  // Record bursts seen while the test watches
  bit page_watch = 0;
  logic [39:0] page_burst_addr[$];
  int unsigned page_burst_records[$];

  always @(posedge clk) begin
    if (rst_n && page_watch && m_axi_awvalid && m_axi_awready) begin
      page_burst_addr.push_back(m_axi_awaddr);
      page_burst_records.push_back((int'(m_axi_awlen) + 1) / 2);
    end
  end

  // Wait until RING_WR has reached an index
  task automatic wait_ring_wr(input int unsigned upto);
    logic [31:0] wr;
    longint unsigned start = cycle;
    reg_read(RegRingWr, wr);
    while (16'(wr[15:0] - 16'(upto)) >= 16'h8000 && cycle - start < 100000) begin
      idle_cycles(8);
      reg_read(RegRingWr, wr);
    end
    if (16'(wr[15:0] - 16'(upto)) >= 16'h8000)
      fail($sformatf("RING_WR reads %0d, never reached %0d", wr[15:0], upto));
  endtask

  // Read the records up to an index from the ring, check them and write RING_RD
  task automatic page_drain(input int unsigned upto);
    logic [255:0] record;
    logic [127:0] beat;
    wait_ring_wr(upto);
    while (host_rd != 16'(upto)) begin
      longint addr;
      addr = longint'(ring_base) + 32 * longint'(host_rd % (1 << ring_log2));
      tb_mem_read(addr, beat);
      record[127:0] = beat;
      tb_mem_read(addr + 16, beat);
      record[255:128] = beat;
      check_record(record, host_rd);
      host_rd++;
    end
    mem_read_index(host_rd);
    reg_write(RegRingRd, 32'(host_rd));
  endtask

  // Bursts that meet the page start with eight records ready
  task automatic test_ring_page();
    int fill;
    int job;
    int unsigned meets = 0;
    int unsigned read_to;
    job_desc desc;
    start_block(0, PageRingBase, PageRingLog2);
    host_enable = 0;
    fill = new_fill(4, 4, 10);
    place(fill, 0, frame(0, 12, 1, 0));
    place(fill, 1, frame(0, 23, 1, 0));
    place(fill, 2, frame(0, 24, 1, 0));
    place(fill, 3, frame(0, 40, 1, 0));

    // Decoded pairs on every fourth candidate, the others invalid in three ways
    desc = new_job(90, 3);
    desc.size_word[0] = size_word(12);
    desc.size_word[1] = size_word(23);
    desc.size_word[2] = size_word(24);
    desc.size_word[3] = size_word(40);
    for (int c = 0; c < int'(PagePairs); c++) begin
      case (c % 4)
        0: desc.cand.push_back(cand_word((c / 4) % 4, 1, 1 << ((c / 4) % 4)));
        1: desc.cand.push_back(cand_word(0, 3, 4'b0001));
        2: desc.cand.push_back(cand_word(4, 1, 4'b0001));
        default: desc.cand.push_back(cand_word(0, 5, 4'b0010));
      endcase
    end
    run_job(desc, fill, 4, job);

    // The ring fills, then each step puts the stalled writer 7 down to 1 records below the page
    wait_ring_wr(1 << PageRingLog2);
    read_to = 0;
    for (int below = PageSlot - 1; below >= 1; below--) begin
      read_to += 1;
      while (read_to % (1 << PageRingLog2) != PageSlot - below) read_to++;
      page_drain(read_to);
      wait_ring_wr(read_to + (1 << PageRingLog2));
      idle_cycles(2000);

      // Free the whole ring at once, so that the next burst has eight records ready
      page_burst_addr.delete();
      page_burst_records.delete();
      page_watch = 1;
      page_drain(read_to + (1 << PageRingLog2));
      read_to += 1 << PageRingLog2;
      while (page_burst_addr.size() < 2) @(posedge clk);
      page_watch = 0;
      note($sformatf("%0d below the page: bursts of %0d and %0d records at %h and %h", below,
                     page_burst_records[0], page_burst_records[1], page_burst_addr[0],
                     page_burst_addr[1]));
      if (page_burst_addr[0] != PageRingBase + 40'(32 * (PageSlot - below)))
        fail($sformatf("burst at %h, expected the stalled slot %0d", page_burst_addr[0],
                       PageSlot - below));
      if (page_burst_records[0] == below) meets++;
    end

    // Read the rest of the job
    while (host_rd != 16'(PagePairs)) begin
      int unsigned next = host_rd + (1 << PageRingLog2);
      page_drain(next > PagePairs ? PagePairs : next);
    end
    wait_records(100000);
    expect_min("bursts ending at the page with more records ready", meets, PageSlot - 1);
    expect_min("records", records_checked, PagePairs);
    expect_min("ok records", status_count[StatusOk], 20);
  endtask
