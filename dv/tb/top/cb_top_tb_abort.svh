// Abort, deadline, owed-fill, drain and refusal tests

  localparam logic [39:0] AbortRingBase = 40'h05_0000_0000;

  // Fill of full decodes (A = 140) at one level across the slot
  function automatic int decode_fill(int level);
    int fill = new_fill(SLOT_UNITS, 4, 8);
    for (int p = 0; p < int'(SLOT_UNITS) / level; p++) begin
      int index = tb_frame_find(0, 140, level, 0, p % 2);
      if (index < 0) index = frame(0, 140, level, 0, 0);
      place(fill, level * p, index);
    end
    return fill;
  endfunction

  // Job of full decodes (L = 8) on a decode fill
  function automatic job_desc decode_job(int fill_tag, int level, int pairs);
    job_desc desc = new_job(fill_tag, 3);
    int positions = int'(SLOT_UNITS) / level;
    desc.size_word[0] = size_word(140);
    for (int c = 0; c < pairs; c++)
      desc.cand.push_back(cand_word(level * (c % positions), level, 4'b0001));
    return desc;
  endfunction

  // Abort a posted job; returns the cycle in which the write was accepted
  task automatic abort_job(input int job, input int tag, output longint unsigned accepted);
    if (job >= 0) mark_may_end(job);
    reg_write(RegAbort, 32'(tag));
    accepted = aw_cycle > w_cycle ? aw_cycle : w_cycle;
  endtask

  // Fast write channel, so that the time to the last record is the block's own
  task automatic fast_writes();
    u_mem.aw_stall = 0;
    u_mem.w_stall = 0;
    u_mem.b_delay_max = 0;
    axil_stall = 0;
  endtask

  // Records of a job written within the bound after its abort. In-core pairs end within 32
  // cycles and skipped records come at one a cycle. A record alone takes at most 6 cycles on
  // a fast channel (address, two beats, response and a turn), and 8 cycles are allowed for
  // the abort to reach the scheduler and a record to reach the write channel.
  task automatic check_end_bound(input int job, input longint unsigned accepted,
                                 input int unsigned remaining);
    int unsigned skipped = skipped_of_job.exists(job) ? skipped_of_job[job] : 0;
    longint unsigned bound = 8 + 32 + skipped + 6 * remaining;
    if (written_cycle == 0) begin
      fail("the last record of the aborted job was never written");
      return;
    end
    note($sformatf("job %0d: %0d records after the abort, %0d skipped, last written %0d cycles after the abort (bound %0d)",
                   job, remaining, skipped, written_cycle - accepted, bound));
    if (written_cycle - accepted > bound)
      fail($sformatf("last record of job %0d written %0d cycles after the abort, bound %0d", job,
                     written_cycle - accepted, bound));
  endtask

  task automatic expect_skipped_job(int job, int pairs);
    int unsigned skipped = skipped_of_job.exists(job) ? skipped_of_job[job] : 0;
    if (skipped != pairs)
      fail($sformatf("job %0d: %0d of %0d records skipped, expected all", job, skipped, pairs));
  endtask

  task automatic check_no_input_error();
    reg_check(RegErrDetail, 32'h0, 32'h7);
    reg_check(RegIrqStatus, 32'h0, 32'(1 << IrqInputError));
  endtask

  // Core states from CORE_STATUS, checked for consistency
  int unsigned core_states_seen[4];

  task automatic read_core_status(output logic [31:0] data);
    reg_read(RegCoreStatus, data);
    for (int c = 0; c < 4; c++) begin
      int state = int'(data[16 + 2 * c +: 2]);
      if (c >= int'(NUM_CORES)) begin
        if (state != 0 || data[8 + c] || data[c])
          fail($sformatf("CORE_STATUS %h shows core %0d, which the build lacks", data, c));
        continue;
      end
      core_states_seen[state]++;
      if (data[8 + c] != (state == 2))
        fail($sformatf("CORE_STATUS %h: core %0d offline bit disagrees with state %0d", data, c,
                       state));
      if (state == 2 && data[c])
        fail($sformatf("CORE_STATUS %h: core %0d busy while offline", data, c));
    end
  endtask

  task automatic wait_core_states(input logic [7:0] states, input int unsigned limit = 20000);
    logic [31:0] data;
    longint unsigned start = cycle;
    logic [7:0] mask = 8'((1 << (2 * NUM_CORES)) - 1);
    forever begin
      read_core_status(data);
      if ((data[23:16] & mask) == (states & mask)) return;
      if (cycle - start > limit) begin
        fail($sformatf("core states never reached %h (CORE_STATUS %h)", states & mask, data));
        return;
      end
    end
  endtask

  function automatic logic [7:0] all_states(int state);
    logic [7:0] value = '0;
    for (int c = 0; c < int'(NUM_CORES); c++) value[2 * c +: 2] = 2'(state);
    return value;
  endfunction

  // Access rules of the abort, drain and owed-fill registers
  task automatic test_regs_abort();
    logic [31:0] data;
    start_block(-1);
    reg_write(RegAbort, 32'h0000_BEEF);
    reg_write(RegAbort, 32'hFFFF_FFFF);
    reg_write(RegAbort, 32'h0000_1234, SlvErr, 4'b0011);
    reg_write(RegOwedClear, 32'h0);
    reg_read(RegAbort, data, SlvErr);
    if (data != 0) fail($sformatf("read of ABORT returned %h", data));
    reg_read(RegOwedClear, data, SlvErr);
    if (data != 0) fail($sformatf("read of OWED_CLEAR returned %h", data));
    reg_write(RegCoreStatus, 32'hFFFF_FFFF, SlvErr);
    reg_check(RegCoreStatus, 32'h0);
    reg_write(RegCoreOnline, 32'h0);
    wait_core_states(all_states(2));
    reg_check(RegCoreOnline, 32'h0);
    reg_check(RegCoreStatus, 32'((1 << NUM_CORES) - 1) << 8, 32'h0000_0F0F);
    reg_write(RegCoreOnline, 32'hFFFF_FFFF);
    wait_core_states(all_states(0));
    reg_check(RegCoreOnline, 32'((1 << NUM_CORES) - 1));
    reg_check(RegStatus, 32'h1, 32'hFFF);
    reg_check(RegIrqStatus, 32'h0);
    reg_check(RegErrDetail, 32'h0);
  endtask

  // Model job and its expected records, without a doorbell
  function automatic int scoreboard_job(int fill, bit may_end);
    int job = tb_job_post(fill);
    int generation = tb_tbl_generation();
    for (int p = 0; p < tb_job_pairs(job); p++)
      expected.push_back('{job: job, pair: p, tag: tb_job_tag(job), gen_low: generation,
                           gen_exact: 1, may_end: may_end});
    return job;
  endfunction

  // Model record, with a cycle count for decoded pairs because the model gives none
  function automatic logic [255:0] model_record(int job, int pair);
    logic [255:0] want;
    int status = tb_expect(job, pair, tb_tbl_generation(), want);
    if (status <= int'(StatusEarlyTerm)) want[107:96] = 12'd300;
    return want;
  endfunction

  function automatic logic [255:0] aborted_record(int job, int pair, int cycles);
    logic [255:0] record = model_record(job, pair);
    record[35:32] = 4'(StatusAborted);
    record[43:40] = '0;
    record[47:44] = 4'hF;
    record[63:48] = '0;
    record[79:64] = '0;
    record[107:96] = 12'(cycles);
    record[255:116] = '0;
    return record;
  endfunction

  function automatic logic [255:0] skipped_record(int job, int pair);
    logic [255:0] record = aborted_record(job, pair, 0);
    record[35:32] = 4'(StatusSkipped);
    record[95:80] = '0;
    record[115:108] = '0;
    return record;
  endfunction

  // Feed one record and check whether the scoreboard objects
  function automatic void provoke(string what, logic [255:0] record, bit objection);
    int unsigned before_count = captured;
    capture_failures = 1;
    check_record(record, 0);
    capture_failures = 0;
    if ((captured != before_count) != objection)
      fail($sformatf("scoreboard %s %s", objection ? "accepted" : "rejected", what));
    else note($sformatf("scoreboard %s %s", objection ? "rejects" : "accepts", what));
  endfunction

  // Aborted and skipped record checks on crafted records, with no traffic through the block
  task automatic test_scoreboard();
    int fill;
    int job;
    logic [255:0] record;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    host_enable = 0;
    fill = decode_fill(4);
    desc = decode_job(131, 4, 4);
    desc.cand.push_back(cand_word(0, 3, 4'b0001));
    stage(desc);

    note("records that a job with an abort may write");
    job = scoreboard_job(fill, 1);
    provoke("a record equal to the model's", model_record(job, 0), 0);
    provoke("an aborted record", aborted_record(job, 1, 200), 0);
    provoke("an aborted record whose decode had not started", aborted_record(job, 2, 0), 0);
    provoke("a skipped record", skipped_record(job, 3), 0);
    provoke("a skipped invalid pair", skipped_record(job, 4), 0);

    note("records that break the rules");
    job = scoreboard_job(fill, 1);
    provoke("a skipped record", skipped_record(job, 0), 0);
    provoke("an aborted record after a skipped one", aborted_record(job, 1, 10), 1);
    provoke("a model record after a skipped one", model_record(job, 2), 1);
    void'(expected.pop_front());
    void'(expected.pop_front());
    job = scoreboard_job(fill, 1);
    record = aborted_record(job, 0, 10);
    record[79:64] = 16'd7;
    provoke("an aborted record with a metric", record, 1);
    record = aborted_record(job, 1, DecodeBudget + 1);
    provoke("an aborted record over the decode budget", record, 1);
    record = aborted_record(job, 2, 10);
    record[115:108] = '0;
    provoke("an aborted record without A'", record, 1);
    void'(expected.pop_front());
    provoke("an aborted record of an invalid pair", aborted_record(job, 4, 10), 1);
    job = scoreboard_job(fill, 1);
    record = skipped_record(job, 0);
    record[107:96] = 12'd5;
    provoke("a skipped record with a cycle count", record, 1);
    record = skipped_record(job, 1);
    record[95:80] = 16'(tb_tbl_generation());
    provoke("a skipped record with a generation", record, 1);
    record = skipped_record(job, 2);
    record[23:16] = 8'd7;
    provoke("a skipped record of the wrong pair", record, 1);
    expected.delete();

    note("records of a job without deadline or abort");
    job = scoreboard_job(fill, 0);
    provoke("an aborted record", aborted_record(job, 0, 10), 1);
    provoke("a skipped record", skipped_record(job, 1), 1);
    provoke("a record equal to the model's", model_record(job, 2), 0);
    expected.delete();
    skipped_job = -1;
    ended_records = 0;
    tb_staging_clear();
  endtask

  // A queued job aborted with its fill in a slot, and two jobs of one fill tag
  task automatic test_abort_queued();
    int fill_long;
    int fill_queued;
    int fill_next;
    int fills[2];
    int job_long;
    int job_queued;
    int job_next;
    int jobs[2];
    longint unsigned accepted;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fill_long = decode_fill(4);
    fill_queued = decode_fill(8);
    fill_next = decode_fill(2);

    // A core can hold a pair in its front end beside one in its decoder, so the long job needs
    // more than two pairs a core to keep the next job queued
    note("queued job aborted with its fill complete in a slot");
    desc = decode_job(1, 4, 4 * NUM_CORES + 2);
    run_job(desc, fill_long, SLOT_UNITS, job_long);
    desc = decode_job(2, 8, 3);
    stage(desc);
    send_fill(fill_queued, 2, SLOT_UNITS);
    post(fill_queued, job_queued);
    abort_job(job_queued, desc.tag, accepted);
    reg_check(RegStatus, 32'h0, 32'(1 << StatusOwed));
    desc = decode_job(3, 2, 4);
    run_job(desc, fill_next, SLOT_UNITS, job_next);
    wait_records(100000);
    expect_skipped_job(job_queued, 3);
    check_no_input_error();

    note("two queued jobs with one fill tag, the later aborted");
    fills[0] = decode_fill(4);
    fills[1] = decode_fill(8);
    desc = decode_job(1, 4, 4 * NUM_CORES);
    run_job(desc, fill_long, SLOT_UNITS, job_long);
    desc = decode_job(5, 4, 2);
    stage(desc);
    post(fills[0], jobs[0]);
    desc = decode_job(5, 8, 3);
    stage(desc);
    post(fills[1], jobs[1]);
    abort_job(jobs[1], desc.tag, accepted);
    reg_check(RegStatus, 32'(1 << StatusOwed), 32'(1 << StatusOwed));
    send_fill(fills[0], 5, SLOT_UNITS);
    send_fill(fills[1], 5, SLOT_UNITS);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 20000);
    desc = decode_job(5, 2, 2);
    run_job(desc, fill_next, SLOT_UNITS, job_next);
    wait_records(100000);
    expect_skipped_job(jobs[1], 3);
    check_no_input_error();
  endtask

  // Abort of the active job in its gather, in its decode and after its last dispatch
  task automatic test_abort_active();
    int fill;
    int job;
    int pairs;
    int unsigned remaining;
    longint unsigned accepted;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fast_writes();
    fill = decode_fill(16);

    note("abort a level-16 pair at 0 to 60 cycles after its doorbell");
    for (int delay = 0; delay <= 60; delay += 4) begin
      desc = decode_job(7, 16, 1);
      stage(desc);
      send_fill(fill, 7, SLOT_UNITS);
      post(fill, job);
      idle_cycles(delay);
      abort_job(job, desc.tag, accepted);
      wait_records(100000);
      note($sformatf("abort %0d cycles after the doorbell: %s, cycle count %0d", delay,
                     status_name(last_status), last_cycles));

      // Report how long a core stays busy after the record, which wait_records has flagged
      begin
        logic [31:0] status;
        longint unsigned start = cycle;
        reg_read(RegStatus, status);
        if (status[9]) begin
          poll(RegStatus, 32'h200, 32'h0, 20000);
          note($sformatf("a core stayed busy %0d more cycles", cycle - start));
        end
      end
    end
    expect_min("aborted records from the gather sweep", status_count[StatusAborted], 1);

    note("abort in the decode, with the end bound checked");
    fill = decode_fill(4);
    pairs = 4 * NUM_CORES + 2;
    desc = decode_job(8, 4, pairs);
    stage(desc);
    send_fill(fill, 8, SLOT_UNITS);
    post(fill, job);
    written_target = records_posted;
    written_cycle = 0;
    idle_cycles(300);
    remaining = written_target - records_written;
    abort_job(job, desc.tag, accepted);
    wait_records(100000);
    check_end_bound(job, accepted, remaining);
    if (!aborted_of_job.exists(job)) fail("no pair of the job decoding at the abort was aborted");
    expect_min("skipped records", status_count[StatusSkipped], 1);
    written_target = 0;

    note("abort after the last dispatch");
    reg_write(RegRingThresh, 32'd1);
    pairs = NUM_CORES + 1;
    desc = decode_job(9, 4, pairs);
    stage(desc);
    send_fill(fill, 9, SLOT_UNITS);
    post(fill, job);

    // Wait for the first record, after which the last pair is held by a core
    begin
      int unsigned checked_before = records_checked;
      longint unsigned start = cycle;
      while (records_checked < checked_before + pairs - NUM_CORES && cycle - start < 20000)
        @(posedge clk);
    end
    abort_job(job, desc.tag, accepted);
    wait_records(100000);
    reg_write(RegRingThresh, 32'd0);
    if (!aborted_of_job.exists(job)) fail("the last dispatched pair was not aborted");
    if (skipped_of_job.exists(job)) fail("a pair dispatched before the abort was skipped");
  endtask

  // Records waiting under write backpressure are written unchanged
  task automatic test_abort_backpressure();
    int fill;
    int job;
    longint unsigned accepted;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fill = new_fill(64, 4, 10);
    place(fill, 0, frame(0, 12, 1, 0));
    place(fill, 1, frame(0, 24, 1, 0));
    place(fill, 8, frame(0, 140, 8, 0));

    note("abort of a job whose records all wait for the write channel");
    u_mem.aw_stall = 100;
    desc = new_job(11, 2);
    desc.size_word[0] = size_word(12);
    desc.size_word[1] = size_word(24);
    desc.cand.push_back(cand_word(0, 1, 4'b0001));
    desc.cand.push_back(cand_word(1, 1, 4'b0010));
    desc.cand.push_back(cand_word(0, 3, 4'b0001));
    run_job(desc, fill, 64, job);
    idle_cycles(4000);

    // Every result reached the reorder buffer before the abort, so none may change
    abort_job(-1, desc.tag, accepted);
    u_mem.aw_stall = 20;
    wait_records(100000);

    // Pairs enough to fill the reorder buffer, a burst of eight and every core, with more left
    note("abort of a job with a full reorder buffer waiting for the write channel");
    u_mem.aw_stall = 100;
    fill = decode_fill(4);
    desc = decode_job(12, 4, ROB_ENTRIES + 8 + 8 * NUM_CORES);
    stage(desc);
    send_fill(fill, 12, SLOT_UNITS);
    post(fill, job);
    idle_cycles(700 * ((ROB_ENTRIES + 8) / NUM_CORES) + 2000);
    abort_job(job, desc.tag, accepted);
    idle_cycles(200);
    u_mem.aw_stall = 20;
    wait_records(100000);
    if (first_ended_pair.exists(job) && first_ended_pair[job] < int'(ROB_ENTRIES))
      fail($sformatf("pair %0d ended by the abort, but the first %0d results were waiting",
                     first_ended_pair[job], ROB_ENTRIES));
    if (!first_ended_pair.exists(job)) fail("no pair of the job was aborted or skipped");
  endtask

  // Owed fills: a job aborted before its fill, refusals while owed, OWED_CLEAR
  task automatic test_owed();
    int fills[4];
    int job;
    longint unsigned accepted;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    foreach (fills[f]) fills[f] = decode_fill(f % 2 ? 8 : 4);

    note("job aborted before its fill, the fill arriving later");
    desc = decode_job(21, 4, 3);
    stage(desc);
    post(fills[0], job);
    idle_cycles(20);
    abort_job(job, desc.tag, accepted);
    poll(RegStatus, 32'(1 << StatusOwed), 32'(1 << StatusOwed), 2000);
    wait_records(100000);
    expect_skipped_job(job, 3);
    desc = decode_job(21, 8, 2);
    stage(desc);
    refused_doorbell(5);
    send_fill(fills[0], 21, SLOT_UNITS);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    check_no_input_error();

    // Both slots take fills ahead of their doorbells, so the dropped fill holds none
    note("dropped fill holds no slot");
    send_fill_background(fills[1], 21, SLOT_UNITS);
    send_fill_background(fills[2], 22, SLOT_UNITS);
    begin
      longint unsigned start = cycle;
      while (stream_busy && cycle - start < 20000) @(posedge clk);
      if (stream_busy) fail("two fills ahead of their doorbells did not both find a slot");
    end
    desc = decode_job(21, 8, 2);
    stage(desc);
    post(fills[1], job);
    desc = decode_job(22, 4, 2);
    stage(desc);
    post(fills[2], job);
    wait_records(100000);
    check_no_input_error();

    note("refused while owed, then OWED_CLEAR");
    desc = decode_job(23, 4, 2);
    stage(desc);
    post(fills[3], job);
    abort_job(job, desc.tag, accepted);
    poll(RegStatus, 32'(1 << StatusOwed), 32'(1 << StatusOwed), 2000);
    wait_records(100000);
    desc = decode_job(23, 8, 3);
    stage(desc);
    refused_doorbell(5);
    reg_write(RegOwedClear, 32'h0);
    reg_check(RegStatus, 32'h0, 32'(1 << StatusOwed));
    stage(desc);
    post(fills[1], job);
    send_fill(fills[1], 23, SLOT_UNITS);
    wait_records(100000);
    check_no_input_error();

    note("five owed claims evict the oldest");
    for (int j = 0; j < 5; j++) begin
      desc = decode_job(30 + j, 4, 1);
      stage(desc);
      post(fills[0], job);
      abort_job(job, desc.tag, accepted);
    end
    wait_records(100000);
    reg_check(RegStatus, 32'(1 << StatusOwed), 32'(1 << StatusOwed));
    desc = decode_job(30, 4, 1);
    stage(desc);
    post(fills[0], job);
    send_fill(fills[0], 30, SLOT_UNITS);
    for (int j = 1; j < 5; j++) begin
      desc = decode_job(30 + j, 4, 1);
      stage(desc);
      refused_doorbell(5);
    end
    wait_records(100000);
    reg_write(RegOwedClear, 32'h0);
    reg_check(RegStatus, 32'h0, 32'(1 << StatusOwed));
    check_no_input_error();
  endtask

  // Live job tags are refused, also while the last write response is held back
  task automatic test_tag_reuse();
    int fills[2];
    int job;
    longint unsigned start;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fills[0] = decode_fill(4);
    fills[1] = decode_fill(8);

    note("tag of a queued job");
    desc = decode_job(41, 4, 2);
    stage(desc);
    post(fills[0], job);
    desc.fill_tag = 42;
    stage(desc);
    refused_doorbell(4);
    desc.list_code = 0;
    stage(desc);
    refused_doorbell(3);
    send_fill(fills[0], 41, SLOT_UNITS);
    wait_records(100000);

    note("tag of a job whose last write response is held back");
    u_mem.b_hold = 1;
    desc = decode_job(43, 8, 1);
    stage(desc);
    send_fill(fills[1], 43, SLOT_UNITS);
    post(fills[1], job);
    start = cycle;
    while (u_mem.b_pending == 0 && cycle - start < 20000) @(posedge clk);
    if (u_mem.b_pending == 0) fail("the record burst never completed");
    idle_cycles(20);
    stage(desc);
    refused_doorbell(4);
    u_mem.b_hold = 0;
    wait_records(100000);
    stage(desc);
    send_fill(fills[1], 43, SLOT_UNITS);
    post(fills[1], job);
    wait_records(100000);
  endtask

  // Refusal order: full before staging, and staging after a queue entry frees
  task automatic test_refusal_order();
    int fills[5];
    int jobs[5];
    int job;
    job_desc descs[5];
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    foreach (fills[f]) fills[f] = decode_fill(4);
    for (int j = 0; j < 4; j++) begin
      descs[j] = decode_job(50 + j, 4, 1);
      stage(descs[j]);
      post(fills[j], jobs[j]);
    end
    reg_check(RegStatus, 32'h0000_00C0, 32'h0000_00F0);

    note("full queue and a rejected staging write: full comes first");
    reg_write(RegStaging + 16'h000, 32'h1234, SlvErr);
    refused_doorbell(2);

    note("rejected staging write, then the head job dispatched");
    descs[4] = decode_job(54, 4, 2);
    reg_write(RegStaging + 16'h000, descs[4].header0(), SlvErr);
    send_fill(fills[0], 50, SLOT_UNITS);
    poll(RegStatus, 32'h0000_00F0, 32'h0000_0030, 20000);
    stage(descs[4]);
    refused_doorbell(6);

    note("staged again, accepted");
    stage(descs[4]);
    post(fills[4], jobs[4]);
    for (int j = 1; j < 5; j++) send_fill(fills[j], 50 + j, SLOT_UNITS);
    wait_records(100000);

    note("staging refusal before a header refusal");
    desc = decode_job(55, 4, 1);
    stage(desc);
    reg_write(RegStaging + 16'h000, 32'h0, SlvErr, 4'b0111);
    desc.list_code = 0;
    stage(desc);
    refused_doorbell(6);
  endtask

  // Deadline expiring after the last dispatch, with the queue entry already reused
  task automatic test_deadline_reuse();
    int fills[4];
    int jobs[4];
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    foreach (fills[f]) fills[f] = decode_fill(8);
    desc = decode_job(61, 8, 4);
    desc.deadline = 500;
    stage(desc);
    send_fill(fills[0], 61, SLOT_UNITS);
    post(fills[0], jobs[0]);
    desc.deadline = 0;
    for (int j = 1; j < 4; j++) begin
      desc = decode_job(61 + j, 8, 4);
      stage(desc);
      send_fill_background(fills[j], 61 + j, SLOT_UNITS);
      post(fills[j], jobs[j]);
    end
    wait_records(100000);
    if (!aborted_of_job.exists(jobs[0]) || aborted_of_job[jobs[0]] != int'(NUM_CORES))
      fail($sformatf("%0d of the %0d full decodes of the expired job were aborted",
                     aborted_of_job.exists(jobs[0]) ? aborted_of_job[jobs[0]] : 0, NUM_CORES));
  endtask

  // Ring of 16 with RING_THRESH 12, drained only on interrupts
  task automatic test_ring_space();
    int fill;
    int job;
    longint unsigned start;
    job_desc desc;
    start_block(0, 40'h05_2000_0000, 4, 12);
    fill = new_fill(64, 4, 10);
    for (int u = 0; u < 16; u++) place(fill, u, frame(0, 12, 1, 0, u % 2));
    desc = new_job(71, 1);
    desc.size_word[0] = size_word(12);
    desc.cand.push_back(cand_word(0, 3, 4'b0001));
    for (int c = 0; c < 16; c++) desc.cand.push_back(cand_word(c, 1, 4'b0001));
    stage(desc);
    send_fill(fill, 71, 64);
    post(fill, job);

    // First record alone, then eight or more collect behind a held address channel
    start = cycle;
    while (u_mem.write_bursts == 0 && cycle - start < 20000) @(posedge clk);
    u_mem.aw_stall = 100;
    idle_cycles(3000);
    u_mem.aw_stall = 0;
    wait_records(60000);
    note($sformatf("record bursts %p, %0d threshold services", burst_log, thresh_services));
    expect_min("threshold interrupts", thresh_services, 1);
  endtask

  // STOP while a fill is paused: IDLE waits for its tlast
  task automatic test_stop_fill();
    int fill;
    int job;
    logic [31:0] status;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fill = decode_fill(4);
    stream_gap = 0;
    stream_pause_at = 70;
    send_fill_background(fill, 81, SLOT_UNITS);
    while (!stream_paused) @(posedge clk);
    reg_write(RegCtrl, 32'h1);
    repeat (40) begin
      reg_read(RegStatus, status);
      if (status[0]) fail("STATUS.IDLE reads 1 while a fill waits for its tlast");
      idle_cycles(5);
    end
    stream_paused = 0;
    while (stream_busy) @(posedge clk);
    poll(RegStatus, 32'h1, 32'h1, 2000);
    reg_write(RegCtrl, 32'h0);
    desc = decode_job(81, 4, 2);
    stage(desc);
    post(fill, job);
    wait_records(100000);
  endtask

  // Two register writes, the second presented gap cycles after the first is accepted, with
  // bready held high so that neither waits for a response
  task automatic write_pair(input logic [15:0] first_addr, input logic [31:0] first_data,
                            input logic [15:0] second_addr, input logic [31:0] second_data,
                            input int unsigned gap, output longint unsigned first_cycle,
                            output longint unsigned second_cycle, output int first_resp,
                            output int second_resp);
    int responses = 0;
    int resp[2];
    longint unsigned taken[2];
    while (write_lock) @(posedge clk);
    write_lock = 1;
    @(negedge clk);
    s_axil_bready = 1'b1;
    fork
      begin
        while (responses < 2) begin
          @(posedge clk);
          if (s_axil_bvalid && s_axil_bready) begin
            resp[responses] = int'(s_axil_bresp);
            responses++;
          end
        end
      end
      for (int i = 0; i < 2; i++) begin
        bit aw_done = 0;
        bit w_done = 0;
        longint unsigned aw_taken = 0;
        longint unsigned w_taken = 0;
        if (i == 1) repeat (gap) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr = i == 0 ? first_addr : second_addr;
        s_axil_wvalid = 1'b1;
        s_axil_wdata = i == 0 ? first_data : second_data;
        s_axil_wstrb = 4'hF;
        while (!(aw_done && w_done)) begin
          @(posedge clk);
          if (s_axil_awvalid && s_axil_awready) begin
            aw_done = 1;
            aw_taken = cycle;
          end
          if (s_axil_wvalid && s_axil_wready) begin
            w_done = 1;
            w_taken = cycle;
          end
          @(negedge clk);
          if (aw_done) s_axil_awvalid = 1'b0;
          if (w_done) s_axil_wvalid = 1'b0;
        end
        taken[i] = aw_taken > w_taken ? aw_taken : w_taken;
      end
    join
    @(negedge clk);
    s_axil_bready = 1'b0;
    write_lock = 0;
    first_cycle = taken[0];
    second_cycle = taken[1];
    first_resp = resp[0];
    second_resp = resp[1];
  endtask

  // Aborts swept across the doorbell and across the fill's tlast, on idle cores
  task automatic test_abort_sweep();
    int fill;
    int job;
    int pairs;
    int tag;
    int all_skipped = 0;
    int any_aborted = 0;
    longint unsigned accepted;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fast_writes();
    stream_gap = 0;
    fill = decode_fill(8);

    // An abort accepted ahead of the doorbell names no live job, so its job must not change
    note("abort written -4 to +4 cycles around the doorbell");
    for (int offset = -4; offset <= 4; offset++) begin
      longint unsigned doorbell_cycle;
      int doorbell_resp;
      int abort_resp;
      int generation;
      desc = decode_job(91, 8, NUM_CORES);
      stage(desc);
      send_fill(fill, 91, SLOT_UNITS);
      pairs = tb_staging_pairs();
      generation = tb_tbl_generation();
      job = tb_job_post(fill);
      for (int p = 0; p < pairs; p++)
        expected.push_back('{job: job, pair: p, tag: desc.tag, gen_low: generation, gen_exact: 1,
                             may_end: offset >= 0});
      if (offset < 0)
        write_pair(RegAbort, 32'(desc.tag), RegDoorbell, 32'h1, -offset - 1, accepted,
                   doorbell_cycle, abort_resp, doorbell_resp);
      else
        write_pair(RegDoorbell, 32'h1, RegAbort, 32'(desc.tag), offset, doorbell_cycle, accepted,
                   doorbell_resp, abort_resp);
      if (doorbell_resp != Okay || abort_resp != Okay)
        fail($sformatf("doorbell response %0d, abort response %0d", doorbell_resp, abort_resp));
      jobs_accepted++;
      records_posted += pairs;
      wait_records(100000);
      note($sformatf("abort accepted %0d cycles from the doorbell",
                     longint'(accepted) - longint'(doorbell_cycle)));
    end

    note("abort written -6 to +6 cycles from the fill's tlast");
    for (int offset = -6; offset <= 6; offset++) begin
      int unsigned total = SLOT_UNITS * 7;
      int unsigned first_beat;
      int unsigned skipped_before = status_count[StatusSkipped];
      int unsigned aborted_before = status_count[StatusAborted];
      desc = decode_job(92, 8, NUM_CORES);
      stage(desc);
      post(fill, job);
      mark_may_end(job);
      first_beat = stream_beats;
      send_fill_background(fill, 92, SLOT_UNITS);
      if (offset < 0) begin
        while (stream_beats < first_beat + total + offset - 2) @(posedge clk);
      end else begin
        while (stream_beats < first_beat + total) @(posedge clk);
        idle_cycles(offset);
      end
      abort_job(job, desc.tag, accepted);
      while (stream_busy) @(posedge clk);
      wait_records(100000);
      note($sformatf("abort accepted %0d cycles from tlast: %0d skipped, %0d aborted",
                     longint'(accepted) - longint'(tlast_cycle),
                     status_count[StatusSkipped] - skipped_before,
                     status_count[StatusAborted] - aborted_before));
      if (status_count[StatusSkipped] - skipped_before == NUM_CORES) all_skipped++;
      if (status_count[StatusAborted] != aborted_before) any_aborted++;
      reg_check(RegStatus, 32'h0, 32'(1 << StatusOwed));
    end
    check_no_input_error();
    expect_min("sweep steps with every pair skipped", all_skipped, 1);
    expect_min("sweep steps with an aborted pair", any_aborted, 1);
  endtask

  // Drain of one core and of every core under traffic, and the online bit toggled
  task automatic test_drain();
    int fill;
    int job;
    int last = NUM_CORES - 1;
    logic [31:0] status;
    logic [31:0] all_on = 32'((1 << NUM_CORES) - 1);
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    foreach (core_states_seen[s]) core_states_seen[s] = 0;
    fill = decode_fill(4);

    note("drain one core under traffic, then back online");
    desc = decode_job(101, 4, 4 * NUM_CORES);
    run_job(desc, fill, SLOT_UNITS, job);
    idle_cycles(300);
    reg_write(RegCoreOnline, all_on & ~(32'd1 << last));
    wait_core_states(all_states(0) & ~(8'h3 << 2 * last) | (8'h2 << 2 * last));
    reg_write(RegCoreOnline, all_on);
    wait_core_states(all_states(0));
    wait_records(100000);

    note("drain every core under traffic, then back online");
    desc = decode_job(102, 4, 4 * NUM_CORES);
    run_job(desc, fill, SLOT_UNITS, job);
    idle_cycles(300);
    reg_write(RegCoreOnline, 32'h0);
    wait_core_states(all_states(2));
    begin
      int unsigned written_before;
      idle_cycles(200);
      written_before = records_written;
      idle_cycles(3000);
      read_core_status(status);
      if (records_written != written_before)
        fail($sformatf("%0d records written with every core offline",
                       records_written - written_before));
    end
    reg_write(RegCoreOnline, all_on);
    wait_records(100000);

    note("online bit set again 0 to 40 cycles after it was cleared");
    desc = decode_job(103, 4, 6 * NUM_CORES);
    run_job(desc, fill, SLOT_UNITS, job);
    for (int delay = 0; delay <= 40; delay++) begin
      reg_write(RegCoreOnline, all_on & ~(32'd1 << last));
      idle_cycles(delay);
      reg_write(RegCoreOnline, all_on);
      read_core_status(status);
    end

    note("online bit toggled at every write the register port takes");
    axil_stall = 0;
    for (int i = 0; i < 32; i++) begin
      reg_write(RegCoreOnline, i % 2 ? all_on : all_on & ~(32'd1 << last));
      if (i % 4 == 3) read_core_status(status);
    end
    axil_stall = 20;
    reg_write(RegCoreOnline, all_on);
    wait_core_states(all_states(0));
    wait_records(100000);
    note($sformatf("core states read: online %0d, draining %0d, offline %0d, waking %0d",
                   core_states_seen[0], core_states_seen[1], core_states_seen[2],
                   core_states_seen[3]));
    expect_min("draining states read", core_states_seen[1], 1);
    expect_min("offline states read", core_states_seen[2], 1);
  endtask

  // Deadline expiry with every core offline, and an abort while a core drains
  task automatic test_drain_abort();
    int fill;
    int job;
    int pairs = 3 * NUM_CORES;
    longint unsigned accepted;
    logic [31:0] all_on = 32'((1 << NUM_CORES) - 1);
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fill = decode_fill(4);

    note("deadline expiry with every core offline");
    reg_write(RegCoreOnline, 32'h0);
    wait_core_states(all_states(2));
    desc = decode_job(111, 4, pairs);
    desc.deadline = 3000;
    run_job(desc, fill, SLOT_UNITS, job);
    wait_records(20000);
    expect_skipped_job(job, pairs);
    reg_write(RegCoreOnline, all_on);
    wait_core_states(all_states(0));

    note("abort and drain together");
    desc = decode_job(112, 4, pairs);
    run_job(desc, fill, SLOT_UNITS, job);
    idle_cycles(200);
    reg_write(RegCoreOnline, 32'h0);
    abort_job(job, desc.tag, accepted);
    wait_records(100000);
    wait_core_states(all_states(2));
    reg_write(RegCoreOnline, all_on);
    wait_core_states(all_states(0));

    note("normal job after both");
    desc = decode_job(113, 4, pairs);
    run_job(desc, fill, SLOT_UNITS, job);
    wait_records(100000);
  endtask

  // Reset during a drain and during an abort
  task automatic test_reset_abort();
    int fill;
    int job;
    longint unsigned accepted;
    job_desc desc;

    note("reset during a drain");
    start_block(0, AbortRingBase, 9);
    fill = decode_fill(4);
    desc = decode_job(121, 4, 4 * NUM_CORES);
    run_job(desc, fill, SLOT_UNITS, job);
    idle_cycles(200);
    reg_write(RegCoreOnline, 32'h0);
    idle_cycles(3);
    host_enable = 0;
    reset_all();
    first_cycle_access(-1, 0);
    check_reset_values(32'hFFF);
    reg_check(RegCoreOnline, 32'((1 << NUM_CORES) - 1));
    reg_check(RegCoreStatus, 32'h0);

    note("reset during an abort");
    host_enable = 1;
    setup_ring(AbortRingBase, 9);
    reg_write(RegIrqEnable, 32'h3);
    setup_tables(0);
    desc = decode_job(122, 4, 12);
    run_job(desc, fill, SLOT_UNITS, job);
    idle_cycles(100);
    abort_job(job, desc.tag, accepted);
    host_enable = 0;
    reset_all();
    first_cycle_access(-1, 0);
    check_reset_values(32'hFFF);
    reg_check(RegCoreStatus, 32'h0);

    note("normal job after the resets");
    host_enable = 1;
    setup_ring(AbortRingBase, 9);
    reg_write(RegIrqEnable, 32'h3);
    setup_tables(0);
    desc = decode_job(123, 4, 2);
    run_job(desc, fill, SLOT_UNITS, job);
    wait_records(100000);
  endtask
