// Stop-bit and 3-bit mode tests

  import "DPI-C" function int tb_image_copy(input int id);
  import "DPI-C" function void tb_image_set_bit(input int id, input int beat, input int bit_index,
                                                input int value);
  import "DPI-C" function int tb_image_bit(input int id, input int beat, input int bit_index);
  import "DPI-C" function int tb_fill_set(input int fill, input int first_unit, input int level);
  import "DPI-C" function int tb_pair_stopped(input int job, input int pair, input int generation);

  localparam int StopBeat = 1;
  localparam int StopFillUnits = 64;
  localparam logic [39:0] StopRingBase = 40'h06_0000_0000;

  // Largest cost of a stopped pair between two decodes on one core. A stopped pair that waited
  // for the decode ahead would hold back the next decode by at least that pair's gather, which
  // is 108 cycles at level 16.
  localparam int unsigned StopPairCost = 32;

  typedef int stop_list_t[$];

  int unsigned stopped_records = 0;
  stop_list_t stop_bits_of[16];
  int stop_set_image[16];
  int stop_mode_of[16];

  // Outcome of the last abort or deadline step
  int unsigned stop_step_stopped = 0;
  int unsigned stop_step_aborted = 0;
  int unsigned stop_step_ended = 0;

  // Stopped pairs as the interface specification defines them. The model's record of such a
  // pair must be the stopped record, and the cycle count check of the caller expects 0.
  function automatic bit stop_record(int job, int pair, int generation, logic [255:0] want);
    if (tb_pair_stopped(job, pair, generation) != 1) return 0;
    stopped_records++;
    if (want[35:32] != 4'(StatusEarlyTerm) || want[47:44] != 4'hF || want[63:48] != '0 ||
        want[79:64] != '0 || want[255:116] != '0)
      fail($sformatf("model record of stopped job %0d pair %0d is not a stopped record (%s, RNTI index %0h, metric %0d)",
                     job, pair, status_name(int'(want[35:32])), want[47:44], want[79:64]));
    return 1;
  endfunction

  // Bit of beat 1 that stops a code
  function automatic int stop_position(int level, int a_len, bit pbch = 0);
    int index = pbch ? 5 : code_ceil_log2(level);
    int k = pbch ? 56 : (a_len < 12 ? 12 : a_len) + 24;
    return 20 * index + (k - 36) / 8;
  endfunction

  // Shortened codes as the decoder algorithm document defines them
  function automatic bit stop_shortened(int level, int a_len);
    int k = (a_len < 12 ? 12 : a_len) + 24;
    int e = 108 * level;
    int n = 1 << code_log2_n(k, e);
    return e < n && 16 * k > 7 * e;
  endfunction

  // Copy of an image with every bit of beat 1 cleared, then the listed ones set
  function automatic int stop_image(int base, stop_list_t bits);
    int image = tb_image_copy(base);
    for (int b = 0; b < 128; b++)
      if (tb_image_bit(image, StopBeat, b) != 0) tb_image_set_bit(image, StopBeat, b, 0);
    foreach (bits[i]) tb_image_set_bit(image, StopBeat, bits[i], 1);
    if (tb_image_crc_ok(image) != 1) $fatal(1, "derived image fails its CRC-32");
    return image;
  endfunction

  // Reserved bits of beat 1, which must stop nothing
  function automatic void stop_add_reserved(ref stop_list_t bits);
    for (int l = 0; l < 6; l++) for (int b = 17; b < 20; b++) bits.push_back(20 * l + b);
    for (int b = 120; b < 128; b++) bits.push_back(b);
  endfunction

  // ib4 in every set, or modes alternating by set with both families of each mode
  function automatic int stop_base(bit alternate, int set);
    if (!alternate) return image_ib4[set];
    if (set % 2 == 1) return set % 4 == 1 ? image_ib3[set] : image_uniform3[set];
    return set % 4 == 0 ? image_ib4[set] : image_uniform4[set];
  endfunction

  // Commit the default boundaries alone, so that the sets of a fill are known
  task automatic stop_boundaries();
    for (int b = 1; b <= 15; b++) set_boundary(b, boundary_default[b-1]);
    commit(16'h0);
    foreach (stop_bits_of[s]) stop_bits_of[s].delete();
  endtask

  // Load every set with its derived image, four at a time because only four banks are free
  task automatic stop_load(bit alternate, bit reserved = 0);
    for (int s = 0; s < 16; s++) begin
      stop_list_t bits = stop_bits_of[s];
      if (reserved) stop_add_reserved(bits);
      stop_set_image[s] = stop_image(stop_base(alternate, s), bits);
      stop_mode_of[s] = tb_image_bit(stop_set_image[s], 0, 0);
      load_set(s, stop_set_image[s]);
      if (s % 4 == 3) commit(16'hF << (s - 3));
    end
    check_table_registers();
  endtask

  // Stop a code at the set that one candidate of the fill chooses
  function automatic int stop_at(int fill, int unit, int level, int a_len, bit pbch = 0);
    int set = tb_fill_set(fill, unit, level);
    int position = stop_position(level, a_len, pbch);
    if (set < 0) $fatal(1, "no set for unit %0d level %0d", unit, level);
    if (!(position inside {stop_bits_of[set]})) stop_bits_of[set].push_back(position);
    return set;
  endfunction

  // Stopped pairs of a posted job at the latest generation
  function automatic int unsigned stop_count(int job);
    int unsigned count = 0;
    for (int p = 0; p < tb_job_pairs(job); p++)
      if (tb_pair_stopped(job, p, tb_tbl_generation()) == 1) count++;
    return count;
  endfunction

  // Keep core 0 alone online, or bring every core back
  task automatic stop_single_core(bit single);
    if (NUM_CORES == 1) return;
    reg_write(RegCoreOnline, single ? 32'h1 : 32'((1 << NUM_CORES) - 1));
    wait_core_states(single ? (all_states(2) & 8'hFC) : all_states(0));
  endtask

  // Noise fill with clean level-16 frames at units 0 and 16
  function automatic int stop_fill();
    int fill = new_fill(StopFillUnits, 4, 8);
    place(fill, 0, frame(0, 140, 16, 0));
    place(fill, 16, frame(0, 140, 16, 0, 1));
    return fill;
  endfunction

  // Timed job on a fast write channel, from the doorbell to the last write response
  task automatic stop_timed(input job_desc desc, input int fill, output longint unsigned total);
    int job;
    longint unsigned start;
    stage(desc);
    send_fill(fill, desc.fill_tag, StopFillUnits);
    idle_cycles(100);
    start = u_mem.cycle;
    post(fill, job);
    wait_records();
    total = u_mem.last_b_cycle - start;
  endtask

  // Stopped and decoded pairs of every level in one job, then their cost on one core
  task automatic test_stop_mix();
    int fill;
    int job;
    int unsigned stopped_before;
    int unsigned decoded_before;
    int unsigned expected_stops = 0;
    longint unsigned time_decoded;
    longint unsigned time_mixed;
    longint unsigned time_stopped;
    job_desc desc;
    start_block(-1, StopRingBase, 8);
    stop_boundaries();

    // Place clean frames below unit 48 and leave noise above
    fill = new_fill(StopFillUnits, 4, 8);
    place(fill, 0, frame(0, 140, 16, 0));
    place(fill, 16, frame(0, 140, 8, 0));
    place(fill, 24, frame(1, 32, 8, 0));
    place(fill, 32, frame(0, 140, 4, 0));
    place(fill, 36, frame(0, 40, 4, 0));
    place(fill, 40, frame(0, 140, 2, 0));
    place(fill, 42, frame(0, 100, 2, 0));
    place(fill, 44, frame(0, 40, 1, 0));
    place(fill, 45, frame(0, 84, 1, 0));
    place(fill, 46, frame(0, 24, 1, 0));
    place(fill, 47, frame(0, 40, 1, 0, 1), 4);

    // Stop the noise of some codes at the sets it chooses
    void'(stop_at(fill, 48, 16, 140));
    void'(stop_at(fill, 48, 8, 140));
    void'(stop_at(fill, 56, 8, 140));
    void'(stop_at(fill, 56, 8, 32, 1));
    for (int u = 48; u < 64; u += 4) void'(stop_at(fill, u, 4, 140));
    void'(stop_at(fill, 48, 4, 20));
    for (int u = 48; u < 64; u += 2) void'(stop_at(fill, u, 2, 100));
    for (int u = 48; u < 64; u++) void'(stop_at(fill, u, 1, 40));
    foreach (stop_bits_of[s])
      if (stop_bits_of[s].size() != 0) note($sformatf("set %0d stops bits %p", s, stop_bits_of[s]));
    stop_load(0, 1);
    stopped_before = stopped_records;
    decoded_before = status_count[StatusOk] + status_count[StatusCrcFail] +
                     status_count[StatusEarlyTerm];

    note("job of levels 16, 8 and 4 and PBCH");
    desc = new_job(1);
    desc.size_word[0] = size_word(140);
    desc.size_word[1] = size_word(40);
    desc.size_word[2] = size_word(20);
    desc.size_word[3] = size_word(32, 1);
    desc.cand.push_back(cand_word(0, 16, 4'b0001));
    desc.cand.push_back(cand_word(48, 16, 4'b0011));
    desc.cand.push_back(cand_word(16, 8, 4'b0001));
    desc.cand.push_back(cand_word(48, 8, 4'b0101));
    desc.cand.push_back(cand_word(56, 8, 4'b1001));
    desc.cand.push_back(cand_word(24, 8, 4'b1000));
    desc.cand.push_back(cand_word(32, 4, 4'b0001));
    desc.cand.push_back(cand_word(48, 4, 4'b0101));
    desc.cand.push_back(cand_word(52, 4, 4'b0001));
    desc.cand.push_back(cand_word(36, 4, 4'b0010));
    desc.cand.push_back(cand_word(56, 4, 4'b0011));
    desc.cand.push_back(cand_word(60, 4, 4'b0001));
    run_job(desc, fill, StopFillUnits, job);
    expected_stops += stop_count(job);

    note("job of levels 4, 2 and 1 across bucket edges");
    desc = new_job(2, 2, 5, 1);
    desc.size_word[0] = size_word(19);
    desc.size_word[1] = size_word(20);
    desc.size_word[2] = size_word(100);
    desc.size_word[3] = size_word(84);
    desc.cand.push_back(cand_word(48, 4, 4'b0011));
    desc.cand.push_back(cand_word(42, 2, 4'b0100));
    for (int u = 48; u < 64; u += 2) desc.cand.push_back(cand_word(u, 2, 4'b0100));
    desc.cand.push_back(cand_word(45, 1, 4'b1000));
    for (int u = 48; u < 56; u++) desc.cand.push_back(cand_word(u, 1, 4'b1000));
    run_job(desc, fill, StopFillUnits, job);
    expected_stops += stop_count(job);

    note("job of shortened codes at levels 1 and 2");
    desc = new_job(3, 1, 3, 2);
    desc.size_word[0] = size_word(24);
    desc.size_word[1] = size_word(140);
    desc.size_word[2] = size_word(40);
    desc.size_word[3] = size_word(12);
    desc.cand.push_back(cand_word(44, 1, 4'b0100));
    for (int u = 47; u < 64; u++) desc.cand.push_back(cand_word(u, 1, u % 3 ? 4'b0100 : 4'b1100));
    desc.cand.push_back(cand_word(46, 1, 4'b0001));
    desc.cand.push_back(cand_word(40, 2, 4'b0010));
    desc.cand.push_back(cand_word(48, 2, 4'b0010));
    run_job(desc, fill, StopFillUnits, job);
    expected_stops += stop_count(job);
    wait_records();
    note($sformatf("%0d stopped records, %0d expected from the stop bits",
                   stopped_records - stopped_before, expected_stops));
    if (stopped_records - stopped_before != expected_stops)
      fail($sformatf("scoreboard saw %0d stopped records, the stop bits give %0d",
                     stopped_records - stopped_before, expected_stops));
    expect_min("stopped records", stopped_records - stopped_before, 20);
    expect_min("decoded records", status_count[StatusOk] + status_count[StatusCrcFail] +
               status_count[StatusEarlyTerm] - decoded_before - (stopped_records - stopped_before),
               20);

    // Full decodes at level 16 from unit 0, stopped noise from unit 48
    note("stopped pairs between decodes on one core, against the decodes alone");
    stop_single_core(1);
    fast_writes();
    stream_gap = 0;
    desc = new_job(4);
    desc.size_word[0] = size_word(140);
    for (int p = 0; p < 8; p++) desc.cand.push_back(cand_word(0, 16, 4'b0001));
    stop_timed(desc, fill, time_decoded);
    desc = new_job(5);
    desc.size_word[0] = size_word(140);
    for (int p = 0; p < 8; p++) begin
      desc.cand.push_back(cand_word(0, 16, 4'b0001));
      desc.cand.push_back(cand_word(48, 16, 4'b0001));
    end
    stopped_before = stopped_records;
    stop_timed(desc, fill, time_mixed);
    if (stopped_records - stopped_before != 8)
      fail($sformatf("%0d of the 8 noise pairs were stopped", stopped_records - stopped_before));
    desc = new_job(6);
    desc.size_word[0] = size_word(140);
    for (int p = 0; p < 8; p++) desc.cand.push_back(cand_word(48, 16, 4'b0001));
    stop_timed(desc, fill, time_stopped);
    note($sformatf("8 decodes %0d cycles, with 8 stopped pairs between them %0d, 8 stopped pairs alone %0d",
                   time_decoded, time_mixed, time_stopped));
    if (time_mixed > time_decoded + 8 * StopPairCost)
      fail($sformatf("8 stopped pairs added %0d cycles to 8 decodes, more than %0d",
                     time_mixed - time_decoded, 8 * StopPairCost));
    stop_single_core(0);
  endtask

  // Image of the target set that has the stop bit is mapped
  bit stop_commit_state = 1;

  // One job with a commit that flips the stop bit, presented gap cycles after the doorbell
  task automatic stop_commit_step(input job_desc desc, input int fill, input int target,
                                  input int image_on, input int image_off, input int unsigned gap,
                                  output int unsigned old_pairs, output int unsigned new_pairs,
                                  output int unsigned stopped_pairs);
    int job;
    int pairs;
    int generation;
    int first;
    int previous;
    int resp_doorbell;
    int resp_commit;
    longint unsigned doorbell_cycle;
    longint unsigned commit_cycle;

    // Stage the other image of the target set
    load_set(target, stop_commit_state ? image_off : image_on);
    send_fill_background(fill, desc.fill_tag, StopFillUnits);
    stage_short(desc);
    while (stream_busy) @(posedge clk);

    // The model commits first, because a dispatch may take the new generation at once
    pairs = tb_staging_pairs();
    generation = tb_tbl_generation();
    first = int'(host_rd);
    job = tb_job_post(fill);
    for (int p = 0; p < pairs; p++)
      expected.push_back('{job: job, pair: p, tag: desc.tag, gen_low: generation, gen_exact: 0,
                           may_end: 0});
    void'(tb_tbl_commit(1 << target));
    write_pair(RegDoorbell, 32'h1, RegTblCommit, 32'(1 << target), gap, doorbell_cycle,
               commit_cycle, resp_doorbell, resp_commit);
    if (resp_doorbell != Okay || resp_commit != Okay)
      fail($sformatf("doorbell response %0d, commit response %0d", resp_doorbell, resp_commit));
    jobs_accepted++;
    records_posted += pairs;
    stop_commit_state = !stop_commit_state;
    wait_records(100000);

    // Pairs are dispatched in pair order, so their generations never fall
    old_pairs = 0;
    new_pairs = 0;
    stopped_pairs = 0;
    previous = generation;
    for (int p = 0; p < pairs; p++) begin
      logic [255:0] record = ring_record(first + p);
      int record_generation = int'(record[95:80]);
      if (record_generation < previous)
        fail($sformatf("gap %0d: pair %0d has generation %0d after generation %0d", gap, p,
                       record_generation, previous));
      previous = record_generation;
      if (record_generation == generation) old_pairs++;
      else new_pairs++;
      if (tb_pair_stopped(job, p, record_generation) == 1) stopped_pairs++;
    end
    note($sformatf("commit %0d cycles after the doorbell: %0d pairs at generation %0d, %0d at %0d, %0d stopped",
                   int'(commit_cycle - doorbell_cycle), old_pairs, generation, new_pairs,
                   generation + 1, stopped_pairs));
  endtask

  task automatic test_stop_commit();
    int fill;
    int target;
    int image_on;
    int image_off;
    stop_list_t no_bits;
    int unsigned split = 0;
    int unsigned all_old = 0;
    int unsigned all_new = 0;
    int unsigned mixed_stops = 0;
    int positions[$];
    job_desc desc;
    start_block(-1, StopRingBase, 8);
    fast_writes();
    stream_gap = 0;
    stop_boundaries();
    fill = new_fill(StopFillUnits, 4, 8);
    place(fill, 0, frame(0, 140, 4, 0));
    place(fill, 4, frame(0, 140, 4, 0, 1));

    // Noise candidates that share one set, whose stop bit for level 4 and K = 164 flips
    target = tb_fill_set(fill, 16, 4);
    for (int u = 16; u < 64; u += 4) if (tb_fill_set(fill, u, 4) == target) positions.push_back(u);
    if (positions.size() < 3) $fatal(1, "only %0d noise candidates in set %0d", positions.size(),
                                      target);
    void'(stop_at(fill, 16, 4, 140));
    stop_load(0);
    image_on = stop_set_image[target];
    image_off = stop_image(stop_base(0, target), no_bits);
    stop_commit_state = 1;
    note($sformatf("set %0d flips its stop bit for level 4 and K = 164", target));

    desc = new_job(7);
    desc.size_word[0] = size_word(140);
    desc.cand.push_back(cand_word(positions[0], 4, 4'b0001));
    desc.cand.push_back(cand_word(positions[1], 4, 4'b0001));
    desc.cand.push_back(cand_word(0, 4, 4'b0001));
    desc.cand.push_back(cand_word(positions[2], 4, 4'b0001));
    desc.cand.push_back(cand_word(4, 4, 4'b0001));
    desc.cand.push_back(cand_word(positions[0], 4, 4'b0001));
    stage(desc);
    for (int gap = 0; gap <= 96; gap += gap < 24 ? 1 : 8) begin
      int unsigned old_pairs;
      int unsigned new_pairs;
      int unsigned stopped_pairs;
      stop_commit_step(desc, fill, target, image_on, image_off, gap, old_pairs, new_pairs,
                       stopped_pairs);
      if (old_pairs != 0 && new_pairs != 0) split++;
      if (new_pairs == 0) all_old++;
      if (old_pairs == 0) all_new++;
      if (old_pairs != 0 && new_pairs != 0 && stopped_pairs != 0 && stopped_pairs < 4)
        mixed_stops++;
    end
    note($sformatf("%0d steps all old, %0d all new, %0d split, %0d split with stopped and decoded noise",
                   all_old, all_new, split, mixed_stops));
    expect_min("steps split between two generations", split, 2);
    expect_min("split steps with stopped and decoded noise pairs", mixed_stops, 1);
    expect_min("steps at the new generation alone", all_new, 1);
  endtask

  // Abort or deadline step of a job on its complete fill. gap is the abort's offset from the
  // doorbell, or -1 for a deadline step.
  task automatic stop_end_step(input job_desc desc, input int fill, input int deadline,
                               input int gap, output class_list_t classes);
    int job;
    int pairs;
    int generation;
    int resp_doorbell;
    int resp_abort;
    int expiry;
    longint unsigned doorbell_cycle;
    longint unsigned abort_cycle;
    class_list_t offsets;
    desc.deadline = 32'(deadline);
    send_fill_background(fill, desc.fill_tag, StopFillUnits);
    stage_short(desc);
    while (stream_busy) @(posedge clk);
    start_record_log();
    pairs = tb_staging_pairs();
    if (gap < 0) begin
      written_target = records_posted + pairs;
      written_cycle = 0;
      sched_post(fill, job, doorbell_cycle);
      expiry = deadline;
    end else begin
      generation = tb_tbl_generation();
      job = tb_job_post(fill);
      for (int p = 0; p < pairs; p++)
        expected.push_back('{job: job, pair: p, tag: desc.tag, gen_low: generation, gen_exact: 1,
                             may_end: 1});
      write_pair(RegDoorbell, 32'h1, RegAbort, 32'(desc.tag), gap, doorbell_cycle, abort_cycle,
                 resp_doorbell, resp_abort);
      if (resp_doorbell != Okay || resp_abort != Okay)
        fail($sformatf("doorbell response %0d, abort response %0d", resp_doorbell, resp_abort));
      jobs_accepted++;
      records_posted += pairs;
      job_ring_first[job] = int'(record_log_first);
      record_log_posted = pairs;
      expiry = int'(abort_cycle - doorbell_cycle);
    end
    wait_records(100000);
    check_deadline(job, expiry, doorbell_cycle, classes, offsets);
    if (gap < 0 && deadline != 0) check_deadline_bound(job, deadline, doorbell_cycle, classes,
                                                       offsets);
    written_target = 0;

    // A stopped pair never starts a decode, so its aborted record counts no cycles
    stop_step_stopped = 0;
    stop_step_aborted = 0;
    stop_step_ended = count_class(classes, 0) + count_class(classes, 1);
    for (int p = 0; p < pairs; p++) begin
      logic [255:0] record = ring_record(job_ring_first[job] + p);
      if (tb_pair_stopped(job, p, tb_tbl_generation()) != 1) continue;
      if (classes[p] == 1) begin
        stop_step_aborted++;
        if (record[107:96] != '0)
          fail($sformatf("aborted record of stopped pair %0d has a cycle count of %0d", p,
                         record[107:96]));
      end
      if (classes[p] == 2) stop_step_stopped++;
    end
    note($sformatf("%s %0d: %s", gap < 0 ? "deadline" : "abort", expiry, class_text(classes)));
  endtask

  task automatic test_stop_abort();
    int fill;
    int unsigned aborted_stops = 0;
    int unsigned kept_stops = 0;
    int order[4] = '{32, 0, 48, 16};
    class_list_t classes;
    job_desc shapes[2];
    start_block(-1, AbortRingBase, 9);
    fast_writes();
    stream_gap = 0;
    stop_boundaries();
    fill = stop_fill();
    void'(stop_at(fill, 32, 16, 140));
    void'(stop_at(fill, 48, 16, 140));
    stop_load(0);

    // A stopped pair first, and a stopped pair behind a decode on the same core
    shapes[0] = new_job('h61);
    shapes[1] = new_job('h62);
    foreach (shapes[i]) shapes[i].size_word[0] = size_word(140);
    foreach (order[p]) begin
      shapes[0].cand.push_back(cand_word(order[p], 16, 4'b0001));
      shapes[1].cand.push_back(cand_word(order[(p + 1) % 4], 16, 4'b0001));
    end
    foreach (shapes[i]) begin
      int first = i == 0 ? 0 : 100;
      int last = i == 0 ? 200 : 400;
      if (i == 1) stop_single_core(1);
      stage(shapes[i]);
      note($sformatf("shape %0d, reference without a deadline", i));
      stop_end_step(shapes[i], fill, 0, -1, classes);
      for (int pass = 0; pass < 2; pass++) begin
        note($sformatf("shape %0d, %s from %0d to %0d cycles", i, pass ? "deadlines" : "aborts",
                       first, last));
        for (int offset = first; offset <= last; offset += 10) begin
          if (pass == 0) stop_end_step(shapes[i], fill, 0, offset, classes);
          else stop_end_step(shapes[i], fill, offset + 1, -1, classes);
          if (stop_step_aborted != 0) aborted_stops++;
          if (stop_step_stopped != 0 && stop_step_ended != 0) kept_stops++;
        end
      end
    end
    stop_single_core(0);
    note($sformatf("%0d steps aborted a stopped pair, %0d kept a stopped record in an ended job",
                   aborted_stops, kept_stops));
    expect_min("steps that abort a stopped pair", aborted_stops, 2);
    expect_min("steps that keep a stopped record in an ended job", kept_stops, 2);
  endtask

  // Stopped and decoder results waiting together behind a held write address channel
  task automatic test_stop_backpressure();
    int fill;
    int job;
    int unsigned stopped_before;
    int unsigned holds[$];
    longint unsigned reference_cycle;
    class_list_t offsets;
    job_desc desc;
    start_block(-1, StopRingBase, 8);
    fast_writes();
    stream_gap = 0;
    stop_boundaries();
    fill = stop_fill();
    void'(stop_at(fill, 32, 16, 140));
    void'(stop_at(fill, 48, 16, 140));
    stop_load(0);
    stop_single_core(1);
    desc = new_job('h70);
    desc.size_word[0] = size_word(140);
    for (int p = 0; p < 4; p++) begin
      desc.cand.push_back(cand_word(16 * (p % 2), 16, 4'b0001));
      desc.cand.push_back(cand_word(32 + 16 * (p % 2), 16, 4'b0001));
    end
    stage(desc);

    // Reference run, whose first record address marks the end of the first decode
    note("reference run on a free write channel");
    start_record_log();
    send_fill(fill, desc.fill_tag, StopFillUnits);
    sched_post(fill, job, reference_cycle);
    wait_records();
    for (int p = 0; p < 8; p++) offsets.push_back(int'(record_aw(job_ring_first[job] + p) -
                                                       reference_cycle));
    note($sformatf("record address offsets from the doorbell:%s", offset_text(offsets)));
    for (int delta = -6; delta <= 6; delta += 2) holds.push_back(offsets[0] + delta);
    holds.push_back(offsets[0] / 2);
    holds.push_back(offsets[2]);
    holds.push_back(offsets[4] + 3);
    holds.push_back(offsets[7] + 500);
    holds.push_back(6000);

    foreach (holds[h]) begin
      longint unsigned accepted;
      stopped_before = stopped_records;
      start_record_log();
      u_mem.aw_stall = 100;
      stage_short(desc);
      send_fill(fill, desc.fill_tag, StopFillUnits);
      sched_post(fill, job, accepted);
      while (cycle < accepted + longint'(holds[h])) @(posedge clk);
      if (records_written != records_posted - 8)
        fail($sformatf("records were written while the write address channel was held"));
      u_mem.aw_stall = 0;
      wait_records();
      note($sformatf("write channel held %0d cycles from the doorbell: %0d stopped records",
                     holds[h], stopped_records - stopped_before));
      if (stopped_records - stopped_before != 4)
        fail($sformatf("%0d of the 4 noise pairs were stopped", stopped_records - stopped_before));
    end
    stop_single_core(0);
  endtask

  // A forced set never stops a pair, even below the lowest set that does not stop
  task automatic test_stop_forced();
    int fill;
    int job;
    int floor_set = 0;
    int unsigned stopped_before;
    int unsigned decoded_before;
    int forced_sets[3];
    int pairs = 0;
    job_desc desc;
    start_block(-1, StopRingBase, 8);
    stop_boundaries();
    fill = new_fill(StopFillUnits, 4, 8);
    place(fill, 0, frame(0, 140, 4, 0));
    place(fill, 4, frame(0, 40, 8, 0));
    place(fill, 12, frame(0, 140, 4, 0, 1), 3);

    // Every set up to the noise sets stops every code
    for (int u = 16; u < 64; u += 4) begin
      int set = tb_fill_set(fill, u, 4);
      if (set + 1 > floor_set) floor_set = set + 1;
    end
    for (int u = 16; u < 64; u += 8) begin
      int set = tb_fill_set(fill, u, 8);
      if (set + 1 > floor_set) floor_set = set + 1;
    end
    if (floor_set >= 15) $fatal(1, "noise reaches set %0d", floor_set - 1);
    for (int s = 0; s < floor_set; s++)
      for (int l = 0; l < 6; l++) for (int b = 0; b < 17; b++) stop_bits_of[s].push_back(20 * l + b);
    stop_load(0);
    note($sformatf("sets 0 to %0d stop every code", floor_set - 1));

    forced_sets = '{-1, floor_set - 1, 0};
    foreach (forced_sets[f]) begin
      stopped_before = stopped_records;
      decoded_before = status_count[StatusOk] + status_count[StatusCrcFail] +
                       status_count[StatusEarlyTerm];
      desc = new_job(8 + f);
      desc.force_set = forced_sets[f] >= 0;
      desc.forced_set = forced_sets[f] >= 0 ? forced_sets[f] : 0;
      desc.size_word[0] = size_word(140);
      desc.size_word[1] = size_word(40);
      desc.size_word[2] = size_word(32, 1);
      desc.cand.push_back(cand_word(0, 4, 4'b0001));
      desc.cand.push_back(cand_word(4, 8, 4'b0010));
      desc.cand.push_back(cand_word(12, 4, 4'b0001));
      for (int u = 16; u < 64; u += 8) desc.cand.push_back(cand_word(u, 4, 4'b0011));
      desc.cand.push_back(cand_word(16, 8, 4'b0110));
      desc.cand.push_back(cand_word(48, 8, 4'b0011));
      run_job(desc, fill, StopFillUnits, job);
      pairs = tb_job_pairs(job);
      wait_records();
      note($sformatf("%s: %0d of %0d pairs stopped", desc.force_set ?
                     $sformatf("forced set %0d", desc.forced_set) : "sets chosen",
                     stopped_records - stopped_before, pairs));
      if (desc.force_set) begin
        if (stopped_records != stopped_before)
          fail($sformatf("%0d pairs of a forced set were stopped", stopped_records - stopped_before));
        expect_min("decoded pairs of the forced set", status_count[StatusOk] +
                   status_count[StatusCrcFail] + status_count[StatusEarlyTerm] - decoded_before,
                   pairs);
      end else begin
        expect_min("stopped pairs", stopped_records - stopped_before, 8);
      end
    end
  endtask

  // Consecutive pairs on one core alternate between 3-bit and 4-bit sets
  task automatic test_mode_alternate();
    int fill;
    int job;
    int previous_mode = -1;
    int unsigned changes = 0;
    int unsigned short3[3] = '{0, 0, 0};
    int unsigned short4[3] = '{0, 0, 0};
    int desired = 0;
    int first_pair = 0;
    int levels[19] = '{1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 4, 4, 8, 16, 2};
    int sizes[19] = '{24, 24, 40, 40, 84, 84, 12, 71, 71, 100, 100, 140, 140, 40, 140, 40, 140,
                      140, 140};
    int nths[19] = '{0, 1, 0, 1, 0, 1, 0, 0, 1, 0, 1, 0, 1, 0, 0, 0, 0, 0, 0};
    int units[19] = '{0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 14, 16, 18, 20, 24, 28, 32, 48, 22};
    int job_sizes[2][4] = '{'{24, 40, 84, 12}, '{71, 100, 140, 40}};
    job_desc descs[2];
    start_block(-1, StopRingBase, 8);
    stop_boundaries();
    stop_load(1);
    stop_single_core(1);
    fill = new_fill(StopFillUnits, 0);

    // Scale each frame so that the chosen sets alternate between the modes
    foreach (levels[i]) begin
      int index = frame(0, sizes[i], levels[i], 0, nths[i]);
      bit found = 0;
      for (int trial = 0; trial < 41 && !found; trial++) begin
        int scale = trial % 2 ? 16 + (trial + 1) / 2 : 16 - trial / 2;
        if (scale < 6) continue;
        place(fill, units[i], index, scale);
        if (stop_mode_of[tb_fill_set(fill, units[i], levels[i])] == desired) found = 1;
      end
      if (!found) note($sformatf("no scale puts frame %0d in a %0d-bit set", i, desired ? 3 : 4));
      desired = !desired;
    end

    // Level 1 in the first job, the rest in the second, one size a candidate
    foreach (descs[d]) begin
      descs[d] = new_job(10 + d, 3 - d, 8 - 2 * d, d);
      for (int w = 0; w < 4; w++) descs[d].size_word[w] = size_word(job_sizes[d][w]);
    end
    foreach (levels[i]) begin
      int d = levels[i] == 1 ? 0 : 1;
      for (int w = 0; w < 4; w++)
        if (job_sizes[d][w] == sizes[i]) descs[d].cand.push_back(cand_word(units[i], levels[i],
                                                                            4'(1 << w)));
    end
    foreach (descs[d]) begin
      run_job(descs[d], fill, StopFillUnits, job);

      // Walk the pairs in order through the model
      for (int p = 0; p < tb_job_pairs(job); p++) begin
        logic [255:0] want;
        int status = tb_expect(job, p, tb_tbl_generation(), want);
        int set = int'(want[43:40]);
        int i = first_pair + p;
        if (status > int'(StatusEarlyTerm)) continue;
        if (previous_mode >= 0 && previous_mode != stop_mode_of[set]) changes++;
        previous_mode = stop_mode_of[set];
        if (!stop_shortened(levels[i], sizes[i])) continue;
        if (stop_mode_of[set] == 0) begin
          short4[levels[i]]++;
          continue;
        end
        short3[levels[i]]++;

        // Clean shortened frames must decode in 3-bit sets, whose tables see magnitude 7
        if (status != int'(StatusOk))
          fail($sformatf("model: clean shortened frame, level %0d A = %0d, in 3-bit set %0d gives %s",
                         levels[i], sizes[i], set, status_name(status)));
      end
      first_pair += tb_job_pairs(job);
    end
    wait_records();
    note($sformatf("%0d mode changes, shortened pairs in 3-bit sets %0d at level 1 and %0d at level 2, in 4-bit sets %0d and %0d",
                   changes, short3[1], short3[2], short4[1], short4[2]));
    expect_min("mode changes between consecutive pairs", changes, 12);
    expect_min("shortened level-1 pairs in 3-bit sets", short3[1], 2);
    expect_min("shortened level-2 pairs in 3-bit sets", short3[2], 2);
    expect_min("shortened level-1 pairs in 4-bit sets", short4[1], 2);
    expect_min("shortened level-2 pairs in 4-bit sets", short4[2], 2);
    stop_single_core(0);
  endtask

  function automatic bit stop_test_known(string name);
    return name inside {"stop_mix", "stop_commit", "stop_abort", "stop_backpressure",
                        "stop_forced", "mode_alternate"};
  endfunction

  task automatic run_stop_test(string name);
    case (name)
      "stop_mix": test_stop_mix();
      "stop_commit": test_stop_commit();
      "stop_abort": test_stop_abort();
      "stop_backpressure": test_stop_backpressure();
      "stop_forced": test_stop_forced();
      "mode_alternate": test_mode_alternate();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
