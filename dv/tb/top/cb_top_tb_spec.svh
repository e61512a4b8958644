// Interface details at the ports

  localparam logic [39:0] SpecRingBase = 40'h06_0000_0000;
  localparam int SpecUnitTag = 8'h51;
  localparam int SpecDecodeTag = 8'h52;
  localparam int SpecClaimTag = 8'h61;
  localparam int SpecQueueTag = 8'h71;

  // Fills of the test: one noise unit, and four units with a level-4 frame of A = 40
  int spec_unit_fill;
  int spec_decode_fill;

  // Handshake cycles of a timed register write, of the host memory's write response and of
  // the first stream beat after arming
  longint unsigned spec_aw_taken = 0;
  longint unsigned spec_w_taken = 0;
  longint unsigned spec_b_taken = 0;
  longint unsigned spec_beat_taken = 0;
  bit spec_beat_armed = 0;

  // Result of the last timed write, kept here because a fork may run it
  longint unsigned spec_accepted = 0;
  longint unsigned spec_answered = 0;
  int spec_resp = 0;

  // A write is performed after the cycle in which its later half is accepted, and no later
  // than the cycle in which its own response is taken, because the response reports it. An
  // event before that window precedes the write (-1), one at its end or after follows it (1),
  // and one inside it is not placed by the ports (0).
  function automatic int spec_side(longint unsigned when);
    if (when <= spec_accepted) return -1;
    if (when >= spec_answered) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axi_bvalid && m_axi_bready) spec_b_taken <= cycle;
    if (rst_n && spec_beat_armed && s_axis_tvalid && s_axis_tready) begin
      spec_beat_taken = cycle;
      spec_beat_armed = 0;
    end
  end

  // Table read addresses
  bit spec_ar_watch = 0;
  logic [39:0] spec_ar_log[$];

  always @(posedge clk) begin
    if (rst_n && spec_ar_watch && m_axi_arvalid && m_axi_arready)
      spec_ar_log.push_back(m_axi_araddr);
  end

  // Reset release: rising edges of clk_i counted from the rise of rst_ni, the ports that must
  // stay quiet until the third, and the edge at which AW, W, AR and the stream took a transfer
  bit spec_quiet = 0;
  bit spec_counting = 0;
  int spec_edge = 0;
  int spec_taken[4];
  int spec_bresp = -1;
  int spec_rresp = -1;
  logic [31:0] spec_rdata = '0;

  function automatic bit spec_port_busy();
    return s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready || m_axi_bready
           || m_axi_rready || s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid
           || m_axi_arvalid;
  endfunction

  function automatic void spec_check_quiet(string where);
    if (spec_port_busy())
      fail($sformatf("%s: readies tready %b awready %b wready %b arready %b bready %b rready %b, valids bvalid %b rvalid %b awvalid %b wvalid %b arvalid %b",
                     where, s_axis_tready, s_axil_awready, s_axil_wready, s_axil_arready,
                     m_axi_bready, m_axi_rready, s_axil_bvalid, s_axil_rvalid, m_axi_awvalid,
                     m_axi_wvalid, m_axi_arvalid));
  endfunction

  always @(posedge clk) begin
    if (spec_counting && rst_n) begin
      spec_edge++;
      if (spec_quiet) spec_check_quiet($sformatf("sampled at edge %0d after the release", spec_edge));
      if (spec_edge == 3) spec_quiet = 0;
      if (s_axil_awvalid && s_axil_awready && spec_taken[0] == 0) spec_taken[0] = spec_edge;
      if (s_axil_wvalid && s_axil_wready && spec_taken[1] == 0) spec_taken[1] = spec_edge;
      if (s_axil_arvalid && s_axil_arready && spec_taken[2] == 0) spec_taken[2] = spec_edge;
      if (s_axis_tvalid && s_axis_tready && spec_taken[3] == 0) spec_taken[3] = spec_edge;
      if (s_axil_bvalid && s_axil_bready && spec_bresp < 0) spec_bresp = int'(s_axil_bresp);
      if (s_axil_rvalid && s_axil_rready && spec_rresp < 0) begin
        spec_rresp = int'(s_axil_rresp);
        spec_rdata = s_axil_rdata;
      end
    end else if (spec_quiet) begin
      spec_check_quiet("sampled at an edge in reset");
    end
  end

  always @(negedge clk) begin
    if (spec_quiet)
      spec_check_quiet($sformatf("between edges %0d and %0d after the release", spec_edge,
                                 spec_edge + 1));
  end

  // Pick one of two strings. A ?: of two literals pads the shorter one under Verilator.
  function automatic string spec_pick(bit choice, string chosen, string other);
    return choice ? chosen : other;
  endfunction

  // One-pair jobs: a pair whose size entry is not valid, and a level-4 decode of A = 40
  function automatic job_desc spec_invalid_job(int fill_tag);
    job_desc desc = new_job(fill_tag, 2, 1);
    desc.size_word[0] = size_word(40, 0, 0);
    desc.cand.push_back(cand_word(0, 1, 4'b0001));
    return desc;
  endfunction

  function automatic job_desc spec_decode_job(int fill_tag);
    job_desc desc = new_job(fill_tag, 2, 1);
    desc.size_word[0] = size_word(40);
    desc.cand.push_back(cand_word(0, 4, 4'b0001));
    return desc;
  endfunction

  // Register write whose AW and W are presented aw_at and w_at falling edges after the next
  // one, with the held write response of the host memory let go release_at falling edges
  // after it (never if negative). accepted is the cycle of the later half.
  task automatic timed_write(input logic [15:0] addr, input logic [31:0] data, input int aw_at,
                             input int w_at, input int release_at,
                             output longint unsigned accepted, output int resp);
    while (write_lock) @(posedge clk);
    write_lock = 1;
    @(negedge clk);
    fork
      begin
        repeat (aw_at) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr = addr;
        do @(posedge clk); while (!s_axil_awready);
        spec_aw_taken = cycle;
        @(negedge clk);
        s_axil_awvalid = 1'b0;
      end
      begin
        repeat (w_at) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata = data;
        s_axil_wstrb = 4'hF;
        do @(posedge clk); while (!s_axil_wready);
        spec_w_taken = cycle;
        @(negedge clk);
        s_axil_wvalid = 1'b0;
      end
      begin
        if (release_at >= 0) begin
          repeat (release_at) @(negedge clk);
          u_mem.b_hold = 0;
        end
      end
    join
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = int'(s_axil_bresp);
    spec_answered = cycle;
    @(negedge clk);
    s_axil_bready = 1'b0;
    write_lock = 0;
    accepted = spec_aw_taken > spec_w_taken ? spec_aw_taken : spec_w_taken;
    spec_accepted = accepted;
    spec_resp = resp;
  endtask

  // Wait until the only record burst is in and its response is held
  task automatic spec_wait_held();
    longint unsigned start = cycle;
    while (u_mem.b_pending == 0 && cycle - start < 5000) @(posedge clk);
    if (u_mem.b_pending == 0) fail("the record burst never completed");
  endtask

  // Reset dropped at an edge (0) or between edges (1), released with an edge (0), just after
  // one (1), between two (2) or just before one (3), and a transfer offered on every port from
  // edge offer_edge after the release
  task automatic spec_reset_case(input int fall_mode, input int rise_mode, input int offer_edge);
    logic [127:0] beat;
    string rises[4] = '{"with an edge", "0.1 ns after an edge", "between edges",
                        "0.1 ns before an edge"};
    string ports[4] = '{"AW", "W", "AR", "stream"};
    note($sformatf("reset dropped %s, released %s, transfers offered from edge %0d",
                   spec_pick(fall_mode == 0, "at an edge", "between edges"), rises[rise_mode],
                   offer_edge));
    epoch++;
    spec_counting = 0;
    spec_edge = 0;
    foreach (spec_taken[p]) spec_taken[p] = 0;
    spec_bresp = -1;
    spec_rresp = -1;

    // Drop the reset of the block and its peers
    if (fall_mode == 0) begin
      @(posedge clk);
      rst_n <= 1'b0;
      peer_rst_n <= 1'b0;
    end else begin
      @(negedge clk);
      rst_n = 1'b0;
      peer_rst_n = 1'b0;
    end
    quiet_drivers();
    #0.05;
    spec_quiet = 1;
    spec_check_quiet("just after rst_ni fell");
    expected.delete();
    scoreboard_reset();
    host_rd = '0;
    u_mem.host_read_valid = 0;
    u_mem.write_slot = 0;
    write_lock = 0;
    read_lock = 0;
    stream_busy = 0;
    repeat (4) @(negedge clk);

    // Release it
    case (rise_mode)
      0: begin
        @(posedge clk);
        rst_n <= 1'b1;
        peer_rst_n <= 1'b1;
      end
      1: begin
        @(posedge clk);
        #0.1;
        rst_n = 1'b1;
        peer_rst_n = 1'b1;
      end
      2: begin
        @(negedge clk);
        rst_n = 1'b1;
        peer_rst_n = 1'b1;
      end
      default: begin
        @(negedge clk);
        #(ClockPeriodNs / 2.0 - 0.1);
        rst_n = 1'b1;
        peer_rst_n = 1'b1;
      end
    endcase
    spec_counting = 1;
    tb_tbl_reset();
    tb_staging_clear();
    jobs_accepted = 0;

    // Offer a write, a read and a fill's first beat just after the chosen edge
    while (spec_edge < offer_edge) begin
      @(posedge clk);
      #0.1;
    end
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = RegRingThresh;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'd5;
    s_axil_wstrb = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = RegId;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    tb_fill_beat(spec_unit_fill, 0, 0, beat);
    s_axis_tvalid = 1'b1;
    s_axis_tdata = beat;
    s_axis_tuser = 8'(SpecUnitTag);
    s_axis_tlast = 1'b0;

    // Withdraw each offer once taken
    for (int e = 0; e < 24; e++) begin
      @(negedge clk);
      if (spec_taken[0] != 0) s_axil_awvalid = 1'b0;
      if (spec_taken[1] != 0) s_axil_wvalid = 1'b0;
      if (spec_taken[2] != 0) s_axil_arvalid = 1'b0;
      if (spec_taken[3] != 0) s_axis_tvalid = 1'b0;
      if (spec_taken[0] != 0 && spec_taken[1] != 0 && spec_taken[2] != 0 && spec_taken[3] != 0
          && spec_bresp >= 0 && spec_rresp >= 0)
        break;
    end
    quiet_drivers();

    // Edges of the handshakes
    note($sformatf("transfers taken at edges AW %0d, W %0d, AR %0d, stream %0d", spec_taken[0],
                   spec_taken[1], spec_taken[2], spec_taken[3]));
    foreach (spec_taken[p]) begin
      string port = ports[p];
      if (spec_taken[p] == 0) fail($sformatf("%s: no transfer taken within 24 cycles", port));
      else if (spec_taken[p] < 4)
        fail($sformatf("%s: transfer taken at edge %0d after the release, before the fourth",
                       port, spec_taken[p]));
      else if (offer_edge < 3 && spec_taken[p] != 4)
        fail($sformatf("%s: transfer offered from edge %0d taken at edge %0d, expected the fourth",
                       port, offer_edge, spec_taken[p]));
      else if (spec_taken[p] != spec_taken[0])
        fail($sformatf("%s: transfer taken at edge %0d, AW at edge %0d, not alike", port,
                       spec_taken[p], spec_taken[0]));
    end
    if (spec_quiet) fail("fewer than three edges counted after the release");
    spec_quiet = 0;
    spec_counting = 0;

    // Finish the fill and check the two register accesses
    for (int b = 1; b < 7; b++) begin
      @(negedge clk);
      tb_fill_beat(spec_unit_fill, 0, b, beat);
      s_axis_tvalid = 1'b1;
      s_axis_tdata = beat;
      s_axis_tuser = 8'($urandom);
      s_axis_tlast = b == 6;
      do @(posedge clk); while (!s_axis_tready);
    end
    @(negedge clk);
    quiet_drivers();
    if (spec_bresp != Okay)
      fail($sformatf("first write after the release got response %0d", spec_bresp));
    if (spec_rresp != Okay
        || (spec_rdata != 32'(tb_id_value()) && spec_rdata != 32'(tb_id_value_uci())))
      fail($sformatf("first read of ID after the release: response %0d data %h", spec_rresp,
                     spec_rdata));
    reg_check(RegRingThresh, 32'd5, 32'hFFFF);
    reg_check(RegErrDetail, 32'h0);
  endtask

  task automatic spec_reset_release();
    note("reset release: every ready low until the third edge, transfers taken from the fourth");
    reset_all();
    wait_synchronizer();
    host_enable = 0;
    spec_reset_case(0, 0, 1);
    spec_reset_case(1, 1, 1);
    spec_reset_case(0, 2, 1);
    spec_reset_case(1, 3, 1);
    spec_reset_case(1, 0, 3);
    spec_reset_case(0, 2, 3);
  endtask

  // Windows: reads get OKAY and 0, and writes to offsets that hold no word get OKAY and
  // change nothing, so the doorbell after them is accepted
  task automatic spec_staging_window();
    int job;
    logic [31:0] data;
    logic [15:0] reads[$];
    job_desc desc;
    note("staging and codeword windows: reads get OKAY and 0, writes between the words get OKAY and are ignored");
    desc = new_job(SpecDecodeTag, 3, 8);
    desc.size_word[0] = size_word(40);
    desc.size_word[1] = size_word(140);
    desc.size_word[2] = size_word(12);
    desc.size_word[3] = size_word(32, 1);
    desc.cand.push_back(cand_word(0, 4, 4'b0011));
    stage(desc);
    reg_write(RegCodeword, 32'h0040_0000);
    reg_write(RegCodeword + 16'h3FC, 32'd12);

    // Write 3 to every offset without a word, a value that breaks the job under any alias
    axil_stall = 0;
    reg_write(RegStaging + 16'h00C, 32'd3);
    for (int offset = 16'h040; offset < 16'h400; offset += 4)
      reg_write(RegStaging + 16'(offset), 32'd3);
    axil_stall = 20;
    reg_check(RegErrDetail, 32'h0, 32'(1 << ErrRefusedStaging));

    // Read both windows at words, between them and at their ends
    reads = '{16'h1000, 16'h1004, 16'h1008, 16'h100C, 16'h1010, 16'h101C, 16'h1020, 16'h103C,
              16'h1040, 16'h1200, 16'h13FC, 16'h1400, 16'h17FC, 16'h1800, 16'h1804, 16'h1A00,
              16'h1BFC};
    foreach (reads[i]) begin
      reg_read(reads[i], data, Okay);
      if (data != 0) fail($sformatf("read of window offset %h returned %h", reads[i], data));
    end
    reg_read(RegDoorbell, data, SlvErr);
    if (data != 0) fail($sformatf("read of DOORBELL returned %h", data));

    // The doorbell after the ignored writes
    send_fill(spec_decode_fill, SpecDecodeTag, 4);
    post(spec_decode_fill, job);
    reg_check(RegJobStatus, 32'h1, 32'h7);
    wait_records();
    reg_check(RegIrqStatus, 32'h0, 32'(1 << IrqDoorbellRefused));
  endtask

  // A fill longer than the slot whose tlast is inside a unit sets both error bits
  task automatic spec_long_partial();
    int fill;
    int job;
    job_desc desc;
    fill = new_fill(SLOT_UNITS + 2, 4, 10);
    place(fill, SLOT_UNITS - 4, frame(0, 40, 4, 0));
    for (int extra = 0; extra < 2; extra++) begin
      note($sformatf("fill of %0d whole units and 3 beats: OVERFLOW and PARTIAL_UNIT",
                     SLOT_UNITS + extra));
      desc = new_job(SpecDecodeTag, 3, 8);
      desc.size_word[0] = size_word(40);
      desc.cand.push_back(cand_word(SLOT_UNITS - 4, 4, 4'b0001));
      desc.cand.push_back(cand_word(SLOT_UNITS - 2, 4, 4'b0001));
      stage(desc);
      send_fill(fill, SpecDecodeTag, SLOT_UNITS + extra, 0, 3);
      post(fill, job);
      wait_records();
      reg_check(RegErrDetail, 32'(1 << ErrOverflow) | 32'(1 << ErrPartialUnit), 32'h7);
      reg_check(RegIrqStatus, 32'(1 << IrqInputError), 32'(1 << IrqInputError));
      reg_write(RegErrDetail, 32'h7);
      reg_write(RegIrqStatus, 32'(1 << IrqInputError));
    end
  endtask

  // Table loads read every burst from the address held at the TBL_LOAD write
  task automatic spec_check_bursts(input longint addr, input string what);
    bit [3:0] seen = '0;
    foreach (spec_ar_log[i]) begin
      longint offset = longint'(spec_ar_log[i]) - addr;
      if (offset < 0 || offset >= 1024 || offset % 256 != 0)
        fail($sformatf("%s: table read burst at %h, image at %h", what, spec_ar_log[i], addr));
      else seen[offset / 256] = 1'b1;
    end
    if (spec_ar_log.size() != 4 || seen != 4'hF)
      fail($sformatf("%s: %0d table read bursts covering %b, expected 4 from %h", what,
                     spec_ar_log.size(), seen, addr));
  endtask

  task automatic spec_load_address();
    longint first;
    longint second;
    int job;
    job_desc desc;
    note("table loads read from the address held when TBL_LOAD was written");
    first = place_image(image_uniform3[3]);
    second = place_image(image_ib4[9]);
    u_mem.r_delay_max = 30;
    u_mem.r_stall = 40;

    // Write the next address right after TBL_LOAD
    spec_ar_log.delete();
    spec_ar_watch = 1;
    reg_write(RegTblAddrLo, 32'(first));
    reg_write(RegTblAddrHi, 32'(first >> 32));
    reg_write(RegTblLoad, 32'd3);
    reg_write(RegTblAddrLo, 32'(second));
    reg_write(RegTblAddrHi, 32'(second >> 32));
    reg_check(RegTblStatus, 32'h1, 32'h1);
    poll(RegTblStatus, 32'h1, 32'h0, 20000);
    reg_check(RegTblStatus, 32'h0008_0002, 32'h0008_001F);
    spec_check_bursts(first, "address rewritten after TBL_LOAD");
    tb_tbl_stage(3, image_uniform3[3]);

    // Load from the registers as they stand, and rewrite them after the first burst
    spec_ar_log.delete();
    reg_write(RegTblLoad, 32'd4);
    begin
      longint unsigned start = cycle;
      while (spec_ar_log.size() == 0 && cycle - start < 2000) @(posedge clk);
    end
    reg_write(RegTblAddrLo, 32'(first));
    reg_write(RegTblAddrHi, 32'(first >> 32));
    reg_check(RegTblStatus, 32'h1, 32'h1);
    poll(RegTblStatus, 32'h1, 32'h0, 20000);
    reg_check(RegTblStatus, 32'h0010_0002, 32'h0010_001F);
    spec_check_bursts(second, "address rewritten after the first burst");
    tb_tbl_stage(4, image_ib4[9]);
    spec_ar_watch = 0;
    default_knobs();

    // Decode on both sets
    commit(16'h0018);
    check_table_registers();
    for (int set = 3; set <= 4; set++) begin
      desc = spec_decode_job(SpecDecodeTag);
      desc.force_set = 1;
      desc.forced_set = set;
      run_job(desc, spec_decode_fill, 4, job);
    end
    wait_records();
  endtask

  // With every core offline, a job of invalid pairs completes and a valid pair waits
  task automatic spec_offline_invalid();
    int job;
    int unsigned written;
    logic [31:0] core_status;
    job_desc desc;
    note("every core offline: a job of invalid pairs completes, a valid pair waits");
    reg_write(RegCoreOnline, 32'h0);
    wait_core_states(all_states(2));
    desc = new_job(SpecUnitTag, 2, 1);
    desc.size_word[0] = size_word(40, 0, 0);
    desc.size_word[1] = size_word(40);
    desc.cand.push_back(cand_word(0, 1, 4'b0001));
    desc.cand.push_back(cand_word(0, 3, 4'b0010));
    desc.cand.push_back(cand_word(0, 2, 4'b0010));
    run_job(desc, spec_unit_fill, 1, job);
    wait_records(4000);
    read_core_status(core_status);
    if (core_status[11:8] != 4'((1 << NUM_CORES) - 1))
      fail($sformatf("CORE_STATUS %h: cores came back online", core_status));

    desc = spec_decode_job(SpecDecodeTag);
    run_job(desc, spec_decode_fill, 4, job);
    written = records_written;
    idle_cycles(2000);
    if (records_written != written)
      fail($sformatf("%0d records of a valid pair written with every core offline",
                     records_written - written));
    reg_check(RegStatus, 32'h0000_0000, 32'h0000_0470);
    reg_check(RegJobsDone, 32'(jobs_accepted - 1), 32'hFFFF);

    // The waiting pair is the job's last, so its entry is free and four more fill the queue
    for (int j = 0; j < 4; j++) begin
      desc = spec_invalid_job(SpecQueueTag + j);
      stage(desc);
      post(spec_unit_fill, job);
    end
    reg_check(RegStatus, 32'h0000_00C0, 32'h0000_00F0);
    reg_write(RegCand, cand_word(0, 1, 4'b0001), SlvErr);
    refused_doorbell(2);
    reg_write(RegCoreOnline, 32'hFFFF_FFFF);
    for (int j = 0; j < 4; j++) send_fill(spec_unit_fill, SpecQueueTag + j, 1);
    wait_records();
  endtask

  // The active job holds its queue entry until every pair but its last is dispatched
  task automatic spec_queue_entry();
    int fill;
    int job;
    int pairs = 3 * NUM_CORES + 2;
    int queued[$];
    int unsigned first;
    int unsigned written_before;
    longint unsigned freed = 0;
    longint unsigned bound;
    logic [31:0] status;
    logic [255:0] last_record;
    job_desc desc;
    note($sformatf("queue of four: a decoding job of %0d pairs and three more, the fifth refused",
                   pairs));
    axil_stall = 0;
    fill = decode_fill(16);
    start_record_log();
    first = host_rd;
    written_before = records_written;
    desc = decode_job(SpecDecodeTag, 16, pairs);
    run_job(desc, fill, SLOT_UNITS, job);
    poll(RegStatus, 32'(1 << 9), 32'(1 << 9), 5000);
    reg_check(RegStatus, 32'h0000_0010, 32'h0000_00F0);

    // Three more behind it, each waiting for a fill that has not been sent
    for (int j = 0; j < 3; j++) begin
      desc = new_job(SpecQueueTag + j, 2, 1);
      desc.size_word[0] = size_word(40, 0, 0);
      desc.cand.push_back(cand_word(0, 1, 4'b0001));
      stage(desc);
      post(spec_unit_fill, job);
      queued.push_back(SpecQueueTag + j);
      reg_check(RegStatus, 32'(j + 2) << 4 | (j == 2 ? 32'h80 : 32'h0), 32'h0000_00F0);
    end
    reg_write(RegCand, cand_word(0, 1, 4'b0001), SlvErr);
    refused_doorbell(2);
    note($sformatf("fifth job refused with %0d of %0d records of the decoding job written",
                   records_written - written_before, pairs));

    // The entry is free by the dispatch of the last pair at the latest, which is at least its
    // decoder cycle count before its record's write address
    begin
      longint unsigned start = cycle;
      forever begin
        reg_read(RegStatus, status);
        if (status[6:4] != 3'd4) break;
        if (cycle - start > 20000) break;
      end
      freed = ar_cycle;
      if (status[6:4] != 3'd3)
        fail($sformatf("STATUS %h after four jobs, expected three left in the queue", status));
    end
    desc = new_job(SpecQueueTag + 3, 2, 1);
    desc.size_word[0] = size_word(40, 0, 0);
    desc.cand.push_back(cand_word(0, 1, 4'b0001));
    stage(desc);
    post(spec_unit_fill, job);
    queued.push_back(SpecQueueTag + 3);
    reg_check(RegStatus, 32'h0000_00C0, 32'h0000_00F0);
    foreach (queued[j]) send_fill(spec_unit_fill, queued[j], 1);
    wait_records();
    axil_stall = 20;
    last_record = ring_record(first + pairs - 1);
    bound = record_aw(first + pairs - 1) - longint'(last_record[107:96]) + 24;
    note($sformatf("queue entry freed at cycle %0d, last record's address at %0d after %0d decoder cycles",
                   freed, record_aw(first + pairs - 1), last_record[107:96]));
    if (record_aw(first + pairs - 1) == 0) fail("no write address seen for the last record");
    else if (freed > bound)
      fail($sformatf("queue entry freed at cycle %0d, after %0d, by which the last pair was dispatched",
                     freed, bound));
  endtask

  // Records pending from the dispatch, or the report of an invalid or skipped pair, until the
  // record's write response, with the ring registers locked over that time
  task automatic spec_ring_locked(input string where);
    reg_check(RegStatus, 32'(1 << 10), 32'(1 << 10));
    reg_write(RegRingBaseLo, 32'(ring_base) ^ 32'h0000_1000, SlvErr);
    reg_write(RegRingBaseHi, 32'(ring_base >> 32) ^ 32'h1, SlvErr);
    reg_write(RegRingSize, 32'(ring_log2 ^ 1), SlvErr);
    reg_check(RegRingBaseLo, 32'(ring_base), 32'hFFFF_FFE0);
    reg_check(RegRingBaseHi, 32'(ring_base >> 32), 32'hFF);
    reg_check(RegRingSize, 32'(ring_log2), 32'hF);
    note($sformatf("  %s: STATUS bit 10 set and the ring registers refused", where));
  endtask

  int unsigned spec_hits[int];
  int unsigned spec_stored_hits = 0;

  task automatic spec_pending_step(input int kind, input int shift);
    int job;
    int resp;
    int offset;
    int units = kind == 0 ? 4 : 1;
    int fill = kind == 0 ? spec_decode_fill : spec_unit_fill;
    longint unsigned accepted;
    logic [31:0] status;
    string names[3] = '{"decoded", "invalid", "skipped"};
    string name = names[kind];
    job_desc desc;
    desc = kind == 0 ? spec_decode_job(SpecDecodeTag) : spec_invalid_job(SpecUnitTag);
    u_mem.b_hold = 1;
    stage(desc);
    post(fill, job);

    // Queued without its fill: nothing dispatched, nothing pending
    idle_cycles(20);
    reg_check(RegStatus, 32'h0000_0010, 32'h0000_0470);
    reg_write(RegRingBaseLo, 32'(ring_base));
    if (kind == 2) abort_job(job, desc.tag, accepted);
    else send_fill(fill, desc.fill_tag, units);

    // Pending from the dispatch or report on, and whenever a core is busy
    begin
      longint unsigned start = cycle;
      forever begin
        reg_read(RegStatus, status);
        if (status[9] && !status[10])
          fail($sformatf("STATUS %h: a core busy with no record pending", status));
        if (status[10] || cycle - start > 3000) break;
      end
      if (!status[10]) fail($sformatf("%s pair: STATUS bit 10 never set", name));
    end
    spec_ring_locked($sformatf("%s pair before its record", name));
    spec_wait_held();
    spec_ring_locked($sformatf("%s pair with its write response held", name));

    // Let the response go around a ring write whose halves are three cycles apart
    timed_write(RegRingBaseLo, 32'(ring_base), 4, 7, 7 + shift, accepted, resp);
    offset = int'(longint'(spec_b_taken) - longint'(accepted));
    spec_hits[offset]++;
    note($sformatf("  %s pair: record's write response %0d cycles after the ring write's later half, ring write answered %0d cycles after it with %s",
                   name, offset, spec_answered - accepted,
                   spec_pick(resp == Okay, "OKAY", "SLVERR")));
    if (spec_side(spec_b_taken + 1) < 0 && resp != Okay)
      fail($sformatf("ring write performed after the record's write response got response %0d",
                     resp));
    if (spec_b_taken >= spec_answered && resp != SlvErr)
      fail($sformatf("ring write performed before the record's write response got response %0d",
                     resp));
    reg_check(RegStatus, 32'h0, 32'(1 << 10));
    host_drain();
    if (kind == 2) reg_write(RegOwedClear, 32'h0);
    check_aborted_irq();
    reg_write(RegIrqStatus, 32'(1 << IrqJobDone));
  endtask

  task automatic spec_pending_window();
    note("STATUS bit 10 and the ring registers from the dispatch to the write response");
    host_enable = 0;
    u_mem.b_delay_max = 0;
    spec_hits.delete();
    for (int kind = 0; kind < 3; kind++)
      for (int shift = -3; shift <= 1; shift++) spec_pending_step(kind, shift);
    foreach (spec_hits[offset])
      note($sformatf("response %0d cycles after the ring write: %0d steps", offset,
                     spec_hits[offset]));
    if (!spec_hits.exists(-1) || !spec_hits.exists(1))
      fail("the sweep put no response one cycle on each side of the ring write");
    host_enable = 1;
    default_knobs();
  endtask

  // A clearing write of JOB_DONE and WRITE_ERROR with its halves apart, and the events of a
  // held write response let go around it
  task automatic spec_w1c_step(input bit aw_first, input int shift, input bit error);
    int job;
    int resp;
    int offset;
    int side;
    longint unsigned accepted;
    logic [31:0] data;
    logic [31:0] bits = 32'(1 << IrqJobDone) | 32'(1 << IrqWriteError);
    job_desc desc = spec_invalid_job(SpecUnitTag);
    u_mem.b_hold = 1;
    u_mem.b_error = error ? 100 : 0;
    stage(desc);
    send_fill(spec_unit_fill, SpecUnitTag, 1);
    post(spec_unit_fill, job);
    spec_wait_held();
    timed_write(RegIrqStatus, bits, aw_first ? 4 : 7, aw_first ? 7 : 4, 7 + shift, accepted,
                resp);
    u_mem.b_error = 0;
    offset = int'(longint'(spec_b_taken) - longint'(accepted));
    side = spec_side(spec_b_taken + 1);
    spec_hits[offset]++;
    reg_read(RegIrqStatus, data);
    note($sformatf("  %s first, record's write response (%s) %0d cycles after the later half, clearing write answered %0d cycles after it: IRQ_STATUS %h",
                   spec_pick(aw_first, "AW", "W"), spec_pick(error, "SLVERR", "OKAY"), offset,
                   spec_answered - accepted, data & bits));
    if (resp != Okay) fail($sformatf("clearing write got response %0d", resp));
    if (side != 0 && data[IrqJobDone] != (side > 0))
      fail($sformatf("JOB_DONE reads %0d with the event %0d cycles after the later half, expected %0d",
                     data[IrqJobDone], offset + 1, side > 0));
    if (side != 0 && data[IrqWriteError] != (side > 0 && error))
      fail($sformatf("WRITE_ERROR reads %0d with the event %0d cycles after the later half, expected %0d",
                     data[IrqWriteError], offset + 1, side > 0 && error));
    reg_check(RegJobsDone, 32'(jobs_accepted), 32'hFFFF);
    reg_check(RegErrDetail, error ? 32'(1 << ErrWriteResp) : 32'h0, 32'(1 << ErrWriteResp));
    reg_write(RegIrqStatus, bits);
    reg_write(RegErrDetail, 32'(1 << ErrWriteResp));
    host_drain();
  endtask

  task automatic spec_w1c_edge();
    note("W1C: a write response in or after the cycle of the write's later half leaves its bits set");
    host_enable = 0;
    u_mem.b_delay_max = 0;
    for (int order = 0; order < 2; order++) begin
      spec_hits.delete();
      for (int shift = -3; shift <= 1; shift++)
        spec_w1c_step(order == 0, shift, (shift + order) % 2 != 0);
      if (!spec_hits.exists(-1) || !spec_hits.exists(0))
        fail($sformatf("%s first: no response put one cycle before and in the cycle of the later half",
                       spec_pick(order == 0, "AW", "W")));
    end
    host_enable = 1;
    default_knobs();
  endtask

  // OWED_CLEAR, or an expiry that evicts the oldest claim, against the first beat of that
  // claim's fill: a fill begun by the cycle in which the write is performed is dropped whole,
  // a later one stored
  task automatic spec_claim_step(input bit evict, input int beat_at);
    int job;
    int resp;
    int offset;
    int last_job;
    int side;
    int unsigned written;
    bit stored;
    string register_name = spec_pick(evict, "ABORT", "OWED_CLEAR");
    longint unsigned accepted;
    logic [15:0] last_tag;
    job_desc desc;

    // Owed claims, the one on the test's tag first
    for (int c = 0; c < (evict ? 4 : 1); c++) begin
      desc = spec_decode_job(SpecClaimTag + c);
      desc.cand[0] = cand_word(0, 2, 4'b0001);
      desc.size_word[0] = size_word(12);
      stage(desc);
      post(spec_decode_fill, job);
      abort_job(job, desc.tag, accepted);
    end
    wait_records(20000);
    reg_check(RegStatus, 32'(1 << StatusOwed), 32'(1 << StatusOwed));

    // A queued job whose expiry needs a fifth claim
    if (evict) begin
      desc = spec_invalid_job(SpecClaimTag + 4);
      stage(desc);
      post(spec_unit_fill, last_job);
      last_tag = 16'(desc.tag);
      mark_may_end(last_job);
    end

    // The write and the fill's first beat
    spec_beat_armed = 1;
    fork
      timed_write(evict ? RegAbort : RegOwedClear, evict ? 32'(last_tag) : 32'h0, 4, 4, -1,
                  accepted, resp);
      begin
        repeat (beat_at) @(negedge clk);
        send_fill(spec_decode_fill, SpecClaimTag, 2);
      end
    join
    accepted = spec_accepted;
    resp = spec_resp;
    offset = int'(longint'(spec_beat_taken) - longint'(accepted));
    side = spec_beat_taken <= accepted + 1 ? -1 : spec_beat_taken > spec_answered ? 1 : 0;
    if (resp != Okay) fail($sformatf("%s write got response %0d", register_name, resp));

    // A job on the tag binds the fill if it was stored, or waits for another copy
    desc = spec_decode_job(SpecClaimTag);
    desc.cand[0] = cand_word(0, 2, 4'b0001);
    desc.size_word[0] = size_word(12);
    stage(desc);
    written = records_written;
    post(spec_decode_fill, job);
    begin
      longint unsigned start = cycle;
      while (records_written == written && cycle - start < 500) @(posedge clk);
    end
    stored = records_written != written;
    note($sformatf("  %s, first beat %0d cycles after the write's later half, write answered %0d cycles after it: fill %s",
                   spec_pick(evict, "eviction", "OWED_CLEAR"), offset, spec_answered - accepted,
                   spec_pick(stored, "stored", "dropped")));
    spec_hits[offset]++;
    if (stored) spec_stored_hits++;
    if (side < 0 && stored)
      fail($sformatf("fill begun %0d cycles after the %s write's later half, before the write can have been performed, was stored, expected dropped whole",
                     offset, register_name));
    if (side > 0 && !stored)
      fail($sformatf("fill begun %0d cycles after the %s write's later half, after its response, was dropped, expected stored",
                     offset, register_name));
    if (!stored) send_fill(spec_decode_fill, SpecClaimTag, 2);
    wait_records(20000);
    check_no_input_error();
    reg_write(RegOwedClear, 32'h0);
    reg_check(RegStatus, 32'h0, 32'(1 << StatusOwed));
  endtask

  task automatic spec_claim_gone();
    note("owed claim gone in or after the first beat of its fill: the fill is dropped whole");
    stream_gap = 0;
    for (int evict = 0; evict < 2; evict++) begin
      spec_hits.delete();
      spec_stored_hits = 0;
      for (int beat_at = 3; beat_at <= 8; beat_at++) spec_claim_step(evict != 0, beat_at);
      if (!spec_hits.exists(1) || !spec_hits.exists(2) || spec_stored_hits == 0)
        fail($sformatf("%s: no first beat one and two cycles after the write's later half, or none stored",
                       spec_pick(evict != 0, "eviction", "OWED_CLEAR")));
    end
    default_knobs();
  endtask

  task automatic test_spec_details();
    spec_unit_fill = new_fill(1, 4, 8);
    spec_decode_fill = new_fill(4, 4, 8);
    place(spec_decode_fill, 0, frame(0, 40, 4, 0));
    spec_reset_release();
    start_block(0, SpecRingBase, 6);
    spec_staging_window();
    spec_long_partial();
    spec_load_address();
    spec_offline_invalid();
    spec_queue_entry();
    spec_pending_window();
    spec_w1c_edge();
    spec_claim_gone();
  endtask

  task automatic run_spec_test(input string name, output bit found);
    found = 1;
    case (name)
      "spec_details": test_spec_details();
      default: found = 0;
    endcase
  endtask
