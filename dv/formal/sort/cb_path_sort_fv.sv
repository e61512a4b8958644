// List sorter proof harness

`include "cb_assert.svh"

module cb_path_sort_fv
  import cb_pkg::*;
#(
    parameter int unsigned NumPaths = 2,
    parameter int unsigned MetricWidth = MetricW,
    localparam int unsigned NumCands = 2 * NumPaths,
    localparam int unsigned SlotW = (NumPaths > 1) ? $clog2(NumPaths) : 1,
    localparam int unsigned CandW = $clog2(NumCands),
    localparam int unsigned CountW = $clog2(NumPaths + 1)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [  CountW-1:0]                  list_size_i,
    input logic                                 in_valid_i,
    input logic [NumCands-1:0]                  cand_valid_i,
    input logic [NumCands-1:0][MetricWidth-1:0] cand_metric_i
);

  localparam int unsigned Latency = 2;

  logic                                 out_valid;
  logic [NumPaths-1:0]                  out_keep;
  logic [NumPaths-1:0][      SlotW-1:0] out_parent;
  logic [NumPaths-1:0]                  out_bit;
  logic [NumPaths-1:0][MetricWidth-1:0] out_metric;
  logic [  CountW-1:0]                  out_count;
  logic [NumPaths-1:0][      CandW-1:0] out_index;

  cb_path_sort #(
      .NumPaths   (NumPaths),
      .MetricWidth(MetricWidth)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .list_size_i  (list_size_i),
      .in_valid_i   (in_valid_i),
      .cand_valid_i (cand_valid_i),
      .cand_metric_i(cand_metric_i),
      .out_valid_o  (out_valid),
      .out_keep_o   (out_keep),
      .out_parent_o (out_parent),
      .out_bit_o    (out_bit),
      .out_metric_o (out_metric),
      .out_count_o  (out_count)
  );

  // Rebuild the candidate index 2p + b of every slot
  for (genvar slot = 0; slot < NumPaths; slot++) begin : g_index
    if (NumPaths > 1) begin : g_parent
      assign out_index[slot] = {out_parent[slot], out_bit[slot]};
    end else begin : g_root
      assign out_index[slot] = CandW'(out_bit[slot]);
    end
  end

  // Order candidates by metric, then by 2p + b
  function automatic logic goes_ahead(
      input logic [MetricWidth-1:0] metric_a, input logic [CandW-1:0] index_a,
      input logic [MetricWidth-1:0] metric_b, input logic [CandW-1:0] index_b);
    return {metric_a, index_a} < {metric_b, index_b};
  endfunction

  function automatic logic [CountW-1:0] expected_count(input logic [NumCands-1:0] valid,
                                                       input logic [CountW-1:0] list_size);
    logic [CandW:0] valid_count;
    valid_count = '0;
    for (int unsigned i = 0; i < NumCands; i++) begin
      valid_count = valid_count + (CandW + 1)'(valid[i]);
    end
    return (valid_count < (CandW + 1)'(list_size)) ? CountW'(valid_count) : list_size;
  endfunction

  function automatic logic [NumPaths-1:0] expected_keep(input logic [NumCands-1:0] valid,
                                                        input logic [CountW-1:0] list_size);
    logic [NumPaths-1:0] keep;
    logic [  CountW-1:0] count;
    count = expected_count(valid, list_size);
    for (int unsigned slot = 0; slot < NumPaths; slot++) begin
      keep[slot] = CountW'(slot) < count;
    end
    return keep;
  endfunction

  // Every kept slot names a valid candidate and carries its metric
  function automatic logic kept_valid(
      input logic [NumCands-1:0] valid, input logic [NumCands-1:0][MetricWidth-1:0] metric,
      input logic [NumPaths-1:0] keep, input logic [NumPaths-1:0][CandW-1:0] index,
      input logic [NumPaths-1:0][MetricWidth-1:0] kept_metric);
    logic ok;
    ok = 1'b1;
    for (int unsigned slot = 0; slot < NumPaths; slot++) begin
      if (keep[slot] && (!valid[index[slot]] || kept_metric[slot] != metric[index[slot]])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // No candidate is kept in two slots
  function automatic logic kept_once(input logic [NumPaths-1:0] keep,
                                     input logic [NumPaths-1:0][CandW-1:0] index);
    logic ok;
    ok = 1'b1;
    for (int unsigned slot = 0; slot < NumPaths; slot++) begin
      for (int unsigned other = slot + 1; other < NumPaths; other++) begin
        if (keep[slot] && keep[other] && index[slot] == index[other]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Kept slots go in strict order
  function automatic logic kept_ordered(input logic [NumCands-1:0][MetricWidth-1:0] metric,
                                        input logic [NumPaths-1:0] keep,
                                        input logic [NumPaths-1:0][CandW-1:0] index);
    logic ok;
    ok = 1'b1;
    for (int unsigned slot = 1; slot < NumPaths; slot++) begin
      if (keep[slot] && !goes_ahead(
              metric[index[slot-1]], index[slot-1], metric[index[slot]], index[slot]
          )) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // No dropped candidate goes ahead of a kept one
  function automatic logic best_kept(
      input logic [NumCands-1:0] valid, input logic [NumCands-1:0][MetricWidth-1:0] metric,
      input logic [NumPaths-1:0] keep, input logic [NumPaths-1:0][CandW-1:0] index);
    logic [NumCands-1:0] taken;
    logic ok;
    taken = '0;
    ok = 1'b1;
    for (int unsigned slot = 0; slot < NumPaths; slot++) begin
      if (keep[slot]) taken[index[slot]] = 1'b1;
    end
    for (int unsigned i = 0; i < NumCands; i++) begin
      for (int unsigned slot = 0; slot < NumPaths; slot++) begin
        if (valid[i] && !taken[i] && keep[slot] && goes_ahead(
                metric[i], CandW'(i), metric[index[slot]], index[slot]
            )) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Pairwise order of the compare stage, row i marking the candidates ahead of i
  function automatic logic [NumCands-1:0][NumCands-1:0] expected_beats(
      input logic [NumCands-1:0] valid, input logic [NumCands-1:0][MetricWidth-1:0] metric);
    logic [NumCands-1:0][NumCands-1:0] beats;
    beats = '0;
    for (int unsigned i = 0; i < NumCands; i++) begin
      for (int unsigned j = 0; j < NumCands; j++) begin
        if (i != j && valid[j]) begin
          beats[i][j] = !valid[i] || goes_ahead(metric[j], CandW'(j), metric[i], CandW'(i));
        end
      end
    end
    return beats;
  endfunction

  // Delay the candidates to the output
  logic [Latency-1:0] shadow_valid_q;
  logic [Latency-1:0][NumCands-1:0] shadow_cand_valid_q;
  logic [Latency-1:0][NumCands-1:0][MetricWidth-1:0] shadow_metric_q;
  logic [Latency-1:0][CountW-1:0] shadow_list_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[Latency-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      shadow_cand_valid_q[0] <= cand_valid_i;
      shadow_metric_q[0] <= cand_metric_i;
      shadow_list_size_q[0] <= list_size_i;
    end
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      if (shadow_valid_q[stage-1]) begin
        shadow_cand_valid_q[stage] <= shadow_cand_valid_q[stage-1];
        shadow_metric_q[stage] <= shadow_metric_q[stage-1];
        shadow_list_size_q[stage] <= shadow_list_size_q[stage-1];
      end
    end
  end

  logic [NumCands-1:0] check_valid;
  logic [NumCands-1:0][MetricWidth-1:0] check_metric;
  logic [CountW-1:0] check_list_size;

  assign check_valid = shadow_cand_valid_q[Latency-1];
  assign check_metric = shadow_metric_q[Latency-1];
  assign check_list_size = shadow_list_size_q[Latency-1];

`ifdef FORMAL
  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  fv_reset_start :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
