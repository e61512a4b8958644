// PE array table copy

`include "cb_assert.svh"

module cb_pe_tcopy
  import cb_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        active_half_i,
    input  logic                                        we_i,
    input  logic [     ImageRowW-1:0]                   row_i,
    input  logic [      AxiDataW-1:0]                   data_i,
    input  logic [               3:0]                   level_i,
    output logic                                        mode3_o,
    output logic [               7:0][MetricEntryW-1:0] metric_tbl_o,
    output logic [NumCheckpoints-1:0][     MetricW-1:0] term_thr_o,
    output logic [       FTableW-1:0]                   f_tbl_o,
    output logic [       GTableW-1:0]                   g_tbl_o
);

  localparam int unsigned RowW = AxiDataW;
  localparam int unsigned StageTableW = FTableW + GTableW;
  localparam int unsigned RowsPerStage = StageBlockW / RowW;
  localparam int unsigned FirstStageRow = 2;
  localparam int unsigned HeaderW = 8 * MetricEntryW + NumCheckpoints * MetricW;
  localparam int unsigned LastPartW = StageTableW - (RowsPerStage - 1) * RowW;

  logic [            1:0]                  mode3_q;
  logic [            1:0][    HeaderW-1:0] header_q;

  logic                                    idle_half;
  logic [  NumStages-1:0][StageTableW-1:0] active_stages;
  logic [    HeaderW-1:0]                  active_header;
  logic [StageTableW-1:0]                  stage_table;

  assign idle_half = ~active_half_i;

  // Store the used fields of each beat in the idle half. Thresholds and
  // reserved bits are dropped because nothing downstream reads them.
  always_ff @(posedge clk_i) begin
    if (we_i && (row_i == ImageRowW'(0))) begin
      mode3_q[idle_half] <= data_i[0];
    end
    if (we_i && (row_i == ImageRowW'(1))) begin
      header_q[idle_half] <= data_i[HeaderW-1:0];
    end
  end

  for (genvar stage = 0; stage < NumStages; stage++) begin : g_stage
    localparam int unsigned FirstRow = FirstStageRow + RowsPerStage * stage;
    localparam int unsigned LastPart = RowsPerStage - 1;

    logic [1:0][StageTableW-1:0] table_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned part = 0; part < LastPart; part++) begin
        if (we_i && (row_i == ImageRowW'(FirstRow + part))) begin
          table_q[idle_half][part*RowW+:RowW] <= data_i;
        end
      end
      if (we_i && (row_i == ImageRowW'(FirstRow + LastPart))) begin
        table_q[idle_half][LastPart*RowW+:LastPartW] <= data_i[LastPartW-1:0];
      end
    end

    assign active_stages[stage] = table_q[active_half_i];
  end

  // Select the active half
  assign active_header = header_q[active_half_i];
  assign mode3_o = mode3_q[active_half_i];

  for (genvar entry = 0; entry < 8; entry++) begin : g_metric
    assign metric_tbl_o[entry] = active_header[entry*MetricEntryW+:MetricEntryW];
  end

  for (genvar chk = 0; chk < NumCheckpoints; chk++) begin : g_thr
    assign term_thr_o[chk] = active_header[8*MetricEntryW+chk*MetricW+:MetricW];
  end

  // Pick the stage that produces the operation's level
  always_comb begin
    stage_table = '0;
    for (int unsigned stage = 0; stage < NumStages; stage++) begin
      stage_table |= active_stages[stage] & {StageTableW{level_i == 4'(stage)}};
    end
  end

  assign f_tbl_o = stage_table[FTableW-1:0];
  assign g_tbl_o = stage_table[StageTableW-1:FTableW];

  `CB_ASSERT(RowInRange, we_i |-> (row_i < ImageRowW'(TableCopyRows)))
  `CB_ASSERT_KNOWN(WriteEnableKnown, we_i)
  `CB_ASSERT_INIT(StageLayoutValid, (RowsPerStage * RowW == StageBlockW) && (LastPartW <= RowW))

endmodule
