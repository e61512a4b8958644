// Node classes and the node schedule

`include "cb_assert.svh"

module cb_plan_tree
  import cb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic  [         3:0] n_log2_i,
    input  logic  [    MaxN-1:0] info_mask_i,
    output logic                 node_we_o,
    output logic  [NodeIdxW-1:0] node_addr_o,
    output node_t                node_o,
    output logic                 done_o,
    output logic  [  NodeIdxW:0] num_nodes_o
);

  localparam int unsigned FastMaxLevel = 5;
  localparam int unsigned NumLevels = LogMaxN + 1;
  localparam int unsigned LevelSlots = 16;
  localparam int unsigned PosW = LogMaxN + 1;

  logic busy_q;
  logic [PosW-1:0] offset_q;
  logic [NodeIdxW:0] count_q;
  logic done_q;
  logic node_we_q;
  logic [NodeIdxW-1:0] node_addr_q;
  node_t node_q;

  logic [PosW-1:0] code_size;
  logic [LevelSlots-1:0] pick_rate0;
  logic [LevelSlots-1:0] pick_rate1;
  logic [LevelSlots-1:0] pick_rep;
  logic [NumLevels-1:0] pick_spc;
  logic [NumLevels-1:0] terminal;
  logic [3:0] level;
  node_class_e node_class;
  logic [PosW-1:0] node_end;
  logic [1:0] checkpoint;
  logic last_node;

  assign code_size = PosW'(1) << n_log2_i;

  // Match the leaf patterns of every node, from the leaves up
  for (genvar lvl = 0; lvl < NumLevels; lvl++) begin : g_level
    localparam int unsigned Nodes = MaxN >> lvl;
    logic [Nodes-1:0] rate0;
    logic [Nodes-1:0] rate1;
    logic [Nodes-1:0] rep;
    logic [Nodes-1:0] spc;

    if (lvl == 0) begin : g_leaves
      assign rate0 = ~info_mask_i;
      assign rate1 = info_mask_i;
      assign rep   = info_mask_i;
      assign spc   = ~info_mask_i;
    end else begin : g_parents
      always_comb begin
        for (int unsigned node = 0; node < Nodes; node++) begin
          rate0[node] = g_level[lvl-1].rate0[2*node] && g_level[lvl-1].rate0[2*node+1];
        end
      end

      if (lvl <= FastMaxLevel) begin : g_fast
        always_comb begin
          for (int unsigned node = 0; node < Nodes; node++) begin
            rate1[node] = g_level[lvl-1].rate1[2*node] && g_level[lvl-1].rate1[2*node+1];
            rep[node]   = g_level[lvl-1].rate0[2*node] && g_level[lvl-1].rep[2*node+1];
            spc[node]   = g_level[lvl-1].spc[2*node] && g_level[lvl-1].rate1[2*node+1];
          end
        end
      end else begin : g_slow
        assign rate1 = '0;
        assign rep   = '0;
        assign spc   = '0;
      end
    end

    // Select the node that starts at the current offset
    logic aligned;
    logic in_code;

    if (lvl < LogMaxN) begin : g_select
      logic [LogMaxN-lvl-1:0] node_index;

      assign node_index = offset_q[LogMaxN-1:lvl];
      assign pick_rate0[lvl] = rate0[node_index];
      assign pick_rate1[lvl] = rate1[node_index];
      assign pick_rep[lvl] = rep[node_index];
      assign pick_spc[lvl] = (lvl >= 2) && spc[node_index];
    end else begin : g_root
      assign pick_rate0[lvl] = rate0[0];
      assign pick_rate1[lvl] = rate1[0];
      assign pick_rep[lvl]   = rep[0];
      assign pick_spc[lvl]   = spc[0];
    end
    assign aligned = (offset_q & ((PosW'(1) << lvl) - PosW'(1))) == '0;
    if (lvl == 0) begin : g_leaf_level
      assign in_code = 1'b1;
    end else begin : g_node_level
      assign in_code = 4'(lvl) <= n_log2_i;
    end
    assign terminal[lvl] = aligned && in_code
        && (lvl == 0 || pick_rate0[lvl] || pick_rate1[lvl] || pick_rep[lvl] || pick_spc[lvl]);
  end

  // Levels above 9 match nothing
  assign pick_rate0[LevelSlots-1:NumLevels] = '0;
  assign pick_rate1[LevelSlots-1:NumLevels] = '0;
  assign pick_rep[LevelSlots-1:NumLevels]   = '0;

  // Take the largest terminal node at the offset. Its ancestors are all generic, because
  // the walk has already split every node that starts before the offset.
  always_comb begin
    level = '0;
    for (int unsigned lvl = 1; lvl < NumLevels; lvl++) begin
      if (terminal[lvl]) begin
        level = 4'(lvl);
      end
    end
  end

  always_comb begin
    if (pick_rate0[level]) begin
      node_class = NODE_RATE0;
    end else if (level == '0) begin
      node_class = NODE_LEAF;
    end else if (pick_rate1[level]) begin
      node_class = NODE_RATE1;
    end else if (pick_rep[level]) begin
      node_class = NODE_REP;
    end else begin
      node_class = NODE_SPC;
    end
  end

  // Mark the node that reaches leaf cN/4, the later mark when it reaches two
  assign node_end = offset_q + (PosW'(1) << level);

  always_comb begin
    checkpoint = '0;
    for (int unsigned mark = 1; mark <= NumCheckpoints; mark++) begin
      logic [PosW+1:0] boundary;
      boundary = (PosW + 2)'(code_size) * (PosW + 2)'(mark) >> 2;
      if ((PosW + 2)'(offset_q) < boundary && boundary <= (PosW + 2)'(node_end)) begin
        checkpoint = 2'(mark);
      end
    end
  end

  // Walk the leaves, one node a cycle
  assign last_node = node_end >= code_size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      offset_q <= '0;
      count_q  <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= busy_q && !start_i && last_node;
      if (start_i) begin
        busy_q   <= 1'b1;
        offset_q <= '0;
        count_q  <= '0;
      end else if (busy_q) begin
        offset_q <= node_end;
        count_q  <= count_q + 1'b1;
        if (last_node) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Register the write, which is the last node when done_o is high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_we_q <= 1'b0;
      node_addr_q <= '0;
      node_q <= '0;
    end else begin
      node_we_q <= busy_q && !start_i;
      node_addr_q <= count_q[NodeIdxW-1:0];
      node_q <= '{cls: node_class, level: level, chk: checkpoint};
    end
  end

  assign node_we_o = node_we_q;
  assign node_addr_o = node_addr_q;
  assign node_o = node_q;
  assign done_o = done_q;
  assign num_nodes_o = count_q;

  `CB_ASSERT(ExactCover, busy_q && last_node |-> node_end == code_size)
  `CB_ASSERT(CountInRange, busy_q |-> count_q < (NodeIdxW + 1)'(MaxNodes))
  `CB_ASSERT(NoStartWhileBusy, start_i |-> !busy_q)
  `CB_ASSERT(CodeSizeInRange, busy_q |-> n_log2_i >= 4'd5 && n_log2_i <= 4'(LogMaxN))
  `CB_ASSERT_KNOWN(NodeWriteKnown, node_we_o)
  `CB_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
