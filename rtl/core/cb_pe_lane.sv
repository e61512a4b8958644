// Path lane of 32 processing elements

`include "cb_assert.svh"

module cb_pe_lane
  import cb_pkg::*;
#(
    localparam int unsigned MagPairs = 1 << (2 * MagW)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          op_g_i,
    input  logic [MagPairs-1:0][    MagW-1:0]             f_tbl_i,
    input  logic [         1:0][MagPairs-1:0][IndexW-1:0] g_tbl_i,
    input  logic [ PeWidth-1:0]                           entry_mask_i,
    input  logic [ PeWidth-1:0][  IndexW-1:0]             a_i,
    input  logic [ PeWidth-1:0][  IndexW-1:0]             b_i,
    input  logic [ PeWidth-1:0]                           psum_i,
    input  logic                                          load_i,
    output logic [ PeWidth-1:0][  IndexW-1:0]             result_o,
    output logic [ PeWidth-1:0][  IndexW-1:0]             res_o
);

  logic [PeWidth-1:0][IndexW-1:0] res_q;

  for (genvar pe = 0; pe < PeWidth; pe++) begin : g_pe
    logic              a_sign;
    logic              b_sign;
    logic [2*MagW-1:0] mag_pair;
    logic              agree;
    logic [  MagW-1:0] f_mag;
    logic [IndexW-1:0] g_differ;
    logic [IndexW-1:0] g_agree;
    logic [IndexW-1:0] g_entry;
    logic              sign;
    logic [  MagW-1:0] mag;

    assign a_sign = a_i[pe][IndexW-1];
    assign b_sign = b_i[pe][IndexW-1];
    assign mag_pair = {a_i[pe][MagW-1:0], b_i[pe][MagW-1:0]};
    assign agree = ((a_sign ^ psum_i[pe]) == b_sign);

    // Look up both g halves and let the sign agreement pick one late
    assign f_mag = f_tbl_i[mag_pair];
    assign g_differ = g_tbl_i[0][mag_pair];
    assign g_agree = g_tbl_i[1][mag_pair];
    assign g_entry = agree ? g_agree : g_differ;

    assign sign = op_g_i ? (b_sign ^ g_entry[IndexW-1]) : (a_sign ^ b_sign);
    assign mag = op_g_i ? g_entry[MagW-1:0] : f_mag;

    assign result_o[pe] = entry_mask_i[pe] ? {sign, mag} : '0;
  end

  // Hold the result of the last operation of this path
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      res_q <= result_o;
    end
  end

  assign res_o = res_q;

  `CB_ASSERT_KNOWN(LoadKnown, load_i)
  `CB_ASSERT_INIT(TableWidths, (MagPairs * MagW == FTableW) && (2 * MagPairs * IndexW == GTableW))

endmodule
