// Path lane of 32 processing elements

`include "cb_assert.svh"

module cb_pe_lane
  import cb_pkg::*;
#(
    localparam int unsigned NumMags  = 1 << MagW,
    localparam int unsigned MagPairs = NumMags * NumMags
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
    logic                            a_sign;
    logic                            b_sign;
    logic                            half;
    logic [ NumMags-1:0]             a_hot;
    logic [ NumMags-1:0]             b_hot;
    logic [MagPairs-1:0]             pair_hot;
    logic [         1:0][IndexW-1:0] side_entry;
    logic [  IndexW-1:0]             entry;
    logic                            sign;

    assign a_sign = a_i[pe][IndexW-1];
    assign b_sign = b_i[pe][IndexW-1];
    assign half   = a_sign ^ b_sign ^ (op_g_i && !psum_i[pe]);

    // Decode the magnitude pair to one-hot
    // Each index memory output would otherwise select a whole level of the 128-entry mux,
    // so the decode is placed first and every select line drives a handful of gates.
    always_comb begin
      for (int unsigned mag = 0; mag < NumMags; mag++) begin
        a_hot[mag] = a_i[pe][MagW-1:0] == MagW'(mag);
        b_hot[mag] = b_i[pe][MagW-1:0] == MagW'(mag);
      end
      for (int unsigned a_mag = 0; a_mag < NumMags; a_mag++) begin
        for (int unsigned b_mag = 0; b_mag < NumMags; b_mag++) begin
          pair_hot[a_mag*NumMags+b_mag] = a_hot[a_mag] && b_hot[b_mag];
        end
      end
    end

    // Read the entry of both halves, then pick one
    // The half depends on both signs and the partial sum, which arrive last, so it only
    // drives the final two-way select of each PE.
    always_comb begin
      side_entry = '0;
      for (int unsigned side = 0; side < 2; side++) begin
        for (int unsigned pair = 0; pair < MagPairs; pair++) begin
          side_entry[side] |= lut_i[side][pair] & {IndexW{pair_hot[pair]}};
        end
      end
    end

    assign entry = half ? side_entry[1] : side_entry[0];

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
