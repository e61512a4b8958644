// LLR stream ingest and CCE buffer

`include "cb_assert.svh"

module cb_llr_in
  import cb_pkg::*;
#(
    parameter int unsigned NumCores  = 1,
    parameter int unsigned SlotUnits = 64
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 s_axis_tvalid_i,
    output logic                                 s_axis_tready_o,
    input  logic [   LlrBeatW-1:0]               s_axis_tdata_i,
    input  logic [   FillTagW-1:0]               s_axis_tuser_i,
    input  logic                                 s_axis_tlast_i,
    input  logic                                 stop_i,
    output logic                                 fill_active_o,
    output logic [            1:0]               slot_full_o,
    output logic [            1:0]               slot_bound_o,
    output logic [            1:0][FillTagW-1:0] slot_tag_o,
    output logic [            1:0][   UnitW-1:0] slot_units_o,
    output logic                                 slot_older_o,
    input  logic                                 head_wait_i,
    input  logic [   FillTagW-1:0]               head_tag_i,
    input  logic                                 bind_i,
    input  logic                                 bind_slot_i,
    input  logic                                 release_i,
    input  logic                                 release_slot_i,
    input  logic                                 claim_valid_i,
    input  logic [   FillTagW-1:0]               claim_tag_i,
    input  logic [ClaimCountW-1:0]               claim_ahead_i,
    input  logic [  QueueIdxW-1:0]               claim_pos_i,
    input  logic [ QueueDepth-1:0]               claim_behind_i,
    input  logic                                 owed_clear_i,
    output logic [  OwedDepth-1:0]               owed_valid_o,
    output logic [  OwedDepth-1:0][FillTagW-1:0] owed_tag_o,
    output logic                                 owed_nonempty_o,
    output logic                                 err_overflow_o,
    output logic                                 err_partial_o,
    output logic                                 err_orphan_o,
    input  logic [   NumCores-1:0]               gather_req_i,
    output logic [   NumCores-1:0]               gather_gnt_o,
    input  logic [   NumCores-1:0]               gather_slot_i,
    input  logic [   NumCores-1:0][   UnitW-1:0] gather_unit_i,
    input  logic [   NumCores-1:0][         2:0] gather_beat_i,
    output logic [   NumCores-1:0]               gather_rvalid_o,
    output logic [   LlrBeatW-1:0]               gather_rdata_o
);

  localparam int unsigned SlotRows = SlotUnits * BeatsPerUnit;
  localparam int unsigned RowW = $clog2(SlotRows);
  localparam int unsigned CoreIdxW = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned LlrW = LlrBeatW / LlrsPerBeat;
  localparam int unsigned LastBeatLlrs = LlrsPerUnit - (BeatsPerUnit - 1) * LlrsPerBeat;
  localparam logic [2:0] LastBeat = 3'(BeatsPerUnit - 1);
  localparam logic [RowW:0] FullRows = (RowW + 1)'(SlotRows);
  localparam logic [LlrW-1:0] LlrMin = 8'h80;
  localparam logic [LlrW-1:0] LlrMinSymmetric = 8'h81;

  // Slot state
  logic [1:0] full_d, full_q;
  logic [1:0] bound_d, bound_q;
  logic [1:0][FillTagW-1:0] tag_q;
  logic [1:0][UnitW-1:0] units_q;
  logic older_d, older_q;
  logic [1:0] occupied;

  // Fill state
  logic ready_en_q;
  logic fill_active_q;
  logic fill_slot_q;
  logic [FillTagW-1:0] fill_tag_q;
  logic [RowW:0] fill_row_q;
  logic [2:0] fill_beat_q;
  logic [UnitW-1:0] fill_units_q;
  logic fill_overflow_q;
  logic beat_fire;
  logic current_slot;
  logic [FillTagW-1:0] current_tag;
  logic beat_in_slot;
  logic unit_done;
  logic [UnitW-1:0] units_after_beat;
  logic fill_done;
  logic [LlrBeatW-1:0] beat_data;
  logic fill_discard_q;
  logic fill_start;
  logic discard_now;
  logic store_beat;

  // Owed fills, oldest first
  logic [OwedDepth-1:0] owed_valid_d, owed_valid_q;
  logic [OwedDepth-1:0][FillTagW-1:0] owed_tag_d, owed_tag_q;
  logic [OwedDepth-1:0][ClaimCountW-1:0] owed_count_d, owed_count_q;
  logic [OwedDepth-1:0][QueueDepth-1:0] owed_later_d, owed_later_q;
  logic [OwedDepth-1:0][QueueIdxW-1:0] owed_pos_d, owed_pos_q;
  logic [ClaimCountW-1:0] insert_count;
  logic [OwedDepth-1:0] start_owed;
  logic start_consume;

  // Claim of an expired job
  logic [ClaimCountW-1:0] claim_position;
  logic [1:0] claim_present;
  logic [2:0] present_fill;
  logic [ClaimCountW-1:0] present_count;
  logic [1:0] claim_drop_slot;
  logic claim_drop_fill;
  logic claim_insert;

  // Write stage
  logic write_valid_q;
  logic write_slot_q;
  logic [RowW-1:0] write_row_q;
  logic [LlrBeatW-1:0] write_data_q;

  // Orphan drops
  logic [1:0] drop;
  logic bind_drop;
  logic wait_drop;

  // Gather pipeline
  logic [CoreIdxW-1:0] rr_q;
  logic [NumCores-1:0] grant;
  logic [CoreIdxW-1:0] rr_next;
  logic grant_slot;
  logic [UnitW-1:0] grant_unit;
  logic [2:0] grant_beat;
  logic any_grant;
  logic read_valid_q;
  logic read_slot_q;
  logic [RowW-1:0] read_row_q;
  logic [NumCores-1:0] read_core_q;
  logic resp_valid_q;
  logic resp_slot_q;
  logic [NumCores-1:0] resp_core_q;
  logic [NumCores-1:0] rvalid_q;
  logic [LlrBeatW-1:0] rdata_q;
  logic [1:0][LlrBeatW-1:0] slot_rdata;

  logic overflow_q;
  logic partial_q;
  logic orphan_q;

  // Hold tready low through reset and for one cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Accept beats
  assign occupied[0] = full_q[0] || (fill_active_q && !fill_slot_q);
  assign occupied[1] = full_q[1] || (fill_active_q && fill_slot_q);
  // Hold the first beat of a fill back while a claim is matched, because the
  // claim counts the fills that have started
  assign s_axis_tready_o = ready_en_q
      && (fill_active_q || (!stop_i && !(&occupied) && !claim_valid_i));
  assign beat_fire = s_axis_tvalid_i && s_axis_tready_o;
  assign fill_start = beat_fire && !fill_active_q;

  assign current_slot = fill_active_q ? fill_slot_q : occupied[0];
  assign current_tag = fill_active_q ? fill_tag_q : s_axis_tuser_i;
  assign beat_in_slot = fill_row_q < FullRows;
  assign unit_done = beat_in_slot && (fill_beat_q == LastBeat);
  assign units_after_beat = fill_units_q + UnitW'(unit_done);
  assign fill_done = beat_fire && s_axis_tlast_i;
  assign discard_now = fill_active_q ? (fill_discard_q || claim_drop_fill) : start_consume;
  assign store_beat = beat_in_slot && !discard_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_slot_q <= 1'b0;
      fill_tag_q <= '0;
      fill_row_q <= '0;
      fill_beat_q <= '0;
      fill_units_q <= '0;
      fill_overflow_q <= 1'b0;
      fill_discard_q <= 1'b0;
    end else if (beat_fire) begin
      fill_discard_q <= discard_now && !s_axis_tlast_i;
      fill_active_q <= !s_axis_tlast_i;
      fill_slot_q <= current_slot;
      fill_tag_q <= current_tag;
      if (s_axis_tlast_i) begin
        fill_row_q <= '0;
        fill_beat_q <= '0;
        fill_units_q <= '0;
        fill_overflow_q <= 1'b0;
      end else begin
        fill_row_q <= beat_in_slot ? fill_row_q + 1'b1 : fill_row_q;
        fill_beat_q <= (fill_beat_q == LastBeat) ? '0 : fill_beat_q + 1'b1;
        fill_units_q <= units_after_beat;
        fill_overflow_q <= fill_overflow_q || !beat_in_slot;
      end
    end else if (claim_drop_fill) begin
      fill_discard_q <= 1'b1;
    end
  end

  // Read -128 as -127 and clear the unused bytes of the last beat
  always_comb begin
    for (int unsigned llr = 0; llr < LlrsPerBeat; llr++) begin
      if ((fill_beat_q == LastBeat) && (llr >= LastBeatLlrs)) begin
        beat_data[llr*LlrW+:LlrW] = '0;
      end else if (s_axis_tdata_i[llr*LlrW+:LlrW] == LlrMin) begin
        beat_data[llr*LlrW+:LlrW] = LlrMinSymmetric;
      end else begin
        beat_data[llr*LlrW+:LlrW] = s_axis_tdata_i[llr*LlrW+:LlrW];
      end
    end
  end

  // Register the beat for its slot write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_slot_q  <= 1'b0;
      write_row_q   <= '0;
    end else begin
      write_valid_q <= beat_fire && store_beat;
      write_slot_q  <= current_slot;
      write_row_q   <= RowW'(fill_row_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      write_data_q <= beat_data;
    end
  end

  // Drop orphan fills
  assign bind_drop = bind_i && full_q[!bind_slot_i] && !bound_q[!bind_slot_i]
      && (older_q == !bind_slot_i);
  assign wait_drop = head_wait_i && (&full_q) && !(|bound_q) && (tag_q[0] != head_tag_i)
      && (tag_q[1] != head_tag_i);

  always_comb begin
    drop = '0;
    if (bind_drop) begin
      drop[!bind_slot_i] = 1'b1;
    end else if (wait_drop) begin
      drop[older_q] = 1'b1;
    end
  end

  // Match a starting fill against the owed list
  always_comb begin
    start_owed = '0;
    for (int unsigned entry = 0; entry < OwedDepth; entry++) begin
      if (owed_valid_q[entry] && (owed_tag_q[entry] == s_axis_tuser_i)
          && (owed_count_q[entry] == '0) && (start_owed == '0)) begin
        start_owed[entry] = 1'b1;
      end
    end
  end

  assign start_consume = fill_start && (start_owed != '0);

  // Place a claim among the fills with its tag that have not been bound, in
  // arrival order: the older slot, the newer slot, then the fill in progress
  always_comb begin
    claim_position = claim_ahead_i;
    for (int unsigned entry = 0; entry < OwedDepth; entry++) begin
      if (owed_valid_q[entry] && (owed_tag_q[entry] == claim_tag_i)
          && owed_later_q[entry][claim_pos_i]) begin
        claim_position = claim_position + 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      claim_present[slot] = full_q[slot] && !bound_q[slot] && (tag_q[slot] == claim_tag_i);
    end
    present_fill = {
      fill_active_q && !fill_discard_q && (fill_tag_q == claim_tag_i),
      claim_present[!older_q],
      claim_present[older_q]
    };
    present_count = ClaimCountW'(present_fill[0]) + ClaimCountW'(present_fill[1])
        + ClaimCountW'(present_fill[2]);
    claim_drop_slot = '0;
    claim_drop_fill = 1'b0;
    claim_insert = 1'b0;
    if (claim_valid_i) begin
      logic [ClaimCountW-1:0] seen;
      seen = '0;
      claim_insert = claim_position >= present_count;
      for (int unsigned order = 0; order < 3; order++) begin
        if (present_fill[order]) begin
          if (seen == claim_position) begin
            unique case (order)
              0: claim_drop_slot[older_q] = 1'b1;
              1: claim_drop_slot[!older_q] = 1'b1;
              default: claim_drop_fill = 1'b1;
            endcase
          end
          seen = seen + 1'b1;
        end
      end
    end
  end

  // Keep the owed list: insert claims whose fill has not arrived, evicting the
  // oldest when full, and retire an entry when its fill starts
  always_comb begin
    logic placed;
    placed = 1'b0;
    owed_valid_d = owed_valid_q;
    owed_tag_d = owed_tag_q;
    owed_count_d = owed_count_q;
    owed_later_d = owed_later_q;
    owed_pos_d = owed_pos_q;
    insert_count = claim_position - present_count;

    if (fill_start) begin
      for (int unsigned entry = 0; entry < OwedDepth; entry++) begin
        if (owed_valid_q[entry] && (owed_tag_q[entry] == s_axis_tuser_i)
            && (owed_count_q[entry] != '0)) begin
          owed_count_d[entry] = owed_count_q[entry] - 1'b1;
        end
      end
      for (int unsigned entry = 0; entry < OwedDepth; entry++) begin
        if ((start_owed & ((OwedDepth'(1) << entry) - 1'b1 | (OwedDepth'(1) << entry))) != '0) begin
          if (entry + 1 < OwedDepth) begin
            owed_valid_d[entry] = owed_valid_d[entry+1];
            owed_tag_d[entry]   = owed_tag_d[entry+1];
            owed_count_d[entry] = owed_count_d[entry+1];
            owed_later_d[entry] = owed_later_d[entry+1];
            owed_pos_d[entry]   = owed_pos_d[entry+1];
          end else begin
            owed_valid_d[entry] = 1'b0;
          end
        end
      end
    end

    if (owed_clear_i) begin
      owed_valid_d = '0;
    end

    if (claim_insert) begin
      // Start again from the registered list. A claim never meets a fill start
      // (NoFillStartAtClaim), so this is the same list, and the stream handshake stays off
      // the compares and shifts of the insert.
      owed_valid_d = owed_clear_i ? '0 : owed_valid_q;
      owed_tag_d   = owed_tag_q;
      owed_count_d = owed_count_q;
      owed_later_d = owed_later_q;
      owed_pos_d   = owed_pos_q;

      if (&owed_valid_d) begin
        // Forget the evicted claim as if its job had never been posted. The claims
        // on its tag that were placed behind it no longer wait for its fill, which
        // has not started, or the claim would have been retired.
        for (int unsigned entry = 1; entry < OwedDepth; entry++) begin
          if ((owed_tag_d[entry] == owed_tag_d[0]) && owed_later_d[0][owed_pos_d[entry]]
              && (owed_count_d[entry] != '0)) begin
            owed_count_d[entry] = owed_count_d[entry] - 1'b1;
          end
        end
        if ((claim_tag_i == owed_tag_d[0]) && owed_later_d[0][claim_pos_i]
            && (insert_count != '0)) begin
          insert_count = insert_count - 1'b1;
        end

        for (int unsigned entry = 0; entry + 1 < OwedDepth; entry++) begin
          owed_tag_d[entry]   = owed_tag_d[entry+1];
          owed_count_d[entry] = owed_count_d[entry+1];
          owed_later_d[entry] = owed_later_d[entry+1];
          owed_pos_d[entry]   = owed_pos_d[entry+1];
        end
        owed_tag_d[OwedDepth-1]   = claim_tag_i;
        owed_count_d[OwedDepth-1] = insert_count;
        owed_later_d[OwedDepth-1] = claim_behind_i;
        owed_pos_d[OwedDepth-1]   = claim_pos_i;
      end else begin
        for (int unsigned entry = 0; entry < OwedDepth; entry++) begin
          if (!placed && !owed_valid_d[entry]) begin
            placed = 1'b1;
            owed_valid_d[entry] = 1'b1;
            owed_tag_d[entry] = claim_tag_i;
            owed_count_d[entry] = insert_count;
            owed_later_d[entry] = claim_behind_i;
            owed_pos_d[entry] = claim_pos_i;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_valid_q <= '0;
      owed_tag_q   <= '0;
      owed_count_q <= '0;
      owed_later_q <= '0;
      owed_pos_q   <= '0;
    end else begin
      owed_valid_q <= owed_valid_d;
      owed_tag_q   <= owed_tag_d;
      owed_count_q <= owed_count_d;
      owed_later_q <= owed_later_d;
      owed_pos_q   <= owed_pos_d;
    end
  end

  assign owed_valid_o = owed_valid_q;
  assign owed_tag_o = owed_tag_q;
  assign owed_nonempty_o = |owed_valid_q;

  // Update slot state
  always_comb begin
    full_d  = full_q & ~drop & ~claim_drop_slot;
    bound_d = bound_q;
    older_d = older_q;
    if (release_i) begin
      full_d[release_slot_i]  = 1'b0;
      bound_d[release_slot_i] = 1'b0;
    end
    if (bind_i) begin
      bound_d[bind_slot_i] = 1'b1;
    end
    if (fill_done && !discard_now) begin
      full_d[current_slot] = 1'b1;
      bound_d[current_slot] = 1'b0;
      older_d = full_d[!current_slot] ? !current_slot : current_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q  <= '0;
      bound_q <= '0;
      tag_q   <= '0;
      units_q <= '0;
      older_q <= 1'b0;
    end else begin
      full_q  <= full_d;
      bound_q <= bound_d;
      older_q <= older_d;
      if (fill_done && !discard_now) begin
        tag_q[current_slot]   <= current_tag;
        units_q[current_slot] <= units_after_beat;
      end
    end
  end

  // Pick the next core round-robin, first from the last one served upwards
  always_comb begin
    logic [NumCores-1:0] upper;
    for (int unsigned core = 0; core < NumCores; core++) begin
      upper[core] = gather_req_i[core] && (CoreIdxW'(core) >= rr_q);
    end
    grant = '0;
    any_grant = 1'b0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!any_grant && upper[core]) begin
        any_grant   = 1'b1;
        grant[core] = 1'b1;
      end
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!any_grant && gather_req_i[core]) begin
        any_grant   = 1'b1;
        grant[core] = 1'b1;
      end
    end
  end

  // Select the granted request without a variable index
  always_comb begin
    rr_next = rr_q;
    grant_slot = 1'b0;
    grant_unit = '0;
    grant_beat = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (grant[core]) begin
        rr_next = (core == NumCores - 1) ? '0 : CoreIdxW'(core + 1);
        grant_slot = gather_slot_i[core];
        grant_unit = gather_unit_i[core];
        grant_beat = gather_beat_i[core];
      end
    end
  end

  assign gather_gnt_o = grant;

  // Register the granted request with its row address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      read_valid_q <= 1'b0;
      read_slot_q <= 1'b0;
      read_row_q <= '0;
      read_core_q <= '0;
    end else begin
      read_valid_q <= any_grant;
      read_core_q  <= grant;
      if (any_grant) begin
        rr_q <= rr_next;
        read_slot_q <= grant_slot;
        read_row_q <= RowW'({grant_unit, 3'd0}) - RowW'(grant_unit) + RowW'(grant_beat);
      end
    end
  end

  // Slot memories
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    logic ram_req;
    logic ram_we;
    logic [RowW-1:0] ram_addr;
    logic slot_write;
    logic slot_read;

    assign slot_write = write_valid_q && (write_slot_q == 1'(slot));
    assign slot_read = read_valid_q && (read_slot_q == 1'(slot));
    assign ram_req = slot_write || slot_read;
    assign ram_we = slot_write;
    assign ram_addr = slot_write ? write_row_q : read_row_q;

    cb_ram_sp #(
        .Depth(SlotRows),
        .Width(LlrBeatW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(write_data_q),
        .rdata_o(slot_rdata[slot])
    );

    `CB_ASSERT(NoPortConflict, !(slot_write && slot_read))
  end

  // Return read data three cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_slot_q <= 1'b0;
      resp_core_q <= '0;
      rvalid_q <= '0;
    end else begin
      resp_valid_q <= read_valid_q;
      resp_slot_q <= read_slot_q;
      resp_core_q <= read_valid_q ? read_core_q : '0;
      rvalid_q <= resp_valid_q ? resp_core_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_valid_q) begin
      rdata_q <= slot_rdata[resp_slot_q];
    end
  end

  assign gather_rvalid_o = rvalid_q;
  assign gather_rdata_o  = rdata_q;

  // Report input errors as pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      partial_q  <= 1'b0;
      orphan_q   <= 1'b0;
    end else begin
      overflow_q <= beat_fire && !beat_in_slot && !fill_overflow_q && !discard_now;
      partial_q  <= fill_done && (fill_beat_q != LastBeat) && !discard_now;
      orphan_q   <= |drop;
    end
  end

  assign err_overflow_o = overflow_q;
  assign err_partial_o = partial_q;
  assign err_orphan_o = orphan_q;

  assign fill_active_o = fill_active_q;
  assign slot_full_o = full_q;
  assign slot_bound_o = bound_q;
  assign slot_tag_o = tag_q;
  assign slot_units_o = units_q;
  assign slot_older_o = older_q;

  // Check the stream handshake
  `CB_ASSERT(StreamHeld, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable
                         (s_axis_tdata_i) && $stable(s_axis_tlast_i) && $stable(s_axis_tuser_i))
  `CB_ASSERT_KNOWN(StreamValidKnown, s_axis_tvalid_i)
  `CB_ASSERT(NoFillStartWhenStopped, beat_fire && !fill_active_q |-> !stop_i)

  // Check slot states and the binding inputs
  `CB_ASSERT(BoundIsFull, (bound_q & ~full_q) == '0)
  `CB_ASSERT(FillSlotNotFull, fill_active_q |-> !full_q[fill_slot_q])
  `CB_ASSERT(UnitsInRange, (32'(units_q[0]) <= SlotUnits) && (32'(units_q[1]) <= SlotUnits))
  `CB_ASSERT(
      BindHeld,
      bind_i |-> full_q[bind_slot_i] && !bound_q[bind_slot_i] && (tag_q[bind_slot_i] == head_tag_i))
  `CB_ASSERT(ReleaseBound, release_i |-> bound_q[release_slot_i])
  `CB_ASSERT(NoBindAndReleaseSameSlot, bind_i && release_i |-> bind_slot_i != release_slot_i)
  `CB_ASSERT(GrantOneHot, $onehot0(gather_gnt_o))
  `CB_ASSERT(GrantRequested, (gather_gnt_o & ~gather_req_i) == '0)
  `CB_ASSERT(ReturnOneHot, $onehot0(gather_rvalid_o))
  `CB_ASSERT(ReturnAfterThree, $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3)
                               |-> gather_rvalid_o == $past(gather_gnt_o, 3))
  `CB_ASSERT_KNOWN(TreadyKnown, s_axis_tready_o)
  `CB_ASSERT(GatherBound, any_grant |-> bound_q[grant_slot])
  `CB_ASSERT(GatherInRange,
             any_grant |-> 32'(grant_unit) < SlotUnits && 32'(grant_beat) < BeatsPerUnit)
  `CB_ASSERT(NoClaimWhileBinding, claim_valid_i |-> !bind_i && !head_wait_i)
  `CB_ASSERT(NoFillStartAtClaim, fill_start |-> !claim_valid_i)
  `CB_ASSERT(OwedCompact, (owed_valid_q & (owed_valid_q + 1'b1)) == '0)
  `CB_ASSERT(OneClaimTarget, $onehot0({claim_drop_slot, claim_drop_fill, claim_insert}))
  `CB_ASSERT(DropOnlyUnbound, (claim_drop_slot & bound_q) == '0)
  `CB_COVER(OwedFillDropped, start_consume)
  `CB_COVER(ClaimDropsSlot, claim_drop_slot != '0)
  `CB_COVER(ClaimDropsFill, claim_drop_fill)
  `CB_COVER(OwedEviction, claim_insert && (&owed_valid_q))
  `CB_COVER(OrphanAtBind, bind_drop)
  `CB_COVER(OrphanWhileWaiting, wait_drop)
  `CB_COVER(Overflow, overflow_q)

endmodule
