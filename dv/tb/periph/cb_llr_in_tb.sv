// LLR ingest unit test

module cb_llr_in_tb #(
    parameter int unsigned NumCores  = 4,
    parameter int unsigned SlotUnits = 144
);
  import cb_pkg::*;

  localparam int unsigned SlotRows = SlotUnits * BeatsPerUnit;
  localparam int unsigned Fills = 160;
  localparam int unsigned WaitLimit = 150;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned ReadyWaitCycles = 100000;

  logic clk;
  logic rst_n;
  logic tvalid;
  logic tready;
  logic [LlrBeatW-1:0] tdata;
  logic [FillTagW-1:0] tuser;
  logic tlast;
  logic stop;
  logic fill_active;
  logic [1:0] slot_full;
  logic [1:0] slot_bound;
  logic [1:0][FillTagW-1:0] slot_tag;
  logic [1:0][UnitW-1:0] slot_units;
  logic slot_older;
  logic head_wait;
  logic [FillTagW-1:0] head_tag;
  logic bind_pulse;
  logic bind_slot;
  logic release_pulse;
  logic release_slot;
  logic err_overflow;
  logic err_partial;
  logic err_orphan;
  logic [NumCores-1:0] gather_req;
  logic [NumCores-1:0] gather_gnt;
  logic [NumCores-1:0] gather_slot;
  logic [NumCores-1:0][UnitW-1:0] gather_unit;
  logic [NumCores-1:0][2:0] gather_beat;
  logic [NumCores-1:0] gather_rvalid;
  logic [LlrBeatW-1:0] gather_rdata;
  logic claim_valid;
  logic [FillTagW-1:0] claim_tag;
  logic [ClaimCountW-1:0] claim_ahead;
  logic [QueueIdxW-1:0] claim_pos;
  logic [QueueDepth-1:0] claim_behind;
  logic owed_clear;
  logic [OwedDepth-1:0] owed_valid;
  logic [OwedDepth-1:0][FillTagW-1:0] owed_tag;
  logic owed_nonempty;

  cb_llr_in #(
      .NumCores (NumCores),
      .SlotUnits(SlotUnits)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(tvalid),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (tdata),
      .s_axis_tuser_i (tuser),
      .s_axis_tlast_i (tlast),
      .stop_i         (stop),
      .fill_active_o  (fill_active),
      .slot_full_o    (slot_full),
      .slot_bound_o   (slot_bound),
      .slot_tag_o     (slot_tag),
      .slot_units_o   (slot_units),
      .slot_older_o   (slot_older),
      .head_wait_i    (head_wait),
      .head_tag_i     (head_tag),
      .bind_i         (bind_pulse),
      .bind_slot_i    (bind_slot),
      .release_i      (release_pulse),
      .release_slot_i (release_slot),
      .claim_valid_i  (claim_valid),
      .claim_tag_i    (claim_tag),
      .claim_ahead_i  (claim_ahead),
      .claim_pos_i    (claim_pos),
      .claim_behind_i (claim_behind),
      .owed_clear_i   (owed_clear),
      .owed_valid_o   (owed_valid),
      .owed_tag_o     (owed_tag),
      .owed_nonempty_o(owed_nonempty),
      .err_overflow_o (err_overflow),
      .err_partial_o  (err_partial),
      .err_orphan_o   (err_orphan),
      .gather_req_i   (gather_req),
      .gather_gnt_o   (gather_gnt),
      .gather_slot_i  (gather_slot),
      .gather_unit_i  (gather_unit),
      .gather_beat_i  (gather_beat),
      .gather_rvalid_o(gather_rvalid),
      .gather_rdata_o (gather_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Fill plan
  typedef struct {
    logic [FillTagW-1:0] tag;
    int unsigned beats;
    bit has_job;
    bit job_early;
    bit lost_job_before;
  } fill_t;

  // Reference slot, as the interface specification describes it
  typedef struct {
    bit full;
    bit bound;
    logic [FillTagW-1:0] tag;
    int unsigned unit_count;
    int unsigned order;
    logic [LlrBeatW-1:0] rows[$];
  } slot_t;

  typedef struct {
    logic [FillTagW-1:0] tag;
    bit lost;
    int unsigned waited;
  } job_t;

  typedef struct {
    logic [LlrBeatW-1:0] data;
    int unsigned grant_cycle;
  } read_t;

  fill_t plan[$];
  slot_t slots[2];
  job_t queue[$];
  job_t to_post[$];
  bit active[2];
  int unsigned gather_left[2];
  int unsigned outstanding[2];
  read_t reads[NumCores][$];
  int latency;
  int unsigned read_slot[NumCores][$];
  bit completed;
  int unsigned completed_units;
  bit current_pending;
  bit request_held;
  bit beat_taken;
  int unsigned head_waited;
  bit posted_early;
  int unsigned slow_host_cycles;

  // Stream source state
  bit streaming;
  int unsigned beat_index;
  fill_t current;
  logic [LlrBeatW-1:0] current_rows[$];
  int unsigned order_count;
  int unsigned cycle;
  int unsigned stop_cycles;

  // Expected event counts
  int unsigned expected_overflow;
  int unsigned expected_partial;
  int unsigned expected_orphan;
  int unsigned seen_overflow;
  int unsigned seen_partial;
  int unsigned seen_orphan;
  int unsigned fills_done;
  int unsigned binds;
  int unsigned gathers;
  int unsigned errors;

  task automatic fail(input string message);
    $error("cb_llr_in_tb: %s", message);
    errors++;
  endtask

  function automatic logic [LlrBeatW-1:0] random_beat();
    logic [LlrBeatW-1:0] value;
    for (int unsigned llr = 0; llr < LlrsPerBeat; llr++) begin
      value[llr*8+:8] = ($urandom_range(7) == 0) ? 8'h80 : 8'($urandom);
    end
    return value;
  endfunction

  // Expected stored beat: -128 reads as -127, bytes 12 to 15 of beat 6 read as 0
  function automatic logic [LlrBeatW-1:0] stored_beat(input logic [LlrBeatW-1:0] value,
                                                      input int unsigned beat);
    logic [LlrBeatW-1:0] result;
    for (int unsigned llr = 0; llr < LlrsPerBeat; llr++) begin
      if (beat == BeatsPerUnit - 1 && llr >= LlrsPerUnit - (BeatsPerUnit - 1) * LlrsPerBeat) begin
        result[llr*8+:8] = 8'h00;
      end else if (value[llr*8+:8] == 8'h80) begin
        result[llr*8+:8] = 8'h81;
      end else begin
        result[llr*8+:8] = value[llr*8+:8];
      end
    end
    return result;
  endfunction

  // Plan fills with every case of the interface: normal, orphan, lost fill,
  // overflow and partial unit_count
  task automatic make_plan();
    logic [FillTagW-1:0] tag;
    tag = 8'h10;
    plan.delete();
    for (int unsigned index = 0; index < Fills; index++) begin
      fill_t fill;
      int unsigned kind;
      int unsigned unit_count;
      kind = $urandom_range(99);
      unit_count = ($urandom_range(9) == 0) ? $urandom_range(1, SlotUnits) : $urandom_range(1, 12);
      fill.tag = tag;
      tag++;
      fill.beats = unit_count * BeatsPerUnit;
      fill.has_job = 1'b1;
      fill.job_early = $urandom_range(1);
      fill.lost_job_before = 1'b0;
      if (kind < 12) begin
        fill.has_job = 1'b0;
      end else if (kind < 16) begin
        fill.lost_job_before = 1'b1;
        tag++;
      end else if (kind < 22) begin
        fill.beats = SlotRows + $urandom_range(1, 30);
      end else if (kind < 30) begin
        fill.beats = unit_count * BeatsPerUnit + $urandom_range(1, BeatsPerUnit - 1);
      end else if (kind < 32) begin
        fill.beats = $urandom_range(1, BeatsPerUnit - 1);
      end
      plan.push_back(fill);
    end
  endtask

  // Cancel the job of a dropped fill, as a host would by aborting it
  task automatic cancel_job(input logic [FillTagW-1:0] tag);
    for (int index = int'(to_post.size()) - 1; index >= 0; index--) begin
      if (to_post[index].tag == tag) to_post.delete(index);
    end
    for (int index = int'(queue.size()) - 1; index >= 0; index--) begin
      if (queue[index].tag == tag) begin
        queue.delete(index);
        if (index == 0) head_waited = 0;
      end
    end
  endtask

  // Reference update for one clock edge, before the block's new state is read
  task automatic model_edge();
    bit drop[2];
    drop[0] = 1'b0;
    drop[1] = 1'b0;

    // Orphan rules
    if (bind_pulse) begin
      int unsigned other;
      other = !bind_slot;
      if (slots[other].full && !slots[other].bound && slots[other].order < slots[bind_slot].order) begin
        drop[other] = 1'b1;
      end
    end else if (head_wait && slots[0].full && slots[1].full && !slots[0].bound && !slots[1].bound
                 && slots[0].tag != head_tag && slots[1].tag != head_tag) begin
      drop[(slots[0].order<slots[1].order)?0 : 1] = 1'b1;
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (drop[slot]) begin
        cancel_job(slots[slot].tag);
        slots[slot].full = 1'b0;
        slots[slot].rows.delete();
        expected_orphan++;
      end
    end

    if (release_pulse) begin
      slots[release_slot].full  = 1'b0;
      slots[release_slot].bound = 1'b0;
      slots[release_slot].rows.delete();
      active[release_slot] = 1'b0;
    end

    if (bind_pulse) begin
      slots[bind_slot].bound = 1'b1;
      active[bind_slot] = 1'b1;
      gather_left[bind_slot] = $urandom_range(5, 80);
      binds++;
    end

    // Stream beat, where a fill may start only into a free slot
    beat_taken = tvalid && tready;
    if (beat_taken && !streaming && (stop || int'(slots[0].full) + int'(slots[1].full) == 2)) begin
      fail("fill start accepted with no slot free");
    end
    if (tvalid && tready) begin
      if (!streaming) begin
        streaming = 1'b1;
        current_rows.delete();
        if (current.has_job && current.job_early && !posted_early) begin
          to_post.push_back('{current.tag, 1'b0, 0});
        end
      end
      if (beat_index < SlotRows) begin
        current_rows.push_back(stored_beat(tdata, beat_index % BeatsPerUnit));
      end else if (beat_index == SlotRows) begin
        expected_overflow++;
      end
      beat_index++;
      if (tlast) begin
        int unsigned unit_count;
        unit_count = beat_index / BeatsPerUnit;
        if (unit_count > SlotUnits) unit_count = SlotUnits;
        if (beat_index % BeatsPerUnit != 0) expected_partial++;
        completed_units = unit_count;
        completed = 1'b1;
      end
    end
  endtask

  // Take the finished fill into the slot the block chose
  task automatic model_complete();
    int unsigned chosen;
    int found;
    found  = 0;
    chosen = 0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (slot_full[slot] && !slots[slot].full) begin
        chosen = slot;
        found++;
      end
    end
    if (found != 1) begin
      fail($sformatf("fill %h completed into %0d slots", current.tag, found));
      return;
    end
    slots[chosen].full = 1'b1;
    slots[chosen].bound = 1'b0;
    slots[chosen].tag = current.tag;
    slots[chosen].unit_count = completed_units;
    slots[chosen].order = order_count++;
    slots[chosen].rows = current_rows;
    if (current.has_job && !current.job_early && !posted_early) begin
      to_post.push_back('{current.tag, 1'b0, 0});
    end
    streaming = 1'b0;
    completed = 1'b0;
    fills_done++;
  endtask

  // Compare the slot outputs with the reference
  task automatic check_slots();
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (slot_full[slot] !== slots[slot].full || slot_bound[slot] !== slots[slot].bound) begin
        fail($sformatf(
             "slot %0d full %b bound %b, expected %b %b",
             slot,
             slot_full[slot],
             slot_bound[slot],
             slots[slot].full,
             slots[slot].bound
             ));
        slots[slot].full  = slot_full[slot];
        slots[slot].bound = slot_bound[slot];
      end
      if (slots[slot].full && (slot_tag[slot] !== slots[slot].tag
                               || int'(slot_units[slot]) != slots[slot].unit_count)) begin
        fail($sformatf(
             "slot %0d tag %h unit_count %0d, expected %h %0d",
             slot,
             slot_tag[slot],
             slot_units[slot],
             slots[slot].tag,
             slots[slot].unit_count
             ));
      end
    end
    if (slots[0].full && slots[1].full
        && slot_older !== ((slots[0].order < slots[1].order) ? 1'b0 : 1'b1)) begin
      fail("older slot differs");
    end
    if (fill_active !== (streaming && !completed)) fail("fill_active differs");
  endtask

  // Drive the stream, the binding side and the cores for the next cycle
  task automatic drive();

    // Stream
    // With both slots holding orphans nothing is dropped until a job waits, so
    // the host posts the job of the blocked fill first
    if (current_pending && !streaming && slots[0].full && slots[1].full && !slots[0].bound
        && !slots[1].bound && queue.size() == 0 && to_post.size() == 0 && !posted_early) begin
      current.has_job = 1'b1;
      posted_early = 1'b1;
      to_post.push_back('{current.tag, 1'b0, 0});
    end
    if (!tvalid || beat_taken) begin
      tvalid = 1'b0;
      tlast  = 1'b0;
      if (!current_pending && plan.size() != 0 && $urandom_range(3) == 0) begin
        current = plan.pop_front();
        if (current.lost_job_before) to_post.push_back('{current.tag + 8'd1, 1'b1, 0});
        beat_index = 0;
        posted_early = 1'b0;
        current_pending = 1'b1;
      end
      if (current_pending && $urandom_range(9) != 0) begin
        tvalid = 1'b1;
        tdata  = random_beat();
        tuser  = streaming ? 8'($urandom) : current.tag;
        tlast  = (beat_index + 1 == current.beats);
      end
    end
    stop = stop_cycles != 0;
    if (stop_cycles != 0) stop_cycles--;
    else if ($urandom_range(499) == 0) stop_cycles = $urandom_range(10, 60);


    // Host posts jobs in fill order
    if (slow_host_cycles != 0) slow_host_cycles--;
    else if ($urandom_range(999) == 0) slow_host_cycles = $urandom_range(100, 400);
    if (to_post.size() != 0 && queue.size() < QueueDepth && $urandom_range(
            (slow_host_cycles != 0) ? 199 : 3
        ) == 0) begin
      queue.push_back(to_post.pop_front());
    end

    // Head job binds its fill, the older one if both match
    bind_pulse = 1'b0;
    bind_slot  = 1'b0;
    head_wait  = queue.size() != 0;
    head_tag   = (queue.size() != 0) ? queue[0].tag : 8'($urandom);
    if (queue.size() != 0) begin
      bit match[2];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        match[slot] = slots[slot].full && !slots[slot].bound && slots[slot].tag == queue[0].tag;
      end
      if (match[0] || match[1]) begin
        bind_pulse = 1'b1;
        bind_slot  = (match[0] && match[1]) ? (slots[1].order < slots[0].order) : match[1];
        void'(queue.pop_front());
        head_waited = 0;
      end else begin
        head_waited++;
        if (head_waited > WaitLimit) begin
          void'(queue.pop_front());
          head_waited = 0;
        end
      end
    end

    // Release a slot whose job has finished gathering
    release_pulse = 1'b0;
    release_slot  = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      request_held = 1'b0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (gather_req[core] && !gather_gnt[core] && gather_slot[core] == 1'(slot))
          request_held = 1'b1;
      end
      if (!release_pulse && active[slot] && gather_left[slot] == 0 && outstanding[slot] == 0
          && !request_held && !(bind_pulse && bind_slot == 1'(slot))) begin
        release_pulse = 1'b1;
        release_slot  = 1'(slot);
      end
    end

    // Cores request rows of bound slots, holding a request until granted
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!(gather_req[core] && !gather_gnt[core])) begin
        int unsigned slot;
        gather_req[core] = 1'b0;
        gather_slot[core] = 1'($urandom);
        gather_unit[core] = UnitW'($urandom);
        gather_beat[core] = 3'($urandom);
        slot = $urandom_range(1);
        if (active[slot] && gather_left[slot] != 0 && slots[slot].unit_count != 0 && $urandom_range(
                2
            ) != 0 && !(release_pulse && release_slot == 1'(slot))) begin
          gather_req[core]  = 1'b1;
          gather_slot[core] = 1'(slot);
          gather_unit[core] = UnitW'($urandom_range(slots[slot].unit_count - 1));
          gather_beat[core] = 3'($urandom_range(BeatsPerUnit - 1));
          gather_left[slot]--;
        end
      end
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (active[slot] && slots[slot].unit_count == 0) gather_left[slot] = 0;
    end
  endtask

  // Account gathers at the edge
  task automatic sample_gathers();
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (gather_rvalid[core]) begin
        if (reads[core].size() == 0) begin
          fail($sformatf("core %0d got data it never asked for", core));
        end else begin
          read_t expected;
          expected = reads[core].pop_front();
          if (latency < 0) latency = int'(cycle - expected.grant_cycle);
          if (int'(cycle - expected.grant_cycle) != latency || latency > 3) begin
            fail($sformatf("read latency %0d", cycle - expected.grant_cycle));
          end
          if (gather_rdata !== expected.data) fail($sformatf("core %0d read wrong data", core));
          gathers++;
        end
      end
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (gather_gnt[core] && !gather_req[core]) fail("grant without a request");
      if (gather_req[core] && gather_gnt[core]) begin
        read_t read;
        int unsigned slot;
        slot = gather_slot[core];
        read.data = slots[slot].rows[gather_unit[core]*BeatsPerUnit+gather_beat[core]];
        read.grant_cycle = cycle;
        reads[core].push_back(read);
        outstanding[slot]++;
        read_slot[core].push_back(slot);
      end
      if (gather_rvalid[core] && read_slot[core].size() != 0) begin
        outstanding[read_slot[core].pop_front()]--;
      end
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    tvalid = 1'b0;
    tlast = 1'b0;
    tdata = '0;
    tuser = '0;
    stop = 1'b0;
    bind_pulse = 1'b0;
    bind_slot = 1'b0;
    release_pulse = 1'b0;
    release_slot = 1'b0;
    head_wait = 1'b0;
    head_tag = '0;
    claim_valid = 1'b0;
    claim_tag = '0;
    claim_ahead = '0;
    claim_pos = '0;
    claim_behind = '0;
    owed_clear = 1'b0;
    gather_req = '0;
    gather_slot = '0;
    gather_unit = '0;
    gather_beat = '0;
    @(negedge clk);
    if (tready) fail("tready high during reset");
    repeat (2) @(negedge clk);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slots[slot].full  = 1'b0;
      slots[slot].bound = 1'b0;
      slots[slot].rows.delete();
      active[slot] = 1'b0;
      outstanding[slot] = 0;
      gather_left[slot] = 0;
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      reads[core].delete();
      read_slot[core].delete();
    end
    queue.delete();
    to_post.delete();
    head_waited = 0;
    streaming = 1'b0;
    completed = 1'b0;
    current_pending = 1'b0;
    beat_taken = 1'b0;
    stop_cycles = 0;
    rst_n = 1'b1;
  endtask

  task automatic run(input int unsigned cycles, input bit until_done);
    for (int unsigned count = 0; count < cycles; count++) begin
      drive();
      @(posedge clk);
      sample_gathers();
      model_edge();
      if (err_overflow) seen_overflow++;
      if (err_partial) seen_partial++;
      if (err_orphan) seen_orphan++;
      @(negedge clk);
      cycle++;
      if (completed) begin
        model_complete();
        current_pending = 1'b0;
      end
      check_slots();
      if (cycle % 20000 == 0) begin
        $display("cb_llr_in_tb: cycle %0d, %0d fills, %0d binds, %0d gathers", cycle, fills_done,
                 binds, gathers);
      end
      if (until_done && plan.size() == 0 && !current_pending && queue.size() == 0
          && to_post.size() == 0 && !active[0] && !active[1]) begin
        break;
      end
    end
  endtask

  // Owed fills, directed. The stream, claims and binds are driven here
  // directly, one negedge at a time, with the random traffic stopped.
  int unsigned owed_orphans;
  int unsigned model_orphans;
  bit model_diverged;

  always @(posedge clk) begin
    if (rst_n && err_orphan) owed_orphans++;
  end

  task automatic idle_inputs();
    tvalid = 1'b0;
    tlast = 1'b0;
    stop = 1'b0;
    bind_pulse = 1'b0;
    release_pulse = 1'b0;
    head_wait = 1'b0;
    claim_valid = 1'b0;
    owed_clear = 1'b0;
    gather_req = '0;
  endtask

  // Send beats of a fill, waiting for tready. The fill ends with tlast when
  // last is set.
  task automatic send_beats(input logic [FillTagW-1:0] tag, input int unsigned beats,
                            input bit last);
    int unsigned waited;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      tvalid = 1'b1;
      tdata  = random_beat();
      tuser  = tag;
      tlast  = last && (beat + 1 == beats);
      @(posedge clk);
      waited = 0;
      while (!tready) begin
        if (waited == ReadyWaitCycles) begin
          $fatal(1, "cb_llr_in_tb: FAIL, tready low for %0d cycles in fill %h, %0d errors before",
                 ReadyWaitCycles, tag, errors);
        end
        waited++;
        @(posedge clk);
      end
      @(negedge clk);
    end
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

  task automatic send_fill(input logic [FillTagW-1:0] tag, input int unsigned units);
    send_beats(tag, units * BeatsPerUnit, 1'b1);
  endtask

  task automatic post_claim(input logic [FillTagW-1:0] tag, input int unsigned ahead,
                            input int unsigned pos, input logic [QueueDepth-1:0] behind);
    // Keep the head from waiting while a claim is placed
    head_wait = 1'b0;
    claim_valid = 1'b1;
    claim_tag = tag;
    claim_ahead = ClaimCountW'(ahead);
    claim_pos = QueueIdxW'(pos);
    claim_behind = behind;
    @(negedge clk);
    claim_valid = 1'b0;
  endtask

  task automatic bind_head(input logic [FillTagW-1:0] tag);
    int found;
    found = -1;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (slot_full[slot] && !slot_bound[slot] && slot_tag[slot] == tag) begin
        if (found < 0 || (slot_full[!slot] && slot_older == 1'(slot))) found = slot;
      end
    end
    if (found < 0) begin
      fail($sformatf("no unbound fill %h to bind", tag));
      return;
    end
    head_wait = 1'b1;
    head_tag = tag;
    bind_pulse = 1'b1;
    bind_slot = 1'(found);
    @(negedge clk);
    head_wait = 1'b0;
    bind_pulse = 1'b0;
  endtask

  task automatic release_bound();
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (slot_bound[slot]) begin
        release_pulse = 1'b1;
        release_slot  = 1'(slot);
        @(negedge clk);
        release_pulse = 1'b0;
      end
    end
  endtask

  function automatic int unsigned slots_with(input logic [FillTagW-1:0] tag);
    int unsigned count;
    count = 0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (slot_full[slot] && slot_tag[slot] == tag) count++;
    end
    return count;
  endfunction

  function automatic int unsigned owed_with(input logic [FillTagW-1:0] tag);
    int unsigned count;
    count = 0;
    for (int unsigned entry = 0; entry < OwedDepth; entry++) begin
      if (owed_valid[entry] && owed_tag[entry] == tag) count++;
    end
    return count;
  endfunction

  task automatic expect_state(input string step, input logic [FillTagW-1:0] tag,
                              input int unsigned slots, input int unsigned owed);
    if (slots_with(tag) != slots || owed_with(tag) != owed) begin
      fail($sformatf("%s: tag %h in %0d slots and %0d owed entries, expected %0d and %0d", step,
                     tag, slots_with(tag), owed_with(tag), slots, owed));
    end
    if (owed_nonempty !== (owed_valid != '0)) fail($sformatf("%s: owed_nonempty differs", step));
  endtask

  // Bind the older unbound fill first, because binding the newer one would drop
  // the older as an orphan
  task automatic empty_slots();
    release_bound();
    while ((slot_full & ~slot_bound) != '0) begin
      int unsigned slot;
      slot = (slot_full[0] && !slot_bound[0]) ? 0 : 1;
      if (slot_full == 2'b11 && slot_bound == 2'b00) slot = slot_older;
      bind_head(slot_tag[slot]);
      release_bound();
    end
    owed_clear = 1'b1;
    @(negedge clk);
    owed_clear = 1'b0;
    if (slot_full != '0 || owed_valid != '0) fail("slots or owed list not empty between cases");
  endtask

  task automatic run_owed_cases();
    logic [FillTagW-1:0] tag;
    int unsigned orphans_before;
    idle_inputs();
    @(negedge clk);

    // Empty the slots left by the random run
    empty_slots();
    orphans_before = owed_orphans;

    // Abort before the fill arrives, then the fill arrives and is dropped
    tag = 8'hA1;
    post_claim(tag, 0, 0, '0);
    expect_state("claim before fill", tag, 0, 1);
    fork
      send_fill(tag, 3);
      begin
        repeat (4) @(negedge clk);
        if (!fill_active) fail("owed fill not active while it streams");
      end
    join
    @(negedge clk);
    expect_state("owed fill arrived", tag, 0, 0);

    // A later job reusing the fill tag gets its fill into a slot
    send_fill(tag, 2);
    @(negedge clk);
    expect_state("tag reused", tag, 1, 0);
    empty_slots();
    $display("cb_llr_in_tb: owed fill dropped on arrival, tag reused");

    // Fill complete in a slot at the abort: the slot is emptied
    tag = 8'hA2;
    send_fill(tag, 2);
    @(negedge clk);
    expect_state("fill in slot", tag, 1, 0);
    post_claim(tag, 0, 0, '0);
    expect_state("claim empties slot", tag, 0, 0);
    empty_slots();

    // Fill arriving at the abort, paused with STOP set: taken up to tlast and dropped
    tag = 8'hA3;
    send_beats(tag, 5, 1'b0);
    stop = 1'b1;
    repeat (3) @(negedge clk);
    if (!fill_active) fail("paused fill with STOP set does not keep fill_active");
    post_claim(tag, 0, 0, '0);
    repeat (3) @(negedge clk);
    if (!fill_active) fail("paused dropped fill does not keep fill_active");
    expect_state("claim on arriving fill", tag, 0, 0);
    send_beats(tag, 9, 1'b1);
    @(negedge clk);
    stop = 1'b0;
    if (fill_active) fail("fill_active after tlast");
    expect_state("arriving fill dropped", tag, 0, 0);
    empty_slots();
    $display("cb_llr_in_tb: fill in a slot and fill in progress dropped at the claim");

    // Two queued jobs with one fill tag, the later aborted
    tag = 8'hA4;
    post_claim(tag, 1, 1, '0);
    expect_state("later claim", tag, 0, 1);
    send_fill(tag, 2);
    @(negedge clk);
    expect_state("first fill kept", tag, 1, 1);
    bind_head(tag);
    send_fill(tag, 2);
    @(negedge clk);
    expect_state("second fill dropped", tag, 1, 0);
    empty_slots();

    // Both aborted, the later first
    tag = 8'hA5;
    post_claim(tag, 1, 1, '0);
    post_claim(tag, 0, 0, '0);
    expect_state("two claims", tag, 0, 2);
    send_fill(tag, 1);
    send_fill(tag, 1);
    @(negedge clk);
    expect_state("both fills dropped", tag, 0, 0);

    // Both aborted, the earlier first
    tag = 8'hA6;
    post_claim(tag, 0, 0, 4'b0010);
    post_claim(tag, 0, 1, '0);
    expect_state("two claims, earlier first", tag, 0, 2);
    send_fill(tag, 1);
    @(negedge clk);
    expect_state("one of two dropped", tag, 0, 1);
    send_fill(tag, 1);
    @(negedge clk);
    expect_state("both dropped", tag, 0, 0);
    send_fill(tag, 1);
    @(negedge clk);
    expect_state("third fill kept", tag, 1, 0);
    empty_slots();

    // Two fills in the slots and the later job aborted: the newer fill goes
    tag = 8'hA7;
    send_fill(tag, 1);
    send_fill(tag, 2);
    @(negedge clk);
    post_claim(tag, 1, 1, '0);
    expect_state("newer of two dropped", tag, 1, 0);
    if (slot_units[slot_full[0] ? 0 : 1] != UnitW'(1)) fail("the older fill was dropped");
    empty_slots();
    $display("cb_llr_in_tb: claims of two jobs on one fill tag");

    // OWED_CLEAR: the fill is then taken as if the job had never been posted
    tag = 8'hA8;
    post_claim(tag, 0, 0, '0);
    owed_clear = 1'b1;
    @(negedge clk);
    owed_clear = 1'b0;
    expect_state("cleared", tag, 0, 0);
    send_fill(tag, 1);
    @(negedge clk);
    expect_state("fill after clear", tag, 1, 0);
    empty_slots();

    // A fifth claim evicts the oldest
    for (int unsigned index = 0; index < OwedDepth + 1; index++) begin
      post_claim(8'hB0 + 8'(index), 0, 0, '0);
    end
    expect_state("evicted", 8'hB0, 0, 0);
    for (int unsigned index = 1; index < OwedDepth + 1; index++) begin
      expect_state("kept", 8'hB0 + 8'(index), 0, 1);
    end
    send_fill(8'hB0, 1);
    @(negedge clk);
    expect_state("evicted claim's fill", 8'hB0, 1, 0);
    empty_slots();
    $display("cb_llr_in_tb: owed list clear and eviction");

    run_owed_random(400);

    // Reset with entries on the list
    post_claim(8'hC0, 0, 0, '0);
    apply_reset();
    idle_inputs();
    @(negedge clk);
    if (owed_valid != '0 || owed_nonempty) fail("owed list survives reset");

    if (!model_diverged && owed_orphans - orphans_before != model_orphans) begin
      fail($sformatf("owed cases raised %0d orphan errors, %0d expected from the random run",
                     owed_orphans - orphans_before, model_orphans));
    end
  endtask

  // Claim reference for the random owed run. Fills of a tag that no job has
  // bound belong, in arrival order, to the open claims on that tag in doorbell
  // order. An evicted claim is no longer a claim, so its fill is taken as if
  // the job had never been posted.
  typedef enum int unsigned {
    JobQueued,
    JobBound,
    JobOwed,
    JobGone
  } job_state_e;

  typedef struct {
    logic [FillTagW-1:0] tag;
    int unsigned units;
    bit complete;
    bit bound;
  } model_fill_t;

  bit model_on;
  bit model_trace;
  logic [FillTagW-1:0] model_tag[int unsigned];
  job_state_e model_state[int unsigned];
  int unsigned model_jobs[$];
  int unsigned model_owed[$];
  model_fill_t model_fills[$];
  bit model_streaming;
  bit model_dropping;
  int unsigned model_evictions;
  int unsigned claim_job;
  int unsigned bind_job;
  int unsigned stream_job;
  int unsigned stream_units;

  task automatic model_clear();
    model_tag.delete();
    model_state.delete();
    model_jobs.delete();
    model_owed.delete();
    model_fills.delete();
    model_streaming = 1'b0;
    model_dropping = 1'b0;
    model_orphans = 0;
    model_evictions = 0;
    model_diverged = 1'b0;
  endtask

  task automatic model_post(input int unsigned id, input logic [FillTagW-1:0] tag);
    model_tag[id] = tag;
    model_state[id] = JobQueued;
    model_jobs.push_back(id);
  endtask

  // Open claims on a tag, in doorbell order
  function automatic void model_claims(input logic [FillTagW-1:0] tag, ref int unsigned claims[$]);
    claims.delete();
    foreach (model_jobs[index]) begin
      int unsigned id;
      id = model_jobs[index];
      if (model_tag[id] == tag && (model_state[id] == JobQueued || model_state[id] == JobOwed)) begin
        claims.push_back(id);
      end
    end
  endfunction

  // Unbound fills of a tag, in arrival order, the one in progress last
  function automatic void model_unbound(input logic [FillTagW-1:0] tag, ref int unsigned fills[$]);
    fills.delete();
    foreach (model_fills[index]) begin
      if (model_fills[index].tag == tag && !model_fills[index].bound) fills.push_back(index);
    end
  endfunction

  function automatic int unsigned model_owed_with(input logic [FillTagW-1:0] tag);
    int unsigned count;
    count = 0;
    foreach (model_owed[index]) if (model_tag[model_owed[index]] == tag) count++;
    return count;
  endfunction

  function automatic int unsigned model_stored_with(input logic [FillTagW-1:0] tag);
    int unsigned count;
    count = 0;
    foreach (model_fills[index]) begin
      if (model_fills[index].tag == tag && model_fills[index].complete) count++;
    end
    return count;
  endfunction

  // Units of the fill the head job must bind, the older complete one, or -1
  function automatic int model_bind_units(input logic [FillTagW-1:0] tag);
    foreach (model_fills[index]) begin
      if (model_fills[index].tag == tag && model_fills[index].complete && !model_fills[index].bound)
        return int'(model_fills[index].units);
    end
    return -1;
  endfunction

  task automatic model_place_claim(input int unsigned id);
    int unsigned claims[$];
    int unsigned fills[$];
    int position;
    model_claims(model_tag[id], claims);
    model_unbound(model_tag[id], fills);
    position = -1;
    foreach (claims[index]) if (claims[index] == id) position = index;
    if (position < 0) begin
      model_differs($sformatf("reference: job %0d expired without an open claim", id));
      return;
    end

    // Drop a present fill that the claim owns
    if (position < int'(fills.size())) begin
      if (!model_fills[fills[position]].complete) model_dropping = 1'b1;
      model_fills.delete(fills[position]);
      model_state[id] = JobGone;
      return;
    end

    // Keep the claim, evicting the oldest past four
    model_state[id] = JobOwed;
    model_owed.push_back(id);
    if (model_owed.size() > OwedDepth) begin
      int unsigned evicted;
      evicted = model_owed.pop_front();
      model_state[evicted] = JobGone;
      model_evictions++;
      $display("cb_llr_in_tb: claim of job %0d on %h evicts job %0d on %h at %0t", id, model_tag[id],
               evicted, model_tag[evicted], $time);
    end
  endtask

  task automatic model_bind(input int unsigned id);
    int bound;
    bound = -1;
    foreach (model_fills[index]) begin
      if (bound < 0 && model_fills[index].tag == model_tag[id] && model_fills[index].complete
          && !model_fills[index].bound) begin
        bound = index;
      end
    end
    if (bound < 0) begin
      model_differs($sformatf("reference: job %0d binds with no fill of tag %h", id, model_tag[id]));
      return;
    end
    model_fills[bound].bound = 1'b1;
    model_state[id] = JobBound;

    // Drop an older unbound fill as an orphan
    for (int index = bound - 1; index >= 0; index--) begin
      if (model_fills[index].complete && !model_fills[index].bound) begin
        model_fills.delete(index);
        model_orphans++;
      end
    end
  endtask

  task automatic model_head_wait(input logic [FillTagW-1:0] tag);
    int unsigned waiting[$];
    foreach (model_fills[index]) begin
      if (model_fills[index].complete && !model_fills[index].bound) waiting.push_back(index);
    end
    if (waiting.size() == 2 && model_fills[waiting[0]].tag != tag
        && model_fills[waiting[1]].tag != tag) begin
      model_fills.delete(waiting[0]);
      model_orphans++;
    end
  endtask

  task automatic model_release(input logic [FillTagW-1:0] tag, input int unsigned units);
    foreach (model_fills[index]) begin
      if (model_fills[index].bound && model_fills[index].tag == tag
          && model_fills[index].units == units) begin
        model_fills.delete(index);
        return;
      end
    end
    model_differs($sformatf("reference: released slot with tag %h and %0d units is not bound", tag, units));
  endtask

  task automatic model_fill_start(input logic [FillTagW-1:0] tag);
    int unsigned claims[$];
    int unsigned fills[$];
    model_claims(tag, claims);
    model_unbound(tag, fills);
    model_streaming = 1'b1;
    model_dropping  = 1'b0;

    // Drop the fill of an owed claim, store any other
    if (fills.size() < claims.size() && model_state[claims[fills.size()]] == JobOwed) begin
      int unsigned owner;
      owner = claims[fills.size()];
      model_state[owner] = JobGone;
      foreach (model_owed[index]) begin
        if (model_owed[index] == owner) begin
          model_owed.delete(index);
          break;
        end
      end
      model_dropping = 1'b1;
    end else begin
      model_fills.push_back('{tag, stream_units, 1'b0, 1'b0});
    end
  endtask

  // Update the reference at the clock edge, in the order claim, bind or
  // orphan drop, release, clear, stream
  task automatic model_edge_claims();
    if (model_trace && claim_valid) begin
      $display("cb_llr_in_tb: %0t claim job %0d tag %h ahead %0d pos %0d behind %b, owed %b %h", $time,
               claim_job, claim_tag, claim_ahead, claim_pos, claim_behind, owed_valid, owed_tag);
    end
    if (model_trace && bind_pulse) begin
      $display("cb_llr_in_tb: %0t bind job %0d tag %h slot %0d units %0d", $time, bind_job, head_tag,
               bind_slot, slot_units[bind_slot]);
    end
    if (model_trace && tvalid && tready && !model_streaming) begin
      $display("cb_llr_in_tb: %0t fill of job %0d tag %h starts, owed %b %h", $time, stream_job, tuser,
               owed_valid, owed_tag);
    end
    if (model_trace && err_orphan) $display("cb_llr_in_tb: %0t orphan error", $time);

    if (claim_valid) model_place_claim(claim_job);
    if (bind_pulse) model_bind(bind_job);
    else if (head_wait) model_head_wait(head_tag);
    if (release_pulse) model_release(slot_tag[release_slot], int'(slot_units[release_slot]));
    if (owed_clear) begin
      foreach (model_owed[index]) model_state[model_owed[index]] = JobGone;
      model_owed.delete();
    end
    if (tvalid && tready) begin
      if (!model_streaming) model_fill_start(tuser);
      if (tlast) begin
        model_streaming = 1'b0;
        if (!model_dropping) begin
          foreach (model_fills[index]) if (!model_fills[index].complete) model_fills[index].complete = 1'b1;
        end
        model_dropping = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (model_on && !model_diverged) model_edge_claims();
  end

  // Stop comparing after the first difference, because every later step
  // would report the same one again
  task automatic model_differs(input string message);
    fail(message);
    $display("cb_llr_in_tb: the reference differs from %0t on, later steps of this run are not compared",
             $time);
    model_diverged = 1'b1;
  endtask

  // Compare the slots and the owed list with the reference, tag by tag
  task automatic check_claims(input string step, input logic [FillTagW-1:0] tags[3]);
    if (model_diverged) return;
    foreach (tags[index]) begin
      if (slots_with(tags[index]) != model_stored_with(tags[index])
          || owed_with(tags[index]) != model_owed_with(tags[index])) begin
        model_differs($sformatf("%s: tag %h in %0d slots and %0d owed entries, reference %0d and %0d",
                                step, tags[index], slots_with(tags[index]), owed_with(tags[index]),
                                model_stored_with(tags[index]), model_owed_with(tags[index])));
        return;
      end
    end
  endtask

  // Owed fills, random. The testbench acts as the scheduler: jobs are posted
  // in order, a job binds at the head of the queue, and random jobs expire
  // before they bind. Fills are sent in job order. Each fill carries a unit
  // count that names its job, so a bind can be checked against the spec rule.
  typedef struct {
    logic [FillTagW-1:0] tag;
    int unsigned id;
    int unsigned entry;
    bit expired;
  } rjob_t;

  task automatic run_owed_random(input int unsigned jobs);
    rjob_t queue_jobs[$];
    rjob_t fill_order[$];
    int unsigned posted;
    int unsigned ids;
    int unsigned extra_jobs;
    int unsigned sent;
    int unsigned tail;
    int unsigned bound_count;
    int unsigned expired_count;
    int unsigned orphans_before;
    int unsigned bound_slot_age[2];
    int unsigned stream_cycles;
    int unsigned steps;
    logic [FillTagW-1:0] tags[3] = '{8'hD0, 8'hD1, 8'hD2};

    idle_inputs();
    @(negedge clk);
    orphans_before = owed_orphans;
    model_clear();
    model_on = 1'b1;
    posted = 0;
    ids = 0;
    extra_jobs = 0;
    sent = 0;
    tail = 0;
    bound_count = 0;
    expired_count = 0;
    bound_slot_age[0] = 0;
    bound_slot_age[1] = 0;
    steps = 0;

    // The run() cycle counter does not advance here, so count the loop steps instead
    while ((sent < jobs || queue_jobs.size() != 0) && steps < 200000) begin
      steps++;
      head_wait = queue_jobs.size() != 0 && !queue_jobs[0].expired;
      head_tag  = head_wait ? queue_jobs[0].tag : '0;
      check_claims("random owed step", tags);

      // Post a job whose tag is not owed
      if (posted < jobs && queue_jobs.size() < QueueDepth && $urandom_range(3) == 0) begin
        rjob_t job;
        job.tag = tags[$urandom_range(2)];
        job.id = ids;
        job.entry = tail;
        job.expired = 1'b0;
        if (owed_with(job.tag) == 0) begin
          queue_jobs.push_back(job);
          fill_order.push_back(job);
          model_post(job.id, job.tag);
          tail = (tail + 1) % QueueDepth;
          posted++;
          ids++;
        end
      end

      // With every job posted and none queued, fills left in both slots by
      // evicted claims block the stream. Post a job for the older one, clearing
      // the owed list first if its tag is owed, because the doorbell would be refused.
      if (posted == jobs && queue_jobs.size() == 0 && slot_full == 2'b11 && slot_bound == 2'b00)
      begin
        rjob_t job;
        job.tag = slot_tag[slot_older];
        job.id = ids;
        job.entry = tail;
        job.expired = 1'b0;
        if (owed_with(job.tag) != 0) begin
          owed_clear = 1'b1;
          @(negedge clk);
          owed_clear = 1'b0;
        end
        queue_jobs.push_back(job);
        model_post(job.id, job.tag);
        tail = (tail + 1) % QueueDepth;
        ids++;
        extra_jobs++;
        continue;
      end

      // Expire a queued job that has not bound, handing its claim over
      if (queue_jobs.size() != 0 && $urandom_range(5) == 0) begin
        int unsigned pick;
        pick = $urandom_range(queue_jobs.size() - 1);
        if (!queue_jobs[pick].expired) begin
          int unsigned ahead;
          logic [QueueDepth-1:0] behind;
          ahead  = 0;
          behind = '0;
          for (int unsigned index = 0; index < queue_jobs.size(); index++) begin
            if (!queue_jobs[index].expired && queue_jobs[index].tag == queue_jobs[pick].tag) begin
              if (index < pick) ahead++;
              if (index > pick) behind[queue_jobs[index].entry] = 1'b1;
            end
          end
          queue_jobs[pick].expired = 1'b1;
          for (int unsigned index = 0; index < fill_order.size(); index++) begin
            if (fill_order[index].id == queue_jobs[pick].id) fill_order[index].expired = 1'b1;
          end
          expired_count++;
          claim_job = queue_jobs[pick].id;
          post_claim(queue_jobs[pick].tag, ahead, queue_jobs[pick].entry, behind);
          continue;
        end
      end

      // An expired head leaves, a waiting head binds its fill
      if (queue_jobs.size() != 0 && queue_jobs[0].expired) begin
        void'(queue_jobs.pop_front());
      end else if (queue_jobs.size() != 0) begin
        int found;
        found = -1;
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (slot_full[slot] && !slot_bound[slot] && slot_tag[slot] == queue_jobs[0].tag) begin
            if (found < 0 || (slot_full[!slot] && slot_older == 1'(slot))) found = slot;
          end
        end
        if (found >= 0) begin
          if (!model_diverged && int'(slot_units[found]) != model_bind_units(queue_jobs[0].tag)) begin
            model_differs($sformatf("job %0d with tag %h bound a fill of %0d units, reference %0d",
                           queue_jobs[0].id, queue_jobs[0].tag, slot_units[found],
                           model_bind_units(queue_jobs[0].tag)));
          end
          bind_job = queue_jobs[0].id;
          head_wait = 1'b1;
          head_tag = queue_jobs[0].tag;
          bind_pulse = 1'b1;
          bind_slot = 1'(found);
          bound_slot_age[found] = 0;
          void'(queue_jobs.pop_front());
          bound_count++;
          @(negedge clk);
          head_wait = 1'b0;
          bind_pulse = 1'b0;
          continue;
        end
      end

      // Release bound slots after a while
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (slot_bound[slot] && ++bound_slot_age[slot] > 6 && !release_pulse) begin
          release_pulse = 1'b1;
          release_slot  = 1'(slot);
        end
      end

      // Send the next fill in job order, pausing now and then with STOP set
      if (sent < posted && fill_order.size() != 0 && $urandom_range(1) == 0 && !release_pulse
          && !(slot_full[0] && slot_full[1])) begin
        rjob_t job;
        int unsigned units;
        job = fill_order.pop_front();
        units = 1 + (job.id % 8);
        stream_job = job.id;
        stream_units = units;
        sent++;
        fork
          begin
            send_beats(job.tag, 3, 1'b0);
            if ($urandom_range(3) == 0) begin
              stop = 1'b1;
              repeat ($urandom_range(1, 5)) @(negedge clk);
              if (!fill_active) fail("paused fill does not keep fill_active");
              stop = 1'b0;
            end
            send_beats(job.tag, units * BeatsPerUnit - 3, 1'b1);
          end
        join_none
        // Claims and binds may meet the fill while it streams
        stream_cycles = 0;
        while (tvalid || fill_active) begin
          if (++stream_cycles > ReadyWaitCycles) begin
            $fatal(1, "cb_llr_in_tb: FAIL, fill %h still active after %0d cycles, %0d errors before",
                   job.tag, ReadyWaitCycles, errors);
          end
          head_wait = queue_jobs.size() != 0 && !queue_jobs[0].expired;
          head_tag  = head_wait ? queue_jobs[0].tag : '0;
          if (queue_jobs.size() != 0 && $urandom_range(7) == 0) begin
            int unsigned pick;
            pick = $urandom_range(queue_jobs.size() - 1);
            if (!queue_jobs[pick].expired) begin
              int unsigned ahead;
              logic [QueueDepth-1:0] behind;
              ahead  = 0;
              behind = '0;
              for (int unsigned index = 0; index < queue_jobs.size(); index++) begin
                if (!queue_jobs[index].expired && queue_jobs[index].tag == queue_jobs[pick].tag)
                begin
                  if (index < pick) ahead++;
                  if (index > pick) behind[queue_jobs[index].entry] = 1'b1;
                end
              end
              queue_jobs[pick].expired = 1'b1;
              for (int unsigned index = 0; index < fill_order.size(); index++) begin
                if (fill_order[index].id == queue_jobs[pick].id) fill_order[index].expired = 1'b1;
              end
              expired_count++;
              claim_job = queue_jobs[pick].id;
              post_claim(queue_jobs[pick].tag, ahead, queue_jobs[pick].entry, behind);
              continue;
            end
          end
          @(negedge clk);
        end
        wait fork;
      end

      @(negedge clk);
      release_pulse = 1'b0;
    end

    // Compare the end state and the orphan count with the reference
    head_wait = 1'b0;
    @(negedge clk);
    model_on = 1'b0;
    check_claims("random owed end", tags);
    if (owed_valid != '0) fail("owed list not empty after every fill arrived");
    if (!model_diverged && owed_orphans - orphans_before != model_orphans) begin
      fail($sformatf("random owed fills raised %0d orphan errors, reference %0d",
                     owed_orphans - orphans_before, model_orphans));
    end
    if (sent < jobs || expired_count == 0 || bound_count == 0) fail("random owed run did not finish");
    $display("cb_llr_in_tb: random owed run, %0d jobs, %0d bound, %0d expired, %0d evicted, %0d orphans, %0d extra jobs",
             posted, bound_count, expired_count, model_evictions, model_orphans, extra_jobs);
    empty_slots();
  endtask

  initial begin
    errors = 0;
    owed_orphans = 0;
    model_trace = $test$plusargs("claim_trace");
    cycle = 0;
    latency = -1;
    order_count = 0;
    expected_overflow = 0;
    expected_partial = 0;
    expected_orphan = 0;
    seen_overflow = 0;
    seen_partial = 0;
    seen_orphan = 0;
    fills_done = 0;
    binds = 0;
    gathers = 0;
    $display("cb_llr_in_tb: %0d cores, %0d unit_count per slot", NumCores, SlotUnits);
    apply_reset();

    // Reset in the middle of a fill
    make_plan();
    run(3000, 1'b0);
    while (!streaming) run(1, 1'b0);
    $display("cb_llr_in_tb: reset during fill %h after %0d beats", current.tag, beat_index);
    apply_reset();
    run(4, 1'b0);
    expected_overflow = seen_overflow;
    expected_partial  = seen_partial;
    expected_orphan   = seen_orphan;

    // Full random run
    make_plan();
    run(MaxCycles, 1'b1);
    run(10, 1'b0);

    run_owed_cases();

    $display(
        "cb_llr_in_tb: %0d fills, %0d binds, %0d gathers, %0d orphans, %0d overflows, %0d partial",
        fills_done, binds, gathers, expected_orphan, expected_overflow, expected_partial);
    if (plan.size() != 0 || queue.size() != 0) fail("traffic did not finish");
    if (seen_overflow != expected_overflow) fail("overflow event count");
    if (seen_partial != expected_partial) fail("partial-unit event count");
    if (seen_orphan != expected_orphan) fail("orphan event count");
    if (expected_orphan == 0 || expected_overflow == 0 || expected_partial == 0 || gathers < 1000) begin
      fail("a case was not exercised");
    end
    if (errors != 0) begin
      $fatal(1, "cb_llr_in_tb: FAIL, %0d errors", errors);
    end
    $display("cb_llr_in_tb: PASS");
    $finish;
  end

endmodule
