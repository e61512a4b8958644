module cb_core_slice (clk_i, en_i);
  input clk_i;
  input en_i;
  wire gated_clk;
  ICGx1_ASAP7_75t_R \u_gate/u_icg  (.CLK(clk_i), .ENA(en_i), .SE(1'b0), .GCLK(gated_clk));
endmodule
