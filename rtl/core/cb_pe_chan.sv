// Channel index memory

`include "cb_assert.svh"

module cb_pe_chan
  import cb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           active_half_i,
    input  logic                           we_i,
    input  logic [        3:0]             row_i,
    input  logic [PeWidth-1:0][IndexW-1:0] data_i,
    input  logic [        3:0]             n_log2_i,
    input  logic [        3:0]             chunk_i,
    output logic [PeWidth-1:0][IndexW-1:0] a_o,
    output logic [PeWidth-1:0][IndexW-1:0] b_o
);

  localparam int unsigned NumRows = MaxN / PeWidth;
  localparam int unsigned HalfRow = PeWidth / 2;

  typedef logic [PeWidth-1:0][IndexW-1:0] row_t;

  row_t [        1:0][NumRows-1:0] mem_q;
  row_t [NumRows-1:0]              active_rows;
  row_t                            first_row;
  row_t                            a_row;
  row_t                            b_row;
  logic [        3:0]              b_offset;
  logic [        3:0]              b_addr;

  // Write the idle half
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[~active_half_i][row_i] <= data_i;
    end
  end

  assign active_rows = mem_q[active_half_i];
  assign first_row   = active_rows[0];

  // Locate the second half of the code block
  always_comb begin
    b_offset = '0;
    for (int unsigned log2 = 6; log2 <= LogMaxN; log2++) begin
      if (n_log2_i == 4'(log2)) begin
        b_offset = 4'(1 << (log2 - 6));
      end
    end
  end

  assign b_addr = b_offset | chunk_i;
  assign a_row  = active_rows[chunk_i];
  assign b_row  = active_rows[b_addr];

  // Split a 32-entry code block into its halves
  always_comb begin
    if (n_log2_i == 4'd5) begin
      a_o = '0;
      b_o = '0;
      a_o[HalfRow-1:0] = first_row[HalfRow-1:0];
      b_o[HalfRow-1:0] = first_row[PeWidth-1:HalfRow];
    end else begin
      a_o = a_row;
      b_o = b_row;
    end
  end

  `CB_ASSERT_KNOWN(WriteEnableKnown, we_i)

endmodule
