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
  logic [QueueDepth-1:0] holding;
  logic [QueueDepth-1:0][QueueIdxW-1:0] rank;
  logic [QueueDepth-1:0][QueueDepth-1:0] ahead_of;
  logic [QueueDepth-1:0][QueueDepth-1:0] behind_of;
  logic [QueueDepth-1:0][QueueDepth-1:0] same_tag;
  logic [QueueDepth-1:0] pick_onehot;
  logic pick;
  logic [QueueIdxW-1:0] pick_idx;
  logic [FillTagW-1:0] pick_tag;
  logic [QueueDepth-1:0] ahead_mask;
  logic [ClaimCountW-1:0] ahead;
  logic [QueueDepth-1:0] behind;

  logic claim_valid_q;
  logic [FillTagW-1:0] claim_tag_q;
  logic [ClaimCountW-1:0] claim_ahead_q;
  logic [QueueIdxW-1:0] claim_pos_q;
  logic [QueueDepth-1:0] claim_behind_q;

  // Order the entries by their distance from the head
  always_comb begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      rank[entry] = QueueIdxW'(QueueIdxW'(entry) - head_i);
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      for (int unsigned other = 0; other < QueueDepth; other++) begin
        ahead_of[entry][other]  = rank[other] < rank[entry];
        behind_of[entry][other] = rank[other] > rank[entry];
        same_tag[entry][other]  = fill_tag_i[other] == fill_tag_i[entry];
      end
    end
  end

  // Pick the oldest expired job that still holds a claim on its fill
  assign holding = valid_i & open_i;
  assign waiting = holding & expired_i;

  always_comb begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      pick_onehot[entry] = waiting[entry] && ((waiting & ahead_of[entry]) == '0);
    end
  end

  // Count the open claims on the same fill tag ahead of it, mark those behind.
  // Every entry forms its own masks and the pick selects one, so no compare
  // waits for the picked tag.
  always_comb begin
    pick_idx = '0;
    pick_tag = '0;
    ahead_mask = '0;
    behind = '0;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (pick_onehot[entry]) begin
        pick_idx = pick_idx | QueueIdxW'(entry);
        pick_tag = pick_tag | fill_tag_i[entry];
        ahead_mask = ahead_mask | (holding & same_tag[entry] & ahead_of[entry]);
        behind = behind | (holding & same_tag[entry] & behind_of[entry]);
      end
    end
  end

  assign pick  = |pick_onehot;
  assign ahead = ClaimCountW'($countones(ahead_mask));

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
        claim_tag_q <= pick_tag;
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
  `CB_ASSERT(OnePick, $onehot0(pick_onehot))
  `CB_ASSERT(AheadInRange, pick_o |-> 32'(ahead) < QueueDepth)

endmodule
