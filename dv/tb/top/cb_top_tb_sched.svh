// Scheduler edge tests

  typedef int class_list_t[$];

  // Log record write addresses
  longint unsigned record_aw_cycle[$];
  logic [15:0] record_log_first = '0;
  int unsigned record_log_posted = 0;
  int unsigned job_ring_first[int];

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready)
      repeat ((int'(m_axi_awlen) + 1) / 2) record_aw_cycle.push_back(cycle);
  end

  // Start the log with nothing in flight, so that entry i is ring index first + i
  function automatic void start_record_log();
    record_aw_cycle.delete();
    record_log_first = host_rd;
    record_log_posted = 0;
  endfunction

  // Cycle in which the write address of a record was accepted, 0 if it never was
  function automatic longint unsigned record_aw(int unsigned index);
    int unsigned position = int'(16'(16'(index) - record_log_first));
    return position < record_aw_cycle.size() ? record_aw_cycle[position] : 0;
  endfunction

  function automatic logic [255:0] ring_record(int unsigned index);
    logic [255:0] record;
    logic [127:0] beat;
    longint addr = longint'(ring_base) + 32 * longint'(index % (1 << ring_log2));
    tb_mem_read(addr, beat);
    record[127:0] = beat;
    tb_mem_read(addr + 16, beat);
    record[255:128] = beat;
    return record;
  endfunction

  // Fill of full decodes (A = 140), one frame a candidate position, picked by variant
  function automatic int sched_fill(int units, int level, int variant);
    int fill = new_fill(units, 4, 8 + variant);
    int frames = 0;
    while (tb_frame_find(0, 140, level, 0, frames) >= 0) frames++;
    for (int p = 0; p < units / level; p++)
      place(fill, level * p, frame(0, 140, level, 0, (variant + 3 * p) % frames));
    return fill;
  endfunction

  // Job of full decodes (L = 8) cycling over the candidate positions of such a fill
  function automatic job_desc sched_job(int fill_tag, int level, int pairs, int units);
    job_desc desc = new_job(fill_tag, 3);
    desc.size_word[0] = size_word(140);
    for (int c = 0; c < pairs; c++)
      desc.cand.push_back(cand_word(level * (c % (units / level)), level, 4'b0001));
    return desc;
  endfunction

  // Stage only the words that change between these jobs
  task automatic stage_short(job_desc desc);
    reg_write(RegStaging + 16'h000, desc.header0());
    reg_write(RegStaging + 16'h004, desc.header1());
    reg_write(RegStaging + 16'h008, desc.deadline);
    foreach (desc.cand[c]) reg_write(RegCand + 16'(4 * c), desc.cand[c]);
  endtask

  // Doorbell that also notes where the job's records start and when the doorbell was accepted
  task automatic sched_post(input int fill, output int job, output longint unsigned accepted);
    int pairs = tb_staging_pairs();
    post(fill, job);
    accepted = aw_cycle > w_cycle ? aw_cycle : w_cycle;
    if (job < 0) return;
    job_ring_first[job] = int'(record_log_first) + record_log_posted;
    record_log_posted += pairs;
  endtask

  // Deadline word and doorbell as two writes, the doorbell presented gap cycles after the
  // deadline write is accepted
  task automatic post_after_deadline(input int fill, input logic [31:0] deadline,
                                     input int unsigned gap, output int job,
                                     output longint unsigned accepted);
    int pairs;
    int generation;
    int deadline_resp;
    int doorbell_resp;
    longint unsigned deadline_cycle;
    tb_staging_write(8, int'(deadline));
    staged_deadline = deadline[30:0];
    pairs = tb_staging_pairs();
    generation = tb_tbl_generation();
    job = tb_job_post(fill);
    for (int p = 0; p < pairs; p++)
      expected.push_back('{job: job, pair: p, tag: tb_job_tag(job), gen_low: generation,
                           gen_exact: 1, may_end: deadline[30:0] != 0});
    write_pair(RegStaging + 16'h008, deadline, RegDoorbell, 32'h1, gap, deadline_cycle, accepted,
               deadline_resp, doorbell_resp);
    if (deadline_resp != Okay || doorbell_resp != Okay)
      fail($sformatf("deadline write response %0d, doorbell response %0d", deadline_resp,
                     doorbell_resp));
    jobs_accepted++;
    records_posted += pairs;
    job_ring_first[job] = int'(record_log_first) + record_log_posted;
    record_log_posted += pairs;
    note($sformatf("deadline %0d written, doorbell accepted %0d cycles later", deadline[30:0],
                   accepted - deadline_cycle));
  endtask

  // Status class of a record: 0 skipped, 1 aborted, 2 anything else
  function automatic int record_class(logic [255:0] record);
    if (record[35:32] == 4'(StatusSkipped)) return 0;
    if (record[35:32] == 4'(StatusAborted)) return 1;
    return 2;
  endfunction

  // Deadline rules of a job's records, once the scoreboard has taken them. A decode that
  // completed ran no longer than the deadline, an aborted one ended within 32 cycles of the
  // expiry, and a record whose write address went out before the expiry kept its result.
  function automatic void check_deadline(input int job, input int deadline,
                                         input longint unsigned accepted,
                                         output class_list_t classes,
                                         output class_list_t offsets);
    int unsigned first = job_ring_first[job];
    longint unsigned expiry = accepted + longint'(deadline);
    classes.delete();
    offsets.delete();
    for (int p = 0; p < tb_job_pairs(job); p++) begin
      logic [255:0] record = ring_record(first + p);
      int status = int'(record[35:32]);
      int cycles = int'(record[107:96]);
      longint unsigned address_cycle = record_aw(first + p);
      classes.push_back(record_class(record));
      offsets.push_back(address_cycle == 0 ? -1 : int'(address_cycle - accepted));
      if (deadline != 0 && status <= int'(StatusEarlyTerm) && cycles > deadline)
        fail($sformatf("job %0d pair %0d completed after %0d decoder cycles, more than its deadline of %0d",
                       job, p, cycles, deadline));
      if (deadline != 0 && status == int'(StatusAborted) && longint'(cycles) > longint'(deadline) + 32)
        fail($sformatf("job %0d pair %0d aborted after %0d decoder cycles, deadline %0d", job, p,
                       cycles, deadline));
      if (record_class(record) != 2 && address_cycle != 0 && address_cycle < expiry)
        fail($sformatf("job %0d pair %0d is %s, but its write address went out %0d cycles after the doorbell, before the deadline of %0d",
                       job, p, status_name(status), address_cycle - accepted, deadline));
    end
  endfunction

  function automatic string class_name(int value);
    return value == 0 ? "s" : (value == 1 ? "a" : "c");
  endfunction

  // One letter a pair: s skipped, a aborted, c any other record
  function automatic string class_text(class_list_t classes);
    string text = "";
    foreach (classes[p]) text = {text, class_name(classes[p])};
    return text;
  endfunction

  function automatic int count_class(class_list_t classes, int value);
    int count = 0;
    foreach (classes[p]) if (classes[p] == value) count++;
    return count;
  endfunction

  // Time to the job's last record on a fast write channel, from the expiry
  task automatic check_deadline_bound(int job, int deadline, longint unsigned accepted,
                                      class_list_t classes, class_list_t offsets);
    int unsigned remaining = 0;
    if (count_class(classes, 2) == classes.size()) return;
    foreach (offsets[p]) if (offsets[p] < 0 || offsets[p] >= deadline) remaining++;
    check_end_bound(job, accepted + longint'(deadline), remaining);
  endtask

  int reuse_fills[5];

  // Sweep state of one job shape
  class_list_t sweep_outcome[int];
  class_list_t reference_offsets;
  int sweep_fill;
  int sweep_units;

  // Job of the sweep: full decodes, two a core and one more, with an invalid pair second
  function automatic job_desc sweep_job();
    job_desc desc = sched_job('h51, 8, 2 * NUM_CORES + 1, sweep_units);
    desc.cand.insert(1, cand_word(0, 3, 4'b0001));
    return desc;
  endfunction

  // Post the sweep job with a deadline word onto its complete fill, and check its records
  task automatic deadline_step(input logic [31:0] deadline, output class_list_t classes,
                               output class_list_t offsets);
    int job;
    int pairs;
    int value = int'(deadline[30:0]);
    longint unsigned accepted;
    job_desc desc = sweep_job();
    desc.deadline = deadline;

    // Stage while the fill streams, and post once it is complete
    send_fill_background(sweep_fill, desc.fill_tag, sweep_units);
    stage_short(desc);
    while (stream_busy) @(posedge clk);
    start_record_log();
    pairs = tb_staging_pairs();
    written_target = records_posted + pairs;
    written_cycle = 0;
    sched_post(sweep_fill, job, accepted);
    wait_records(100000);
    check_deadline(job, value, accepted, classes, offsets);
    if (value != 0) check_deadline_bound(job, value, accepted, classes, offsets);
    written_target = 0;
  endtask

  // Sweep step, kept for the ordering check across deadlines
  task automatic sweep_step(input int deadline);
    class_list_t classes;
    class_list_t offsets;
    if (sweep_outcome.exists(deadline)) return;
    deadline_step(32'(deadline), classes, offsets);
    sweep_outcome[deadline] = classes;
    note($sformatf("deadline %0d: %s", deadline, class_text(classes)));
  endtask

  // Smallest deadline at which a pair reaches a class, by bisection between known steps. A
  // deadline past the pair's record address in the reference run is taken as complete without a
  // run, because that record had its result before the expiry.
  task automatic find_edge(input int pair, input int level, output int smallest);
    int low = 0;
    int high = -1;
    foreach (sweep_outcome[d]) begin
      if (sweep_outcome[d][pair] < level) low = d;
      else if (high < 0 || d < high) high = d;
    end
    if (high < 0 || high <= low) high = reference_offsets[pair] + 1;
    while (high - low > 1) begin
      int middle = low + (high - low) / 2;
      sweep_step(middle);
      if (sweep_outcome[middle][pair] >= level) high = middle;
      else low = middle;
    end
    smallest = high;
  endtask

  // Every pair's class must not fall as the deadline grows, because the block runs the same
  // job the same way up to the expiry
  task automatic check_sweep_order();
    int previous = -1;
    foreach (sweep_outcome[d]) begin
      if (previous >= 0) begin
        class_list_t current = sweep_outcome[d];
        foreach (current[p])
          if (current[p] < sweep_outcome[previous][p])
            fail($sformatf("pair %0d is %s at deadline %0d but %s at deadline %0d", p,
                           class_name(current[p]), d, class_name(sweep_outcome[previous][p]),
                           previous));
      end
      previous = d;
    end
  endtask

  // Reference run without a deadline; the offsets of its record addresses from the doorbell
  task automatic reference_step(output class_list_t offsets);
    class_list_t classes;
    deadline_step(32'h0, classes, offsets);
    if (count_class(classes, 2) != classes.size())
      fail($sformatf("job without a deadline ended early: %s", class_text(classes)));
  endtask

  function automatic string offset_text(class_list_t offsets);
    string text = "";
    foreach (offsets[p]) text = {text, $sformatf(" %0d", offsets[p])};
    return text;
  endfunction

  // Post the sweep job without a deadline and abort it, the abort presented gap cycles after the
  // doorbell is accepted; taken is the offset that the register port allowed
  task automatic abort_step(input int unsigned gap, output class_list_t classes,
                            output int taken);
    int job;
    int pairs;
    int generation;
    int doorbell_resp;
    int abort_resp;
    longint unsigned doorbell_cycle;
    longint unsigned abort_cycle;
    class_list_t offsets;
    job_desc desc = sweep_job();
    send_fill_background(sweep_fill, desc.fill_tag, sweep_units);
    stage_short(desc);
    while (stream_busy) @(posedge clk);
    start_record_log();
    pairs = tb_staging_pairs();
    generation = tb_tbl_generation();
    job = tb_job_post(sweep_fill);
    for (int p = 0; p < pairs; p++)
      expected.push_back('{job: job, pair: p, tag: desc.tag, gen_low: generation, gen_exact: 1,
                           may_end: 1});
    write_pair(RegDoorbell, 32'h1, RegAbort, 32'(desc.tag), gap, doorbell_cycle, abort_cycle,
               doorbell_resp, abort_resp);
    if (doorbell_resp != Okay || abort_resp != Okay)
      fail($sformatf("doorbell response %0d, abort response %0d", doorbell_resp, abort_resp));
    jobs_accepted++;
    records_posted += pairs;
    job_ring_first[job] = int'(record_log_first);
    record_log_posted = pairs;
    wait_records(100000);
    taken = int'(abort_cycle - doorbell_cycle);
    check_deadline(job, taken, doorbell_cycle, classes, offsets);
  endtask

  class_list_t abort_outcome[int];

  // Find the offsets K at which every abort step offsets_found the sweep
  task automatic check_abort_offset();
    string offsets_found = "";
    for (int shift = -8; shift <= 8; shift++) begin
      bit all_match = 1;
      foreach (abort_outcome[n]) begin
        if (!sweep_outcome.exists(n + shift) ||
            class_text(sweep_outcome[n + shift]) != class_text(abort_outcome[n]))
          all_match = 0;
      end
      if (all_match) offsets_found = {offsets_found, $sformatf(" %0d", shift)};
    end
    if (offsets_found == "")
      fail("no fixed offset between abort and deadline ends every abort step as the same deadline");
    else
      note($sformatf("an abort N cycles after the doorbell ends the job as deadline N + K, K of:%s",
                     offsets_found));
  endtask

  // Reset, the sweep job's fill, and two runs without a deadline, the second kept as reference
  task automatic sweep_start();
    class_list_t offsets;
    start_block(0, AbortRingBase, 9);
    fast_writes();
    stream_gap = 0;
    sweep_units = 16;
    sweep_fill = sched_fill(sweep_units, 8, 0);
    sweep_outcome.delete();
    abort_outcome.delete();
    stage(sweep_job());

    note("reference runs without a deadline");
    reference_step(offsets);
    reference_step(reference_offsets);
    note($sformatf("record address offsets from the doorbell:%s", offset_text(reference_offsets)));
  endtask

  // The largest deadline must never expire, and its job must take the reference's cycles, so
  // that the ordering check across deadlines holds
  task automatic sweep_close();
    class_list_t offsets;
    class_list_t classes;
    note("largest deadline, against the reference run");
    deadline_step(32'h7FFF_FFFF, classes, offsets);
    if (count_class(classes, 2) != classes.size())
      fail($sformatf("job with the largest deadline ended early: %s", class_text(classes)));
    foreach (offsets[p])
      if (offsets[p] != reference_offsets[p])
        fail($sformatf("record address offsets changed from the reference run:%s against%s",
                       offset_text(offsets), offset_text(reference_offsets)));
    check_sweep_order();
  endtask

  // Deadlines of 1 to 40 cycles and the reserved bit
  task automatic test_deadline_edges();
    class_list_t offsets;
    class_list_t classes;
    int pairs;
    int all_skipped = 0;
    int mixed = 0;
    sweep_start();
    pairs = reference_offsets.size();

    note("deadlines of 1 to 40 cycles");
    for (int deadline = 1; deadline <= 40; deadline++) sweep_step(deadline);

    // The abort and the doorbell take effect a fixed number of cycles after their acceptance,
    // which the interface leaves open up to the 8 cycles that the abort tests allow. An abort
    // accepted N cycles after the doorbell must then end the job as the deadline N + K does,
    // for one K of -8 to 8 in every step.
    note("aborts 5 to 14 cycles after the doorbell against the deadlines");
    for (int gap = 4; gap <= 13; gap++) begin
      int taken;
      abort_step(gap, classes, taken);
      note($sformatf("abort %0d cycles after the doorbell: %s", taken, class_text(classes)));
      if (!abort_outcome.exists(taken)) abort_outcome[taken] = classes;
      else if (class_text(abort_outcome[taken]) != class_text(classes))
        fail($sformatf("two aborts %0d cycles after the doorbell gave %s and %s", taken,
                       class_text(abort_outcome[taken]), class_text(classes)));
    end
    check_abort_offset();

    note("reserved bit 31");
    deadline_step(32'h8000_0001, classes, offsets);
    note($sformatf("deadline word 80000001: %s", class_text(classes)));
    foreach (classes[p])
      if (classes[p] != sweep_outcome[1][p])
        fail($sformatf("deadline word 80000001 gave %s, deadline 1 gave %s", class_text(classes),
                       class_text(sweep_outcome[1])));
    deadline_step(32'hFFFF_FFFF, classes, offsets);
    if (count_class(classes, 2) != pairs)
      fail($sformatf("job with deadline word ffffffff ended early: %s", class_text(classes)));

    sweep_close();
    foreach (sweep_outcome[d]) begin
      if (count_class(sweep_outcome[d], 0) == pairs) all_skipped++;
      if (count_class(sweep_outcome[d], 1) != 0 && count_class(sweep_outcome[d], 0) != 0) mixed++;
    end
    expect_min("sweep steps with every pair skipped", all_skipped, 1);
    expect_min("sweep steps with aborted and skipped pairs", mixed, 1);
  endtask

  // Deadlines that land on the last dispatch, the first result and the first record's address
  task automatic test_deadline_dispatch();
    int last;
    int smallest;
    sweep_start();
    last = reference_offsets.size() - 1;

    note("deadline on the last dispatch");
    find_edge(last, 1, smallest);
    note($sformatf("last pair first held by a core at deadline %0d", smallest));
    sweep_step(smallest + 1);

    note("deadline on the first result");
    find_edge(0, 2, smallest);
    note($sformatf("first pair first completes at deadline %0d", smallest));
    sweep_step(smallest + 1);

    note("deadline on the first record's write address");
    for (int delta = -1; delta <= 1; delta++) sweep_step(reference_offsets[0] + delta);
    sweep_close();
  endtask

  // Deadline word then doorbell in consecutive cycles, back-to-back jobs whose queue entry is
  // reused under a deadline, and jobs without a deadline behind them
  task automatic test_deadline_queue();
    class_list_t classes;
    class_list_t offsets;
    int fill;
    int job;
    int pairs;
    longint unsigned accepted;
    longint unsigned offset_first;
    longint unsigned offset_last;
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fast_writes();
    stream_gap = 0;
    fill = sched_fill(8, 8, 1);
    reuse_fills[0] = sched_fill(8 * NUM_CORES, 8, 0);
    for (int k = 1; k < 5; k++) reuse_fills[k] = sched_fill(8, 8, k);

    note("deadline written in the cycle before the doorbell");
    for (int gap = 0; gap <= 1; gap++) begin
      for (int turn = 0; turn < 2; turn++) begin
        logic [31:0] deadline = turn == 0 ? 32'd8 : 32'd0;
        desc = sched_job('h61, 8, 1, 8);
        desc.deadline = turn == 0 ? 32'd0 : 32'd8;
        stage(desc);
        send_fill(fill, desc.fill_tag, 8);
        start_record_log();
        post_after_deadline(fill, deadline, gap, job, accepted);
        wait_records(100000);
        check_deadline(job, int'(deadline), accepted, classes, offsets);
        note($sformatf("staged %0d, written %0d: %s", desc.deadline, deadline,
                       class_text(classes)));
        if (deadline == 0 && count_class(classes, 2) != classes.size())
          fail("the doorbell took the deadline staged before the last write");
        if (deadline != 0 && count_class(classes, 2) != 0)
          fail("the doorbell ignored the deadline written in the cycle before it");
      end
    end

    note("entry reuse: offsets of the doorbells behind a job without a deadline");
    reuse_round(0, offset_first, offset_last);
    note($sformatf("second doorbell %0d and fifth %0d cycles after the first", offset_first,
                   offset_last));
    for (int delta = -1; delta <= 1; delta++) begin
      longint unsigned first_again;
      longint unsigned last_again;
      note($sformatf("first job's deadline %0d cycles from the second doorbell", delta));
      reuse_round(int'(offset_first) + delta, first_again, last_again);
    end
    for (int delta = -2; delta <= 2; delta++) begin
      longint unsigned first_again;
      longint unsigned last_again;
      note($sformatf("first job's deadline %0d cycles from the fifth doorbell", delta));
      reuse_round(int'(offset_last) + delta, first_again, last_again);
      if (last_again != offset_last)
        note($sformatf("fifth doorbell %0d cycles after the first this time", last_again));
    end
  endtask

  // A job with a deadline on every core, then four jobs of one pair each posted back to back,
  // so that one of them takes the first job's queue entry whatever the queue's order. The second
  // has no deadline, the third the largest, the fourth one that is never reached and the fifth
  // a short one of its own.
  task automatic reuse_round(input int first_deadline, output longint unsigned offset_first,
                             output longint unsigned offset_last);
    localparam logic [31:0] Later[4] = '{32'd0, 32'h7FFF_FFFF, 32'd100000, 32'd300};
    class_list_t classes;
    class_list_t offsets;
    int jobs[5];
    longint unsigned accepted[5];
    int units = 8 * NUM_CORES;
    job_desc desc;
    desc = sched_job('h70, 8, NUM_CORES, units);
    desc.deadline = first_deadline;
    stage(desc);
    send_fill(reuse_fills[0], 'h70, units);
    start_record_log();
    sched_post(reuse_fills[0], jobs[0], accepted[0]);
    fork
      for (int k = 1; k < 5; k++) send_fill(reuse_fills[k], 'h70 + k, 8);
    join_none
    #0;
    for (int k = 1; k < 5; k++) begin
      desc = sched_job('h70 + k, 8, 1, 8);
      desc.deadline = Later[k - 1];
      stage_short(desc);
      sched_post(reuse_fills[k], jobs[k], accepted[k]);
    end
    offset_first = accepted[1] - accepted[0];
    offset_last = accepted[4] - accepted[0];
    wait_records(100000);
    while (stream_busy) @(posedge clk);
    reg_check(RegStatus, 32'h0, 32'(1 << StatusOwed));
    check_no_input_error();

    check_deadline(jobs[0], first_deadline, accepted[0], classes, offsets);
    note($sformatf("first job (deadline %0d): %s", first_deadline, class_text(classes)));
    for (int k = 1; k < 5; k++) begin
      check_deadline(jobs[k], int'(Later[k - 1]), accepted[k], classes, offsets);
      if (k < 4 && count_class(classes, 2) != classes.size())
        fail($sformatf("job %0d with deadline %0d, never reached, ended early: %s", k + 1,
                       Later[k - 1], class_text(classes)));
      if (k == 4) note($sformatf("fifth job (deadline 300): %s", class_text(classes)));
    end
  endtask

  // Claims on fill tags: jobs queued without fills, some aborted, fills arriving later
  int claim_fills[6];

  function automatic job_desc claim_job(int fill_tag);
    return sched_job(fill_tag, 4, 2, 8);
  endfunction

  task automatic expect_owed(bit owed, string where);
    logic [31:0] status;
    reg_read(RegStatus, status);
    if (status[StatusOwed] != owed)
      fail($sformatf("%s: STATUS %h, owed-fill bit expected %0d", where, status, owed));
  endtask

  task automatic post_claim(input int fill_tag, input int fill, output int job);
    job_desc desc = claim_job(fill_tag);
    stage_short(desc);
    post(fill, job);
  endtask

  // Job of many pairs that holds the head of the queue while the others wait behind it
  task automatic post_blocker(input int fill, output int job);
    job_desc desc = sched_job('h80, 8, 2 * NUM_CORES + 2, 16);
    stage_short(desc);
    send_fill(fill, 'h80, 16);
    post(fill, job);
  endtask

  task automatic test_claim_order();
    int blocker_fill;
    int jobs[4];
    int blocker;
    longint unsigned accepted;
    start_block(0, AbortRingBase, 9);
    for (int k = 0; k < 6; k++) claim_fills[k] = sched_fill(8, 4, k);
    blocker_fill = sched_fill(16, 8, 0);
    stage(claim_job('h20));

    note("two claims on one tag, the earlier aborted before either fill");
    post_claim('h21, claim_fills[0], jobs[0]);
    post_claim('h21, claim_fills[1], jobs[1]);
    abort_job(jobs[0], tb_job_tag(jobs[0]), accepted);
    expect_owed(1, "earlier claim aborted");
    refuse(claim_job('h21), 5);
    send_fill(claim_fills[0], 'h21, 8);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    send_fill(claim_fills[1], 'h21, 8);
    wait_records(100000);
    expect_skipped_job(jobs[0], 2);
    check_no_input_error();

    note("claims on two tags, a later claim aborted, fills in job order");
    post_claim('h22, claim_fills[2], jobs[0]);
    post_claim('h23, claim_fills[3], jobs[1]);
    post_claim('h22, claim_fills[4], jobs[2]);
    post_claim('h24, claim_fills[5], jobs[3]);
    abort_job(jobs[2], tb_job_tag(jobs[2]), accepted);
    expect_owed(1, "third job aborted");
    send_fill(claim_fills[2], 'h22, 8);
    send_fill(claim_fills[3], 'h23, 8);
    expect_owed(1, "before the aborted job's fill");
    send_fill(claim_fills[4], 'h22, 8);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    send_fill(claim_fills[5], 'h24, 8);
    wait_records(100000);
    expect_skipped_job(jobs[2], 2);
    check_no_input_error();

    note("two aborted claims on one tag between live ones, fills of the live jobs first");
    post_claim('h25, claim_fills[0], jobs[0]);
    post_claim('h26, claim_fills[1], jobs[1]);
    post_claim('h25, claim_fills[2], jobs[2]);
    post_claim('h27, claim_fills[3], jobs[3]);
    abort_job(jobs[0], tb_job_tag(jobs[0]), accepted);
    abort_job(jobs[2], tb_job_tag(jobs[2]), accepted);
    expect_owed(1, "two claims aborted");
    send_fill(claim_fills[1], 'h26, 8);
    send_fill(claim_fills[3], 'h27, 8);
    expect_owed(1, "live jobs' fills taken");
    send_fill(claim_fills[0], 'h25, 8);
    expect_owed(1, "one of two owed fills taken");
    send_fill(claim_fills[2], 'h25, 8);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    wait_records(100000);
    expect_skipped_job(jobs[0], 2);
    expect_skipped_job(jobs[2], 2);
    check_no_input_error();

    note("four claims on one tag, the first and third aborted");
    for (int k = 0; k < 4; k++) post_claim('h2E, claim_fills[k], jobs[k]);
    abort_job(jobs[0], tb_job_tag(jobs[0]), accepted);
    abort_job(jobs[2], tb_job_tag(jobs[2]), accepted);
    expect_owed(1, "first and third claims aborted");
    send_fill(claim_fills[0], 'h2E, 8);
    send_fill(claim_fills[1], 'h2E, 8);
    expect_owed(1, "second owed fill not yet sent");
    send_fill(claim_fills[2], 'h2E, 8);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    send_fill(claim_fills[3], 'h2E, 8);
    wait_records(100000);
    expect_skipped_job(jobs[0], 2);
    expect_skipped_job(jobs[2], 2);
    check_no_input_error();

    note("fill complete in a slot behind a busy head, its claim aborted");
    post_blocker(blocker_fill, blocker);
    post_claim('h28, claim_fills[4], jobs[0]);
    post_claim('h28, claim_fills[5], jobs[1]);
    send_fill(claim_fills[4], 'h28, 8);
    abort_job(jobs[0], tb_job_tag(jobs[0]), accepted);
    expect_owed(0, "aborted claim's fill already complete");
    send_fill(claim_fills[5], 'h28, 8);
    wait_records(100000);
    expect_skipped_job(jobs[0], 2);
    check_no_input_error();

    note("fill complete in a slot behind a busy head, the later claim aborted");
    post_blocker(blocker_fill, blocker);
    post_claim('h29, claim_fills[0], jobs[0]);
    post_claim('h29, claim_fills[1], jobs[1]);
    send_fill(claim_fills[0], 'h29, 8);
    abort_job(jobs[1], tb_job_tag(jobs[1]), accepted);
    expect_owed(1, "later claim aborted, its fill not sent");
    send_fill(claim_fills[1], 'h29, 8);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    wait_records(100000);
    expect_skipped_job(jobs[1], 2);
    check_no_input_error();

    note("claim aborted while its fill streams in");
    post_claim('h2A, claim_fills[2], jobs[0]);
    post_claim('h2B, claim_fills[3], jobs[1]);
    stream_pause_at = 30;
    send_fill_background(claim_fills[2], 'h2A, 8);
    while (!stream_paused) @(posedge clk);
    abort_job(jobs[0], tb_job_tag(jobs[0]), accepted);
    stream_paused = 0;
    stream_pause_at = -1;
    while (stream_busy) @(posedge clk);
    poll(RegStatus, 32'(1 << StatusOwed), 32'h0, 2000);
    send_fill(claim_fills[3], 'h2B, 8);
    wait_records(100000);
    expect_skipped_job(jobs[0], 2);
    check_no_input_error();

    note("fill of a later job before that of the head job: orphan");
    post_claim('h2C, claim_fills[4], jobs[0]);
    post_claim('h2D, claim_fills[5], jobs[1]);
    send_fill(claim_fills[5], 'h2D, 8);
    send_fill(claim_fills[4], 'h2C, 8);
    poll(RegIrqStatus, 32'(1 << IrqInputError), 32'(1 << IrqInputError), 4000);
    reg_check(RegErrDetail, 32'(1 << ErrOrphan), 32'h7);
    reg_write(RegErrDetail, 32'h7);
    reg_write(RegIrqStatus, 32'(1 << IrqInputError));

    // The spec does not say whether a claim whose fill was dropped as an orphan is owed, so the
    // list is cleared before the tag is used again
    abort_job(jobs[1], tb_job_tag(jobs[1]), accepted);
    wait_records(100000);
    expect_skipped_job(jobs[1], 2);
    reg_write(RegOwedClear, 32'h0);
    expect_owed(0, "after OWED_CLEAR");
    post_claim('h2D, claim_fills[0], jobs[2]);
    send_fill(claim_fills[0], 'h2D, 8);
    wait_records(100000);
    check_no_input_error();
  endtask

  // Deadlines while records wait behind a held write address channel
  task automatic test_deadline_stall();
    class_list_t classes;
    class_list_t offsets;
    int fill;
    int jobs[3];
    int job;
    int pairs;
    logic [31:0] status;
    longint unsigned accepted[3];
    longint unsigned settled;
    job_desc desc;

    // Allow 700 cycles a pair on each core, about 120 more than a full decode
    int waiting_deadline = 1000 + 700 * int'(ROB_ENTRIES / NUM_CORES);
    int full_deadline = 1000 + 700 * int'((ROB_ENTRIES + 8) / NUM_CORES);
    start_block(0, AbortRingBase, 9);
    fill = sched_fill(32, 8, 2);

    note("deadline expiring while every result of its job waits for the write channel");
    u_mem.aw_stall = 100;
    desc = sched_job('h90, 8, ROB_ENTRIES, 32);
    desc.deadline = waiting_deadline;
    stage(desc);
    send_fill(fill, 'h90, 32);
    start_record_log();
    sched_post(fill, jobs[0], accepted[0]);
    poll(RegStatus, 32'h0000_0270, 32'h0, 8000);
    settled = cycle;
    if (settled + 100 > accepted[0] + waiting_deadline)
      fail("the job's results were not all in before its deadline, so the check cannot run");
    while (cycle < accepted[0] + waiting_deadline + 200) @(posedge clk);
    u_mem.aw_stall = 0;
    wait_records(100000);
    check_deadline(jobs[0], waiting_deadline, accepted[0], classes, offsets);
    note($sformatf("results in %0d cycles after the doorbell: %s", settled - accepted[0],
                   class_text(classes)));
    if (count_class(classes, 2) != classes.size())
      fail("a result that waited for the write channel was changed by the expiry");

    // The reorder buffer fills and dispatch stops, so no pair is in a core at the expiry
    note("deadline expiring with the reorder buffer full and pairs left to dispatch");
    u_mem.aw_stall = 100;
    pairs = ROB_ENTRIES + 8 + 2 * NUM_CORES + 2;
    desc = sched_job('h91, 8, pairs, 32);
    desc.deadline = full_deadline;
    stage_short(desc);
    send_fill(fill, 'h91, 32);
    start_record_log();
    sched_post(fill, jobs[0], accepted[0]);

    note("a job behind it with an earlier deadline, and one without");
    desc = sched_job('h92, 8, 2, 32);
    desc.deadline = 3000;
    stage_short(desc);
    sched_post(fill, jobs[1], accepted[1]);
    send_fill_background(fill, 'h92, 32);
    desc = sched_job('h93, 8, 2, 32);
    desc.deadline = 0;
    stage_short(desc);
    sched_post(fill, jobs[2], accepted[2]);
    idle_cycles(300);
    poll(RegStatus, 32'h0000_0200, 32'h0, 11000);
    settled = cycle;
    reg_read(RegStatus, status);
    if (status[6:4] == 0) fail("no job was left in the queue behind the full reorder buffer");
    if (settled + 100 > accepted[0] + full_deadline)
      fail("the cores were still busy close to the deadline, so the check cannot run");
    while (cycle < accepted[0] + full_deadline + 100) begin
      reg_read(RegStatus, status);
      if (status[9]) fail($sformatf("a core took a pair %0d cycles after the doorbell, with the reorder buffer full",
                                    cycle - accepted[0]));
      idle_cycles(40);
    end
    send_fill_background(fill, 'h93, 32);
    u_mem.aw_stall = 20;
    wait_records(100000);
    check_deadline(jobs[0], full_deadline, accepted[0], classes, offsets);
    note($sformatf("settled %0d cycles after the doorbell: %s", settled - accepted[0],
                   class_text(classes)));
    if (count_class(classes, 1) != 0) fail("a pair was aborted, but no core held one at the expiry");
    if (count_class(classes, 2) < int'(ROB_ENTRIES))
      fail($sformatf("%0d results kept, fewer than the %0d reorder entries", count_class(classes, 2),
                     ROB_ENTRIES));
    if (count_class(classes, 0) == 0) fail("no pair was skipped, but some were never dispatched");
    expect_skipped_job(jobs[1], 2);
    check_deadline(jobs[2], 0, accepted[2], classes, offsets);

    note("deadline expiring while the last write response is held");
    u_mem.b_hold = 1;
    desc = sched_job('h94, 8, 1, 32);
    desc.deadline = 2500;
    stage_short(desc);
    send_fill(fill, 'h94, 32);
    start_record_log();
    sched_post(fill, job, accepted[0]);
    while (u_mem.b_pending == 0 && cycle < accepted[0] + 2500) @(posedge clk);
    if (u_mem.b_pending == 0) fail("the record was not written before the deadline, so the check cannot run");
    while (cycle < accepted[0] + 2600) @(posedge clk);
    u_mem.b_hold = 0;
    wait_records(100000);
    check_deadline(job, 2500, accepted[0], classes, offsets);
    if (count_class(classes, 2) != classes.size())
      fail($sformatf("record written before the deadline changed: %s", class_text(classes)));
  endtask

  // Deadlines with one core drained, with a core draining and with a core waking
  task automatic test_deadline_drain();
    class_list_t classes;
    class_list_t offsets;
    int fill;
    int job;
    int last = NUM_CORES - 1;
    longint unsigned accepted;
    logic [31:0] all_on = 32'((1 << NUM_CORES) - 1);
    logic [31:0] one_off = all_on & ~(32'd1 << last);
    logic [7:0] one_offline = all_states(0) & ~(8'h3 << 2 * last) | (8'h2 << 2 * last);
    job_desc desc;
    start_block(0, AbortRingBase, 9);
    fast_writes();
    fill = sched_fill(32, 8, 3);

    note("deadline with one core offline");
    reg_write(RegCoreOnline, one_off);
    wait_core_states(one_offline);
    for (int deadline = 200; deadline <= 1400; deadline += 600) begin
      desc = sched_job('hA0, 8, 2 * NUM_CORES + 1, 32);
      desc.deadline = deadline;
      stage(desc);
      send_fill(fill, 'hA0, 32);
      start_record_log();
      written_target = records_posted + 2 * NUM_CORES + 1;
      written_cycle = 0;
      sched_post(fill, job, accepted);
      wait_records(100000);
      check_deadline(job, deadline, accepted, classes, offsets);
      check_deadline_bound(job, deadline, accepted, classes, offsets);
      written_target = 0;
      note($sformatf("deadline %0d: %s", deadline, class_text(classes)));
      wait_core_states(one_offline);
    end

    note("deadline expiring while a core drains its pair");
    reg_write(RegCoreOnline, all_on);
    wait_core_states(all_states(0));
    desc = sched_job('hA1, 8, NUM_CORES, 32);
    desc.deadline = 400;
    stage_short(desc);
    send_fill(fill, 'hA1, 32);
    start_record_log();
    sched_post(fill, job, accepted);
    while (cycle < accepted + 100) @(posedge clk);
    reg_write(RegCoreOnline, one_off);
    wait_records(100000);
    check_deadline(job, 400, accepted, classes, offsets);
    note($sformatf("deadline 400, last core drained at 100: %s", class_text(classes)));
    if (count_class(classes, 1) != int'(NUM_CORES))
      fail($sformatf("%0d of %0d pairs in cores at the expiry were aborted", count_class(classes, 1),
                     NUM_CORES));
    wait_core_states(one_offline);

    note("short deadline posted while a core wakes");
    desc = sched_job('hA2, 8, 2 * NUM_CORES, 32);
    desc.deadline = 0;
    stage(desc);
    send_fill(fill, 'hA2, 32);
    start_record_log();
    reg_write(RegCoreOnline, all_on);
    post_after_deadline(fill, 32'd30, 0, job, accepted);
    wait_records(100000);
    check_deadline(job, 30, accepted, classes, offsets);
    note($sformatf("deadline 30 on waking: %s", class_text(classes)));
    wait_core_states(all_states(0));

    note("job without a deadline on every core after the drains");
    desc = sched_job('hA3, 8, 2 * NUM_CORES, 32);
    stage(desc);
    send_fill(fill, 'hA3, 32);
    start_record_log();
    sched_post(fill, job, accepted);
    wait_records(100000);
  endtask
