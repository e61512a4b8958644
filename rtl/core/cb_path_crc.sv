// Per-path CRC and RNTI tracking

`include "cb_assert.svh"

module cb_path_crc
  import cb_pkg::*;
#(
    parameter int unsigned Lanes = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_i,
    input  logic                               pbch_i,
    input  logic  [         7:0]               a_len_i,
    input  logic  [         3:0]               rnti_count_i,
    input  logic  [MaxRntis-1:0][   RntiW-1:0] rnti_i,
    input  logic                               fork_valid_i,
    input  logic  [    MaxL-1:0][PathIdxW-1:0] fork_parent_i,
    input  logic                               update_valid_i,
    input  logic  [    MaxL-1:0]               path_active_i,
    input  logic  [   Lanes-1:0]               lane_valid_i,
    input  info_t [   Lanes-1:0]               lane_info_i,
    input  logic  [    MaxL-1:0][   Lanes-1:0] lane_bit_i,
    output logic  [    MaxL-1:0]               fail_o,
    output logic  [    MaxL-1:0][MaxRntis-1:0] mask_o
);

  localparam int unsigned CrcIdxW = $clog2(CrcW);

  logic [MaxL-1:0][CrcW-1:0] acc_d, acc_q;
  logic [MaxL-1:0] fail_d, fail_q;
  logic [MaxL-1:0][MaxRntis-1:0] mask_d, mask_q;
  logic [CrcW-1:0] start_acc;
  logic [MaxRntis-1:0] start_mask;

  // Start value of the 24 leading ones for DCI
  always_comb begin
    start_acc = '0;
    if (!pbch_i) begin
      for (int unsigned m = 0; m < CrcW; m++) begin
        if (32'(a_len_i) + m < MaxK) begin
          start_acc = start_acc ^ cb_rom_pkg::CRC_COL[32'(a_len_i)+m];
        end
      end
    end
  end

  always_comb begin
    start_mask = '0;
    for (int unsigned r = 0; r < MaxRntis; r++) begin
      start_mask[r] = !pbch_i && (r < 32'(rnti_count_i));
    end
  end

  // Apply the info bits of one window in leaf order
  always_comb begin
    logic [CrcW-1:0] acc;
    logic [31:0] acc_wide;
    logic [CrcIdxW-1:0] crc_bit;
    logic [CrcIdxW-1:0] acc_bit;
    logic value;
    acc = '0;
    acc_wide = '0;
    crc_bit = '0;
    acc_bit = '0;
    value = 1'b0;
    acc_d = acc_q;
    fail_d = fail_q;
    mask_d = mask_q;

    if (init_i) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        acc_d[p]  = start_acc;
        fail_d[p] = 1'b0;
        mask_d[p] = start_mask;
      end
    end else if (fork_valid_i) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        acc_d[p]  = acc_q[fork_parent_i[p]];
        fail_d[p] = fail_q[fork_parent_i[p]];
        mask_d[p] = mask_q[fork_parent_i[p]];
      end
    end else if (update_valid_i) begin
      for (int unsigned p = 0; p < MaxL; p++) begin
        acc = acc_q[p];
        for (int unsigned q = 0; q < Lanes; q++) begin
          value = lane_bit_i[p][q];
          crc_bit = CrcIdxW'(lane_info_i[q].pos - a_len_i);
          acc_bit = CrcIdxW'(CrcW - 1) - crc_bit;
          acc_wide = 32'(acc);
          if (lane_valid_i[q] && path_active_i[p]) begin
            if (!lane_info_i[q].is_crc) begin
              if (value) begin
                acc = acc ^ lane_info_i[q].col;
              end
            end else if (pbch_i || crc_bit < CrcIdxW'(8)) begin
              if (value != acc_wide[acc_bit]) begin
                fail_d[p] = 1'b1;
              end
            end else begin
              for (int unsigned r = 0; r < MaxRntis; r++) begin
                if (value != (acc_wide[acc_bit] ^ rnti_i[r][acc_bit[3:0]])) begin
                  mask_d[p][r] = 1'b0;
                end
              end
              if (mask_d[p] == '0) begin
                fail_d[p] = 1'b1;
              end
            end
          end
        end
        acc_d[p] = acc;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
      mask_q <= '0;
    end else begin
      fail_q <= fail_d;
      mask_q <= mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  assign fail_o = fail_q;
  assign mask_o = mask_q;

`ifndef CB_ASSERT_OFF
  `CB_ASSERT(crc_one_operation, $onehot0({init_i, fork_valid_i, update_valid_i}))
  `CB_ASSERT(crc_fail_sticky, !init_i && !fork_valid_i |=> ($past(fail_q) & ~fail_q) == '0)
  `CB_ASSERT(crc_a_len_range, update_valid_i |-> a_len_i <= 8'(MaxA))
`endif

endmodule
