// PE array table copy

`include "cb_assert.svh"

module cb_pe_tcopy
  import cb_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             swap_i,
    input  logic                             we_i,
    input  logic        [     ImageRowW-1:0] row_i,
    input  logic        [      AxiDataW-1:0] data_i,
    input  logic        [        DepthW-1:0] depth_i,
    output logic                             mode3_o,
    output metric_tbl_t [     NumDepths-1:0] metric_tbl_o,
    output term_thr_t   [NumCodeClasses-1:0] term_thr_o,
    output logic        [       FTableW-1:0] f_tbl_o,
    output logic        [       GTableW-1:0] g_tbl_o
);

  localparam int unsigned RowW = AxiDataW;
  localparam int unsigned DepthTableW = FTableW + GTableW;
  localparam int unsigned RowsPerDepth = DepthBlockW / RowW;
  localparam int unsigned LastPartW = DepthTableW - (RowsPerDepth - 1) * RowW;
  localparam int unsigned ThresholdSetW = NumCheckpoints * MetricW;
  localparam int unsigned TailUsedW = TailThresholdBase + NumCodeClasses * ThresholdSetW;
  localparam int unsigned TailRows = (TailUsedW + RowW - 1) / RowW;
  localparam int unsigned TailLastW = TailUsedW - (TailRows - 1) * RowW;
  localparam logic [MagW-1:0] Mode3Max = MagW'(3);

  logic                                    mode3_active_q;
  logic                                    mode3_idle_q;
  logic                                    mode3_idle_next;
  logic [  TailUsedW-1:0]                  tail_active_q;
  logic [  TailUsedW-1:0]                  tail_idle_q;
  logic [  TailUsedW-1:0]                  tail_idle_next;
  logic [  NumDepths-1:0][DepthTableW-1:0] active_depths;
  logic [DepthTableW-1:0]                  depth_table;
  logic [DepthTableW-1:0]                  depth_clamped;

  // Store the used fields of each beat in the idle half. Beat 1, the quantizer
  // thresholds and the reserved bits are dropped because nothing here reads them.
  always_comb begin
    mode3_idle_next = mode3_idle_q;
    tail_idle_next  = tail_idle_q;
    if (we_i && (row_i == ImageRowW'(0))) begin
      mode3_idle_next = data_i[0];
    end
    for (int unsigned part = 0; part < TailRows - 1; part++) begin
      if (we_i && (row_i == ImageRowW'(TailFirstRow + part))) begin
        tail_idle_next[part*RowW+:RowW] = data_i;
      end
    end
    if (we_i && (row_i == ImageRowW'(TailFirstRow + TailRows - 1))) begin
      tail_idle_next[(TailRows-1)*RowW+:TailLastW] = data_i[TailLastW-1:0];
    end
  end

  // Exchange the halves in place on a swap, so that the outputs come straight from
  // registers with no half select in front of the PE lanes. A write in the swap
  // cycle still lands in the half that becomes active.
  always_ff @(posedge clk_i) begin
    if (swap_i) begin
      mode3_active_q <= mode3_idle_next;
      mode3_idle_q   <= mode3_active_q;
      tail_active_q  <= tail_idle_next;
      tail_idle_q    <= tail_active_q;
    end else begin
      mode3_idle_q <= mode3_idle_next;
      tail_idle_q  <= tail_idle_next;
    end
  end

  for (genvar depth = 0; depth < NumDepths; depth++) begin : g_depth
    localparam int unsigned FirstRow = FirstDepthRow + RowsPerDepth * depth;
    localparam int unsigned LastPart = RowsPerDepth - 1;

    logic [DepthTableW-1:0] table_active_q;
    logic [DepthTableW-1:0] table_idle_q;
    logic [DepthTableW-1:0] table_idle_next;

    always_comb begin
      table_idle_next = table_idle_q;
      for (int unsigned part = 0; part < LastPart; part++) begin
        if (we_i && (row_i == ImageRowW'(FirstRow + part))) begin
          table_idle_next[part*RowW+:RowW] = data_i;
        end
      end
      if (we_i && (row_i == ImageRowW'(FirstRow + LastPart))) begin
        table_idle_next[LastPart*RowW+:LastPartW] = data_i[LastPartW-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (swap_i) begin
        table_active_q <= table_idle_next;
        table_idle_q   <= table_active_q;
      end else begin
        table_idle_q <= table_idle_next;
      end
    end

    assign active_depths[depth] = table_active_q;
  end

  assign mode3_o = mode3_active_q;

  for (genvar depth = 0; depth < NumDepths; depth++) begin : g_metric
    assign metric_tbl_o[depth] = tail_active_q[depth*MetricTableW+:MetricTableW];
  end

  for (genvar cls = 0; cls < NumCodeClasses; cls++) begin : g_thr
    assign term_thr_o[cls] = tail_active_q[TailThresholdBase+cls*ThresholdSetW+:ThresholdSetW];
  end

  // Pick the tables of the operation's depth, counted from 1 at the channel
  always_comb begin
    depth_table = '0;
    for (int unsigned depth = 0; depth < NumDepths; depth++) begin
      depth_table |= active_depths[depth] & {DepthTableW{depth_i == DepthW'(depth + 1)}};
    end
  end

  // Clamp the f and g magnitudes to 3 in 3-bit mode. The clamp sits here, on the table
  // side of the LUTs, to keep it off the index path through the lanes.
  always_comb begin
    depth_clamped = depth_table;
    for (int unsigned entry = 0; entry < FTableW / MagW; entry++) begin
      if (mode3_active_q && (depth_table[entry*MagW+:MagW] > Mode3Max)) begin
        depth_clamped[entry*MagW+:MagW] = Mode3Max;
      end
    end
    for (int unsigned entry = 0; entry < GTableW / IndexW; entry++) begin
      if (mode3_active_q && (depth_table[FTableW+entry*IndexW+:MagW] > Mode3Max)) begin
        depth_clamped[FTableW+entry*IndexW+:MagW] = Mode3Max;
      end
    end
  end

  assign f_tbl_o = depth_clamped[FTableW-1:0];
  assign g_tbl_o = depth_clamped[DepthTableW-1:FTableW];

  `CB_ASSERT(RowInRange, we_i |-> (row_i < ImageRowW'(TableCopyRows)))
  `CB_ASSERT_KNOWN(WriteEnableKnown, we_i)
  `CB_ASSERT_INIT(DepthLayoutValid, (RowsPerDepth * RowW == DepthBlockW) && (LastPartW <= RowW))
  `CB_ASSERT_INIT(
      TailLayoutValid,
      (TailThresholdBase == NumDepths * MetricTableW) && (TailUsedW <= TailBlockW) && (FirstDepthRow + NumDepths * RowsPerDepth == TailFirstRow) && (TailFirstRow + TailBlockW / RowW == TableCopyRows))

endmodule
