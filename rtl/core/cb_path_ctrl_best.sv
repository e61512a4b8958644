// Best paths for early termination and the final choice

`include "cb_assert.svh"

module cb_path_ctrl_best
  import cb_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             select_i,
    input  logic [    MaxL-1:0]              active_i,
    input  logic [    MaxL-1:0]              fail_i,
    input  logic [    MaxL-1:0][MetricW-1:0] metric_i,
    output logic                             active_found_o,
    output logic [ MetricW-1:0]              active_metric_o,
    output logic                             passing_found_o,
    output logic                             pick_passing_o,
    output logic [PathIdxW-1:0]              pick_slot_o,
    output logic [ MetricW-1:0]              pick_metric_o
);

  typedef struct packed {
    logic                found;
    logic [PathIdxW-1:0] slot;
    logic [MetricW-1:0]  metric;
  } best_t;

  best_t best_active, best_active_q;
  best_t best_passing, best_passing_q;

  // Take the smallest metric, ties to the lower slot
  // Every pair of slots is compared at once, because a tree of compare and select stages
  // did not fit the clock in front of the final choice.
  function automatic best_t find_best(input logic [MaxL-1:0] eligible,
                                      input logic [MaxL-1:0][MetricW-1:0] metric);
    best_t best;
    logic [MaxL-1:0] wins;
    best = '0;
    for (int unsigned p = 0; p < MaxL; p++) begin
      wins[p] = eligible[p];
      for (int unsigned q = 0; q < MaxL; q++) begin
        if (q < p && eligible[q] && metric[q] <= metric[p]) begin
          wins[p] = 1'b0;
        end
        if (q > p && eligible[q] && metric[q] < metric[p]) begin
          wins[p] = 1'b0;
        end
      end
    end
    for (int unsigned p = 0; p < MaxL; p++) begin
      best.slot   = best.slot | (wins[p] ? PathIdxW'(p) : '0);
      best.metric = best.metric | (wins[p] ? metric[p] : '0);
    end
    best.found = |eligible;
    if (!best.found) begin
      best.metric = metric[0];
    end
    return best;
  endfunction

  // Compare the active and the passing paths
  assign best_active  = find_best(active_i, metric_i);
  assign best_passing = find_best(active_i & ~fail_i, metric_i);

  // Register the best paths for the final choice
  // The metrics, slots and CRC flags do not change in the last drain cycle, so the choice
  // can use the values of that cycle and keep the 8-way compare off the result registers.
  always_ff @(posedge clk_i) begin
    best_active_q  <= best_active;
    best_passing_q <= best_passing;
  end

  // Pick the lowest passing path, or the lowest path when none passes
  assign pick_passing_o = best_passing_q.found;
  assign pick_slot_o = best_passing_q.found ? best_passing_q.slot : best_active_q.slot;
  assign pick_metric_o = best_passing_q.found ? best_passing_q.metric : best_active_q.metric;

  assign active_found_o = best_active.found;
  assign active_metric_o = best_active.metric;
  assign passing_found_o = best_passing.found;

  // Check that the choice reads settled values
  `CB_ASSERT(ctrl_best_settled,
             select_i |-> best_active_q === best_active && best_passing_q === best_passing)

endmodule
