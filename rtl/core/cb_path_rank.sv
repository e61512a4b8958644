// Reliability order of rate-1 and SPC nodes

`include "cb_assert.svh"

module cb_path_rank
  import cb_pkg::*;
#(
    localparam int unsigned PosW = $clog2(PeWidth)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                in_valid_i,
    input  logic [     3:0]                                     level_i,
    input  logic [     7:0][MetricEntryW-1:0]                   metric_tbl_i,
    input  logic [MaxL-1:0][     PeWidth-1:0][      IndexW-1:0] alpha_i,
    output logic                                                out_valid_o,
    output logic [MaxL-1:0][        MaxL-1:0][        PosW-1:0] order_o,
    output logic [MaxL-1:0][        MaxL-1:0][MetricEntryW-1:0] penalty_o,
    output logic [MaxL-1:0][     PeWidth-1:0]                   hard_o
);

  localparam int unsigned KeyW = MagW + 1;

  logic [MaxL-1:0][PeWidth-1:0][KeyW-1:0] key;
  logic [MaxL-1:0][PeWidth-1:0][PosW:0] rank_d, rank_q;
  logic [MaxL-1:0][PeWidth-1:0][MagW-1:0] mag_q;
  logic [MaxL-1:0][PeWidth-1:0] hard_d;
  logic stage_valid_q;
  logic [MaxL-1:0][MaxL-1:0][PosW-1:0] order_d;
  logic [MaxL-1:0][MaxL-1:0][MetricEntryW-1:0] penalty_d;

  // Key each position by magnitude, past the node size last
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        if ((i >> level_i) != 0) begin
          key[p][i] = KeyW'(1) << MagW;
          hard_d[p][i] = 1'b0;
        end else begin
          key[p][i] = {1'b0, alpha_i[p][i][MagW-1:0]};
          hard_d[p][i] = alpha_i[p][i][IndexW-1];
        end
      end
    end
  end

  // Count the positions ahead of each position
  always_comb begin
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned i = 0; i < PeWidth; i++) begin
        rank_d[p][i] = '0;
        for (int unsigned j = 0; j < PeWidth; j++) begin
          if (j < i) begin
            rank_d[p][i] = rank_d[p][i] + (PosW + 1)'(key[p][j] <= key[p][i]);
          end else if (j > i) begin
            rank_d[p][i] = rank_d[p][i] + (PosW + 1)'(key[p][j] < key[p][i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      out_valid_o   <= 1'b0;
    end else begin
      stage_valid_q <= in_valid_i;
      out_valid_o   <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      rank_q <= rank_d;
      hard_o <= hard_d;
      for (int unsigned p = 0; p < MaxL; p++) begin
        for (int unsigned i = 0; i < PeWidth; i++) begin
          mag_q[p][i] <= alpha_i[p][i][MagW-1:0];
        end
      end
    end
  end

  // Pick the first positions of the order and their flip penalties
  always_comb begin
    logic [MagW-1:0] mag;
    for (int unsigned p = 0; p < MaxL; p++) begin
      for (int unsigned t = 0; t < MaxL; t++) begin
        order_d[p][t] = '0;
        mag = '0;
        for (int unsigned i = 0; i < PeWidth; i++) begin
          if (rank_q[p][i] == (PosW + 1)'(t)) begin
            order_d[p][t] = PosW'(i);
            mag = mag_q[p][i];
          end
        end
        penalty_d[p][t] = metric_tbl_i[mag];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      order_o   <= order_d;
      penalty_o <= penalty_d;
    end
  end

`ifndef CB_ASSERT_OFF
  `CB_ASSERT(rank_level_fits, in_valid_i |-> level_i <= 4'(PosW))
  `CB_ASSERT(rank_no_overlap, in_valid_i |-> !stage_valid_q)
`endif

endmodule
