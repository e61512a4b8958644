// RAM wrapper unit test

module cb_ram_tb;

  localparam int unsigned Shapes = 5;

  logic clk;
  logic [Shapes-1:0] done;
  int errors[Shapes];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Flops
  cb_ram_sp_check #(
      .Depth(64),
      .Width(32)
  ) u_flops (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  // Two depth tiles of the wide macro
  cb_ram_sp_check #(
      .Depth(512),
      .Width(128)
  ) u_wide (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // Three depth tiles, two narrow macros wide
  cb_ram_sp_check #(
      .Depth(768),
      .Width(64)
  ) u_narrow (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // One partly used tile, width padded
  cb_ram_sp_check #(
      .Depth(200),
      .Width(96)
  ) u_padded (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  cb_ram_2p_check #(
      .Depth(16),
      .Width(32)
  ) u_two_port (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  initial begin
    int total;

    $display("cb_ram_tb: checking %0d shapes", Shapes);
    wait (done === '1);
    total = 0;
    foreach (errors[shape]) total += errors[shape];
    if (total != 0) begin
      $fatal(1, "cb_ram_tb: FAIL, %0d errors", total);
    end
    $display("cb_ram_tb: PASS");
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "cb_ram_tb: timeout");
  end

endmodule
