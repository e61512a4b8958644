// Quiescing with transfers in flight

  localparam logic [39:0] FlightRingBase = 40'h03_1000_0000;

  // Hold under STOP, in cycles
  localparam int unsigned FlightHold = 2000;

  // Write response hold, from the burst address
  localparam int unsigned FlightBHold = 200;

  // Log burst and fill starts
  longint unsigned flight_ar_starts[$];
  longint unsigned flight_aw_starts[$];
  longint unsigned flight_fill_starts[$];
  longint unsigned flight_aw_taken[$];
  logic [39:0] flight_ar_addr[$];
  longint unsigned flight_axil_b = 0;
  bit flight_ar_offered = 0;
  bit flight_aw_offered = 0;
  bit flight_fill_open = 0;

  // Stream handshakes during the hold, kept static because Verilator copies the locals that a
  // fork captures
  int unsigned flight_ready_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || !peer_rst_n) begin
      flight_ar_offered = 0;
      flight_aw_offered = 0;
      flight_fill_open = 0;
    end else begin
      if (m_axi_arvalid && !flight_ar_offered) flight_ar_starts.push_back(cycle);
      if (m_axi_awvalid && !flight_aw_offered) flight_aw_starts.push_back(cycle);
      if (m_axi_arvalid && m_axi_arready) flight_ar_addr.push_back(m_axi_araddr);
      if (m_axi_awvalid && m_axi_awready) flight_aw_taken.push_back(cycle);
      if (s_axis_tvalid && s_axis_tready) begin
        if (!flight_fill_open) flight_fill_starts.push_back(cycle);
        flight_fill_open = !s_axis_tlast;
      end
      flight_ar_offered = m_axi_arvalid && !m_axi_arready;
      flight_aw_offered = m_axi_awvalid && !m_axi_awready;
    end
    if (s_axil_bvalid && s_axil_bready) flight_axil_b = cycle;
  end

  function automatic void flight_clear();
    flight_ar_starts.delete();
    flight_aw_starts.delete();
    flight_fill_starts.delete();
    flight_aw_taken.delete();
    flight_ar_addr.delete();
  endfunction

  // Nothing may start after the cycle in which the STOP write's response was taken, up to and
  // including the cycle in which the write that clears STOP was accepted
  function automatic void flight_check_starts(longint unsigned from, longint unsigned to);
    foreach (flight_ar_starts[i])
      if (flight_ar_starts[i] > from && flight_ar_starts[i] <= to)
        fail($sformatf("a read address is offered in cycle %0d under STOP (cycles %0d to %0d)",
                       flight_ar_starts[i], from + 1, to));
    foreach (flight_aw_starts[i])
      if (flight_aw_starts[i] > from && flight_aw_starts[i] <= to)
        fail($sformatf("a write address is offered in cycle %0d under STOP (cycles %0d to %0d)",
                       flight_aw_starts[i], from + 1, to));
    foreach (flight_fill_starts[i])
      if (flight_fill_starts[i] > from && flight_fill_starts[i] <= to)
        fail($sformatf("a fill starts in cycle %0d under STOP (cycles %0d to %0d)",
                       flight_fill_starts[i], from + 1, to));
  endfunction

  // Write CTRL = 1 at once and start the port monitor on STATUS reads
  task automatic flight_stop(output longint unsigned taken, output longint unsigned from);
    int unsigned saved_stall = axil_stall;
    axil_stall = 0;
    quiesce_ctrl(32'h1, taken);
    from = flight_axil_b;
    axil_stall = saved_stall;
    quiesce_watch(1);
    note($sformatf("STOP accepted in cycle %0d, its response taken in cycle %0d", taken, from));
  endtask

  // Clear STOP and check the starts of the stopped window
  task automatic flight_release(input longint unsigned from);
    longint unsigned taken;
    quiesce_watch(0);
    quiesce_ctrl(32'h0, taken);
    flight_check_starts(from, taken);
  endtask

  // Read STATUS while the transfer is held
  task automatic flight_reads_held(input int unsigned reads);
    logic [31:0] status;
    repeat (reads) begin
      reg_read(RegStatus, status);
      if (status[0]) begin
        fail($sformatf("STATUS.IDLE reads 1 (STATUS %h) while%s is held", status,
                       quiesce_state()));
        break;
      end
      idle_cycles($urandom % 6);
    end
  endtask

  // Read STATUS until the ports are quiet, then expect IDLE within the bound of the idle tests
  task automatic flight_expect_idle(input longint unsigned stop_taken, output bit seen);
    logic [31:0] status;
    int unsigned reads = 0;
    longint unsigned quiet_from;
    longint unsigned start = cycle;
    while (quiesce_busy() && cycle - start < 20000) begin
      reg_read(RegStatus, status);
      reads++;
    end
    if (quiesce_busy())
      fail($sformatf("the transfer in flight never completed:%s is outstanding", quiesce_state()));
    quiet_from = quiesce_quiet_since;
    if (stop_taken + IdleWriteEffect > quiet_from) quiet_from = stop_taken + IdleWriteEffect;
    note($sformatf("ports quiet from cycle %0d after %0d more STATUS reads", quiesce_quiet_since,
                   reads));
    expect_idle(quiet_from, seen);
  endtask

  // Check that IDLE stays 1 under STOP
  task automatic flight_hold_idle(input int unsigned cycles);
    logic [31:0] status;
    longint unsigned start = cycle;
    int unsigned reads = 0;
    while (cycle - start < cycles) begin
      reg_read(RegStatus, status);
      reads++;
      if (!status[0]) begin
        fail($sformatf("STATUS.IDLE falls back to 0 under STOP (STATUS %h)", status));
        break;
      end
      idle_cycles(10 + $urandom % 30);
    end
    note($sformatf("IDLE held over %0d cycles in %0d reads, %0d of them checked against the ports",
                   cycle - start, reads, quiesce_idle_reads));
  endtask

  // Case A, a read burst of a table load held open at STOP
  task automatic flight_table(input int burst, input int beats, input int set);
    int image;
    int fill;
    int job;
    int hold_at;
    bit seen;
    longint addr;
    longint unsigned stop_taken;
    longint unsigned stop_from;
    longint unsigned start;
    logic [31:0] status;
    job_desc desc;

    note($sformatf("case A: STOP with read burst %0d of a load of set %0d held after %0d beats",
                   burst, set, beats));
    start_block(-1, FlightRingBase, 10);
    flight_clear();
    image = image_ib4[set];
    addr = place_image(image);
    reg_write(RegTblAddrLo, 32'(addr));
    reg_write(RegTblAddrHi, 32'(addr >> 32));

    // Hold the read data at the chosen beat
    hold_at = u_mem.read_beats + 16 * burst + beats;
    u_mem.r_hold_at = hold_at;
    reg_write(RegTblLoad, 32'(set));
    start = cycle;
    while ((quiesce_ar < burst + 1 || u_mem.read_beats < hold_at) && cycle - start < 20000)
      @(posedge clk);
    if (quiesce_ar != burst + 1 || u_mem.read_beats != hold_at)
      fail($sformatf("the load never reached beat %0d of burst %0d (%0d addresses, %0d beats short)",
                     beats, burst, quiesce_ar, hold_at - u_mem.read_beats));

    // Write STOP while the burst is open
    flight_stop(stop_taken, stop_from);
    if (quiesce_ar != burst + 1 || quiesce_rlast != burst)
      fail($sformatf("burst %0d is not open at STOP (%0d addresses, %0d last beats), so the case does not hold",
                     burst, quiesce_ar, quiesce_rlast));
    flight_reads_held(8);

    // Release the burst and wait for IDLE
    u_mem.r_hold_at = -1;
    flight_expect_idle(stop_taken, seen);
    flight_hold_idle(FlightHold);
    if (quiesce_ar != burst + 1)
      fail($sformatf("%0d read bursts by the end of the hold under STOP, expected %0d", quiesce_ar,
                     burst + 1));

    // Check the load state under STOP
    reg_read(RegTblStatus, status);
    note($sformatf("TBL_STATUS %h under STOP", status));
    if (burst < 3 && (status[4:0] != 5'b00001 || status[31:16] != 16'h0))
      fail($sformatf("TBL_STATUS %h under STOP with %0d of 4 bursts read, expected BUSY alone",
                     status, burst + 1));
    if (burst == 3 && (status[4:0] != 5'b00010 || status[31:16] != 16'(1 << set)))
      fail($sformatf("TBL_STATUS %h under STOP after the last burst, expected LAST_OK and set %0d staged",
                     status, set));

    // Clear STOP and check the remaining bursts
    flight_release(stop_from);
    poll(RegTblStatus, 32'h1, 32'h0, 20000);
    reg_read(RegTblStatus, status);
    if (status[4:0] != 5'b00010 || status[31:16] != 16'(1 << set))
      fail($sformatf("TBL_STATUS %h after the load, expected LAST_OK and set %0d staged", status,
                     set));
    if (flight_ar_addr.size() != 4) fail($sformatf("%0d read bursts for one image, expected 4",
                                                   flight_ar_addr.size()));
    foreach (flight_ar_addr[i])
      if (flight_ar_addr[i] != 40'(addr + 256 * i))
        fail($sformatf("read burst %0d at %h, expected %h", i, flight_ar_addr[i],
                       40'(addr + 256 * i)));

    // Decode with the set forced
    tb_tbl_stage(set, image);
    commit(16'(1 << set));
    check_table_registers();
    fill = new_fill(16, 4, 8);
    place(fill, 0, frame(0, 140, 8, 0));
    place(fill, 8, frame(0, 40, 8, 0));
    desc = new_job(200 + set, 3);
    desc.force_set = 1;
    desc.forced_set = set;
    desc.size_word[0] = size_word(140);
    desc.size_word[1] = size_word(40);
    desc.cand.push_back(cand_word(0, 8, 4'b0001));
    desc.cand.push_back(cand_word(8, 8, 4'b0010));
    run_job(desc, fill, 16, job);
    wait_records();
  endtask

  // Case B, a fill with gaps open at STOP, then a fill offered under STOP
  task automatic flight_fill();
    int first;
    int second;
    int job;
    bit seen;
    int unsigned beats;
    int unsigned checked = records_checked;
    longint unsigned stop_taken;
    longint unsigned stop_from;
    longint unsigned start;
    job_desc desc;

    note("case B: STOP in a fill with gaps, then a second fill offered under STOP");
    start_block(0, FlightRingBase, 10);
    flight_clear();
    first = new_fill(16, 4, 8);
    second = new_fill(16, 4, 8);
    for (int p = 0; p < 4; p++) begin
      place(first, 4 * p, frame(0, p % 2 ? 40 : 140, 4, 0, p / 2));
      place(second, 4 * p, frame(0, p % 2 ? 140 : 40, 4, 0, 1 - p / 2));
    end

    // Pause the source after 23 of 112 beats
    stream_gap = 30;
    stream_pause_at = 23;
    send_fill_background(first, 231, 16);
    start = cycle;
    while (!stream_paused && cycle - start < 5000) @(posedge clk);
    if (!stream_paused || !flight_fill_open)
      fail("the first fill never paused open, so the case does not hold");
    flight_stop(stop_taken, stop_from);
    flight_reads_held(8);

    // Finish the fill and wait for IDLE
    stream_paused = 0;
    flight_expect_idle(stop_taken, seen);
    while (stream_busy) @(posedge clk);
    if (flight_fill_starts.size() != 1)
      fail($sformatf("%0d fill starts, expected 1", flight_fill_starts.size()));

    // Offer a second fill
    stream_gap = 0;
    stream_pause_at = -1;
    beats = stream_beats;
    send_fill_background(second, 232, 16);
    flight_ready_cycles = 0;
    fork
      repeat (FlightHold) begin
        @(posedge clk);
        if (s_axis_tvalid && s_axis_tready) flight_ready_cycles++;
      end
      flight_hold_idle(FlightHold);
    join
    if (flight_ready_cycles != 0 || stream_beats != beats)
      fail($sformatf("tready high with tvalid in %0d cycles under STOP, %0d beats taken",
                     flight_ready_cycles, stream_beats - beats));
    if (!s_axis_tvalid) fail("the second fill was not offered over the whole hold");

    // Clear STOP and decode both fills
    flight_release(stop_from);
    start = cycle;
    while (stream_busy && cycle - start < 5000) @(posedge clk);
    if (stream_busy) fail("the second fill was not taken after STOP was cleared");
    desc = new_job(231, 3);
    desc.size_word[0] = size_word(140);
    desc.size_word[1] = size_word(40);
    for (int p = 0; p < 4; p++) desc.cand.push_back(cand_word(4 * p, 4, p % 2 ? 4'b0010 : 4'b0001));
    stage(desc);
    post(first, job);
    desc = new_job(232, 3);
    desc.size_word[0] = size_word(40);
    desc.size_word[1] = size_word(140);
    for (int p = 0; p < 4; p++) desc.cand.push_back(cand_word(4 * p, 4, p % 2 ? 4'b0010 : 4'b0001));
    stage(desc);
    post(second, job);
    wait_records();
    if (records_checked - checked != 8)
      fail($sformatf("%0d records checked, expected 8", records_checked - checked));
  endtask

  // Case C, a record burst open at STOP with its response held
  task automatic flight_record();
    int fill;
    int job;
    bit seen;
    int unsigned written;
    int unsigned checked = records_checked;
    longint unsigned aw_taken;
    longint unsigned stop_taken;
    longint unsigned stop_from;
    longint unsigned start;
    logic [31:0] status;
    job_desc desc;

    note("case C: STOP after a record burst's address, its response held");
    start_block(0, FlightRingBase, 10);
    flight_clear();
    u_mem.b_delay_max = 1;
    u_mem.b_hold = 1;
    fill = decode_fill(8);
    desc = decode_job(241, 8, 12);
    run_job(desc, fill, SLOT_UNITS, job);
    start = cycle;
    while (quiesce_aw == 0 && cycle - start < 40000) @(posedge clk);
    if (quiesce_aw == 0) fail("no record burst went out");
    aw_taken = flight_aw_taken.size() != 0 ? flight_aw_taken[0] : cycle;
    flight_stop(stop_taken, stop_from);
    if (quiesce_b != 0)
      fail("the record burst was answered before STOP, so the case does not hold");

    // Hold the response, then wait for IDLE
    while (cycle < aw_taken + FlightBHold) flight_reads_held(1);
    u_mem.b_hold = 0;
    flight_expect_idle(stop_taken, seen);
    written = records_written;
    note($sformatf("first burst of %0d records answered", written));

    // Hold STOP while the decodes go on
    flight_hold_idle(FlightHold);
    reg_read(RegStatus, status);
    if (!status[10]) fail($sformatf("no record pending under STOP (STATUS %h)", status));
    if (quiesce_aw != 1 || records_written != written)
      fail($sformatf("%0d record bursts under STOP", quiesce_aw - 1));

    // Clear STOP and check the remaining records
    flight_release(stop_from);
    wait_records();
    if (records_checked - checked != 12)
      fail($sformatf("%0d records checked, expected 12", records_checked - checked));
    note($sformatf("record bursts %p", burst_log));
  endtask

  task automatic test_idle_flight();
    u_mem.r_hold_at = -1;
    flight_table(0, 0, 9);
    flight_table(1, 7, 5);
    flight_table(3, 15, 12);
    flight_fill();
    flight_record();
    u_mem.r_hold_at = -1;
  endtask

  task automatic run_quiesce_test(input string name, output bit found);
    found = 1;
    case (name)
      "idle_flight": test_idle_flight();
      default: found = 0;
    endcase
  endtask
