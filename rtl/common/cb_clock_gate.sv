// Clock gate

module cb_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_q;

  // Sample the enable on the falling edge. For enables launched from rising-edge
  // flops this matches the cell's low-phase latch, without a latch in the model.
  always_ff @(negedge clk_i) begin
    enable_q <= en_i || test_en_i;
  end

  assign clk_o = clk_i && enable_q;
`endif

endmodule
