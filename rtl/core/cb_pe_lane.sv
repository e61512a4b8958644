// Path lane of 32 processing elements

`include "cb_assert.svh"

module cb_pe_lane
  import cb_pkg::*;
#(
    localparam int unsigned MagPairs = 1 << (2 * MagW)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         op_g_i,
    input  logic [        1:0][MagPairs-1:0][IndexW-1:0] lut_i,
    input  logic [PeWidth-1:0]                           entry_mask_i,
    input  logic [PeWidth-1:0][  IndexW-1:0]             a_i,
    input  logic [PeWidth-1:0][  IndexW-1:0]             b_i,
    input  logic [PeWidth-1:0]                           psum_i,
    input  logic                                         load_i,
    output logic [PeWidth-1:0][  IndexW-1:0]             result_o,
    output logic [PeWidth-1:0][  IndexW-1:0]             res_o
);

  logic [PeWidth-1:0][IndexW-1:0] res_q;

  // The table in lut_i is the g table of a g operation, or for an f the f magnitude
  // with the sign agreement bit of a and b as its sign. One lookup then serves both
  // operations, indexed by the sign agreement and the magnitude pair.
  for (genvar pe = 0; pe < PeWidth; pe++) begin : g_pe
    logic              a_sign;
    logic              b_sign;
    logic [2*MagW-1:0] mag_pair;
    logic              half;
    logic [IndexW-1:0] entry;
    logic              sign;

    assign a_sign = a_i[pe][IndexW-1];
    assign b_sign = b_i[pe][IndexW-1];
    assign mag_pair = {a_i[pe][MagW-1:0], b_i[pe][MagW-1:0]};
    assign half = a_sign ^ b_sign ^ (op_g_i && !psum_i[pe]);

    assign entry = lut_i[half][mag_pair];
    assign sign = (op_g_i && b_sign) ^ entry[IndexW-1];

    assign result_o[pe] = entry_mask_i[pe] ? {sign, entry[MagW-1:0]} : '0;
  end

  // Hold the result of the last operation of this path
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      res_q <= result_o;
    end
  end

  assign res_o = res_q;

  `CB_ASSERT_KNOWN(LoadKnown, load_i)
  `CB_ASSERT_INIT(TableWidths, 2 * MagPairs * IndexW == GTableW)

endmodule
