// Reorder buffer harness in simulation

module cb_sched_rob_fv_tb;

  import cb_pkg::*;

  parameter int unsigned NumCores = 2;
  parameter int unsigned RobEntries = 4;
  localparam int unsigned IdxW = $clog2(RobEntries);
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ResetCycle = Cycles / 2;

  logic clk;
  logic rst_n;
  logic alloc_req;
  logic alloc_invalid;
  logic [NumCores-1:0] result_req;
  logic [NumCores-1:0][IdxW-1:0] result_pick;
  logic rec_ready;

  int unsigned allocations;
  int unsigned retirements;
  int unsigned out_of_order;
  int unsigned refused;
  int unsigned full_cycles;

  cb_sched_rob_fv #(
      .NumCores  (NumCores),
      .RobEntries(RobEntries)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alloc_req_i    (alloc_req),
      .alloc_invalid_i(alloc_invalid),
      .result_req_i   (result_req),
      .result_pick_i  (result_pick),
      .rec_ready_i    (rec_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Count what reached the checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.alloc) allocations++;
      if (u_harness.retire) retirements++;
      if (u_harness.rec_valid && !rec_ready) refused++;
      if (!u_harness.free) full_cycles++;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (u_harness.result_valid[core] &&
            result_pick[core] != u_harness.fifo_idx_q[u_harness.fifo_head_q]) begin
          out_of_order++;
        end
      end
    end
  end

  initial begin
    int unsigned stall;
    rst_n = 1'b0;
    alloc_req = 1'b0;
    alloc_invalid = 1'b0;
    result_req = '0;
    result_pick = '0;
    rec_ready = 1'b0;
    stall = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("cb_sched_rob_fv_tb: %0d cores, %0d entries, %0d cycles", NumCores, RobEntries,
             Cycles);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle == ResetCycle) begin
        $display("cb_sched_rob_fv_tb: reset at cycle %0d", cycle);
        rst_n = 1'b0;
      end else if (cycle == ResetCycle + 2) begin
        rst_n = 1'b1;
      end

      // Stall the consumer now and then for a stretch
      if (stall == 0 && $urandom_range(99) < 3) stall = $urandom_range(20, 1);
      rec_ready = (stall == 0) && ($urandom_range(99) < 80);
      if (stall != 0) stall--;

      alloc_req = $urandom_range(99) < 50;
      alloc_invalid = $urandom_range(99) < 20;
      for (int unsigned core = 0; core < NumCores; core++) begin
        result_req[core]  = $urandom_range(99) < 40;
        result_pick[core] = IdxW'($urandom_range(RobEntries - 1));
      end
      if (cycle % 10000 == 0) begin
        $display("cb_sched_rob_fv_tb: cycle %0d, %0d records", cycle, retirements);
      end
    end

    // Drain with the consumer ready
    alloc_req  = 1'b0;
    rec_ready  = 1'b1;
    result_req = '1;
    for (int unsigned cycle = 0; cycle < 4 * RobEntries && u_harness.pending; cycle++) begin
      @(negedge clk);
      for (int unsigned core = 0; core < NumCores; core++) begin
        result_pick[core] = IdxW'($urandom_range(RobEntries - 1));
      end
    end
    @(negedge clk);

    $display("cb_sched_rob_fv_tb: %0d allocated, %0d records, %0d results out of order",
             allocations, retirements, out_of_order);
    $display("cb_sched_rob_fv_tb: %0d refused offers, %0d cycles full", refused, full_cycles);
    if (u_harness.pending) $error("cb_sched_rob_fv_tb: entries left after the drain");
    if (retirements < Cycles / 8 || out_of_order == 0 || refused == 0 || full_cycles == 0) begin
      $error("cb_sched_rob_fv_tb: too few records reached the checks");
    end
    $display("cb_sched_rob_fv_tb: done");
    $finish;
  end

endmodule
