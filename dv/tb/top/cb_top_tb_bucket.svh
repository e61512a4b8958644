// K-bucket stop test

  import "DPI-C" function int tb_frame_snr(input int index);

  localparam int BucketGroups = 3;
  localparam int BucketUnits = 64;
  localparam int BucketSizes[BucketGroups][4] = '{
      '{32, 48, 56, 72}, '{80, 84, 88, 96}, '{112, 120, 128, 136}
  };
  localparam int BucketLists[2] = '{1, 2};

  string bucket_frames_path = "dv/tests/cases/top/bucket_frames.txt";

  // Outcomes the model gives for the posted pairs, by level and by family and list size
  int unsigned bucket_stops[int];
  int unsigned bucket_decodes[int];

  function automatic int bucket_k(int a_len);
    return (a_len < 12 ? 12 : a_len) + 24;
  endfunction

  // Level and K buckets that held a calibration code before every bucket was calibrated
  function automatic bit bucket_was_calibrated(int level, int k);
    int bucket = (k - 36) / 8;
    if (level == 1) return bucket inside {0, 1, 3, 6};
    return bucket inside {0, 1, 3, 6, 11, 16};
  endfunction

  function automatic bit bucket_fits(int a_len, int level);
    return bucket_k(a_len) <= 108 * level;
  endfunction

  function automatic void bucket_add(ref int unsigned counts[int], input int key);
    if (counts.exists(key)) counts[key]++;
    else counts[key] = 1;
  endfunction

  function automatic int unsigned bucket_get(ref int unsigned counts[int], input int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // Load one family in every set with its boundaries
  task automatic bucket_tables(input int bits);
    for (int s = 0; s < 16; s++) load_set(s, bits == 4 ? image_ib4[s] : image_ib3[s]);
    for (int b = 1; b <= 15; b++) set_boundary(b, boundary_default[b-1]);
    commit(16'hFFFF);
    check_table_registers();
  endtask

  // Count what the model gives each pair of a posted job: stopped, or decoded to a status
  task automatic bucket_count(input int job, input job_desc desc, input int key);
    int generation = tb_tbl_generation();
    for (int p = 0; p < tb_job_pairs(job); p++) begin
      logic [255:0] want;
      logic [31:0] cand;
      logic [31:0] size;
      int status;
      int cand_index;
      int size_index;
      int level;
      int a_len;
      status = tb_expect(job, p, generation, want);
      cand_index = int'(want[31:24]);
      size_index = int'(want[37:36]);
      cand = desc.cand[cand_index];
      size = desc.size_word[size_index];
      level = int'(cand[12:8]);
      a_len = int'(size[7:0]);
      if (bucket_was_calibrated(level, bucket_k(a_len)))
        fail($sformatf("pair %0d (level %0d, A %0d) lies in a calibrated bucket", p, level, a_len));
      if (tb_pair_stopped(job, p, generation) == 1) begin
        if (status != int'(StatusEarlyTerm))
          fail($sformatf("model gives %s for stopped pair %0d", status_name(status), p));
        bucket_add(bucket_stops, level);
        bucket_add(bucket_stops, key);
      end else if (status <= int'(StatusEarlyTerm)) begin
        bucket_add(bucket_decodes, level);
        bucket_add(bucket_decodes, key);
      end else begin
        fail($sformatf("pair %0d (level %0d, A %0d) is %s", p, level, a_len, status_name(status)));
      end
    end
  endtask

  // One group's candidates, the noise-only ones tried at every size that fits
  function automatic job_desc bucket_job(int group, int list_code, int fill_tag,
                                         ref int frames[$]);
    job_desc desc = new_job(fill_tag, list_code);
    int unit = 0;
    for (int s = 0; s < 4; s++) desc.size_word[s] = size_word(BucketSizes[group][s]);
    foreach (frames[i]) begin
      int level = tb_frame_level(frames[i]);
      int a_len = tb_frame_a_len(frames[i]);
      int role = tb_frame_snr(frames[i]);
      logic [3:0] mask = '0;
      int others = 0;

      // Try a frame at its own size and the next size that fits, noise at every size that fits
      for (int s = 0; s < 4; s++) if (BucketSizes[group][s] == a_len) mask[s] = 1'b1;
      for (int s = 0; s < 4; s++) begin
        if (!bucket_fits(BucketSizes[group][s], level) || mask[s]) continue;
        if (role != 0 || others == 0) mask[s] = 1'b1;
        others++;
      end
      if (mask == 0) $fatal(1, "frame %0d fits no size of group %0d", frames[i], group);
      desc.cand.push_back(cand_word(unit, level, mask));
      unit += level;
    end
    return desc;
  endfunction

  // Every level, sizes in buckets without stop bits before, noise-only and decodable, L = 2 and 4
  task automatic test_bucket();
    int families[2] = '{4, 3};
    int levels[5] = '{1, 2, 4, 8, 16};
    int unsigned stopped_before = stopped_records;
    int unsigned expected_stops = 0;
    int tag = 160;
    void'($value$plusargs("bucket_frames=%s", bucket_frames_path));
    if (tb_frames_load(bucket_frames_path) <= 0) $fatal(1, "no frames in %s", bucket_frames_path);
    bucket_stops.delete();
    bucket_decodes.delete();

    foreach (families[f]) begin
      int bits = families[f];
      note($sformatf("ib%0d sets with the generated boundaries", bits));
      start_block(-1);
      bucket_tables(bits);
      for (int group = 0; group < BucketGroups; group++) begin
        int frames[$];
        int fill = new_fill(BucketUnits, 0, 16);
        int unit = 0;

        // Place the group's frames in file order
        for (int i = 0; i < tb_frame_count(); i++)
          for (int s = 0; s < 4; s++)
            if (tb_frame_a_len(i) == BucketSizes[group][s]) frames.push_back(i);
        foreach (frames[i]) begin
          place(fill, unit, frames[i]);
          unit += tb_frame_level(frames[i]);
        end
        if (unit != BucketUnits) $fatal(1, "group %0d fills %0d units", group, unit);

        // Post the group once at each list size
        foreach (BucketLists[l]) begin
          int job;
          job_desc desc = bucket_job(group, BucketLists[l], tag++, frames);
          run_job(desc, fill, BucketUnits, job);
          bucket_count(job, desc, 100 * bits + BucketLists[l]);
        end
      end
      wait_records();
    end
    code_load_frames(0);

    // Report and check the model's counts
    foreach (bucket_stops[key]) expected_stops += key < 100 ? bucket_stops[key] : 0;
    foreach (levels[i]) begin
      int level = levels[i];
      note($sformatf("level %0d: %0d stopped, %0d decoded", level, bucket_get(bucket_stops, level),
                     bucket_get(bucket_decodes, level)));
      expect_min($sformatf("stopped pairs at level %0d", level), bucket_get(bucket_stops, level),
                 1);
      expect_min($sformatf("decoded pairs at level %0d", level),
                 bucket_get(bucket_decodes, level), 1);
    end
    foreach (families[f]) begin
      foreach (BucketLists[l]) begin
        int key = 100 * families[f] + BucketLists[l];
        note($sformatf("ib%0d, L = %0d: %0d stopped, %0d decoded", key / 100, 1 << BucketLists[l],
                       bucket_get(bucket_stops, key), bucket_get(bucket_decodes, key)));
        expect_min($sformatf("stopped pairs of ib%0d at L = %0d", key / 100, 1 << BucketLists[l]),
                   bucket_get(bucket_stops, key), 1);
        expect_min($sformatf("decoded pairs of ib%0d at L = %0d", key / 100, 1 << BucketLists[l]),
                   bucket_get(bucket_decodes, key), 1);
      end
    end
    if (stopped_records - stopped_before != expected_stops)
      fail($sformatf("%0d stopped records, the model stops %0d pairs",
                     stopped_records - stopped_before, expected_stops));
  endtask

