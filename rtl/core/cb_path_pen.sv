// Penalty sums of a node

`include "cb_assert.svh"

module cb_path_pen
  import cb_pkg::*;
#(
    parameter int unsigned Parts = 2,
    localparam int unsigned PartLanes = PeWidth / Parts,
    localparam int unsigned PartW = MetricEntryW + $clog2(PartLanes)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          valid_i,
    input  logic [MaxL-1:0][     PeWidth-1:0]             lane_used_i,
    input  logic [     7:0][MetricEntryW-1:0]             metric_tbl_i,
    input  logic [MaxL-1:0][     PeWidth-1:0][IndexW-1:0] alpha_i,
    output logic [MaxL-1:0][       Parts-1:0][ PartW-1:0] part_zero_o,
    output logic [MaxL-1:0][       Parts-1:0][ PartW-1:0] part_one_o
);

  logic [MaxL-1:0][PeWidth-1:0][MetricEntryW-1:0] cost_zero;
  logic [MaxL-1:0][PeWidth-1:0][MetricEntryW-1:0] cost_one;
  logic [MaxL-1:0][Parts-1:0][PartW-1:0] part_zero_d;
  logic [MaxL-1:0][Parts-1:0][PartW-1:0] part_one_d;

  // Look up the cost of deciding against each index
  always_comb begin
    logic [MagW-1:0] mag;
    logic [MetricEntryW-1:0] cost;
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        mag = alpha_i[p][i][MagW-1:0];
        cost = lane_used_i[p][i] ? metric_tbl_i[mag] : '0;
        cost_zero[p][i] = alpha_i[p][i][IndexW-1] ? cost : '0;
        cost_one[p][i] = alpha_i[p][i][IndexW-1] ? '0 : cost;
      end
    end
  end

  // Add up each group of lanes
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned k = 0; k < Parts; k++) begin
        part_zero_d[p][k] = '0;
        part_one_d[p][k]  = '0;
        for (int unsigned i = 0; i < PartLanes; i++) begin
          part_zero_d[p][k] = part_zero_d[p][k] + PartW'(cost_zero[p][k*PartLanes+i]);
          part_one_d[p][k]  = part_one_d[p][k] + PartW'(cost_one[p][k*PartLanes+i]);
        end
      end
    end
  end

  // Hold the group sums of the last result
  // The sums are finished where they are read, one cycle later, because the lookups and a
  // full 32-lane sum do not fit the clock behind the PE result registers.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      part_zero_o <= part_zero_d;
      part_one_o  <= part_one_d;
    end
  end

  `CB_ASSERT_INIT(pen_parts_divide, PeWidth % Parts == 0)
  `CB_ASSERT_KNOWN(pen_valid_known, valid_i)

endmodule
