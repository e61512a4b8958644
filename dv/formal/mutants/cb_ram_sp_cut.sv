// Candidate RAM cut to free read data

module cb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // Drive both copies from the miter's free input
  assign rdata_o = Width'(cb_sched_miter.ram_rdata_i);

endmodule
