// Reset synchronizer

`include "cb_assert.svh"

module cb_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  // Assert at once, release after two clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // Assert at once, release only after two sampled edges with rst_ni high
  `CB_ASSERT_AT(HeldInReset, !rst_ni |=> !rst_no, clk_i, 1'b1)
  `CB_ASSERT_AT(ReleaseAfterTwoEdges,
                rst_no && !$past(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2), clk_i, 1'b1)

endmodule