`endif

  // Take list sizes 1 to NumPaths only
  fv_list_size :
  assume property (@(posedge clk_i)
      !in_valid_i || (list_size_i >= CountW'(1) && list_size_i <= CountW'(NumPaths)));

  // Proof properties, one expression each
  fv_latency :
  assert property (@(posedge clk_i) !rst_ni || out_valid == shadow_valid_q[Latency-1]);
  fv_count :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_count == expected_count(
      check_valid, check_list_size
  ));
  fv_keep :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_keep == expected_keep(
      check_valid, check_list_size
  ));
  fv_kept_valid :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || kept_valid(
      check_valid, check_metric, out_keep, out_index, out_metric
  ));
  fv_kept_once :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || kept_once(out_keep, out_index));
  fv_kept_ordered :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || kept_ordered(
      check_metric, out_keep, out_index
  ));
  fv_best_kept :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || best_kept(
      check_valid, check_metric, out_keep, out_index
  ));

  // Tie the compare stage to the delayed candidates
  // These keep the induction step away from stage states that no input can reach, such as a
  // pairwise order that is not an order.
  fv_inv_stage_valid :
  assert property (@(posedge clk_i) !rst_ni || u_dut.stage_valid_q == shadow_valid_q[0]);
  fv_inv_stage_cands :
  assert property (@(posedge clk_i) !rst_ni || !shadow_valid_q[0] || (
      u_dut.stage_cand_valid_q == shadow_cand_valid_q[0] &&
      u_dut.stage_metric_q == shadow_metric_q[0] &&
      u_dut.stage_list_size_q == shadow_list_size_q[0]));
  fv_inv_stage_beats :
  assert property (@(posedge clk_i) !rst_ni || !shadow_valid_q[0] || u_dut.beats_q == expected_beats(
      shadow_cand_valid_q[0], shadow_metric_q[0]
  ));

`ifdef FORMAL
  // Reach full lists with a tie
  fv_cover_full_tie :
  cover property (@(posedge clk_i)
      rst_ni && out_valid && out_count == CountW'(NumPaths) &&
      out_metric[0] == out_metric[1]);
`endif

`ifndef FORMAL
  // Same rules over the inputs two cycles back
  sva_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid)
  else $error("sorter output missing %0d cycles after its input", Latency);

  sva_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_i |-> ##Latency !out_valid)
  else $error("sorter output without an input");

  sva_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##Latency
      out_count == expected_count(
      $past(cand_valid_i, Latency), $past(list_size_i, Latency)
  ))
  else $error("sorter kept count wrong");

  sva_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##Latency
      out_keep == expected_keep(
      $past(cand_valid_i, Latency), $past(list_size_i, Latency)
  ))
  else $error("sorter keep flags wrong");

  sva_kept_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency kept_valid(
      $past(cand_valid_i, Latency), $past(cand_metric_i, Latency), out_keep, out_index, out_metric
  ))
  else $error("sorter kept an invalid candidate or the wrong metric");

  sva_kept_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> kept_once(
      out_keep, out_index
  ))
  else $error("sorter kept a candidate twice");

  sva_kept_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency kept_ordered(
      $past(cand_metric_i, Latency), out_keep, out_index
  ))
  else $error("sorter slots out of order");

  sva_best_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency best_kept(
      $past(cand_valid_i, Latency), $past(cand_metric_i, Latency), out_keep, out_index
  ))
  else $error("sorter dropped a better candidate");
`endif

endmodule
