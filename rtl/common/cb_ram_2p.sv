// Two-port flop RAM

`include "cb_assert.svh"

module cb_ram_2p #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;

  if ((Depth * Width) <= FlopLimit && Depth >= 2) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read the old word when both ports meet on one address
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_unsupported
    $fatal(1, "cb_ram_2p: Depth %0d Width %0d is over the flop limit", Depth, Width);
  end

  // Check addresses
  `CB_ASSERT_AT(WriteAddrInRange, we_i |-> 32'(waddr_i) < Depth, clk_i, 1'b1)
  `CB_ASSERT_AT(ReadAddrInRange, re_i |-> 32'(raddr_i) < Depth, clk_i, 1'b1)

endmodule
