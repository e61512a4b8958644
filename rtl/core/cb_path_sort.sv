// List sorter

`include "cb_assert.svh"

module cb_path_sort
  import cb_pkg::*;
#(
    parameter int unsigned NumPaths = MaxL,
    parameter int unsigned MetricWidth = MetricW,
    localparam int unsigned NumCands = 2 * NumPaths,
    localparam int unsigned SlotW = (NumPaths > 1) ? $clog2(NumPaths) : 1,
    localparam int unsigned CandW = $clog2(NumCands),
    localparam int unsigned CountW = $clog2(NumPaths + 1),
    localparam int unsigned RankW = $clog2(NumCands)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [  CountW-1:0]                  list_size_i,
    input  logic                                 in_valid_i,
    input  logic [NumCands-1:0]                  cand_valid_i,
    input  logic [NumCands-1:0][MetricWidth-1:0] cand_metric_i,
    output logic                                 out_valid_o,
    output logic [NumPaths-1:0]                  out_keep_o,
    output logic [NumPaths-1:0][      SlotW-1:0] out_parent_o,
    output logic [NumPaths-1:0]                  out_bit_o,
    output logic [NumPaths-1:0][MetricWidth-1:0] out_metric_o,
    output logic [  CountW-1:0]                  out_count_o
);

  logic stage_valid_q;
  logic [NumCands-1:0] stage_cand_valid_q;
  logic [NumCands-1:0][MetricWidth-1:0] stage_metric_q;
  logic [CountW-1:0] stage_list_size_q;
  logic [NumCands-1:0][NumCands-1:0] beats_d, beats_q;
  logic [NumCands-1:0][RankW:0] rank;
  logic [NumPaths-1:0] keep_d;
  logic [NumPaths-1:0][CandW-1:0] pick_d;
  logic [NumPaths-1:0][MetricWidth-1:0] metric_d;
  logic [CountW-1:0] count_d;

  // Compare every pair of candidates
  // Candidate j goes ahead of candidate i on a smaller metric, or on an equal metric when
  // j < i, which is the order of 2p + b. An invalid candidate never goes ahead.
  always_comb begin
    beats_d = '0;
    for (int unsigned i = 0; i < NumCands; i++) begin
      for (int unsigned j = 0; j < NumCands; j++) begin
        if (i != j && cand_valid_i[j]) begin
          if (!cand_valid_i[i]) begin
            beats_d[i][j] = 1'b1;
          end else if (j < i) begin
            beats_d[i][j] = cand_metric_i[j] <= cand_metric_i[i];
          end else begin
            beats_d[i][j] = cand_metric_i[j] < cand_metric_i[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_cand_valid_q <= '0;
      stage_list_size_q <= '0;
    end else begin
      stage_valid_q <= in_valid_i;
      if (in_valid_i) begin
        stage_cand_valid_q <= cand_valid_i;
        stage_list_size_q  <= list_size_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      beats_q <= beats_d;
      stage_metric_q <= cand_metric_i;
    end
  end

  // Rank each candidate
  always_comb begin
    for (int unsigned i = 0; i < NumCands; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < NumCands; j++) begin
        rank[i] = rank[i] + (RankW + 1)'(beats_q[i][j]);
      end
    end
  end

  // Place the candidate of rank s into slot s
  always_comb begin
    keep_d   = '0;
    pick_d   = '0;
    metric_d = '0;
    count_d  = '0;
    for (int unsigned s = 0; s < NumPaths; s++) begin
      for (int unsigned i = 0; i < NumCands; i++) begin
        if (stage_cand_valid_q[i] && rank[i] == (RankW + 1)'(s)) begin
          keep_d[s]   = s < stage_list_size_q;
          pick_d[s]   = CandW'(i);
          metric_d[s] = stage_metric_q[i];
        end
      end
      if (keep_d[s]) begin
        count_d = count_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_keep_o  <= '0;
      out_count_o <= '0;
    end else begin
      out_valid_o <= stage_valid_q;
      if (stage_valid_q) begin
        out_keep_o  <= keep_d;
        out_count_o <= count_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      for (int unsigned s = 0; s < NumPaths; s++) begin
        out_parent_o[s] <= pick_d[s][CandW-1:1];
        out_bit_o[s] <= pick_d[s][0];
        out_metric_o[s] <= metric_d[s];
      end
    end
  end

`ifndef CB_ASSERT_OFF
  // Check the kept list against the candidates it came from
  logic [NumCands-1:0] check_valid_q;
  logic [NumCands-1:0][MetricWidth-1:0] check_metric_q;
  logic [CountW-1:0] check_list_size_q;
  logic kept_ok;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      check_valid_q <= stage_cand_valid_q;
      check_metric_q <= stage_metric_q;
      check_list_size_q <= stage_list_size_q;
    end
  end

  function automatic logic goes_ahead(
      input logic [MetricWidth-1:0] metric_a, input logic [CandW-1:0] index_a,
      input logic [MetricWidth-1:0] metric_b, input logic [CandW-1:0] index_b);
    return (metric_a < metric_b) || (metric_a == metric_b && index_a < index_b);
  endfunction

  always_comb begin
    int unsigned valid_count;
    int unsigned expect_count;
    logic [NumCands-1:0] taken;
    logic [CandW-1:0] index_s;
    logic [CandW-1:0] index_last;
    kept_ok = 1'b1;
    valid_count = 0;
    taken = '0;
    index_last = '0;
    for (int unsigned i = 0; i < NumCands; i++) begin
      valid_count += 32'(check_valid_q[i]);
    end
    expect_count = (valid_count < 32'(check_list_size_q)) ? valid_count : 32'(check_list_size_q);
    if (32'(out_count_o) != expect_count) kept_ok = 1'b0;
    for (int unsigned s = 0; s < NumPaths; s++) begin
      index_s = {out_parent_o[s], out_bit_o[s]};
      if (out_keep_o[s] != (s < expect_count)) kept_ok = 1'b0;
      if (out_keep_o[s]) begin
        if (!check_valid_q[index_s] || taken[index_s]) kept_ok = 1'b0;
        if (out_metric_o[s] != check_metric_q[index_s]) kept_ok = 1'b0;
        if (s > 0 && !goes_ahead(
                check_metric_q[index_last], index_last, out_metric_o[s], index_s
            )) begin
          kept_ok = 1'b0;
        end
        taken[index_s] = 1'b1;
        index_last = index_s;
      end
    end
    if (expect_count > 0) begin
      for (int unsigned i = 0; i < NumCands; i++) begin
        if (check_valid_q[i] && !taken[i] && goes_ahead(
                check_metric_q[i], CandW'(i), check_metric_q[index_last], index_last
            )) begin
          kept_ok = 1'b0;
        end
      end
    end
  end

  `CB_ASSERT(sort_keeps_best, out_valid_o |-> kept_ok)
  `CB_ASSERT(sort_list_size,
             in_valid_i |-> (list_size_i >= CountW'(1) && list_size_i <= CountW'(NumPaths)))
  `CB_ASSERT_KNOWN(sort_out_valid_known, out_valid_o)
  `CB_ASSERT(sort_latency, $past(rst_ni) && $past(rst_ni, 2) |-> out_valid_o == $past(in_valid_i, 2
                                                                                         ))
`endif

endmodule
