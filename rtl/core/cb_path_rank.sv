// Reliability order of rate-1 and SPC nodes

`include "cb_assert.svh"

module cb_path_rank
  import cb_pkg::*;
#(
    localparam int unsigned PosW = $clog2(PeWidth)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                in_valid_i,
    input  logic [     3:0]                                     level_i,
    input  logic [MaxL-1:0][     PeWidth-1:0]                   lane_used_i,
    input  logic                                                spc_i,
    input  logic [     7:0][MetricEntryW-1:0]                   metric_tbl_i,
    input  logic [MaxL-1:0][     PeWidth-1:0][      IndexW-1:0] alpha_i,
    // Lead of the order, in the cycle of in_valid_i
    output logic [MaxL-1:0][             1:0][MetricEntryW-1:0] lead_penalty_o,
    output logic [MaxL-1:0]                                     lead_parity_o,
    // Full order, two cycles later
    output logic                                                out_valid_o,
    output logic [MaxL-1:0][        MaxL-1:0][        PosW-1:0] order_o,
    output logic [MaxL-1:0][        MaxL-1:0][MetricEntryW-1:0] penalty_o,
    output logic [MaxL-1:0][     PeWidth-1:0]                   beta_o
);

  localparam int unsigned KeyW = MagW + 1;
  localparam int unsigned NumMags = 1 << MagW;

  typedef struct packed {
    logic any;
    logic two;
  } seen_t;

  typedef seen_t [PosW:0] span_seen_t;

  logic [MaxL-1:0][PeWidth-1:0][KeyW-1:0] key;
  logic [MaxL-1:0][PeWidth-1:0][PosW:0] rank_d, rank_q;
  logic [MaxL-1:0][PeWidth-1:0][MagW-1:0] mag_q;
  logic [MaxL-1:0][PeWidth-1:0] hard_d, hard_q;
  logic [MaxL-1:0] flip_first_q;
  logic stage_valid_q;
  logic [MaxL-1:0][PosW:0] span_hot;
  logic [MaxL-1:0][MaxL-1:0][PosW-1:0] order_d;
  logic [MaxL-1:0][MaxL-1:0][MetricEntryW-1:0] penalty_d;
  logic [MaxL-1:0][PeWidth-1:0] beta_d;

  // Say whether one or at least two positions are set, among the first 2^l for every l
  function automatic span_seen_t count_seen(input logic [PeWidth-1:0] hits);
    seen_t stage[2*PeWidth-1];
    span_seen_t spans;
    for (int unsigned i = 0; i < PeWidth; i++) begin
      stage[PeWidth-1+i].any = hits[i];
      stage[PeWidth-1+i].two = 1'b0;
    end
    for (int n = PeWidth - 2; n >= 0; n--) begin
      stage[n].any = stage[2*n+1].any | stage[2*n+2].any;
      stage[n].two = stage[2*n+1].two | stage[2*n+2].two | (stage[2*n+1].any & stage[2*n+2].any);
    end
    for (int unsigned span = 0; span <= PosW; span++) begin
      spans[span] = stage[(1<<(PosW-span))-1];
    end
    return spans;
  endfunction

  // Key each position by magnitude, past the node size last
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        if (!lane_used_i[p][i]) begin
          key[p][i] = KeyW'(1) << MagW;
          hard_d[p][i] = 1'b0;
        end else begin
          key[p][i] = {1'b0, alpha_i[p][i][MagW-1:0]};
          hard_d[p][i] = alpha_i[p][i][IndexW-1];
        end
      end
    end
  end

  // Find the span of each node
  // The lane mask of a node always covers the first 2^l positions, so a one-hot of l
  // can pick among counts taken over every such span.
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned span = 0; span <= PosW; span++) begin
        span_hot[p][span] = lane_used_i[p][(1<<span)-1];
        if (span < PosW) begin
          span_hot[p][span] &= !lane_used_i[p][(1<<(span+1))-1];
        end
      end
    end
  end

  // Take the two smallest magnitudes and the parity at once
  // The first fork step only needs the costs of o_0 and o_1, and those depend on the
  // magnitudes alone, so the candidates can be formed before the order is known. The
  // counts and parities are taken over every span and the node's span is picked last,
  // which keeps the lane mask off the front of the path to the candidate registers.
  always_comb begin
    span_seen_t [NumMags-1:0] span_seen;
    seen_t [NumMags-1:0] seen;
    logic [PeWidth-1:0] hits;
    logic [PeWidth-1:0] signs;
    logic [PosW:0] span_parity;
    logic [MagW-1:0] first_mag;
    logic [MagW-1:0] second_mag;
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned m = 0; m < NumMags; m++) begin
        for (int unsigned i = 0; i < PeWidth; i++) begin
          hits[i] = alpha_i[p][i][MagW-1:0] == MagW'(m);
        end
        span_seen[m] = count_seen(hits);
        seen[m] = '0;
        for (int unsigned span = 0; span <= PosW; span++) begin
          seen[m] |= span_seen[m][span] & {$bits(seen_t) {span_hot[p][span]}};
        end
      end

      for (int unsigned i = 0; i < PeWidth; i++) begin
        signs[i] = alpha_i[p][i][IndexW-1];
      end
      lead_parity_o[p] = 1'b0;
      for (int unsigned span = 0; span <= PosW; span++) begin
        span_parity[span] = ^(signs & PeWidth'((64'(1) << (1 << span)) - 1));
        lead_parity_o[p] |= span_parity[span] && span_hot[p][span];
      end

      first_mag = MagW'(NumMags - 1);
      for (int m = NumMags - 1; m >= 0; m--) begin
        if (seen[m].any) begin
          first_mag = MagW'(m);
        end
      end
      second_mag = MagW'(NumMags - 1);
      for (int m = NumMags - 1; m >= 0; m--) begin
        if (seen[m].two || (seen[m].any && MagW'(m) > first_mag)) begin
          second_mag = MagW'(m);
        end
      end

      lead_penalty_o[p][0] = metric_tbl_i[first_mag];
      lead_penalty_o[p][1] = metric_tbl_i[second_mag];
    end
  end

  // Count the positions ahead of each position
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        rank_d[p][i] = '0;
        for (int unsigned j = 0; j < PeWidth; j++) begin
          if (j < i) begin
            rank_d[p][i] = rank_d[p][i] + (PosW + 1)'(key[p][j] <= key[p][i]);
          end else if (j > i) begin
            rank_d[p][i] = rank_d[p][i] + (PosW + 1)'(key[p][j] < key[p][i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      out_valid_o   <= 1'b0;
    end else begin
      stage_valid_q <= in_valid_i;
      out_valid_o   <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      rank_q <= rank_d;
      hard_q <= hard_d;
      for (int unsigned p = 0; p < MaxL; p++) begin
        flip_first_q[p] <= spc_i && lead_parity_o[p];
        for (int unsigned i = 0; i < PeWidth; i++) begin
          mag_q[p][i] <= alpha_i[p][i][MagW-1:0];
        end
      end
    end
  end

  // Pick the first positions of the order and their flip penalties
  always_comb begin
    logic [MagW-1:0] mag;
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned t = 0; t < MaxL; t++) begin
        order_d[p][t] = '0;
        mag = '0;
        for (int unsigned i = 0; i < PeWidth; i++) begin
          if (rank_q[p][i] == (PosW + 1)'(t)) begin
            order_d[p][t] = PosW'(i);
            mag = mag_q[p][i];
          end
        end
        penalty_d[p][t] = metric_tbl_i[mag];
      end
    end
  end

  // Settle SPC parity on o_0
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        beta_d[p][i] = hard_q[p][i] ^ (flip_first_q[p] && rank_q[p][i] == '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      order_o   <= order_d;
      penalty_o <= penalty_d;
      beta_o    <= beta_d;
    end
  end

`ifndef CB_ASSERT_OFF
  // Check the lead against the full order
  // Paths with unknown indices are skipped, because the two trees spread an X differently.
  logic [1:0][MaxL-1:0][1:0][MetricEntryW-1:0] lead_history_q;
  logic [1:0][MaxL-1:0] known_history_q;
  logic [1:0] wide_history_q;
  logic lead_matches;

  always_ff @(posedge clk_i) begin
    lead_history_q <= {lead_history_q[0], lead_penalty_o};
    wide_history_q <= {wide_history_q[0], level_i != '0};
    known_history_q[1] <= known_history_q[0];
    for (int unsigned p = 0; p < MaxL; p++) begin
      known_history_q[0][p] <= !$isunknown(alpha_i[p]);
    end
  end

  always_comb begin
    lead_matches = 1'b1;
    for (int unsigned p = 0; p < MaxL; p++) begin
      if (known_history_q[1][p]) begin
        if (penalty_o[p][0] != lead_history_q[1][p][0]) lead_matches = 1'b0;
        if (wide_history_q[1] && penalty_o[p][1] != lead_history_q[1][p][1]) begin
          lead_matches = 1'b0;
        end
      end
    end
  end

  logic [MaxL-1:0] lanes_in_span;

  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      lanes_in_span[p] = 1'b0;
      for (int unsigned span = 0; span <= PosW; span++) begin
        lanes_in_span[p] |= lane_used_i[p] == PeWidth'((64'(1) << (1 << span)) - 1);
      end
    end
  end

  `CB_ASSERT(rank_level_fits, in_valid_i |-> level_i <= 4'(PosW))
  `CB_ASSERT(rank_lanes_in_span, in_valid_i |-> &lanes_in_span)
  `CB_ASSERT(rank_no_overlap, in_valid_i |-> !stage_valid_q)
  `CB_ASSERT(rank_lead_matches, out_valid_o |-> lead_matches)
  `CB_ASSERT(rank_latency, $past(rst_ni) && $past(rst_ni, 2) |-> out_valid_o == $past(in_valid_i, 2
                                                                                         ))
`endif

endmodule
