// Penalty sums of a node

module cb_path_pen
  import cb_pkg::*;
#(
    localparam int unsigned SumW = MetricEntryW + $clog2(PeWidth)
) (
    input  logic [     3:0]                               level_i,
    input  logic [     7:0][MetricEntryW-1:0]             metric_tbl_i,
    input  logic [MaxL-1:0][     PeWidth-1:0][IndexW-1:0] alpha_i,
    output logic [MaxL-1:0][        SumW-1:0]             sum_zero_o,
    output logic [MaxL-1:0][        SumW-1:0]             sum_one_o
);

  logic [MaxL-1:0][PeWidth-1:0][MetricEntryW-1:0] penalty;
  logic [PeWidth-1:0] lane_used;

  // Take the lanes that the node covers
  always_comb begin
    for (int unsigned i = 0; i < PeWidth; i++) begin
      lane_used[i] = (level_i >= 4'($clog2(PeWidth))) || ((i >> level_i) == 0);
    end
  end

  // Look up the cost of deciding against each index
  always_comb begin
    logic [MagW-1:0] mag;
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        mag = alpha_i[p][i][MagW-1:0];
        penalty[p][i] = lane_used[i] ? metric_tbl_i[mag] : '0;
      end
    end
  end

  // Sum the costs of all zeros and of all ones
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      sum_zero_o[p] = '0;
      sum_one_o[p]  = '0;
      for (int unsigned i = 0; i < PeWidth; i++) begin
        if (alpha_i[p][i][IndexW-1]) begin
          sum_zero_o[p] = sum_zero_o[p] + SumW'(penalty[p][i]);
        end else begin
          sum_one_o[p] = sum_one_o[p] + SumW'(penalty[p][i]);
        end
      end
    end
  end

endmodule
