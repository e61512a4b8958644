// Claim picker cut to free outputs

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

  // Drive both copies from the miter's free inputs
  assign pick_o         = cb_sched_miter.claim_cut_i.pick;
  assign pick_idx_o     = cb_sched_miter.claim_cut_i.pick_idx;
  assign claim_valid_o  = cb_sched_miter.claim_cut_i.claim_valid;
  assign claim_tag_o    = cb_sched_miter.claim_cut_i.claim_tag;
  assign claim_ahead_o  = cb_sched_miter.claim_cut_i.claim_ahead;
  assign claim_pos_o    = cb_sched_miter.claim_cut_i.claim_pos;
  assign claim_behind_o = cb_sched_miter.claim_cut_i.claim_behind;

endmodule
