// List sorter unit test

module cb_path_sort_tb;

  import cb_pkg::*;

  localparam int unsigned NumPaths = MaxL;
  localparam int unsigned NumCands = 2 * NumPaths;
  localparam int unsigned CountW = $clog2(NumPaths + 1);
  localparam int unsigned Latency = 2;
  localparam int unsigned RoundsPerSize = 4000;

  typedef struct {
    int unsigned count;
    int unsigned index[NumPaths];
    int unsigned metric[NumPaths];
  } kept_t;

  logic clk;
  logic rst_n;
  logic [CountW-1:0] list_size;
  logic in_valid;
  logic [NumCands-1:0] cand_valid;
  logic [NumCands-1:0][MetricW-1:0] cand_metric;
  logic out_valid;
  logic [NumPaths-1:0] out_keep;
  logic [NumPaths-1:0][PathIdxW-1:0] out_parent;
  logic [NumPaths-1:0] out_bit;
  logic [NumPaths-1:0][MetricW-1:0] out_metric;
  logic [CountW-1:0] out_count;

  kept_t expected[$];
  int unsigned checked;
  int unsigned errors;
  int unsigned ties;

  cb_path_sort #(
      .NumPaths(NumPaths)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .list_size_i  (list_size),
      .in_valid_i   (in_valid),
      .cand_valid_i (cand_valid),
      .cand_metric_i(cand_metric),
      .out_valid_o  (out_valid),
      .out_keep_o   (out_keep),
      .out_parent_o (out_parent),
      .out_bit_o    (out_bit),
      .out_metric_o (out_metric),
      .out_count_o  (out_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Sort by selection, ties to the lower candidate index
  function automatic kept_t reference_sort(input int unsigned size,
                                           input logic [NumCands-1:0] valid,
                                           input logic [NumCands-1:0][MetricW-1:0] metric);
    kept_t result;
    bit used[NumCands];
    result.count = 0;
    foreach (used[i]) used[i] = 0;
    for (int unsigned s = 0; s < size; s++) begin
      int best;
      best = -1;
      for (int unsigned i = 0; i < NumCands; i++) begin
        if (valid[i] && !used[i]) begin
          if (best < 0 || metric[i] < metric[best]) best = i;
        end
      end
      if (best < 0) break;
      used[best] = 1;
      result.index[s] = best;
      result.metric[s] = metric[best];
      result.count++;
    end
    return result;
  endfunction

  // Draw candidates with many equal metrics
  task automatic draw_candidates(input int unsigned size);
    int unsigned active;
    int unsigned spread;
    spread = ($urandom_range(3) == 0) ? 65536 : $urandom_range(1, 12);
    active = $urandom_range(1, NumPaths);
    for (int unsigned i = 0; i < NumCands; i++) begin
      if ($urandom_range(9) == 0) begin
        cand_valid[i] = ($urandom_range(1) == 1);
      end else begin
        cand_valid[i] = (i / 2) < active;
      end
      cand_metric[i] = MetricW'($urandom_range(spread - 1));
    end
    list_size = CountW'(size);
  endtask

  // Compare one output against the oldest expected list
  task automatic check_output();
    kept_t want;
    want = expected.pop_front();
    if (out_count !== CountW'(want.count)) begin
      $error("kept %0d paths, expected %0d", out_count, want.count);
      errors++;
    end
    for (int unsigned s = 0; s < NumPaths; s++) begin
      if (out_keep[s] !== (s < want.count)) begin
        $error("slot %0d keep %b", s, out_keep[s]);
        errors++;
      end else if (s < want.count) begin
        if ({out_parent[s], out_bit[s]} !== 4'(want.index[s]) ||
            out_metric[s] !== MetricW'(want.metric[s])) begin
          $error("slot %0d holds candidate %0d metric %0d, expected %0d metric %0d", s, {
                 out_parent[s], out_bit[s]}, out_metric[s], want.index[s], want.metric[s]);
          errors++;
        end
        if (s > 0 && want.metric[s] == want.metric[s-1]) ties++;
      end
    end
    checked++;
  endtask

  initial begin
    static int unsigned sizes[3] = '{2, 4, 8};
    errors = 0;
    checked = 0;
    ties = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    cand_valid = '0;
    cand_metric = '0;
    list_size = CountW'(2);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    foreach (sizes[k]) begin
      $display("cb_path_sort_tb: list size %0d, %0d rounds", sizes[k], RoundsPerSize);
      for (int unsigned round = 0; round < RoundsPerSize; round++) begin
        @(negedge clk);
        if (out_valid) check_output();
        in_valid = ($urandom_range(3) != 0);
        if (in_valid) begin
          draw_candidates(sizes[k]);
          expected.push_back(reference_sort(sizes[k], cand_valid, cand_metric));
        end
      end
      @(negedge clk);
      if (out_valid) check_output();
      in_valid = 1'b0;
      repeat (Latency + 1) begin
        @(negedge clk);
        if (out_valid) check_output();
      end
      if (expected.size() != 0) begin
        $error("%0d sorts never came out", expected.size());
        errors++;
        expected.delete();
      end
    end

    $display("cb_path_sort_tb: %0d sorts checked, %0d tied neighbours", checked, ties);
    if (checked < RoundsPerSize || ties == 0) begin
      $error("cb_path_sort_tb: too few sorts or ties to exercise the tie rule");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "cb_path_sort_tb: FAIL, %0d errors", errors);
    end
    $display("cb_path_sort_tb: PASS");
    $finish;
  end

endmodule
