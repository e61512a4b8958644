// Code parameter transition tests

  localparam int CodePbch = -1;
  localparam int CodeNoise = -1;

  string code_frames_path = "dv/tests/cases/top/code_frames.txt";

  // Decoded pair as the model sees it, with N and the code class worked out here
  typedef struct {
    int level;
    int log2_n;
    int k;
    int a_len;
    int code_class;
    bit pbch;
    bit pass;
    int list_size;
    int rnti_count;
    bit forced;
  } code_pair_t;

  code_pair_t code_previous;
  bit code_previous_valid = 0;
  int unsigned code_transitions[string];
  int unsigned code_decodes = 0;

  function automatic void code_clear();
    code_previous_valid = 0;
    code_transitions.delete();
    code_decodes = 0;
  endfunction

  // Swap the frame set between jobs. A fill holds its own copy of the LLRs placed in it.
  task automatic code_load_frames(bit corners);
    string path;
    if (!corners) begin
      if (!$value$plusargs("frames=%s", path)) path = "dv/tests/cases/top/frames.txt";
    end else begin
      if (!$value$plusargs("code_frames=%s", path)) path = code_frames_path;
    end
    if (tb_frames_load(path) <= 0) $fatal(1, "no frames in %s", path);
  endtask

  function automatic int code_ceil_log2(int value);
    int bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // Mother code length of the decoder algorithm document, written out independently
  function automatic int code_log2_n(int k, int e);
    int ceil_e = code_ceil_log2(e);
    int n1 = (8 * e <= 9 * (1 << (ceil_e - 1)) && 16 * k < 9 * e) ? ceil_e - 1 : ceil_e;
    int n2 = code_ceil_log2(k) + 3;
    int n = n1 < n2 ? n1 : n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic int code_class_of(int log2_n, int k);
    int rate = k <= 56 ? 0 : (k <= 100 ? 1 : 2);
    return 3 * (log2_n - 7) + rate;
  endfunction

  function automatic void code_count(string key);
    if (code_transitions.exists(key)) code_transitions[key]++;
    else code_transitions[key] = 1;
  endfunction

  // Count what changed from the previous decoded pair
  function automatic void code_step(code_pair_t pair);
    code_pair_t last = code_previous;
    code_decodes++;
    if (code_previous_valid) begin
      if (!last.pbch && !pair.pbch && last.a_len == 12 && pair.a_len >= 84)
        code_count("A' 12 to 84 or more");
      if (!last.pbch && !pair.pbch && last.a_len >= 84 && pair.a_len == 12)
        code_count("A' 84 or more to 12");
      if (last.log2_n != pair.log2_n)
        code_count($sformatf("N %0d to %0d", 1 << last.log2_n, 1 << pair.log2_n));
      if (last.pbch != pair.pbch) code_count(pair.pbch ? "DCI to PBCH" : "PBCH to DCI");
      if (last.pass != pair.pass) code_count(pair.pass ? "fail to pass" : "pass to fail");
      if (last.list_size != pair.list_size)
        code_count($sformatf("L %0d to %0d", last.list_size, pair.list_size));
      if (last.rnti_count != pair.rnti_count)
        code_count($sformatf("RNTI count %0d to %0d", last.rnti_count, pair.rnti_count));
      if (last.forced != pair.forced)
        code_count(pair.forced ? "chosen to forced set" : "forced to chosen set");
      if (last.code_class != pair.code_class)
        code_count($sformatf("class %0d to %0d", last.code_class, pair.code_class));

      // Class edges at one N
      if (last.log2_n == pair.log2_n &&
          ((last.k == 56 && pair.k == 57) || (last.k == 57 && pair.k == 56) ||
           (last.k == 100 && pair.k == 101) || (last.k == 101 && pair.k == 100)))
        code_count($sformatf("N %0d K %0d to %0d", 1 << pair.log2_n, last.k, pair.k));
    end
    code_previous = pair;
    code_previous_valid = 1;
  endfunction

  // Walk a posted job's pairs through the model in pair order, the order on a single core
  function automatic void code_track(job_desc desc, int job, int first_level = 0,
                                     int first_a_len = 0);
    int pairs = tb_job_pairs(job);
    for (int p = 0; p < pairs; p++) begin
      logic [255:0] record;
      code_pair_t pair;
      int status;
      int candidate;
      int size;
      status = tb_expect(job, p, tb_tbl_generation(), record);
      if (status < 0) begin
        fail($sformatf("no model result for job %0d pair %0d", job, p));
        continue;
      end
      if (status > StatusEarlyTerm) continue;
      candidate = int'(record[31:24]);
      size = int'(record[37:36]);
      pair.level = int'(desc.cand[candidate][12:8]);
      pair.pbch = desc.size_word[size][8];
      pair.a_len = int'(record[115:108]);
      pair.k = pair.pbch ? 56 : pair.a_len + 24;
      pair.log2_n = code_log2_n(pair.k, 108 * pair.level);
      pair.code_class = code_class_of(pair.log2_n, pair.k);
      pair.pass = (status == StatusOk);
      pair.list_size = 1 << int'(record[39:38]);
      pair.rnti_count = desc.rnti.size();
      pair.forced = desc.force_set != 0;

      // The first decode after a reset must be the extreme one and must pass
      if (first_level != 0 && !code_previous_valid) begin
        if (pair.level != first_level || pair.a_len != first_a_len || !pair.pass)
          fail($sformatf("first decode is level %0d A' %0d %s, expected level %0d A' %0d ok",
                         pair.level, pair.a_len, status_name(status), first_level,
                         first_a_len));
      end
      code_step(pair);
    end
  endfunction

  task automatic code_expect(string keys[$], int unsigned least = 2);
    foreach (keys[i])
      expect_min(keys[i], code_transitions.exists(keys[i]) ? code_transitions[keys[i]] : 0,
                 least);
  endtask

  function automatic void code_report();
    string line = "";
    foreach (code_transitions[key])
      line = {line, $sformatf(" [%s] %0d", key, code_transitions[key])};
    note($sformatf("%0d decodes, transitions:%s", code_decodes, line));
  endfunction

  function automatic string code_sizes_text(int sizes[4]);
    string text = "";
    foreach (sizes[s])
      text = {text, s == 0 ? "" : ", ", sizes[s] == CodePbch ? "PBCH" : $sformatf("%0d", sizes[s])};
    return text;
  endfunction

  function automatic logic [31:0] code_size_word(int token);
    return token == CodePbch ? size_word(32, 1) : size_word(token);
  endfunction

  // Size mask of the tokens that a candidate uses in a job's size list
  function automatic logic [3:0] code_mask(int sizes[4], int tokens[$]);
    logic [3:0] mask = '0;
    foreach (tokens[t])
      for (int s = 0; s < 4; s++) if (sizes[s] == tokens[t]) mask[s] = 1'b1;
    return mask;
  endfunction

  // Index of an RNTI in the testbench list, so that a one-RNTI job can name a frame's own
  function automatic int code_rnti_rotation(int frame_index);
    int rnti = tb_frame_rnti(frame_index);
    foreach (Rntis[r]) if (int'(Rntis[r]) == rnti) return r;
    return 0;
  endfunction

  // Consecutive pairs that change every code field, job by job and pair by pair
  task automatic test_code_mix();
    int list_codes[13] = '{1, 2, 3, 1, 3, 2, 1, 2, 3, 1, 3, 2, 1};
    int size_orders[2][4] = '{'{12, 140, 84, CodePbch}, '{CodePbch, 84, 140, 12}};
    int cand_unit[13] = '{0, 4, 32, 1, 12, 48, 2, 24, 16, 8, 40, 6, 0};
    int cand_level[13] = '{1, 2, 8, 1, 4, 16, 2, 8, 8, 4, 8, 2, 1};
    int unit_frame[int];
    int fill;
    int job;
    job_desc desc;
    start_block(2);
    code_clear();

    // Place clean frames of the smallest and largest sizes, a noisy one and a noise-only candidate
    fill = new_fill(SLOT_UNITS, 4, 8);
    unit_frame[0] = frame(0, 12, 1, 0);
    unit_frame[1] = frame(0, 84, 1, 0);
    unit_frame[2] = frame(0, 12, 2, 0);
    unit_frame[4] = frame(0, 140, 2, 0);
    unit_frame[6] = CodeNoise;
    unit_frame[8] = frame(0, 12, 4, 0);
    unit_frame[12] = frame(0, 140, 4, 0);
    unit_frame[16] = frame(0, 12, 8, 0);
    unit_frame[24] = frame(0, 140, 8, 0);
    unit_frame[32] = frame(1, 32, 8, 0);
    unit_frame[40] = frame(0, 140, 8, 1);
    unit_frame[48] = frame(0, 140, 16, 0);
    foreach (unit_frame[unit]) if (unit_frame[unit] >= 0) place(fill, unit, unit_frame[unit]);

    // Post 13 jobs whose list sizes meet in every order twice
    for (int j = 0; j < 13; j++) begin
      int sizes[4] = size_orders[j % 2];
      int rnti_count = (j % 3 == 1) ? 1 : 8;
      int rotation = -1;
      desc = new_job(48 + j, list_codes[j], rnti_count);
      desc.force_set = (j / 2) % 2;
      desc.forced_set = (j % 4 == 2) ? 3 : 12;
      foreach (sizes[s]) desc.size_word[s] = code_size_word(sizes[s]);
      for (int i = 0; i < 7; i++) begin
        int c = (5 * j + i) % 13;
        int tokens[$];
        case (c)
          0, 3, 12: tokens = '{12, 84};
          2: tokens = '{CodePbch, 12};
          7: tokens = '{140, CodePbch};
          10: tokens = '{140};
          8: tokens = '{12, CodePbch, 140};
          default: tokens = '{12, 140};
        endcase
        desc.cand.push_back(cand_word(cand_unit[c], cand_level[c], code_mask(sizes, tokens)));
        if (rotation < 0 && unit_frame[cand_unit[c]] >= 0 && c != 2 && c != 7)
          rotation = code_rnti_rotation(unit_frame[cand_unit[c]]);
      end

      // A one-RNTI job listens for the RNTI of its first DCI frame only
      if (rnti_count == 1) desc.rnti = '{16'(Rntis[rotation < 0 ? 0 : rotation])};
      note($sformatf("job %0d: L %0d, %0d RNTIs, %s set, sizes %s", j, 1 << list_codes[j],
                     rnti_count, desc.force_set ? "forced" : "chosen", code_sizes_text(sizes)));
      run_job(desc, fill, SLOT_UNITS, job);
      code_track(desc, job);
    end
    wait_records();
    code_report();

    // Check that the sequence met every change in both orders
    code_expect('{"A' 12 to 84 or more", "A' 84 or more to 12", "N 128 to 256", "N 256 to 128",
                  "N 128 to 512", "N 512 to 128", "N 256 to 512", "N 512 to 256", "DCI to PBCH",
                  "PBCH to DCI", "pass to fail", "fail to pass", "L 2 to 4", "L 4 to 2",
                  "L 2 to 8", "L 8 to 2", "L 4 to 8", "L 8 to 4", "RNTI count 1 to 8",
                  "RNTI count 8 to 1", "chosen to forced set", "forced to chosen set"});
    expect_min("ok records", status_count[StatusOk], 40);
    expect_min("crc-fail or early-term records", status_count[StatusCrcFail] +
               status_count[StatusEarlyTerm], 20);
  endtask

  // Extreme code sets: first and second pair, list code, RNTI count, forced set or -1
  typedef struct {
    string label;
    int first_unit;
    int first_level;
    int first_size;
    int second_unit;
    int second_level;
    int second_size;
    int list_code;
    int rnti_count;
    int forced_set;
  } code_extreme_t;

  function automatic void code_extremes(ref code_extreme_t extremes[$]);
    extremes = '{
      '{"level 1, A = 1, N = 128, K = 36", 0, 1, 1, 16, 16, 140, 1, 1, -1},
      '{"level 16, A = 140, N = 512, K = 164", 16, 16, 140, 0, 1, 1, 3, 8, 15},
      '{"level 1, A = 84, N = 128, K = E = 108", 1, 1, 84, 8, 8, CodePbch, 3, 8, 0},
      '{"PBCH, N = 512, K = 56", 8, 8, CodePbch, 1, 1, 84, 2, 1, -1},
      '{"level 2, A = 140, N = 256, K = 164", 2, 2, 140, 4, 4, 1, 1, 8, -1},
      '{"level 4, A = 1, N = 512, K = 36", 4, 4, 1, 2, 2, 140, 2, 1, 9}
    };
  endfunction

  // Fill with every extreme frame and a stretch of level-8 full decodes for traffic
  function automatic int code_first_fill();
    int fill = new_fill(64, 4, 8);
    place(fill, 0, frame(0, 1, 1, 0));
    place(fill, 1, frame(0, 84, 1, 0));
    place(fill, 2, frame(0, 140, 2, 0));
    place(fill, 4, frame(0, 1, 4, 0));
    place(fill, 8, frame(1, 32, 8, 0));
    place(fill, 16, frame(0, 140, 16, 0));
    place(fill, 32, frame(0, 140, 8, 0));
    place(fill, 40, frame(0, 140, 8, 0));
    return fill;
  endfunction

  function automatic int code_frame_at(int unit);
    case (unit)
      0: return frame(0, 1, 1, 0);
      1: return frame(0, 84, 1, 0);
      2: return frame(0, 140, 2, 0);
      4: return frame(0, 1, 4, 0);
      8: return frame(1, 32, 8, 0);
      default: return frame(0, 140, 16, 0);
    endcase
  endfunction

  // The extreme pair on every core first, then the opposite one
  function automatic job_desc code_extreme_job(code_extreme_t extreme, int fill_tag);
    int rotation = extreme.first_size == CodePbch ? 0 : code_rnti_rotation(code_frame_at(
        extreme.first_unit));
    job_desc desc = new_job(fill_tag, extreme.list_code, extreme.rnti_count, rotation);
    desc.size_word[0] = code_size_word(extreme.first_size);
    desc.size_word[1] = code_size_word(extreme.second_size);
    desc.force_set = extreme.forced_set >= 0;
    desc.forced_set = extreme.forced_set >= 0 ? extreme.forced_set : 0;
    for (int c = 0; c < int'(NUM_CORES); c++)
      desc.cand.push_back(cand_word(extreme.first_unit, extreme.first_level, 4'b0001));
    for (int c = 0; c < int'(NUM_CORES); c++)
      desc.cand.push_back(cand_word(extreme.second_unit, extreme.second_level, 4'b0010));
    return desc;
  endfunction

  function automatic int code_first_a_len(int size);
    return size == CodePbch ? 32 : (size < 12 ? 12 : size);
  endfunction

  // Load set 15 and the forced set only, because 16 loads a reset made the large build's run
  // slow. Boundaries of 0 make every chosen set 15.
  task automatic code_tables(int forced_set);
    logic [15:0] mask = 16'h8000;
    load_set(15, image_ib4[15]);
    if (forced_set >= 0 && forced_set != 15) begin
      load_set(forced_set, image_ib4[forced_set]);
      mask[forced_set] = 1'b1;
    end
    for (int b = 1; b <= 15; b++) set_boundary(b, 0);
    commit(mask);
    check_table_registers();
  endtask

  // First pair after a quiet reset and after a reset in mid-traffic
  task automatic test_code_first();
    code_extreme_t extremes[$];
    int fill;
    int job;
    job_desc desc;
    code_load_frames(1);
    code_extremes(extremes);
    foreach (extremes[e]) begin
      note($sformatf("quiet reset, then %s", extremes[e].label));
      start_block(-1);
      code_tables(extremes[e].forced_set);
      code_clear();
      fill = code_first_fill();
      desc = code_extreme_job(extremes[e], 112 + e);
      run_job(desc, fill, 64, job);
      code_track(desc, job, extremes[e].first_level, code_first_a_len(extremes[e].first_size));
      wait_records();

      // Reset while level-8 decodes run and records are written
      note($sformatf("reset in mid-traffic, then %s", extremes[e].label));
      fill = code_first_fill();
      desc = new_job(120 + e, 3);
      desc.size_word[0] = size_word(140);
      for (int c = 0; c < 12; c++) desc.cand.push_back(cand_word(c % 2 ? 40 : 32, 8, 4'b0001));
      run_job(desc, fill, 64, job);
      while (records_written < 2) @(posedge clk);
      idle_cycles(50 + $urandom % 400);
      if (records_written >= 12) fail("the level-8 decodes ended before the reset");
      reset_all();
      code_clear();

      // Access and fill in the first cycle after the synchronizer, then post the extreme job
      fill = code_first_fill();
      desc = code_extreme_job(extremes[e], 128 + e);
      first_cycle_access(fill, desc.fill_tag);
      setup_ring(40'h02_2000_0000, 6);
      reg_write(RegIrqEnable, 32'h3);
      code_tables(extremes[e].forced_set);
      while (stream_busy) @(posedge clk);
      stage(desc);
      post(fill, job);
      code_track(desc, job, extremes[e].first_level, code_first_a_len(extremes[e].first_size));
      wait_records();
    end
    code_load_frames(0);
    expect_min("ok records", status_count[StatusOk], 2 * extremes.size() * NUM_CORES);
  endtask

  // Class edges K = 56/57 and 100/101 at each N, A' = 12 edge, and A at its limits
  task automatic test_code_class();
    int corner_sizes[4] = '{32, 33, 76, 77};
    int class_levels[3] = '{1, 2, 4};
    int class_unit[int];
    int fill;
    int job;
    job_desc desc;
    code_load_frames(1);
    start_block(3);
    code_clear();

    // Place the class corners at levels 1, 2 and 4, then the size limits
    fill = new_fill(SLOT_UNITS, 4, 8);
    foreach (class_levels[l]) begin
      foreach (corner_sizes[s]) begin
        int unit = (l == 0) ? s : (l == 1 ? 10 + 2 * s : 24 + 4 * s);
        place(fill, unit, frame(0, corner_sizes[s], class_levels[l], 0));
        class_unit[100 * class_levels[l] + corner_sizes[s]] = unit;
      end
    end
    place(fill, 4, frame(0, 1, 1, 0));
    place(fill, 5, frame(0, 11, 1, 0));
    place(fill, 6, frame(0, 12, 1, 0));
    place(fill, 7, frame(0, 13, 1, 0));
    place(fill, 8, frame(0, 84, 1, 0));
    place(fill, 18, frame(0, 1, 2, 0));
    place(fill, 20, frame(0, 12, 2, 0));
    place(fill, 22, frame(0, 140, 2, 0));
    place(fill, 40, frame(0, 1, 4, 0));
    place(fill, 44, frame(0, 140, 4, 0));
    place(fill, 48, frame(0, 33, 8, 0));
    place(fill, 56, frame(1, 32, 8, 0));

    // Cross each class edge upwards, then downwards, with N changing between candidates
    for (int direction = 0; direction < 2; direction++) begin
      int sizes[4] = '{32, 33, 76, 77};
      if (direction == 1) sizes = '{33, 32, 77, 76};
      desc = new_job(144 + direction, direction == 0 ? 3 : 1);
      foreach (sizes[s]) desc.size_word[s] = size_word(sizes[s]);
      foreach (corner_sizes[s]) begin
        foreach (class_levels[l]) begin
          int level = class_levels[(l + direction) % 3];
          int tokens[$];
          tokens = corner_sizes[s] < 50 ? '{32, 33} : '{76, 77};
          desc.cand.push_back(cand_word(class_unit[100 * level + corner_sizes[s]], level,
                                        code_mask(sizes, tokens)));
        end
      end
      note($sformatf("class edges, sizes %s, %0d candidates", code_sizes_text(sizes),
                     desc.cand.size()));
      run_job(desc, fill, SLOT_UNITS, job);
      code_track(desc, job);
    end

    // PBCH (K = 56) against A = 33 (K = 57) at N = 512, both orders
    desc = new_job(146, 2, 1, 0);
    desc.rnti = '{16'(Rntis[code_rnti_rotation(frame(0, 33, 8, 0))])};
    desc.size_word[0] = size_word(33);
    desc.size_word[1] = size_word(32, 1);
    desc.size_word[2] = size_word(32);
    desc.size_word[3] = size_word(140);
    desc.cand.push_back(cand_word(56, 8, 4'b1110));
    desc.cand.push_back(cand_word(48, 8, 4'b0011));
    desc.cand.push_back(cand_word(56, 8, 4'b0011));
    desc.cand.push_back(cand_word(48, 8, 4'b1011));
    note("PBCH against A = 33 at level 8");
    run_job(desc, fill, SLOT_UNITS, job);
    code_track(desc, job);

    // Smallest and largest A, with the invalid sizes beside them
    desc = new_job(147, 2);
    desc.size_word[0] = size_word(1);
    desc.size_word[1] = size_word(13);
    desc.size_word[2] = size_word(140);
    desc.size_word[3] = size_word(141);
    desc.cand.push_back(cand_word(4, 1, 4'b1111));
    desc.cand.push_back(cand_word(7, 1, 4'b0011));
    desc.cand.push_back(cand_word(22, 2, 4'b1101));
    desc.cand.push_back(cand_word(18, 2, 4'b0101));
    desc.cand.push_back(cand_word(44, 4, 4'b0101));
    desc.cand.push_back(cand_word(40, 4, 4'b1101));
    desc.cand.push_back(cand_word(8, 1, 4'b0101));
    note("A = 1, 13, 140 and 141");
    run_job(desc, fill, SLOT_UNITS, job);
    code_track(desc, job);

    // K = E at level 1 (A = 84), one past it, and the A' = 12 edge
    desc = new_job(148, 3);
    desc.size_word[0] = size_word(84);
    desc.size_word[1] = size_word(85);
    desc.size_word[2] = size_word(11);
    desc.size_word[3] = size_word(12);
    desc.cand.push_back(cand_word(8, 1, 4'b1111));
    desc.cand.push_back(cand_word(5, 1, 4'b1101));
    desc.cand.push_back(cand_word(6, 1, 4'b1100));
    desc.cand.push_back(cand_word(20, 2, 4'b0110));
    desc.cand.push_back(cand_word(24, 4, 4'b1010));
    note("A = 84, 85, 11 and 12");
    run_job(desc, fill, SLOT_UNITS, job);
    code_track(desc, job);

    // A = 0 is invalid between valid pairs
    desc = new_job(149, 1, 1, 0);
    desc.rnti = '{16'(Rntis[code_rnti_rotation(frame(0, 140, 2, 0))])};
    desc.size_word[0] = size_word(0);
    desc.size_word[1] = size_word(140);
    desc.size_word[2] = size_word(1);
    desc.size_word[3] = size_word(0, 0, 0);
    desc.cand.push_back(cand_word(22, 2, 4'b1111));
    desc.cand.push_back(cand_word(4, 1, 4'b0111));
    desc.cand.push_back(cand_word(44, 4, 4'b0011));
    note("A = 0 and an unused size between valid pairs");
    run_job(desc, fill, SLOT_UNITS, job);
    code_track(desc, job);

    wait_records();
    code_report();
    code_load_frames(0);

    // Check that every class edge was crossed both ways at every N
    code_expect('{"N 128 K 56 to 57", "N 128 K 57 to 56", "N 128 K 100 to 101",
                  "N 128 K 101 to 100", "N 256 K 56 to 57", "N 256 K 57 to 56",
                  "N 256 K 100 to 101", "N 256 K 101 to 100", "N 512 K 56 to 57",
                  "N 512 K 57 to 56", "N 512 K 100 to 101", "N 512 K 101 to 100"});
    expect_min("ok records", status_count[StatusOk], 30);
    expect_min("invalid records", status_count[StatusInvalid], 10);
  endtask
