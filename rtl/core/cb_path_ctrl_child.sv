// Fork-step children of every slot

`include "cb_assert.svh"

module cb_path_ctrl_child
  import cb_pkg::*;
#(
    localparam int unsigned PosW  = $clog2(PeWidth),
    localparam int unsigned StepW = $clog2(MaxL)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  node_class_e                                            cls_i,
    input  logic        [      5:0]                                node_size_i,
    input  logic        [StepW-1:0]                                step_i,
    input  logic                                                   lead_step_i,
    input  logic                                                   apply_i,
    input  logic        [ MaxL-1:0][   MaxL-1:0][        PosW-1:0] order_i,
    input  logic        [ MaxL-1:0][   MaxL-1:0][MetricEntryW-1:0] flip_i,
    input  logic        [ MaxL-1:0][PeWidth-1:0]                   beta_i,
    input  logic        [ MaxL-1:0]                                toggled_i,
    input  logic        [ MaxL-1:0][   MaxL-1:0][        PosW-1:0] ranked_order_i,
    input  logic        [ MaxL-1:0][   MaxL-1:0][MetricEntryW-1:0] ranked_penalty_i,
    input  logic        [ MaxL-1:0][PeWidth-1:0]                   ranked_beta_i,
    output logic        [ MaxL-1:0][        1:0][     PeWidth-1:0] child_beta_o,
    output logic        [ MaxL-1:0][        1:0][     MetricW-1:0] child_delta_o
);

  logic [MaxL-1:0][1:0][PeWidth-1:0] child_beta_d, child_beta_q;
  logic [MaxL-1:0][1:0][MetricW-1:0] child_delta_d, child_delta_q;

  // SPC flip cost, less the first position's cost when that position is already flipped
  function automatic logic [MetricW-1:0] flip_delta(input logic [MetricEntryW-1:0] step_cost,
                                                    input logic [MetricEntryW-1:0] first_cost,
                                                    input logic toggled);
    if (toggled) begin
      return MetricW'(step_cost) - MetricW'(first_cost);
    end
    return MetricW'(step_cost) + MetricW'(first_cost);
  endfunction

  // Prepare the children of every slot
  // The partial sums and next flip cost of a child are formed for both bits of every parent
  // and registered while the sorter runs, so a fork step only selects them by the sorted
  // parent and bit. In the first step of a node the order unit's outputs stand in for
  // order_i, flip_i and beta_i. The order and costs load only in the cycle before the list
  // arrives, and the post-decision checks may still read the partial sums of the node before.
  always_comb begin
    logic [MaxL-1:0][PosW-1:0] order;
    logic [MaxL-1:0][MetricEntryW-1:0] flip;
    logic [PeWidth-1:0] parent_beta;
    logic [PeWidth-1:0] step_hot;
    logic [PeWidth-1:0] first_hot;
    logic [StepW-1:0] next_step;

    next_step = step_i + 1'b1;
    for (int unsigned p = 0; p < MaxL; p++) begin
      order = lead_step_i ? ranked_order_i[p] : order_i[p];
      flip = lead_step_i ? ranked_penalty_i[p] : flip_i[p];
      parent_beta = lead_step_i ? ranked_beta_i[p] : beta_i[p];
      step_hot = PeWidth'(1) << order[step_i];
      first_hot = PeWidth'(1) << order[0];

      case (cls_i)
        NODE_LEAF: begin
          child_beta_d[p][0] = '0;
          child_beta_d[p][1] = PeWidth'(1);
        end
        NODE_REP: begin
          child_beta_d[p][0] = '0;
          child_beta_d[p][1] = PeWidth'((64'(1) << node_size_i) - 1);
        end
        NODE_RATE1: begin
          child_beta_d[p][0] = parent_beta;
          child_beta_d[p][1] = parent_beta ^ step_hot;
        end
        default: begin
          child_beta_d[p][0] = parent_beta;
          child_beta_d[p][1] = parent_beta ^ step_hot ^ first_hot;
        end
      endcase

      // Offer the next flip of the node
      if (cls_i == NODE_SPC) begin
        child_delta_d[p][0] = flip_delta(flip[next_step], flip[0], toggled_i[p]);
        child_delta_d[p][1] = flip_delta(flip[next_step], flip[0], !toggled_i[p]);
      end else begin
        child_delta_d[p][0] = MetricW'(flip[next_step]);
        child_delta_d[p][1] = MetricW'(flip[next_step]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    child_beta_q  <= child_beta_d;
    child_delta_q <= child_delta_d;
  end

  assign child_beta_o  = child_beta_q;
  assign child_delta_o = child_delta_q;

  // Check that a fork step selects settled children
  `CB_ASSERT(ctrl_children_settled,
             apply_i |-> child_beta_q === child_beta_d && child_delta_q === child_delta_d)

endmodule
