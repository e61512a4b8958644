// Reorder buffer proof harness

`include "cb_assert.svh"

module cb_sched_rob_fv
  import cb_pkg::*;
#(
    parameter int unsigned NumCores = 2,
    parameter int unsigned RobEntries = 4,
    localparam int unsigned IdxW = $clog2(RobEntries),
    localparam int unsigned CountW = $clog2(RobEntries + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          alloc_req_i,
    input logic                          alloc_invalid_i,
    input logic [NumCores-1:0]           result_req_i,
    input logic [NumCores-1:0][IdxW-1:0] result_pick_i,
    input logic                          rec_ready_i
);

  localparam logic [IdxW-1:0] LastIdx = IdxW'(RobEntries - 1);

  logic                                       free;
  logic         [           3:0]              alloc_idx;
  logic                                       alloc;
  logic         [   JobTagW-1:0]              alloc_serial_q;
  logic         [  NumCores-1:0]              result_valid;
  logic         [  NumCores-1:0][        3:0] result_rob_idx;
  core_result_t [  NumCores-1:0]              result;
  logic                                       rec_valid;
  record_t                                    rec;
  logic                                       rec_last;
  logic                                       pending;
  logic                                       waiting;
  logic                                       retire;

  // Shadow FIFO in allocation order, and the state of every entry
  logic         [RobEntries-1:0][   IdxW-1:0] fifo_idx_q;
  logic         [RobEntries-1:0]              fifo_invalid_q;
  logic         [      IdxW-1:0]              fifo_head_q;
  logic         [      IdxW-1:0]              fifo_tail_q;
  logic         [    CountW-1:0]              count_q;
  logic         [   JobTagW-1:0]              retire_serial_q;
  logic         [RobEntries-1:0]              live_q;
  logic         [RobEntries-1:0]              returned_q;
  logic         [RobEntries-1:0][JobTagW-1:0] entry_serial_q;
  logic         [RobEntries-1:0]              entry_invalid_q;
  logic                                       head_invalid;
  logic                                       head_ready;
  record_t                                    expected_rec;

  // Context the scheduler hands over, all drawn from the allocation serial
  function automatic logic [PairIdxW-1:0] pair_of(input logic [JobTagW-1:0] serial);
    return PairIdxW'(serial) ^ PairIdxW'(8'h5a);
  endfunction

  function automatic logic [CandIdxW-1:0] cand_of(input logic [JobTagW-1:0] serial);
    return CandIdxW'(serial >> 8);
  endfunction

  function automatic logic [7:0] a_len_of(input logic [JobTagW-1:0] serial);
    return serial[11:4];
  endfunction

  function automatic logic last_of(input logic [JobTagW-1:0] serial);
    return serial[0] ^ serial[5];
  endfunction

  // Result a core returns for the pair of a serial
  function automatic core_result_t result_of(input logic [JobTagW-1:0] serial);
    core_result_t value;
    value = '0;
    value.status = (serial[1:0] == 2'd3) ? STATUS_NO_TABLE : status_e'({2'b00, serial[1:0]});
    value.rnti_idx = serial[15:12];
    value.rnti_value = ~serial;
    value.metric = {serial[7:0], serial[15:8]};
    value.cycles = CyclesW'(serial ^ 16'h0c3f);
    value.set = serial[5:2];
    value.generation = serial + 16'd1;
    value.payload = {(MaxA / JobTagW + 1) {serial}};
    return value;
  endfunction

  // Record expected for a serial
  function automatic record_t record_of(input logic [JobTagW-1:0] serial, input logic invalid);
    record_t value;
    core_result_t result_value;
    value = '0;
    if (invalid) begin
      result_value = '0;
      result_value.status = STATUS_INVALID;
      result_value.rnti_idx = RntiIdxNone;
    end else begin
      result_value = result_of(serial);
    end
    value.payload = result_value.payload;
    value.a_len = invalid ? 8'd0 : a_len_of(serial);
    value.cycles = result_value.cycles;
    value.generation = result_value.generation;
    value.metric = result_value.metric;
    value.rnti_value = result_value.rnti_value;
    value.rnti_idx = result_value.rnti_idx;
    value.set = result_value.set;
    value.list_size = list_e'(serial[3:2]);
    value.size_idx = serial[1:0];
    value.status = result_value.status;
    value.cand_idx = cand_of(serial);
    value.pair_num = pair_of(serial);
    value.job_tag = serial;
    return value;
  endfunction

  // Allocate only when the shadow has room
  assign alloc = alloc_req_i && (count_q < CountW'(RobEntries));

  // Return a result only to a live entry that still waits, one core per entry
  always_comb begin
    result_valid = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      result_rob_idx[core] = 4'(result_pick_i[core]);
      result[core] = result_of(entry_serial_q[result_pick_i[core]]);
      result_valid[core] = result_req_i[core] && live_q[result_pick_i[core]] &&
                           !returned_q[result_pick_i[core]];
      for (int unsigned other = 0; other < core; other++) begin
        if (result_valid[other] && result_pick_i[other] == result_pick_i[core]) begin
          result_valid[core] = 1'b0;
        end
      end
    end
  end

  cb_sched_rob #(
      .NumCores  (NumCores),
      .RobEntries(RobEntries)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .free_o           (free),
      .alloc_idx_o      (alloc_idx),
      .alloc_i          (alloc),
      .alloc_invalid_i  (alloc_invalid_i),
      .alloc_job_tag_i  (alloc_serial_q),
      .alloc_pair_num_i (pair_of(alloc_serial_q)),
      .alloc_cand_idx_i (cand_of(alloc_serial_q)),
      .alloc_size_idx_i (alloc_serial_q[1:0]),
      .alloc_list_size_i(list_e'(alloc_serial_q[3:2])),
      .alloc_a_len_i    (a_len_of(alloc_serial_q)),
      .alloc_last_i     (last_of(alloc_serial_q)),
      .alloc_skipped_i  (1'b0),
      .alloc_expires_i  (1'b0),
      .alloc_expiry_i   ('0),
      .alloc_expired_i  (1'b0),
      .now_i            ('0),
      .abort_i          (1'b0),
      .abort_tag_i      ('0),
      .kill_mask_o      (),
      .probe_tag_i      ('0),
      .probe_hit_o      (),
      .result_valid_i   (result_valid),
      .result_rob_idx_i (result_rob_idx),
      .result_i         (result),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready_i),
      .rec_o            (rec),
      .rec_last_o       (rec_last),
      .pending_o        (pending),
      .waiting_o        (waiting)
  );

  assign retire = rec_valid && rec_ready_i;
  assign head_invalid = fifo_invalid_q[fifo_head_q];
  assign head_ready = (count_q != '0) && returned_q[fifo_idx_q[fifo_head_q]];
  assign expected_rec = record_of(retire_serial_q, head_invalid);

  // Track allocations and retirements
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
      count_q <= '0;
      alloc_serial_q <= '0;
      retire_serial_q <= '0;
      live_q <= '0;
      returned_q <= '0;
    end else begin
      if (retire) begin
        fifo_head_q <= (fifo_head_q == LastIdx) ? '0 : fifo_head_q + 1'b1;
        retire_serial_q <= retire_serial_q + 1'b1;
        live_q[fifo_idx_q[fifo_head_q]] <= 1'b0;
        returned_q[fifo_idx_q[fifo_head_q]] <= 1'b0;
      end
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (result_valid[core]) returned_q[result_pick_i[core]] <= 1'b1;
      end
      if (alloc) begin
        fifo_tail_q <= (fifo_tail_q == LastIdx) ? '0 : fifo_tail_q + 1'b1;
        alloc_serial_q <= alloc_serial_q + 1'b1;
        live_q[IdxW'(alloc_idx)] <= 1'b1;
        returned_q[IdxW'(alloc_idx)] <= alloc_invalid_i;
      end
      count_q <= count_q + CountW'(alloc) - CountW'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      fifo_idx_q[fifo_tail_q] <= IdxW'(alloc_idx);
      fifo_invalid_q[fifo_tail_q] <= alloc_invalid_i;
      entry_serial_q[IdxW'(alloc_idx)] <= alloc_serial_q;
      entry_invalid_q[IdxW'(alloc_idx)] <= alloc_invalid_i;
    end
  end

  // Remember a record that was refused
  logic    held_q;
  record_t held_rec_q;
  logic    held_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= rec_valid && !rec_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_rec_q  <= rec;
    held_last_q <= rec_last;
  end

`ifdef FORMAL
  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  fv_reset_start :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
