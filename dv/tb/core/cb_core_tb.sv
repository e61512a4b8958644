// Decoder core testbench

module cb_core_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import cb_pkg::*;

  localparam int unsigned MaxLatency = 3;
  localparam int unsigned PairFields = 64;
  localparam int unsigned StallLimit = 200000;

  typedef enum int {
    CMD_BANK = 0,
    CMD_SLOT = 1,
    CMD_SNAP = 2,
    CMD_PAIR = 3,
    CMD_WAIT = 4
  } command_e;

  import "DPI-C" function int cbm_tb_open(input string path);
  import "DPI-C" function int cbm_tb_kind(input int index);
  import "DPI-C" function int cbm_tb_target(input int index);
  import "DPI-C" function int cbm_tb_serial(input int bank);
  import "DPI-C" function void cbm_tb_apply(input int index);
  import "DPI-C" function void cbm_tb_pair(input int index, output int fields[PairFields]);
  import "DPI-C" function void cbm_tb_llr_beat(input int slot, input int unit, input int beat,
                                               output int words[4]);
  import "DPI-C" function void cbm_tb_tbl_row(input int bank, input int row, output int words[4]);
  import "DPI-C" function int cbm_tb_check(input int number, input int status,
                                           input int rnti_index, input int rnti_value,
                                           input int metric, input int set, input int generation,
                                           input int cycles, input int payload[5]);
  import "DPI-C" function int cbm_tb_summary(input int budget);

  logic clk;
  logic rst_n;

  // Core ports
  logic                                 pair_valid;
  logic                                 pair_ready;
  pair_desc_t                           pair;
  logic                                 gather_req;
  logic                                 gather_gnt;
  logic                                 gather_slot;
  logic [UnitW-1:0]                     gather_unit;
  logic [2:0]                           gather_beat;
  logic                                 gather_rvalid;
  logic [LlrBeatW-1:0]                  gather_rdata;
  logic                                 gather_done;
  logic                                 gather_done_slot;
  logic                                 tbl_req;
  logic                                 tbl_gnt;
  logic [BankIdxW-1:0]                  tbl_bank;
  logic [ImageRowW-1:0]                 tbl_row;
  logic                                 tbl_rvalid;
  logic [LlrBeatW-1:0]                  tbl_rdata;
  logic [NumBanks-1:0][LoadSerialW-1:0] bank_serial;
  logic                                 result_valid;
  logic                                 result_ready;
  logic [3:0]                           result_rob_idx;
  core_result_t                         result;
  logic                                 release_valid;
  tbl_snapshot_t                        release_snap;
  logic                                 busy;

  cb_core dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pair_valid_i      (pair_valid),
      .pair_ready_o      (pair_ready),
      .pair_i            (pair),
      .gather_req_o      (gather_req),
      .gather_gnt_i      (gather_gnt),
      .gather_slot_o     (gather_slot),
      .gather_unit_o     (gather_unit),
      .gather_beat_o     (gather_beat),
      .gather_rvalid_i   (gather_rvalid),
      .gather_rdata_i    (gather_rdata),
      .gather_done_o     (gather_done),
      .gather_done_slot_o(gather_done_slot),
      .tbl_req_o         (tbl_req),
      .tbl_gnt_i         (tbl_gnt),
      .tbl_bank_o        (tbl_bank),
      .tbl_row_o         (tbl_row),
      .tbl_rvalid_i      (tbl_rvalid),
      .tbl_rdata_i       (tbl_rdata),
      .bank_serial_i     (bank_serial),
      .result_valid_o    (result_valid),
      .result_ready_i    (result_ready),
      .result_rob_idx_o  (result_rob_idx),
      .result_o          (result),
      .release_valid_o   (release_valid),
      .release_snap_o    (release_snap),
      .busy_o            (busy)
  );

  // Settings from plusargs
  string cases_path;
  int gather_latency = 2;
  int table_latency = 3;
  int grant_percent = 70;
  int ready_percent = 80;
  int budget = 1500;

  // Scoreboard state
  int inflight[$];
  int released[$];
  tbl_snapshot_t snapshots[int];
  int pending_gathers[2];
  int failures = 0;
  int results = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int table_copies = 0;

  // 384 MHz clock
  initial begin
    clk = 1'b0;
    forever #1.302 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Random grants and result backpressure
  always @(negedge clk) begin
    gather_gnt   <= ($urandom_range(99) < grant_percent);
    tbl_gnt      <= ($urandom_range(99) < grant_percent);
    result_ready <= ($urandom_range(99) < ready_percent);
  end

  // LLR buffer read port with a fixed latency
  logic [MaxLatency:0]              gather_pipe_valid;
  logic [MaxLatency:0][LlrBeatW-1:0] gather_pipe_data;

  always @(posedge clk or negedge rst_n) begin
    int words[4];
    if (!rst_n) begin
      gather_pipe_valid <= '0;
      gather_pipe_data  <= '0;
    end else begin
      gather_pipe_valid[MaxLatency:1] <= gather_pipe_valid[MaxLatency-1:0];
      gather_pipe_data[MaxLatency:1]  <= gather_pipe_data[MaxLatency-1:0];
      gather_pipe_valid[0]            <= gather_req && gather_gnt;
      if (gather_req && gather_gnt) begin
        if (gather_beat > 3'd6) begin
          $error("gather of beat %0d", gather_beat);
          failures++;
        end
        cbm_tb_llr_beat(int'(gather_slot), int'(gather_unit), int'(gather_beat), words);
        gather_pipe_data[0] <= {words[3], words[2], words[1], words[0]};
      end
    end
  end

  assign gather_rvalid = gather_pipe_valid[gather_latency-1];
  assign gather_rdata  = gather_pipe_valid[gather_latency-1] ? gather_pipe_data[gather_latency-1] : 'x;

  // Table store read port with a fixed latency
  logic [MaxLatency:0]              tbl_pipe_valid;
  logic [MaxLatency:0][LlrBeatW-1:0] tbl_pipe_data;

  always @(posedge clk or negedge rst_n) begin
    int words[4];
    if (!rst_n) begin
      tbl_pipe_valid <= '0;
      tbl_pipe_data  <= '0;
    end else begin
      tbl_pipe_valid[MaxLatency:1] <= tbl_pipe_valid[MaxLatency-1:0];
      tbl_pipe_data[MaxLatency:1]  <= tbl_pipe_data[MaxLatency-1:0];
      tbl_pipe_valid[0]            <= tbl_req && tbl_gnt;
      if (tbl_req && tbl_gnt) begin
        if (tbl_row == '0) table_copies++;
        if (int'(tbl_bank) >= NumBanks) begin
          $error("table read of bank %0d", tbl_bank);
          failures++;
        end
        cbm_tb_tbl_row(int'(tbl_bank), int'(tbl_row), words);
        tbl_pipe_data[0] <= {words[3], words[2], words[1], words[0]};
      end
    end
  end

  assign tbl_rvalid = tbl_pipe_valid[table_latency-1];
  assign tbl_rdata  = tbl_pipe_valid[table_latency-1] ? tbl_pipe_data[table_latency-1] : 'x;

  // Check results, releases and gather completions
  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      int number;
      int payload[5];
      logic [159:0] padded;
      if (inflight.size() == 0) begin
        $error("result with no pair in the core");
        failures++;
      end else begin
        number = inflight.pop_front();
        if (result_rob_idx != 4'(number)) begin
          $error("pair %0d: reorder index %0d, expected %0d", number, result_rob_idx, 4'(number));
          failures++;
        end
        padded = {20'b0, result.payload};
        for (int w = 0; w < 5; w++) payload[w] = padded[32*w+:32];
        failures += cbm_tb_check(number, int'(result.status), int'(result.rnti_idx),
                                 int'(result.rnti_value), int'(result.metric), int'(result.set),
                                 int'(result.generation), int'(result.cycles), payload);
        results++;
        last_progress <= cycle;
      end
    end

    if (rst_n && release_valid) begin
      if (released.size() == 0) begin
        $error("snapshot release with no pair in the core");
        failures++;
      end else begin
        int number;
        number = released.pop_front();
        if (release_snap != snapshots[number]) begin
          $error("pair %0d: released snapshot differs from the dispatched one", number);
          failures++;
        end
        snapshots.delete(number);
      end
    end

    if (rst_n && gather_done) begin
      if (pending_gathers[gather_done_slot] == 0) begin
        $error("gather done on slot %0d with no pair gathering", gather_done_slot);
        failures++;
      end else begin
        pending_gathers[gather_done_slot]--;
      end
    end
  end

  // Fill a pair descriptor from the sequence
  function automatic pair_desc_t make_pair(input int fields[PairFields], output int number);
    pair_desc_t desc;
    int f;
    desc = '0;
    number = fields[0];
    desc.job_tag = JobTagW'(fields[1]);
    desc.pair_num = PairIdxW'(number);
    desc.cand_idx = CandIdxW'(fields[2]);
    desc.size_idx = 2'(fields[3]);
    desc.list_size = list_e'(fields[4]);
    desc.pbch = fields[5][0];
    desc.a_len = 8'(fields[6]);
    desc.al_log2 = 3'(fields[7]);
    desc.first_unit = UnitW'(fields[8]);
    desc.slot = fields[9][0];
    desc.rnti_count = 4'(fields[10]);
    for (int r = 0; r < MaxRntis; r++) desc.rnti[r] = RntiW'(fields[11+r]);
    desc.force_set = fields[19][0];
    desc.forced_set = SetIdxW'(fields[20]);
    desc.last_pair = 1'b0;
    desc.rob_idx = 4'(number);
    desc.snap.generation = GenerationW'(fields[21]);
    desc.snap.set_valid = NumSets'(fields[22]);
    f = 23;
    for (int s = 0; s < NumSets; s++) desc.snap.set_bank[s] = BankIdxW'(fields[f+s]);
    f += NumSets;
    for (int b = 0; b < NumBoundaries; b++) desc.snap.boundary[b] = BoundaryW'(fields[f+b]);
    return desc;
  endfunction

  task automatic wait_idle();
    while (inflight.size() != 0) @(posedge clk);
  endtask

  // Drive the sequence
  initial begin
    int commands;
    int fields[PairFields];
    int number;
    int code;

    if (!$value$plusargs("cases=%s", cases_path)) $fatal(1, "no +cases=FILE given");
    void'($value$plusargs("gather_latency=%d", gather_latency));
    void'($value$plusargs("table_latency=%d", table_latency));
    void'($value$plusargs("grant_percent=%d", grant_percent));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("budget=%d", budget));
    if (gather_latency < 1 || gather_latency > MaxLatency || table_latency < 1 ||
        table_latency > MaxLatency)
      $fatal(1, "read latencies must be 1 to %0d", MaxLatency);
    $display("cb_core_tb: gather latency %0d, table latency %0d, grant %0d%%, ready %0d%%",
             gather_latency, table_latency, grant_percent, ready_percent);

    commands = cbm_tb_open(cases_path);
    if (commands <= 0) $fatal(1, "no commands in %s", cases_path);

    pair_valid = 1'b0;
    pair = '0;
    bank_serial = '0;
    pending_gathers[0] = 0;
    pending_gathers[1] = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int index = 0; index < commands; index++) begin
      code = cbm_tb_kind(index);
      case (code)
        CMD_BANK: begin
          // Rewrite a bank only while no pair can hold it
          wait_idle();
          @(negedge clk);
          cbm_tb_apply(index);
          bank_serial[cbm_tb_target(index)] = LoadSerialW'(cbm_tb_serial(cbm_tb_target(index)));
        end
        CMD_SLOT: begin
          while (pending_gathers[cbm_tb_target(index)] != 0) @(posedge clk);
          @(negedge clk);
          cbm_tb_apply(index);
        end
        CMD_PAIR: begin
          cbm_tb_pair(index, fields);
          @(negedge clk);
          pair = make_pair(fields, number);
          pair_valid = 1'b1;
          do @(posedge clk); while (!pair_ready);
          inflight.push_back(number);
          released.push_back(number);
          snapshots[number] = pair.snap;
          pending_gathers[pair.slot]++;
          last_progress = cycle;
          @(negedge clk);
          pair_valid = 1'b0;
        end
        CMD_WAIT: wait_idle();
        default: ;
      endcase
    end
    wait_idle();
    repeat (20) @(posedge clk);

    if (released.size() != 0) begin
      $error("%0d snapshots never released", released.size());
      failures++;
    end
    if (pending_gathers[0] != 0 || pending_gathers[1] != 0) begin
      $error("gathers never completed");
      failures++;
    end
    failures += cbm_tb_summary(budget);
    $display("cb_core_tb: %0d results, %0d table copies, %0d cycles", results, table_copies, cycle);
    if (failures != 0) $fatal(1, "cb_core_tb: FAILED");
    $display("cb_core_tb: PASSED");
    $finish;
  end

  // Stop a hung core
  always @(posedge clk) begin
    if (rst_n && inflight.size() != 0 && cycle - last_progress > StallLimit) begin
      $fatal(1, "no result for %0d cycles with %0d pairs in the core", StallLimit, inflight.size());
    end
  end

endmodule
