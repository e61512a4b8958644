// FIFO unit test

module cb_fifo_tb;

  localparam int unsigned Depth = 5;
  localparam int unsigned Width = 16;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycle = Cycles / 2;

  logic clk;
  logic rst_n;
  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  logic [Width-1:0] expected[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned errors;

  cb_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Check outputs against the reference queue, then apply the next inputs
  task automatic check_and_drive(input int unsigned push_percent, input int unsigned pop_percent);
    if (count !== CountWidth'(expected.size())) begin
      $error("count %0d, expected %0d", count, expected.size());
      errors++;
    end
    if (push_ready !== (expected.size() < Depth)) begin
      $error("push_ready %b with %0d entries", push_ready, expected.size());
      errors++;
    end
    if (pop_valid !== (expected.size() > 0)) begin
      $error("pop_valid %b with %0d entries", pop_valid, expected.size());
      errors++;
    end
    if (pop_valid && pop_data !== expected[0]) begin
      $error("pop_data %h, expected %h", pop_data, expected[0]);
      errors++;
    end

    push_valid = ($urandom_range(99) < push_percent);
    push_data  = Width'($urandom);
    pop_ready  = ($urandom_range(99) < pop_percent);
  endtask

  // Update the reference queue with the transfers of this edge
  task automatic account_edge();
    if (pop_valid && pop_ready) begin
      void'(expected.pop_front());
      pops++;
    end
    if (push_valid && push_ready) begin
      expected.push_back(push_data);
      pushes++;
    end
    if (count == CountWidth'(Depth)) begin
      full_cycles++;
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    repeat (3) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;

    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    $display("cb_fifo_tb: Depth %0d Width %0d, %0d cycles", Depth, Width, Cycles);
    apply_reset();

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Vary the load so the FIFO runs full and empty in turn
      if (cycle % 500 == 0) begin
        push_percent = $urandom_range(10, 95);
        pop_percent  = $urandom_range(10, 95);
      end

      // Reset in the middle of traffic
      if (cycle == ResetCycle) begin
        $display("cb_fifo_tb: reset with %0d entries held", expected.size());
        apply_reset();
      end

      check_and_drive(push_percent, pop_percent);
      @(posedge clk);
      account_edge();
      @(negedge clk);

      if (cycle % 5000 == 0) begin
        $display("cb_fifo_tb: cycle %0d, %0d pushes, %0d pops", cycle, pushes, pops);
      end
    end

    $display("cb_fifo_tb: %0d pushes, %0d pops, %0d cycles full", pushes, pops, full_cycles);
    if (full_cycles == 0 || pops < Cycles / 10) begin
      $error("cb_fifo_tb: traffic too light to exercise the FIFO");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "cb_fifo_tb: FAIL, %0d errors", errors);
    end
    $display("cb_fifo_tb: PASS");
    $finish;
  end

endmodule
