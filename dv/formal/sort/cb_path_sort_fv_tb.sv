// List sorter harness in simulation

module cb_path_sort_fv_tb;

  import cb_pkg::*;

  parameter int unsigned NumPaths = 4;
  localparam int unsigned NumCands = 2 * NumPaths;
  localparam int unsigned CountW = $clog2(NumPaths + 1);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycle = Cycles / 2;

  logic clk;
  logic rst_n;
  logic [CountW-1:0] list_size;
  logic in_valid;
  logic [NumCands-1:0] cand_valid;
  logic [NumCands-1:0][MetricW-1:0] cand_metric;

  int unsigned outputs;
  int unsigned full_lists;
  int unsigned tied_lists;

  cb_path_sort_fv #(
      .NumPaths(NumPaths)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .list_size_i  (list_size),
      .in_valid_i   (in_valid),
      .cand_valid_i (cand_valid),
      .cand_metric_i(cand_metric)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Draw metrics that tie often, spread wide or sit at the top of the range
  function automatic logic [MetricW-1:0] draw_metric(input int unsigned mode);
    case (mode)
      0: return MetricW'($urandom_range(3));
      1: return MetricW'($urandom);
      2: return MetricW'('1) - MetricW'($urandom_range(3));
      default: return MetricW'(5);
    endcase
  endfunction

  task automatic drive_cycle();
    int unsigned metric_mode;
    int unsigned valid_mode;
    in_valid = $urandom_range(99) < 70;
    list_size = CountW'($urandom_range(NumPaths, 1));
    metric_mode = $urandom_range(3);
    valid_mode = $urandom_range(9);
    for (int unsigned i = 0; i < NumCands; i++) begin
      cand_metric[i] = draw_metric(metric_mode);
      cand_valid[i]  = (valid_mode < 6) ? 1'b1 : (valid_mode < 9) ? 1'($urandom) : 1'b0;
    end
  endtask

  // Count outputs that test the tie rule
  always @(posedge clk) begin
    if (rst_n && u_harness.out_valid) begin
      outputs++;
      if (u_harness.out_count == CountW'(NumPaths)) full_lists++;
      for (int unsigned slot = 1; slot < NumPaths; slot++) begin
        if (u_harness.out_keep[slot] && u_harness.out_metric[slot] == u_harness.out_metric[slot-1]) begin
          tied_lists++;
          break;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    list_size = CountW'(1);
    cand_valid = '0;
    cand_metric = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("cb_path_sort_fv_tb: %0d paths, %0d cycles", NumPaths, Cycles);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle == ResetCycle) begin
        $display("cb_path_sort_fv_tb: reset at cycle %0d", cycle);
        rst_n = 1'b0;
      end else if (cycle == ResetCycle + 2) begin
        rst_n = 1'b1;
      end
      drive_cycle();
      if (cycle % 5000 == 0) $display("cb_path_sort_fv_tb: cycle %0d, %0d outputs", cycle, outputs);
    end

    @(negedge clk);
    in_valid = 1'b0;
    repeat (4) @(negedge clk);
    $display("cb_path_sort_fv_tb: %0d outputs, %0d full, %0d with a tie", outputs, full_lists,
             tied_lists);
    if (outputs < Cycles / 2 || full_lists == 0 || tied_lists == 0) begin
      $error("cb_path_sort_fv_tb: too few outputs reached the checks");
    end
    $display("cb_path_sort_fv_tb: done");
    $finish;
  end

endmodule