`endif

  // Proof properties, one expression each
  fv_record :
  assert property (@(posedge clk_i) !rst_ni || !retire || rec == expected_rec);
  fv_last :
  assert property (@(posedge clk_i) !rst_ni || !retire || rec_last == last_of(retire_serial_q));
  fv_no_early :
  assert property (@(posedge clk_i) !rst_ni || !rec_valid || head_ready);
  fv_progress :
  assert property (@(posedge clk_i) !rst_ni || !head_ready || !rec_ready_i || retire);
  fv_held :
  assert property (@(posedge clk_i)
      !rst_ni || !held_q || (rec_valid && rec == held_rec_q && rec_last == held_last_q));
  fv_free :
  assert property (@(posedge clk_i) !rst_ni || free == (count_q < CountW'(RobEntries)));
  fv_alloc_entry :
  assert property (@(posedge clk_i)
      !rst_ni || !alloc || (32'(alloc_idx) < RobEntries && !live_q[IdxW'(alloc_idx)]));
  fv_pending :
  assert property (@(posedge clk_i) !rst_ni || pending == (count_q != '0));
  fv_waiting :
  assert property (@(posedge clk_i) !rst_ni || waiting == |(live_q & ~returned_q));

  // Tie the shadow to the buffer state so that induction closes
  fv_inv_count :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.count_q == count_q && alloc_serial_q == retire_serial_q + JobTagW'(count_q)
      && fifo_tail_q == fifo_head_q + IdxW'(count_q)
      && u_dut.alloc_ptr_q == u_dut.head_ptr_q + IdxW'(count_q)));

  for (genvar entry = 0; entry < RobEntries; entry++) begin : g_entry
    logic [IdxW-1:0] age;
    logic [IdxW-1:0] position;
    logic [IdxW-1:0] slot;
    logic [JobTagW-1:0] serial;
    logic context_ok;
    logic result_ok;

    // Find the entry's distance from the head and its place in the shadow FIFO
    assign age = IdxW'(entry) - u_dut.head_ptr_q;
    assign position = fifo_head_q + IdxW'(entry);
    assign slot = u_dut.head_ptr_q + IdxW'(entry);
    assign serial = entry_serial_q[entry];

    // Compare the stored context and result with the serial
    assign context_ok = u_dut.context_q[entry].job_tag == serial &&
        u_dut.context_q[entry].pair_num == pair_of(
        serial
    ) && u_dut.context_q[entry].cand_idx == cand_of(
        serial
    ) && u_dut.context_q[entry].size_idx == serial[1:0] &&
        u_dut.context_q[entry].list_size == list_e'(serial[3:2]) &&
        u_dut.context_q[entry].a_len == (entry_invalid_q[entry] ? 8'd0 : a_len_of(
        serial
    )) && u_dut.context_q[entry].last == last_of(
        serial
    );
    assign result_ok = entry_invalid_q[entry] ? (u_dut.result_q[entry] == u_dut.invalid_result) :
        (u_dut.result_q[entry] == result_of(
        serial
    ));

    fv_inv_state :
    assert property (@(posedge clk_i)
        !rst_ni || (u_dut.used_q[entry] == live_q[entry] && u_dut.done_q[entry] == returned_q[entry]
        && live_q[entry] == (CountW'(age) < count_q)));

    fv_inv_order :
    assert property (@(posedge clk_i)
        !rst_ni || CountW'(entry) >= count_q || (fifo_idx_q[position] == slot
        && entry_serial_q[slot] == retire_serial_q + JobTagW'(entry)
        && entry_invalid_q[slot] == fifo_invalid_q[position]));

    fv_inv_context :
    assert property (@(posedge clk_i) !rst_ni || !live_q[entry] || context_ok);

    fv_inv_result :
    assert property (@(posedge clk_i) !rst_ni || !live_q[entry] || !returned_q[entry] || result_ok);

    fv_inv_invalid :
    assert property (@(posedge clk_i)
        !rst_ni || !live_q[entry] || !entry_invalid_q[entry] || returned_q[entry]);
  end

`ifdef FORMAL
  // Fill the buffer and drain it after results out of order
  fv_cover_full :
  cover property (@(posedge clk_i) rst_ni && !free && retire);
  fv_cover_wrap :
  cover property (@(posedge clk_i) rst_ni && retire && retire_serial_q == JobTagW'(RobEntries + 1));
`endif

`ifndef FORMAL
  // Same rules as sequences
  sva_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid && rec_ready_i |-> rec == expected_rec && rec_last == last_of(
      retire_serial_q
  ))
  else $error("record %0d left out of allocation order or with wrong fields", rec.job_tag);

  sva_no_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid |-> head_ready)
  else $error("record offered before its result");

  sva_invalid_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc && alloc_invalid_i && count_q == '0 |=> rec_valid)
  else $error("invalid pair in an empty buffer not offered the next cycle");

  for (genvar core = 0; core < NumCores; core++) begin : g_progress
    sva_result_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_valid[core] && count_q != '0 &&
        result_pick_i[core] == fifo_idx_q[fifo_head_q] |=> rec_valid)
    else $error("oldest result from core %0d not offered the next cycle", core);
  end

  sva_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_ready && rec_ready_i |-> retire)
  else $error("complete oldest entry not retired while the consumer is ready");

  sva_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid && !rec_ready_i |=> rec_valid && $stable(
      rec
  ) && $stable(
      rec_last
  ))
  else $error("refused record changed or was withdrawn");

  sva_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free == (count_q < CountW'(RobEntries)))
  else $error("free flag disagrees with the occupancy");

  sva_alloc_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !live_q[IdxW'(alloc_idx)])
  else $error("allocation into live entry %0d", alloc_idx);

  sva_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending == (count_q != '0))
  else $error("pending flag disagrees with the occupancy");

  sva_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting == |(live_q & ~returned_q))
  else $error("waiting flag disagrees with the returned results");
`endif

endmodule
