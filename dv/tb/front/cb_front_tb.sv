// Front-end unit testbench

module cb_front_tb;
  import cb_pkg::*;

  localparam int unsigned NumTests = 400;
  localparam int unsigned PairTimeout = 4000;
  localparam int unsigned ResetTest = 137;
  localparam int unsigned Slots = 2;
  localparam int unsigned ImageRows = 64;

  // Sub-block interleaver pattern of 3GPP TS 38.212, Table 5.4.1.1-1
  localparam int SubBlockPattern[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  logic clk;
  logic rst_n;

  // Pair inputs
  logic start;
  logic slot;
  logic [UnitW-1:0] first_unit;
  logic [2:0] al_log2;
  logic [3:0] n_log2;
  logic pbch;
  logic [KW-1:0] k_value;
  rm_mode_e rm_mode;
  tbl_snapshot_t snap;
  logic force_set;
  logic [SetIdxW-1:0] forced_set;
  logic swap;

  // Wires between the units and to the models
  logic rrec_busy;
  logic stored;
  logic gather_req;
  logic gather_gnt;
  logic gather_slot;
  logic [UnitW-1:0] gather_unit;
  logic [2:0] gather_beat;
  logic gather_rvalid;
  logic [LlrBeatW-1:0] gather_rdata;
  logic gather_done;
  logic gather_done_slot;
  logic beat_valid;
  logic [LlrsPerBeat-1:0][7:0] beat_llr;
  logic rd_req;
  logic [3:0] rd_row;
  logic rd_valid;
  logic [PeWidth-1:0][RecW-1:0] rd_data;
  logic quant_busy;
  logic quant_done;
  logic no_table;
  logic stop;
  logic [SetIdxW-1:0] set;
  logic tbl_req;
  logic tbl_gnt;
  logic [BankIdxW-1:0] tbl_bank;
  logic [ImageRowW-1:0] tbl_row;
  logic tbl_rvalid;
  logic [LlrBeatW-1:0] tbl_rdata;
  logic [NumBanks-1:0][LoadSerialW-1:0] bank_serial;
  logic chan_we;
  logic [3:0] chan_row;
  logic [PeWidth-1:0][IndexW-1:0] chan_data;
  logic tcopy_we;
  logic [ImageRowW-1:0] tcopy_row;
  logic [LlrBeatW-1:0] tcopy_data;

  // Models
  logic [LlrBeatW-1:0] llr_mem[Slots][MaxSlotUnits][BeatsPerUnit];
  logic [LlrBeatW-1:0] image[NumBanks][ImageRows];
  int unsigned gather_latency;
  int unsigned tbl_latency;
  int unsigned gather_gnt_pct;
  int unsigned tbl_gnt_pct;
  logic [2:0] gather_pipe_valid;
  logic [2:0][LlrBeatW-1:0] gather_pipe_data;
  logic [2:0] tbl_pipe_valid;
  logic [2:0][LlrBeatW-1:0] tbl_pipe_data;

  // Expected values of the current pair
  logic [IndexW-1:0] exp_index[MaxN];
  int exp_set;
  bit exp_no_table;
  bit exp_stop;
  bit exp_copy;
  int table_reads;
  int exp_bank;
  int chan_rows_expected;
  int chan_writes[MaxN/PeWidth];
  int tcopy_writes[ImageRows];
  int gather_done_count;
  bit pair_live;
  bit reset_released;

  // What the testbench believes each half of the table copy holds
  bit tag_valid[2];
  int tag_bank[2];
  int tag_serial[2];
  int idle_half;

  int errors;
  int checks;
  int done_pairs;
  int mode_count[3];
  int n_count[10];
  int no_table_count;
  int stop_count;
  int forced_stop_count;
  int known_count[2];
  int skip_count;
  int worst_cycles[5];

  cb_rrec u_rrec (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (start),
      .kill_i            (1'b0),
      .slot_i            (slot),
      .first_unit_i      (first_unit),
      .al_log2_i         (al_log2),
      .n_log2_i          (n_log2),
      .rm_mode_i         (rm_mode),
      .busy_o            (rrec_busy),
      .stored_o          (stored),
      .gather_req_o      (gather_req),
      .gather_gnt_i      (gather_gnt),
      .gather_slot_o     (gather_slot),
      .gather_unit_o     (gather_unit),
      .gather_beat_o     (gather_beat),
      .gather_rvalid_i   (gather_rvalid),
      .gather_rdata_i    (gather_rdata),
      .gather_done_o     (gather_done),
      .gather_done_slot_o(gather_done_slot),
      .beat_valid_o      (beat_valid),
      .beat_llr_o        (beat_llr),
      .rd_valid_i        (rd_req),
      .rd_row_i          (rd_row),
      .rd_valid_o        (rd_valid),
      .rd_data_o         (rd_data)
  );

  cb_quant u_quant (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .kill_i       (1'b0),
      .snap_i       (snap),
      .force_set_i  (force_set),
      .forced_set_i (forced_set),
      .al_log2_i    (al_log2),
      .n_log2_i     (n_log2),
      .pbch_i       (pbch),
      .k_i          (k_value),
      .busy_o       (quant_busy),
      .done_o       (quant_done),
      .no_table_o   (no_table),
      .stop_o       (stop),
      .set_o        (set),
      .beat_valid_i (beat_valid),
      .beat_llr_i   (beat_llr),
      .stored_i     (stored),
      .rd_valid_o   (rd_req),
      .rd_row_o     (rd_row),
      .rd_valid_i   (rd_valid),
      .rd_data_i    (rd_data),
      .tbl_req_o    (tbl_req),
      .tbl_gnt_i    (tbl_gnt),
      .tbl_bank_o   (tbl_bank),
      .tbl_row_o    (tbl_row),
      .tbl_rvalid_i (tbl_rvalid),
      .tbl_rdata_i  (tbl_rdata),
      .bank_serial_i(bank_serial),
      .swap_i       (swap),
      .chan_we_o    (chan_we),
      .chan_row_o   (chan_row),
      .chan_data_o  (chan_data),
      .tcopy_we_o   (tcopy_we),
      .tcopy_row_o  (tcopy_row),
      .tcopy_data_o (tcopy_data)
  );

  initial clk = 1'b0;
  always #1.302 clk = ~clk;

  // Return new garbage in the padding bytes past a unit's last LLR on every
  // read, because the units must never use them. The byte 0x80 is left out,
  // as the gather port never carries -128 in any byte.
  function automatic logic [LlrBeatW-1:0] with_garbage(input logic [LlrBeatW-1:0] beat,
                                                       input logic [2:0] beat_idx);
    logic [LlrBeatW-1:0] value;
    value = beat;
    for (int lane = 0; lane < LlrsPerBeat; lane++) begin
      if (LlrsPerBeat * int'(beat_idx) + lane >= LlrsPerUnit) begin
        value[8*lane+:8] = 8'($urandom_range(254));
        if (value[8*lane+:8] >= 8'h80) value[8*lane+:8] += 8'd1;
      end
    end
    return value;
  endfunction

  // LLR buffer: random grants, fixed latency, reset with the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_gnt <= 1'b0;
      gather_pipe_valid <= '0;
    end else begin
      gather_gnt <= ($urandom_range(99) < gather_gnt_pct);
      gather_pipe_valid <= {gather_pipe_valid[1:0], gather_req && gather_gnt};
      gather_pipe_data <= {
        gather_pipe_data[1:0],
        with_garbage(llr_mem[gather_slot][gather_unit][gather_beat], gather_beat)
      };
    end
  end

  assign gather_rvalid = gather_pipe_valid[gather_latency-1];
  assign gather_rdata  = gather_pipe_data[gather_latency-1];

  // Table store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_gnt <= 1'b0;
      tbl_pipe_valid <= '0;
    end else begin
      tbl_gnt <= ($urandom_range(99) < tbl_gnt_pct);
      tbl_pipe_valid <= {tbl_pipe_valid[1:0], tbl_req && tbl_gnt};
      tbl_pipe_data <= {tbl_pipe_data[1:0], image[tbl_bank][tbl_row]};
    end
  end

  assign tbl_rvalid = tbl_pipe_valid[tbl_latency-1];
  assign tbl_rdata  = tbl_pipe_data[tbl_latency-1];

  // Check the writes into the idle halves as they happen
  always @(posedge clk) begin
    if (rst_n && tbl_req && tbl_gnt) table_reads++;
    if (rst_n && chan_we) begin
      checks++;
      if (!pair_live || exp_no_table || exp_stop || (int'(chan_row) >= chan_rows_expected)) begin
        $error("unexpected channel write, row %0d", chan_row);
        errors++;
      end else begin
        chan_writes[chan_row]++;
        for (int i = 0; i < PeWidth; i++) begin
          if (chan_data[i] !== exp_index[PeWidth*chan_row+i]) begin
            $error("d position %0d: index %h, expected %h", PeWidth * chan_row + i, chan_data[i],
                   exp_index[PeWidth*chan_row+i]);
            errors++;
          end
        end
      end
    end
    if (rst_n && tcopy_we) begin
      checks++;
      if (!pair_live || !exp_copy || (int'(tcopy_row) >= TableCopyRows)) begin
        $error("unexpected table copy write, row %0d", tcopy_row);
        errors++;
      end else begin
        tcopy_writes[tcopy_row]++;
        if (tcopy_data !== image[exp_bank][tcopy_row]) begin
          $error("table copy row %0d differs from bank %0d", tcopy_row, exp_bank);
          errors++;
        end
      end
    end
    if (rst_n && gather_done) begin
      gather_done_count++;
      if (gather_done_slot !== slot) begin
        $error("gather done for slot %0d, expected %0d", gather_done_slot, slot);
        errors++;
      end
    end
  end

  // Code parameters of 3GPP TS 38.212, 5.3.1, written out with real logarithms
  function automatic int ref_n_log2(int k, int e);
    int log_e;
    int n1;
    int n2;
    int n;
    log_e = $clog2(e);
    if ((8 * e <= 9 * (1 << (log_e - 1))) && (16 * k < 9 * e)) n1 = log_e - 1;
    else n1 = log_e;
    n2 = $clog2(8 * k);
    n  = (n1 < n2) ? n1 : n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic rm_mode_e ref_rm_mode(int k, int e, int n);
    if (e >= n) return RM_REPETITION;
    if (16 * k <= 7 * e) return RM_PUNCTURE;
    return RM_SHORTEN;
  endfunction

  function automatic logic [7:0] llr_byte(int llr_value);
    return 8'(llr_value);
  endfunction

  // Build a random image for one bank
  task automatic load_bank(int bank);
    int threshold;
    for (int row = 0; row < ImageRows; row++) begin
      image[bank][row] = {$urandom, $urandom, $urandom, $urandom};
    end
    image[bank][0][LlrBeatW-1:1] = '0;
    image[bank][0][0] = ($urandom_range(2) == 0);
    threshold = $urandom_range(12);
    for (int t = 0; t < NumThresholds; t++) begin
      image[bank][0][16+10*t+:10] = 10'(threshold);
      threshold += $urandom_range(($urandom_range(3) == 0) ? 200 : 60);
      if (threshold > 1023) threshold = 1023;
    end
    // Put the last threshold on the shortened value or just past it at times
    if ($urandom_range(3) == 0) begin
      image[bank][0][16+10*(NumThresholds-1)+:10] = 10'($urandom_range(510, 512));
    end
    // Clear the stop bits of some images, set them sparsely or densely in the others
    unique case ($urandom_range(3))
      0: image[bank][1] = '0;
      1: image[bank][1] &= {$urandom, $urandom, $urandom, $urandom};
      default: ;
    endcase
    bank_serial[bank] = bank_serial[bank] + 1'b1;
  endtask

  // Run one candidate through the front end and check it
  task automatic run_pair(int test);
    int kind;
    int a_prime;
    int k;
    int e;
    int n;
    int unit_count;
    int unit0;
    int llr_pattern;
    int llr[MaxE];
    int y[MaxN];
    int d[MaxN];
    int sum;
    int count;
    int block;
    int mean_x16;
    bit mode3;
    int magnitude;
    int cycles;
    bit mapped;
    int threshold[NumThresholds];
    int stop_level;
    int stop_bucket;
    bit stop_bit;

    // Choose the code
    kind = $urandom_range(9);
    pbch = (kind == 0);
    if (kind == 0) begin
      al_log2 = 3;
      k = 56;
    end else begin
      al_log2 = 3'($urandom_range(4));
      a_prime = $urandom_range(12, 140);
      if ($urandom_range(3) == 0) a_prime = $urandom_range(12, 30);
      k = a_prime + 24;
    end
    e = LlrsPerUnit << al_log2;
    k_value = KW'(k);
    n = ref_n_log2(k, e);
    checks++;
    if (code_n_log2(
            KW'(k), EW'(e)
        ) !== 4'(n) || code_rm_mode(
            KW'(k), EW'(e), 4'(n)
        ) !== ref_rm_mode(
            k, e, 1 << n
        )) begin
      $error("code parameters for K %0d E %0d differ from the package functions", k, e);
      errors++;
    end
    // Mother codes of 32 and 64 never follow from a valid pair, so drive them
    // directly, keeping to at most four repetitions as real codes do.
    if (kind == 9) begin
      n = $urandom_range(5, 6);
      al_log2 = 3'((n == 5) ? 0 : $urandom_range(1));
      e = LlrsPerUnit << al_log2;
    end
    n_log2  = 4'(n);
    rm_mode = ref_rm_mode(k, e, 1 << n);
    mode_count[rm_mode]++;
    n_count[n]++;

    // Fill the candidate's units
    unit_count = 1 << al_log2;
    unit0 = $urandom_range(MaxSlotUnits - unit_count);
    slot = 1'($urandom_range(1));
    first_unit = UnitW'(unit0);
    llr_pattern = $urandom_range(7);
    for (int i = 0; i < e; i++) begin
      unique case (llr_pattern)
        0: llr[i] = 0;
        1: llr[i] = ($urandom_range(1) == 0) ? 127 : -127;
        2: llr[i] = $signed($urandom_range(30)) - 15;
        3: llr[i] = $signed($urandom_range(100)) - 20;
        default: llr[i] = $signed($urandom_range(254)) - 127;
      endcase
    end
    for (int u = 0; u < unit_count; u++) begin
      for (int b = 0; b < BeatsPerUnit; b++) begin
        logic [LlrBeatW-1:0] beat;
        beat = {$urandom, $urandom, $urandom, $urandom};
        for (int lane = 0; lane < LlrsPerBeat; lane++) begin
          int index;
          index = LlrsPerUnit * u + LlrsPerBeat * b + lane;
          if (LlrsPerBeat * b + lane < LlrsPerUnit) beat[8*lane+:8] = llr_byte(llr[index]);
        end
        llr_mem[slot][unit0+u][b] = beat;
      end
    end

    // Reload a bank now and then, which changes its serial
    if ($urandom_range(9) == 0) load_bank($urandom_range(NumBanks - 1));

    // Snapshot with boundaries around the mean magnitude
    sum = 0;
    for (int i = 0; i < e; i++) sum += (llr[i] < 0) ? -llr[i] : llr[i];
    mean_x16 = (16 * sum) / e;
    snap = '0;
    snap.generation = GenerationW'($urandom);
    for (int b = 0; b < NumBoundaries; b++) begin
      if ($urandom_range(4) == 0) snap.boundary[b] = BoundaryW'($urandom);
      else snap.boundary[b] = BoundaryW'($urandom_range(2 * mean_x16 + 40));
    end
    if ($urandom_range(9) == 0) snap.boundary[$urandom_range(14)] = BoundaryW'(mean_x16);
    for (int s = 0; s < NumSets; s++) begin
      snap.set_valid[s] = ($urandom_range(9) != 0);
      snap.set_bank[s]  = BankIdxW'($urandom_range(($urandom_range(1) == 0) ? 3 : NumBanks - 1));
    end
    // Map every set to the bank in the idle half at times, reloading it or not
    if (tag_valid[idle_half] && ($urandom_range(4) == 0)) begin
      for (int s = 0; s < NumSets; s++) snap.set_bank[s] = BankIdxW'(tag_bank[idle_half]);
      if ($urandom_range(1) == 0) load_bank(tag_bank[idle_half]);
    end
    force_set  = ($urandom_range(4) == 0);
    forced_set = SetIdxW'($urandom);

    // Reference set choice: 16 S >= B x E over the boundaries
    if (force_set) begin
      exp_set = forced_set;
    end else begin
      count = 0;
      for (int b = 0; b < NumBoundaries; b++) begin
        if (16 * sum >= int'(snap.boundary[b]) * e) count++;
      end
      exp_set = count;
    end
    mapped = snap.set_valid[exp_set];
    exp_no_table = !mapped;
    exp_bank = snap.set_bank[exp_set];

    // Stop bit S[l][b] of the chosen image, l from the level (5 for PBCH), b = (K - 36) / 8
    stop_level = pbch ? 5 : int'(al_log2);
    stop_bucket = (k - 36) / 8;
    stop_bit = image[exp_bank][1][20*stop_level+stop_bucket];
    exp_stop = mapped && !force_set && stop_bit;
    if (mapped && force_set && stop_bit) forced_stop_count++;
    exp_copy = mapped && !exp_stop && !(tag_valid[idle_half] && (tag_bank[idle_half] == exp_bank)
                                        && (tag_serial[idle_half] == bank_serial[exp_bank]));
    if (exp_no_table) no_table_count++;
    if (exp_stop) stop_count++;
    if (mapped && !exp_stop && !exp_copy) skip_count++;

    // Reference rate recovery of 3GPP TS 38.212, 5.4.1, in the y domain
    for (int i = 0; i < (1 << n); i++) y[i] = (rm_mode == RM_SHORTEN) ? 511 : 0;
    for (int i = 0; i < e; i++) begin
      unique case (rm_mode)
        RM_REPETITION: y[i%(1<<n)] += llr[i];
        RM_PUNCTURE: y[i+(1<<n)-e] = llr[i];
        default: y[i] = llr[i];
      endcase
    end

    // Sub-block deinterleaving, d(J(n)) = y(n)
    block = (1 << n) / 32;
    for (int i = 0; i < (1 << n); i++) begin
      d[SubBlockPattern[i/block]*block+(i%block)] = y[i];
    end

    // Quantize with the chosen set's thresholds
    mode3 = image[exp_bank][0][0];
    for (int t = 0; t < NumThresholds; t++) threshold[t] = image[exp_bank][0][16+10*t+:10];
    for (int i = 0; i < (1 << n); i++) begin
      magnitude = 0;
      for (int t = 0; t < (mode3 ? 3 : NumThresholds); t++) begin
        if (((d[i] < 0) ? -d[i] : d[i]) >= threshold[t]) magnitude++;
      end
      // A shortened position is a known bit, magnitude 7 in both modes
      if (d[i] == 511) begin
        magnitude = 7;
        if (!exp_no_table && !exp_stop) known_count[mode3]++;
      end
      exp_index[i] = {d[i] < 0, 3'(magnitude)};
    end
    chan_rows_expected = (1 << n) / PeWidth;
    foreach (chan_writes[r]) chan_writes[r] = 0;
    foreach (tcopy_writes[r]) tcopy_writes[r] = 0;
    gather_done_count = 0;
    table_reads = 0;

    // Start both units in one cycle, as the core does. The pair after the
    // reset starts in the first cycle out of reset.
    if (!reset_released) @(negedge clk);
    reset_released = 1'b0;
    pair_live = 1'b1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;

    // Reset in mid-traffic once, with the models reset alongside
    if (test == ResetTest) begin
      repeat ($urandom_range(40)) @(negedge clk);
      $display("test %0d: reset during the pair", test);
      rst_n = 1'b0;
      pair_live = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      reset_released = 1'b1;
      tag_valid[0] = 1'b0;
      tag_valid[1] = 1'b0;
      return;
    end

    cycles = 0;
    while (!quant_done) begin
      @(negedge clk);
      cycles++;
      if (cycles > PairTimeout) begin
        $fatal(1, "test %0d: the front end did not finish", test);
      end
    end

    if (cycles > worst_cycles[al_log2]) worst_cycles[al_log2] = cycles;

    // Check the outcome
    checks++;
    if (no_table !== exp_no_table || int'(set) != exp_set || stop !== exp_stop) begin
      $error("test %0d: set %0d no-table %0d stop %0d, expected set %0d no-table %0d stop %0d",
             test, set, no_table, stop, exp_set, exp_no_table, exp_stop);
      errors++;
    end
    if (table_reads != ((mapped && !force_set) ? 1 : 0) + (exp_copy ? TableCopyRows : 0)) begin
      $error("test %0d: %0d table reads", test, table_reads);
      errors++;
    end
    if (gather_done_count != 1) begin
      $error("test %0d: %0d gather-done pulses", test, gather_done_count);
      errors++;
    end
    for (int r = 0; r < MaxN / PeWidth; r++) begin
      if (chan_writes[r] != ((!exp_no_table && !exp_stop && r < chan_rows_expected) ? 1 : 0)) begin
        $error("test %0d: channel row %0d written %0d times", test, r, chan_writes[r]);
        errors++;
      end
    end
    for (int r = 0; r < ImageRows; r++) begin
      if (tcopy_writes[r] != ((exp_copy && r < TableCopyRows) ? 1 : 0)) begin
        $error("test %0d: table copy row %0d written %0d times", test, r, tcopy_writes[r]);
        errors++;
      end
    end

    // Swap the halves as the core does after every pair that it does not stop
    @(negedge clk);
    pair_live = 1'b0;
    if (exp_stop) begin
      done_pairs++;
      return;
    end
    if (exp_copy) begin
      tag_valid[idle_half]  = 1'b1;
      tag_bank[idle_half]   = exp_bank;
      tag_serial[idle_half] = bank_serial[exp_bank];
    end
    swap = 1'b1;
    idle_half = 1 - idle_half;
    @(negedge clk);
    swap = 1'b0;
    done_pairs++;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    done_pairs = 0;
    no_table_count = 0;
    stop_count = 0;
    forced_stop_count = 0;
    known_count = '{default: 0};
    skip_count = 0;
    mode_count = '{default: 0};
    n_count = '{default: 0};
    worst_cycles = '{default: 0};
    start = 1'b0;
    swap = 1'b0;
    slot = 1'b0;
    first_unit = '0;
    al_log2 = '0;
    n_log2 = 4'd5;
    pbch = 1'b0;
    k_value = KW'(StopMinK);
    rm_mode = RM_REPETITION;
    snap = '0;
    force_set = 1'b0;
    forced_set = '0;
    pair_live = 1'b0;
    reset_released = 1'b0;
    idle_half = 0;
    tag_valid = '{default: 1'b0};
    tag_bank = '{default: 0};
    tag_serial = '{default: 0};
    gather_latency = $urandom_range(1, 3);
    tbl_latency = $urandom_range(1, 3);
    gather_gnt_pct = $urandom_range(40, 100);
    tbl_gnt_pct = $urandom_range(40, 100);
    bank_serial = '0;
    for (int bank = 0; bank < NumBanks; bank++) load_bank(bank);
    $display("cb_front_tb: gather latency %0d grant %0d%%, table latency %0d grant %0d%%",
             gather_latency, gather_gnt_pct, tbl_latency, tbl_gnt_pct);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int test = 0; test < NumTests; test++) begin
      run_pair(test);
      if ((test + 1) % 100 == 0) begin
        $display("cb_front_tb: %0d candidates, %0d checks, %0d errors", test + 1, checks, errors);
      end
    end

    $display(
        "cb_front_tb: modes repetition %0d puncture %0d shorten %0d, no-table %0d, copy skipped %0d",
        mode_count[RM_REPETITION], mode_count[RM_PUNCTURE], mode_count[RM_SHORTEN], no_table_count,
        skip_count);
    $display("cb_front_tb: stopped %0d, forced past a stop bit %0d, known bits 4-bit %0d 3-bit %0d",
             stop_count, forced_stop_count, known_count[0], known_count[1]);
    if (stop_count == 0 || forced_stop_count == 0 || known_count[0] == 0 || known_count[1] == 0) begin
      $error("cb_front_tb: the pairs reached too few cases");
      errors++;
    end
    $display("cb_front_tb: N 32 %0d, 64 %0d, 128 %0d, 256 %0d, 512 %0d", n_count[5], n_count[6],
             n_count[7], n_count[8], n_count[9]);
    $display("cb_front_tb: worst front-end cycles by level 1, 2, 4, 8, 16: %0d %0d %0d %0d %0d",
             worst_cycles[0], worst_cycles[1], worst_cycles[2], worst_cycles[3], worst_cycles[4]);
    if (errors != 0 || done_pairs != NumTests - 1) begin
      $fatal(1, "cb_front_tb: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $display("cb_front_tb: PASS, %0d candidates, %0d checks", done_pairs, checks);
    $finish;
  end

endmodule
