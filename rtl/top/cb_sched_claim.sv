// Fill claims of expired jobs

`include "cb_assert.svh"

module cb_sched_claim
  import cb_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 enable_i,
    input  logic [  QueueIdxW-1:0]               head_i,
    input  logic [ QueueDepth-1:0]               valid_i,
    input  logic [ QueueDepth-1:0]               expired_i,
    input  logic [ QueueDepth-1:0]               open_i,
    input  logic [ QueueDepth-1:0][FillTagW-1:0] fill_tag_i,
    output logic                                 pick_o,
    output logic [  QueueIdxW-1:0]               pick_idx_o,
    output logic                                 claim_valid_o,
    output logic [   FillTagW-1:0]               claim_tag_o,
    output logic [ClaimCountW-1:0]               claim_ahead_o,
    output logic [  QueueIdxW-1:0]               claim_pos_o,
    output logic [ QueueDepth-1:0]               claim_behind_o
);

  logic [QueueDepth-1:0] waiting;
  logic pick;
  logic [QueueIdxW-1:0] pick_idx;
  logic [ClaimCountW-1:0] ahead;
  logic [QueueDepth-1:0] behind;

  logic claim_valid_q;
  logic [FillTagW-1:0] claim_tag_q;
  logic [ClaimCountW-1:0] claim_ahead_q;
  logic [QueueIdxW-1:0] claim_pos_q;
  logic [QueueDepth-1:0] claim_behind_q;

  // Pick the oldest expired job that still holds a claim on its fill
  assign waiting = valid_i & expired_i & open_i;

  always_comb begin
    pick = 1'b0;
    pick_idx = head_i;
    for (int unsigned offset = 0; offset < QueueDepth; offset++) begin
      if (!pick && waiting[QueueIdxW'(head_i+QueueIdxW'(offset))]) begin
        pick = 1'b1;
        pick_idx = QueueIdxW'(head_i + QueueIdxW'(offset));
      end
    end
  end

  // Count the open claims on the same fill tag ahead of it, mark those behind
  always_comb begin
    logic past;
    ahead  = '0;
    behind = '0;
    past   = 1'b0;
    for (int unsigned offset = 0; offset < QueueDepth; offset++) begin
      logic [QueueIdxW-1:0] entry;
      logic same;
      entry = QueueIdxW'(head_i + QueueIdxW'(offset));
      same  = valid_i[entry] && open_i[entry] && (fill_tag_i[entry] == fill_tag_i[pick_idx]);
      if (entry == pick_idx) begin
        past = 1'b1;
      end else if (same && !past) begin
        ahead = ahead + 1'b1;
      end else if (same) begin
        behind[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_tag_q <= '0;
      claim_ahead_q <= '0;
      claim_pos_q <= '0;
      claim_behind_q <= '0;
    end else begin
      claim_valid_q <= pick_o;
      if (pick_o) begin
        claim_tag_q <= fill_tag_i[pick_idx];
        claim_ahead_q <= ahead;
        claim_pos_q <= pick_idx;
        claim_behind_q <= behind;
      end
    end
  end

  assign pick_o = pick && enable_i;
  assign pick_idx_o = pick_idx;
  assign claim_valid_o = claim_valid_q;
  assign claim_tag_o = claim_tag_q;
  assign claim_ahead_o = claim_ahead_q;
  assign claim_pos_o = claim_pos_q;
  assign claim_behind_o = claim_behind_q;

  `CB_ASSERT(PickWaiting, pick_o |-> waiting[pick_idx_o])
  `CB_ASSERT(AheadInRange, pick_o |-> 32'(ahead) < QueueDepth)

endmodule
