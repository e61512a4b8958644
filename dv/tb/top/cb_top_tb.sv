// Top-level testbench

module cb_top_tb #(
  parameter int unsigned NUM_CORES = 1,
  parameter int unsigned SLOT_UNITS = 64,
  parameter int unsigned ROB_ENTRIES = 4
);

  // Register offsets
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegErrDetail = 16'h0018;
  localparam logic [15:0] RegDoorbell = 16'h0020;
  localparam logic [15:0] RegJobStatus = 16'h0024;
  localparam logic [15:0] RegJobsDone = 16'h0028;
  localparam logic [15:0] RegRingBaseLo = 16'h0030;
  localparam logic [15:0] RegRingBaseHi = 16'h0034;
  localparam logic [15:0] RegRingSize = 16'h0038;
  localparam logic [15:0] RegRingRd = 16'h003C;
  localparam logic [15:0] RegRingWr = 16'h0040;
  localparam logic [15:0] RegRingThresh = 16'h0044;
  localparam logic [15:0] RegTblAddrLo = 16'h0050;
  localparam logic [15:0] RegTblAddrHi = 16'h0054;
  localparam logic [15:0] RegTblLoad = 16'h0058;
  localparam logic [15:0] RegTblStatus = 16'h005C;
  localparam logic [15:0] RegTblCommit = 16'h0060;
  localparam logic [15:0] RegTblGen = 16'h0064;
  localparam logic [15:0] RegTblLoaded = 16'h0068;
  localparam logic [15:0] RegSetMap = 16'h0070;
  localparam logic [15:0] RegBoundaryShadow = 16'h0080;
  localparam logic [15:0] RegBoundary = 16'h00C0;
  localparam logic [15:0] RegCoreOnline = 16'h0100;
  localparam logic [15:0] RegCoreStatus = 16'h0104;
  localparam logic [15:0] RegAbort = 16'h0108;
  localparam logic [15:0] RegOwedClear = 16'h010C;
  localparam logic [15:0] RegStaging = 16'h1000;
  localparam logic [15:0] RegCand = 16'h1400;
  localparam logic [15:0] RegCodeword = 16'h1800;
  localparam logic [15:0] RegCodewordEnd = 16'h1C00;

  // Longest time a core may stay busy after its last pair ended, from the interface specification
  localparam int unsigned CoreFinishBound = 1000;

  // Interrupt and error bits
  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqRingThresh = 1;
  localparam int unsigned IrqDoorbellRefused = 2;
  localparam int unsigned IrqInputError = 3;
  localparam int unsigned IrqTableLoaded = 4;
  localparam int unsigned IrqTableError = 5;
  localparam int unsigned IrqWriteError = 6;
  localparam int unsigned IrqAborted = 7;
  localparam int unsigned IrqRingStall = 8;
  localparam int unsigned ErrOverflow = 0;
  localparam int unsigned ErrPartialUnit = 1;
  localparam int unsigned ErrOrphan = 2;
  localparam int unsigned ErrTableRead = 3;
  localparam int unsigned ErrTableCrc = 4;
  localparam int unsigned ErrRefusedFull = 5;
  localparam int unsigned ErrRefusedHeader = 6;
  localparam int unsigned ErrWriteResp = 7;
  localparam int unsigned ErrRefusedStaging = 8;
  localparam int unsigned ErrRefusedTag = 9;
  localparam int unsigned ErrRefusedOwed = 10;
  localparam int unsigned ErrRefusedRing = 11;
  localparam int unsigned StatusOwed = 11;

  localparam int Okay = 0;
  localparam int SlvErr = 2;
  localparam int Aborted = -1;

  localparam int unsigned StatusOk = 0;
  localparam int unsigned StatusCrcFail = 1;
  localparam int unsigned StatusEarlyTerm = 2;
  localparam int unsigned StatusInvalid = 3;
  localparam int unsigned StatusNoTable = 4;
  localparam int unsigned StatusAborted = 5;
  localparam int unsigned StatusSkipped = 6;

  // Largest decoder cycle count of a pair, the full-decode target
  localparam int unsigned DecodeBudget = 1500;

  localparam real ClockPeriodNs = 2.604;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function void tb_mem_clear();
  import "DPI-C" function void tb_mem_read(input longint addr, output bit [127:0] data);
  import "DPI-C" function int tb_frames_load(input string path);
  import "DPI-C" function int tb_frame_find(input int pbch, input int a_len, input int level,
                                            input int snr_class, input int nth);
  import "DPI-C" function int tb_frame_count();
  import "DPI-C" function int tb_frame_level(input int index);
  import "DPI-C" function int tb_frame_a_len(input int index);
  import "DPI-C" function int tb_frame_pbch(input int index);
  import "DPI-C" function int tb_frame_rnti(input int index);
  import "DPI-C" function int tb_image_load(input string path);
  import "DPI-C" function int tb_image_corrupt(input int id, input int bit_index);
  import "DPI-C" function int tb_image_crc_ok(input int id);
  import "DPI-C" function void tb_image_place(input int id, input longint addr);
  import "DPI-C" function void tb_fill_new(input int id, input int units, input int pattern,
                                           input int scale);
  import "DPI-C" function int tb_fill_frame(input int id, input int first_unit, input int frame,
                                            input int scale);
  import "DPI-C" function void tb_fill_set_llr(input int id, input int index, input int value);
  import "DPI-C" function void tb_fill_beat(input int id, input int unit, input int beat,
                                            output bit [127:0] data);
  import "DPI-C" function void tb_fill_received(input int id, input int units);
  import "DPI-C" function void tb_staging_clear();
  import "DPI-C" function void tb_staging_write(input int offset, input int value);
  import "DPI-C" function int tb_staging_pairs();
  import "DPI-C" function int tb_job_post(input int fill);
  import "DPI-C" function int tb_job_pairs(input int job);
  import "DPI-C" function int tb_job_tag(input int job);
  import "DPI-C" function void tb_tbl_reset();
  import "DPI-C" function void tb_tbl_stage(input int set, input int image);
  import "DPI-C" function void tb_tbl_shadow(input int boundary, input int value);
  import "DPI-C" function int tb_tbl_commit(input int mask);
  import "DPI-C" function int tb_tbl_generation();
  import "DPI-C" function int tb_tbl_set_valid();
  import "DPI-C" function int tb_tbl_boundary(input int boundary);
  import "DPI-C" function int tb_expect(input int job, input int pair, input int generation,
                                        output bit [255:0] record);
  import "DPI-C" function void tb_model_reset();
  import "DPI-C" function int tb_id_value();
  import "DPI-C" function int tb_id_value_uci();
  import "DPI-C" function int tb_uci_frames_load(input string path);
  import "DPI-C" function int tb_uci_frame_find(input int a, input int e, input int snr_class,
                                                input int nth);
  import "DPI-C" function int tb_uci_frame_count();
  import "DPI-C" function int tb_fill_uci(input int id, input int first_unit, input int frame,
                                          input int scale);
  import "DPI-C" function void tb_fill_scale(input int id, input int start, input int count,
                                             input int scale);
  import "DPI-C" function int tb_staging_codewords();
  import "DPI-C" function int tb_uci_slots(input int job, input int codeword);
  import "DPI-C" function int tb_uci_segment_count(input int job, input int codeword);
  import "DPI-C" function int tb_expect_uci(input int job, input int codeword,
                                            input int generation0, input int generation1,
                                            input int ended0, input int ended1,
                                            output bit [2047:0] record);
  import "DPI-C" function int tb_uci_codeword_word(input int job, input int codeword,
                                                   input int word);
  import "DPI-C" function int tb_job_fill_units(input int job);

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic peer_rst_n = 1'b1;
  longint unsigned cycle = 0;
  int epoch = 0;
  int unsigned since_release = 0;

  always #(ClockPeriodNs / 2.0) clk = ~clk;

  // Start the synchronized reset high and drop both resets after time zero, so that every
  // register started from random contents sees the falling edge of its asynchronous reset. A
  // synchronizer that starts low gives the units no edge, and the simulator then applies their
  // reset only at their first clock edge, which for a gated core is a cycle later. The netlist
  // has no register of that name.
  initial begin
`ifndef CB_NETLIST_NUM_CORES
    force u_dut.u_reset_sync.sync_q = '1;
    #0.25;
    release u_dut.u_reset_sync.sync_q;
    #0.25;
`else
    #0.5;
`endif
    rst_n = 1'b0;
    peer_rst_n = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stream source
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [127:0] s_axis_tdata = '0;
  logic [7:0] s_axis_tuser = '0;
  logic s_axis_tlast = 1'b0;

  // Register master
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // Host memory
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic irq_o;

  cb_top #(
    .NUM_CORES  (NUM_CORES),
    .SLOT_UNITS (SLOT_UNITS),
    .ROB_ENTRIES(ROB_ENTRIES)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tuser  (s_axis_tuser),
    .s_axis_tlast  (s_axis_tlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .irq_o         (irq_o)
  );

  cb_top_tb_mem u_mem (
    .clk_i  (clk),
    .rst_ni (peer_rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bresp  (m_axi_bresp),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast)
  );

  // Failures and progress
  int unsigned errors = 0;
  string test_name = "";

  // The scoreboard self-test counts the failures it provokes instead of reporting them
  bit capture_failures = 0;
  int unsigned captured = 0;

  function automatic void fail(string message);
    if (capture_failures) begin
      captured++;
      $display("[%0d] %s: provoked: %s", cycle, test_name, message);
      return;
    end
    errors++;
    $error("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic int unsigned failures();
    return errors + u_mem.errors;
  endfunction

  // Watchdog, armed by each test
  longint unsigned watchdog_limit = 0;
  longint unsigned watchdog_start = 0;

  always @(posedge clk) begin
    if (watchdog_limit != 0 && cycle - watchdog_start > watchdog_limit) begin
      fail($sformatf("watchdog: no end after %0d cycles", watchdog_limit));
      $display("top: %s FAIL (watchdog)", test_name);
      $display("top: 0 passed, 1 failed");
      $fatal(1, "watchdog expired");
    end
  end

  task automatic arm_watchdog(longint unsigned limit);
    watchdog_start = cycle;
    watchdog_limit = limit;
  endtask

  // Ports stay quiet in reset and for the two synchronizer cycles after it
  always @(posedge clk) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 1000) since_release <= since_release + 1;
    if (!rst_n || since_release < 2) begin
      if (s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready)
        fail("a ready is high during reset or its synchronizer cycles");
      if (s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid)
        fail("a valid is high during reset or its synchronizer cycles");
      if (m_axi_bready || m_axi_rready) fail("a master ready is high during reset");
    end
  end

  // Register responses hold until taken
  logic bvalid_held = 1'b0;
  logic rvalid_held = 1'b0;
  logic [1:0] bresp_held;
  logic [33:0] r_held;

  always @(posedge clk) begin
    if (rst_n && since_release > 2) begin
      if (bvalid_held && (!s_axil_bvalid || s_axil_bresp != bresp_held))
        fail("register write response changed before it was taken");
      if (rvalid_held && (!s_axil_rvalid || {s_axil_rresp, s_axil_rdata} != r_held))
        fail("register read response changed before it was taken");
    end
    bvalid_held <= rst_n && s_axil_bvalid && !s_axil_bready;
    rvalid_held <= rst_n && s_axil_rvalid && !s_axil_rready;
    bresp_held <= s_axil_bresp;
    r_held <= {s_axil_rresp, s_axil_rdata};
  end

  // Handshake cycles of the register channels
  longint unsigned ar_cycle = 0;
  longint unsigned aw_cycle = 0;
  longint unsigned w_cycle = 0;

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) ar_cycle <= cycle;
    if (s_axil_awvalid && s_axil_awready) aw_cycle <= cycle;
    if (s_axil_wvalid && s_axil_wready) w_cycle <= cycle;
  end

  // RING_RD as the record writer can have seen it. A write of it counts from the cycle after
  // both its address and its data were accepted, so that the host memory checks overwrites
  // against no index that the block could not yet have had.
  bit ring_rd_aw = 0;
  bit ring_rd_w = 0;
  bit ring_rd_update = 0;
  logic [15:0] ring_rd_addr;
  logic [31:0] ring_rd_data;
  logic [3:0] ring_rd_strb;

  always @(posedge clk) begin
    ring_rd_update = 0;
    if (!rst_n) begin
      ring_rd_aw = 0;
      ring_rd_w = 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        ring_rd_aw = 1;
        ring_rd_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        ring_rd_w = 1;
        ring_rd_data = s_axil_wdata;
        ring_rd_strb = s_axil_wstrb;
      end
      if (ring_rd_aw && ring_rd_w) begin
        ring_rd_update = ring_rd_addr == RegRingRd && ring_rd_strb == 4'hF;
        ring_rd_aw = 0;
        ring_rd_w = 0;
      end
    end
  end

  always @(negedge clk) begin
    if (ring_rd_update) begin
      u_mem.writer_read_index += int'($signed(16'(ring_rd_data[15:0]
                                                   - 16'(u_mem.writer_read_index))));
      ring_rd_update = 0;
    end
  end

  // Records written, counted at each write response
  int unsigned records_written = 0;
  int unsigned write_records[$];
  int unsigned burst_log[$];
  int unsigned written_target = 0;
  longint unsigned written_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        write_records.push_back((int'(m_axi_awlen) + 1) / 2);
        burst_log.push_back((int'(m_axi_awlen) + 1) / 2);
      end
      if (m_axi_bvalid && m_axi_bready && write_records.size() != 0) begin
        records_written += write_records.pop_front();
        if (written_target != 0 && records_written >= written_target && written_cycle == 0)
          written_cycle = cycle;
      end
    end
  end

  // Register rules of the release with UCI jobs, taken from ID by the regs test
  bit uci_release = 0;

  // Deadline word of the staged job
  logic [30:0] staged_deadline = '0;

  // Register interface knobs, in percent
  int unsigned axil_stall = 20;
  bit write_lock = 0;
  bit read_lock = 0;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Register write, AW and W in random order; resp is -1 when a reset cut it off
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output int resp);
    int my_epoch;
    int unsigned aw_delay;
    int unsigned w_delay;
    while (write_lock) @(posedge clk);
    write_lock = 1;
    my_epoch = epoch;
    resp = Aborted;
    aw_delay = chance(axil_stall) ? $urandom % 4 : 0;
    w_delay = chance(axil_stall) ? $urandom % 4 : 0;
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        @(negedge clk);
        if (epoch == my_epoch) begin
          s_axil_awvalid = 1'b1;
          s_axil_awaddr = addr;
          do @(posedge clk); while (!s_axil_awready && epoch == my_epoch);
          @(negedge clk);
          s_axil_awvalid = 1'b0;
        end
      end
      begin
        repeat (w_delay) @(negedge clk);
        @(negedge clk);
        if (epoch == my_epoch) begin
          s_axil_wvalid = 1'b1;
          s_axil_wdata = data;
          s_axil_wstrb = strb;
          do @(posedge clk); while (!s_axil_wready && epoch == my_epoch);
          @(negedge clk);
          s_axil_wvalid = 1'b0;
        end
      end
    join
    while (epoch == my_epoch) begin
      s_axil_bready = !chance(axil_stall);
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready && epoch == my_epoch) begin
        resp = int'(s_axil_bresp);
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
    write_lock = 0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data, output int resp);
    int my_epoch;
    while (read_lock) @(posedge clk);
    read_lock = 1;
    my_epoch = epoch;
    resp = Aborted;
    data = '0;
    if (chance(axil_stall)) repeat ($urandom % 4) @(negedge clk);
    @(negedge clk);
    if (epoch == my_epoch) begin
      s_axil_arvalid = 1'b1;
      s_axil_araddr = addr;
      do @(posedge clk); while (!s_axil_arready && epoch == my_epoch);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
    end
    while (epoch == my_epoch) begin
      s_axil_rready = !chance(axil_stall);
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready && epoch == my_epoch) begin
        resp = int'(s_axil_rresp);
        data = s_axil_rdata;
        if ($isunknown({s_axil_rresp, s_axil_rdata}))
          fail($sformatf("read %h returned unknown bits: response %b data %h", addr,
                         s_axil_rresp, s_axil_rdata));
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
    read_lock = 0;
  endtask

  function automatic bit in_staging(logic [15:0] addr);
    return addr >= RegStaging && addr < RegCodewordEnd;
  endfunction

  // Register write that checks the response and mirrors staging words
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input int expected = Okay, input logic [3:0] strb = 4'hF);
    int resp;
    axil_write(addr, data, strb, resp);
    if (resp == Aborted) return;
    if (resp != expected)
      fail($sformatf("write %h = %h got response %0d, expected %0d", addr, data, resp, expected));
    if (resp == Okay && in_staging(addr)) tb_staging_write(int'(addr - RegStaging), int'(data));
    if (resp == Okay && addr == RegStaging + 16'h008) staged_deadline = data[30:0];
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input int expected = Okay);
    int resp;
    axil_read(addr, data, resp);
    if (resp != Aborted && resp != expected)
      fail($sformatf("read %h got response %0d, expected %0d", addr, resp, expected));
  endtask

  task automatic reg_check(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1);
    logic [31:0] data;
    int resp;
    axil_read(addr, data, resp);
    if (resp == Aborted) return;
    if (resp != Okay) fail($sformatf("read %h got response %0d", addr, resp));
    else if ((data & mask) != (expected & mask))
      fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, expected, mask));
  endtask

  task automatic poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input int unsigned limit = 200000);
    logic [31:0] data;
    int resp;
    longint unsigned start = cycle;
    forever begin
      axil_read(addr, data, resp);
      if (resp == Okay && (data & mask) == value) return;
      if (cycle - start > limit) begin
        fail($sformatf("register %h never read %h under mask %h (last %h)", addr, value, mask,
                       data));
        return;
      end
      idle_cycles(8);
    end
  endtask

  // Stream source knobs
  int unsigned stream_gap = 20;
  bit stream_busy = 0;
  int unsigned fills_sent = 0;
  int stream_pause_at = -1;
  bit stream_paused = 0;

  // Stream beats taken, and the cycle of the last tlast
  int unsigned stream_beats = 0;
  longint unsigned tlast_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      stream_beats <= stream_beats + 1;
      if (s_axis_tlast) tlast_cycle <= cycle;
    end
  end

  // Send a fill: units whole units, then extra beats; a partial fill ends inside a unit
  task automatic send_fill(input int fill, input int tag, input int units,
                           input int extra_beats = 0, input int partial_beats = 0);
    int my_epoch;
    int total;
    int kept;
    logic [127:0] beat_data;
    while (stream_busy) @(posedge clk);
    stream_busy = 1;
    my_epoch = epoch;
    total = units * 7 + extra_beats + partial_beats;
    kept = units > int'(SLOT_UNITS) ? int'(SLOT_UNITS) : units;
    for (int beat = 0; beat < total && epoch == my_epoch; beat++) begin
      @(negedge clk);

      // Hold the source at a chosen beat until the test lets it go
      if (beat == stream_pause_at) begin
        s_axis_tvalid = 1'b0;
        stream_paused = 1;
        while (stream_paused && epoch == my_epoch) @(negedge clk);
      end
      while (chance(stream_gap) && epoch == my_epoch) begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata = {4{$urandom}};
        @(negedge clk);
      end
      if (epoch != my_epoch) break;
      tb_fill_beat(fill, beat / 7, beat % 7, beat_data);
      s_axis_tvalid = 1'b1;
      s_axis_tdata = beat_data;
      s_axis_tuser = beat == 0 ? 8'(tag) : 8'($urandom);
      s_axis_tlast = (beat == total - 1);
      do @(posedge clk); while (!s_axis_tready && epoch == my_epoch);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    if (epoch == my_epoch) begin
      tb_fill_received(fill, kept);
      fills_sent++;
    end
    stream_busy = 0;
  endtask

  task automatic send_fill_background(input int fill, input int tag, input int units);
    fork
      send_fill(fill, tag, units);
    join_none
    #0;
  endtask

  // Fills and frames
  int next_fill = 0;

  function automatic int new_fill(int units, int pattern = 0, int scale = 16);
    int id = next_fill++;
    tb_fill_new(id, units, pattern, scale);
    return id;
  endfunction

  function automatic int frame(int pbch, int a_len, int level, int snr_class, int nth = 0);
    int index = tb_frame_find(pbch, a_len, level, snr_class, nth);
    if (index < 0) $fatal(1, "no frame pbch %0d A %0d level %0d class %0d #%0d", pbch, a_len,
                          level, snr_class, nth);
    return index;
  endfunction

  function automatic void place(int fill, int first_unit, int frame_index, int scale = 16);
    if (tb_fill_frame(fill, first_unit, frame_index, scale) != 0)
      $fatal(1, "frame %0d does not fit fill %0d at unit %0d", frame_index, fill, first_unit);
  endfunction

  // Job staging
  localparam int unsigned Rntis[8] = '{16'h4601, 16'hFFFF, 16'h0001, 16'h1234, 16'hC0DE,
                                       16'h8000, 16'h00FF, 16'h5A5A};

  class job_desc;
    int tag;
    int fill_tag;
    int list_code = 3;
    int force_set = 0;
    int forced_set = 0;
    logic [31:0] deadline = 0;
    logic [31:0] size_word[4];
    logic [15:0] rnti[$];
    logic [31:0] cand[$];
    int count_override = -1;
    int rnti_count_override = -1;
    bit uci = 0;
    logic [31:0] codeword[$];
    function new(int tag, int fill_tag);
      this.tag = tag;
      this.fill_tag = fill_tag;
      foreach (size_word[s]) size_word[s] = '0;
      foreach (Rntis[r]) rnti.push_back(16'(Rntis[r]));
    endfunction
    function logic [31:0] header0();
      return {uci, 5'd0, 2'(list_code), 8'(fill_tag), 16'(tag)};
    endfunction
    function logic [31:0] header1();
      int count = count_override >= 0 ? count_override : (uci ? codeword.size() / 2 : cand.size());
      int rnti_count = rnti_count_override >= 0 ? rnti_count_override : rnti.size();
      return {4'(forced_set), 3'd0, 1'(force_set), 4'd0, 4'(rnti_count), 7'd0, 9'(count)};
    endfunction
  endclass

  function automatic logic [31:0] size_word(int a_len, bit pbch = 0, bit valid = 1);
    return {valid, 22'd0, pbch, 8'(a_len)};
  endfunction

  function automatic logic [31:0] cand_word(int first_unit, int level, int mask);
    return {12'd0, 4'(mask), 3'd0, 5'(level), 8'(first_unit)};
  endfunction

  // Write a job into the staging window; skip leaves candidate or codeword words unwritten
  task automatic stage(job_desc job, input int skip_cand = -1);
    reg_write(RegStaging + 16'h000, job.header0());
    reg_write(RegStaging + 16'h004, job.header1());
    reg_write(RegStaging + 16'h008, job.deadline);
    if (job.uci) begin
      foreach (job.codeword[w]) begin
        if (w / 2 != skip_cand) reg_write(RegCodeword + 16'(4 * w), job.codeword[w]);
      end
      return;
    end
    for (int s = 0; s < 4; s++) reg_write(RegStaging + 16'h010 + 16'(4 * s), job.size_word[s]);
    foreach (job.rnti[r]) reg_write(RegStaging + 16'h020 + 16'(4 * r), 32'(job.rnti[r]));
    foreach (job.cand[c]) begin
      if (c != skip_cand) reg_write(RegCand + 16'(4 * c), job.cand[c]);
    end
  endtask

  // Scoreboard
  typedef struct {
    int job;
    int pair;
    int tag;
    int gen_low;
    bit gen_exact;
    bit may_end;
  } expect_t;

  expect_t expected[$];

  // Slot count, kind and job of every posted record in write order, for the burst monitor
  int unsigned burst_record_slots[$];
  bit burst_record_uci[$];
  int burst_record_job[$];
  bit burst_watch = 0;
  int unsigned burst_next = 0;
  int unsigned burst_partial = 0;
  int unsigned bursts_checked = 0;

  int unsigned records_checked = 0;
  int unsigned status_count[8];
  int unsigned jobs_accepted = 0;
  int unsigned cycles_max = 0;
  longint unsigned cycles_sum = 0;
  int unsigned cycles_decodes = 0;
  int unsigned generations_seen[int];
  bit gen_exact_default = 1;
  int last_set = -1;
  int unsigned set_changes = 0;
  int skipped_job = -1;
  int unsigned ended_records = 0;
  int unsigned records_posted = 0;
  int unsigned aborted_of_job[int];
  int unsigned skipped_of_job[int];
  int first_ended_pair[int];
  int unsigned aborted_decoding = 0;
  int last_status = -1;
  int last_cycles = 0;

  function automatic string status_name(int status);
    case (status)
      0: return "ok";
      1: return "crc-fail";
      2: return "early-term";
      3: return "invalid";
      4: return "no-table";
      5: return "aborted";
      6: return "skipped";
      default: return $sformatf("code %0d", status);
    endcase
  endfunction

  function automatic void compare_field(string name, logic [255:0] got, logic [255:0] want,
                                        int low, int width, ref int mismatches);
    logic [255:0] mask;
    mask = ((256'd1 << width) - 1) << low;
    if ((got & mask) != (want & mask)) begin
      mismatches++;
      fail($sformatf("  field %s: got %0h, expected %0h", name, (got & mask) >> low,
                     (want & mask) >> low));
    end
  endfunction

  function automatic void check_record(logic [255:0] record, int unsigned index);
    expect_t entry;
    logic [255:0] want;
    int status;
    int generation;
    int status_got;
    int cycles;
    int mismatches = 0;
    bit stopped;
    if (expected.size() == 0) begin
      fail($sformatf("record %0d not expected (tag %h pair %0d)", index, record[15:0],
                     record[23:16]));
      return;
    end
    entry = expected.pop_front();
    status_got = int'(record[35:32]);
    generation = int'(record[95:80]);
    cycles = int'(record[107:96]);
    last_status = status_got;
    last_cycles = cycles;

    // Check the generation against the commits of the test
    if (status_got == StatusInvalid || (entry.may_end && status_got == StatusSkipped)) begin
      if (generation != 0)
        fail($sformatf("%s record with generation %0d", status_name(status_got), generation));
      generation = entry.gen_low;
    end else if (entry.gen_exact && generation != entry.gen_low) begin
      fail($sformatf("record %0d generation %0d, expected %0d", index, generation,
                     entry.gen_low));
      generation = entry.gen_low;
    end else if (generation < entry.gen_low || generation > tb_tbl_generation()) begin
      fail($sformatf("record %0d generation %0d outside %0d..%0d", index, generation,
                     entry.gen_low, tb_tbl_generation()));
      generation = entry.gen_low;
    end
    generations_seen[generation] = 1;

    status = tb_expect(entry.job, entry.pair, generation, want);
    if (status < 0) begin
      fail($sformatf("no model result for job %0d pair %0d", entry.job, entry.pair));
      return;
    end

    // Skipped records close their job
    if (entry.job == skipped_job && status_got != StatusSkipped)
      fail($sformatf("record %0d (job %0d pair %0d) is %s after a skipped record of its job",
                     index, entry.job, entry.pair, status_name(status_got)));
    if (entry.may_end && (status_got == StatusAborted || status_got == StatusSkipped)) begin
      check_ended_record(record, want, status, index, entry);
      return;
    end

    // Compare every field but the cycle count
    compare_field("job tag", record, want, 0, 16, mismatches);
    compare_field("pair", record, want, 16, 8, mismatches);
    compare_field("candidate", record, want, 24, 8, mismatches);
    compare_field("status", record, want, 32, 4, mismatches);
    compare_field("size index", record, want, 36, 2, mismatches);
    compare_field("list size", record, want, 38, 2, mismatches);
    compare_field("set", record, want, 40, 4, mismatches);
    compare_field("rnti index", record, want, 44, 4, mismatches);
    compare_field("rnti value", record, want, 48, 16, mismatches);
    compare_field("metric", record, want, 64, 16, mismatches);
    compare_field("generation", record, want, 80, 16, mismatches);
    compare_field("payload length", record, want, 108, 8, mismatches);
    compare_field("payload", record, want, 116, 140, mismatches);

    // Range-check the cycle count, which is 0 for a stopped pair
    stopped = stop_record(entry.job, entry.pair, generation, want);
    if (status <= StatusEarlyTerm && !stopped) begin
      if (cycles == 0) begin
        fail("decoded record with a cycle count of 0");
        mismatches++;
      end
      if (status != StatusEarlyTerm) begin
        cycles_sum += cycles;
        cycles_decodes++;
        if (cycles > cycles_max) cycles_max = cycles;
      end
    end else if (cycles != 0) begin
      fail($sformatf("undecoded record with a cycle count of %0d", cycles));
      mismatches++;
    end
    if (mismatches != 0)
      fail($sformatf("record %0d (job %0d tag %h pair %0d, model %s at generation %0d) differs",
                     index, entry.job, entry.tag, entry.pair, status_name(status), generation));
    if (status < 8) status_count[status]++;
    if (status <= StatusEarlyTerm) begin
      if (last_set >= 0 && last_set != int'(record[43:40])) set_changes++;
      last_set = int'(record[43:40]);
    end
    records_checked++;
  endfunction

  // Aborted and skipped records: fixed fields, and the pair identity from the model
  function automatic void check_ended_record(logic [255:0] record, logic [255:0] want,
                                             int status, int unsigned index, expect_t entry);
    int status_got = int'(record[35:32]);
    int cycles = int'(record[107:96]);
    logic [255:0] fixed;
    int mismatches = 0;
    compare_field("job tag", record, want, 0, 16, mismatches);
    compare_field("pair", record, want, 16, 8, mismatches);
    compare_field("candidate", record, want, 24, 8, mismatches);
    compare_field("size index", record, want, 36, 2, mismatches);
    compare_field("list size", record, want, 38, 2, mismatches);
    fixed = '0;
    fixed[47:44] = 4'hF;
    if (status_got == StatusAborted) begin
      if (status == StatusInvalid) begin
        fail("aborted record of an invalid pair, which is never dispatched");
        mismatches++;
      end
      compare_field("payload length", record, want, 108, 8, mismatches);
      if (cycles > int'(DecodeBudget)) begin
        fail($sformatf("aborted record with a cycle count of %0d, over %0d", cycles,
                       DecodeBudget));
        mismatches++;
      end
    end else begin
      compare_field("generation", record, fixed, 80, 16, mismatches);
      compare_field("payload length", record, fixed, 108, 8, mismatches);
      if (cycles != 0) begin
        fail($sformatf("skipped record with a cycle count of %0d", cycles));
        mismatches++;
      end
      skipped_job = entry.job;
    end
    compare_field("set", record, fixed, 40, 4, mismatches);
    compare_field("rnti index", record, fixed, 44, 4, mismatches);
    compare_field("rnti value", record, fixed, 48, 16, mismatches);
    compare_field("metric", record, fixed, 64, 16, mismatches);
    compare_field("payload", record, fixed, 116, 140, mismatches);
    if (mismatches != 0)
      fail($sformatf("record %0d (job %0d tag %h pair %0d, %s, model %s) differs", index,
                     entry.job, entry.tag, entry.pair, status_name(status_got),
                     status_name(status)));
    if (status_got == StatusAborted) begin
      aborted_of_job[entry.job]++;
      if (cycles != 0) aborted_decoding++;
    end else begin
      skipped_of_job[entry.job]++;
    end
    if (!first_ended_pair.exists(entry.job)) first_ended_pair[entry.job] = entry.pair;
    status_count[status_got]++;
    ended_records++;
    records_checked++;
  endfunction

  // Records of a job that is about to be aborted may end early
  function automatic void mark_may_end(int job);
    foreach (expected[i]) if (expected[i].job == job) expected[i].may_end = 1;
  endfunction

  // Doorbell: expected records go in first, because the host may see them before the response
  task automatic post(input int fill, output int job, input int expected_resp = Okay,
                      input bit gen_exact = 1);
    int pairs;
    int resp;
    int gen_low;
    pairs = tb_staging_codewords() >= 0 ? tb_staging_codewords() : tb_staging_pairs();
    gen_low = tb_tbl_generation();
    job = tb_job_post(fill);
    for (int p = 0; p < pairs; p++) begin
      expected.push_back('{job: job, pair: p, tag: tb_job_tag(job), gen_low: gen_low,
                           gen_exact: gen_exact && gen_exact_default,
                           may_end: staged_deadline != 0});
      burst_record_uci.push_back(tb_staging_codewords() >= 0);
      burst_record_slots.push_back(tb_staging_codewords() >= 0 ? tb_uci_slots(job, p) : 1);
      burst_record_job.push_back(job);
    end
    axil_write(RegDoorbell, $urandom, 4'hF, resp);
    if (resp == Aborted) return;
    if (resp != expected_resp)
      fail($sformatf("doorbell got response %0d, expected %0d", resp, expected_resp));
    if (resp == Okay) begin
      jobs_accepted++;
      records_posted += pairs;
    end else begin
      for (int p = 0; p < pairs; p++) begin
        void'(expected.pop_back());
        void'(burst_record_uci.pop_back());
        void'(burst_record_slots.pop_back());
        void'(burst_record_job.pop_back());
      end
      job = -1;
    end
  endtask

  // Host: interrupt-driven ring drain
  bit host_enable = 0;
  int unsigned host_delay = 0;
  int unsigned host_batch = 0;
  logic [15:0] host_rd = '0;
  logic [39:0] ring_base = '0;
  int unsigned ring_log2 = 3;
  int unsigned ring_thresh = 0;
  int unsigned host_services = 0;
  int unsigned thresh_services = 0;
  int unsigned stall_services = 0;
  bit host_active = 0;

  // Pass the host's read index to the memory model, which counts slots past the 16-bit wrap
  function automatic void mem_read_index(logic [15:0] index);
    u_mem.host_read_index += int'(16'(index - 16'(u_mem.host_read_index)));
  endfunction

  task automatic host_drain();
    logic [31:0] wr;
    logic [255:0] record;
    logic [127:0] beat;
    int unsigned done = 0;
    int my_epoch = epoch;
    reg_read(RegRingWr, wr);
    if (epoch != my_epoch) return;
    if (16'(wr[15:0] - host_rd) > 16'(1 << ring_log2))
      fail($sformatf("RING_WR %0d is more than a ring ahead of RING_RD %0d", wr[15:0], host_rd));
    while (host_rd != wr[15:0] && epoch == my_epoch) begin
      longint addr;
      int slots;
      addr = longint'(ring_base) + 32 * longint'(host_rd % (1 << ring_log2));
      if (host_delay != 0) idle_cycles($urandom % host_delay);
      slots = expected.size() != 0 ? uci_slots_of(expected[0]) : 0;
      if (slots > 0) begin
        logic [2047:0] uci_record;
        if (16'(wr[15:0] - host_rd) < 16'(slots)) begin
          fail($sformatf("RING_WR %0d stops inside the %0d-slot record at slot %0d", wr[15:0],
                         slots, host_rd));
          break;
        end
        uci_record = '0;
        for (int slot = 0; slot < slots; slot++) begin
          longint slot_addr;
          slot_addr = longint'(ring_base) + 32 * longint'(16'(host_rd + slot) % (1 << ring_log2));
          tb_mem_read(slot_addr, beat);
          uci_record[256*slot+:128] = beat;
          tb_mem_read(slot_addr + 16, beat);
          uci_record[256*slot+128+:128] = beat;
        end
        check_uci_record(uci_record, host_rd);
        host_rd += 16'(slots);
        done++;
        if (host_batch != 0 && done % host_batch == 0 && host_rd != wr[15:0]) begin
          mem_read_index(host_rd);
          reg_write(RegRingRd, 32'(host_rd));
        end
        continue;
      end
      tb_mem_read(addr, beat);
      record[127:0] = beat;
      tb_mem_read(addr + 16, beat);
      record[255:128] = beat;
      check_record(record, host_rd);
      host_rd++;
      done++;
      if (host_batch != 0 && done % host_batch == 0 && host_rd != wr[15:0]) begin
        mem_read_index(host_rd);
        reg_write(RegRingRd, 32'(host_rd));
      end
    end
    if (epoch != my_epoch) return;
    mem_read_index(host_rd);
    reg_write(RegRingRd, 32'(host_rd));
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (host_enable && irq_o && rst_n && since_release > 2) begin
        logic [31:0] irq_status;
        automatic int my_epoch = epoch;
        host_active = 1;
        reg_read(RegIrqStatus, irq_status);
        if (epoch == my_epoch && (irq_status[IrqJobDone] || irq_status[IrqRingThresh]
                                  || irq_status[IrqRingStall])) begin
          host_services++;
          if (irq_status[IrqRingThresh]) thresh_services++;
          if (irq_status[IrqRingStall]) stall_services++;
          if (irq_status[IrqJobDone]) reg_write(RegIrqStatus, 32'(1 << IrqJobDone));
          host_drain();
        end else begin
          idle_cycles(16);
        end
        host_active = 0;
      end
    end
  end

  // Ring set-up, which also restarts the host and the slave's ring checks
  task automatic setup_ring(input logic [39:0] base, input int unsigned log2_records,
                            input int unsigned thresh = 0);
    reg_write(RegRingBaseLo, base[31:0]);
    reg_write(RegRingBaseHi, 32'(base[39:32]));
    reg_write(RegRingSize, 32'(log2_records));
    reg_write(RegRingThresh, 32'(thresh));
    ring_base = base;
    ring_log2 = log2_records;
    ring_thresh = thresh;
    host_rd = '0;
    u_mem.ring_base = base;
    u_mem.ring_records = 1 << log2_records;
    u_mem.write_slot = 0;
    u_mem.host_read_index = 0;
    u_mem.writer_read_index = 0;
    u_mem.host_read_valid = 1;
  endtask

  // Poll STATUS until no core is busy. A core whose pair was ended in its front end may
  // stay busy for a bounded time while it finishes the code construction it had started.
  task automatic wait_cores_idle();
    logic [31:0] status_word;
    longint unsigned start = cycle;
    reg_read(RegStatus, status_word);
    while (status_word[9] && cycle - start < CoreFinishBound) begin
      idle_cycles(16);
      reg_read(RegStatus, status_word);
    end
    if (status_word[9])
      fail($sformatf("a core is still busy %0d cycles after the last record", cycle - start));
  endtask

  // Wait until every expected record is checked, then check the counters
  task automatic wait_records(input longint unsigned limit = 400000);
    longint unsigned start = cycle;
    while (expected.size() != 0 && cycle - start < limit) @(posedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d records never arrived (next: job %0d pair %0d)", expected.size(),
                     expected[0].job, expected[0].pair));
      expected.delete();
    end
    while (host_active) @(posedge clk);
    idle_cycles(50);
    wait_cores_idle();
    reg_check(RegRingWr, 32'(host_rd), 32'hFFFF);
    reg_check(RegJobsDone, jobs_accepted, 32'hFFFF);
    reg_check(RegStatus, 32'h0, 32'h670);
    reg_check(RegJobStatus, jobs_accepted << 16, 32'hFFFF_0000);
    reg_check(RegCoreStatus, 32'h0, 32'hF);
    check_aborted_irq();
  endtask

  // IRQ_STATUS.ABORTED against the aborted and skipped records since it was cleared
  task automatic check_aborted_irq();
    reg_check(RegIrqStatus, ended_records != 0 ? 32'(1 << IrqAborted) : 32'h0,
              32'(1 << IrqAborted));
    if (ended_records != 0) begin
      reg_write(RegIrqStatus, 32'(1 << IrqAborted));
      ended_records = 0;
    end
  endtask

  // Table images
  string image_dir = "build/toptb/images";
  int image_uniform4[16];
  int image_uniform3[16];
  int image_ib4[16];
  int image_ib3[16];
  int boundary_default[15];
  longint image_addr_next = 64'h10_0000_0000;
  int unsigned loads_done = 0;

  function automatic void load_images();
    int file;
    for (int s = 0; s < 16; s++) begin
      image_uniform4[s] = tb_image_load($sformatf("%s/uniform4_%02d.bin", image_dir, s));
      image_uniform3[s] = tb_image_load($sformatf("%s/uniform3_%02d.bin", image_dir, s));
      image_ib4[s] = tb_image_load($sformatf("%s/ib4_%02d.bin", image_dir, s));
      image_ib3[s] = tb_image_load($sformatf("%s/ib3_%02d.bin", image_dir, s));
      if (image_uniform4[s] < 0 || image_uniform3[s] < 0 || image_ib4[s] < 0 || image_ib3[s] < 0)
        $fatal(1, "table images missing in %s", image_dir);
    end
    file = $fopen($sformatf("%s/boundaries.txt", image_dir), "r");
    if (file == 0) $fatal(1, "boundaries missing in %s", image_dir);
    for (int b = 0; b < 15; b++) begin
      if ($fscanf(file, "%d", boundary_default[b]) != 1) $fatal(1, "short boundaries file");
    end
    $fclose(file);
  endfunction

  // Place an image in host memory at a fresh 1 KB address
  function automatic longint place_image(int image);
    longint addr = image_addr_next;
    image_addr_next += 64'h1400;
    tb_image_place(image, addr);
    u_mem.image_base.push_back(40'(addr));
    return addr;
  endfunction

  // Load an image into a set; expect is 0 for a pass, else the TBL_STATUS bit
  task automatic load_set(input int set, input int image, input int expect_bit = 0,
                          input longint addr = -1);
    logic [31:0] status;
    if (addr < 0) addr = place_image(image);
    reg_write(RegTblAddrLo, 32'(addr));
    reg_write(RegTblAddrHi, 32'(addr >> 32));
    if (expect_bit == 4) begin
      reg_write(RegTblLoad, 32'(set), SlvErr);
      reg_check(RegTblStatus, 32'h10, 32'h1F);
      return;
    end
    reg_write(RegTblLoad, 32'(set));
    poll(RegTblStatus, 32'h1, 32'h0);
    reg_read(RegTblStatus, status);
    if (expect_bit == 0) begin
      if (status[4:0] != 5'b00010 || !status[16 + set])
        fail($sformatf("load of set %0d: TBL_STATUS %h", set, status));
      tb_tbl_stage(set, image);
      loads_done++;
    end else if (status[expect_bit] != 1'b1 || status[1]) begin
      fail($sformatf("failed load of set %0d: TBL_STATUS %h, expected bit %0d", set, status,
                     expect_bit));
    end
  endtask

  task automatic set_boundary(input int b, input int value);
    reg_write(RegBoundaryShadow + 16'(4 * (b - 1)), 32'(value));
    tb_tbl_shadow(b, value);
  endtask

  // The model commits first, because a dispatch may take the new generation at once
  task automatic commit(input logic [15:0] mask);
    void'(tb_tbl_commit(int'(mask)));
    reg_write(RegTblCommit, 32'(mask));
  endtask

  // Generation, loaded sets, distinct banks and active boundaries against the model
  task automatic check_table_registers();
    logic [31:0] data;
    int set_valid;
    bit [19:0] banks;
    set_valid = tb_tbl_set_valid();
    reg_check(RegTblGen, 32'(tb_tbl_generation()), 32'hFFFF);
    reg_check(RegTblLoaded, 32'(set_valid), 32'hFFFF);
    banks = '0;
    for (int w = 0; w < 4; w++) begin
      reg_read(RegSetMap + 16'(4 * w), data);
      for (int i = 0; i < 4; i++) begin
        logic [7:0] entry;
        entry = data[8 * i +: 8];
        if (entry[7] != 1'((set_valid >> (4 * w + i)) & 1))
          fail($sformatf("SET_MAP of set %0d reads %h", 4 * w + i, entry));
        if (entry[7]) begin
          if (entry[4:0] >= 20 || banks[entry[4:0]])
            fail($sformatf("set %0d maps to bank %0d, out of range or shared", 4 * w + i,
                           entry[4:0]));
          else banks[entry[4:0]] = 1'b1;
        end
      end
    end
    for (int b = 1; b <= 15; b++)
      reg_check(RegBoundary + 16'(4 * (b - 1)), 32'(tb_tbl_boundary(b)), 32'hFFF);
  endtask

  task automatic setup_tables(input int kind = 0);
    for (int s = 0; s < 16; s++) begin
      case (kind)
        1: load_set(s, image_uniform3[s]);
        2: load_set(s, (s % 2) ? image_ib3[s] : image_uniform4[s]);
        3: load_set(s, image_ib4[s]);
        default: load_set(s, image_uniform4[s]);
      endcase
    end
    for (int b = 1; b <= 15; b++) set_boundary(b, boundary_default[b-1]);
    commit(16'hFFFF);
    check_table_registers();
  endtask

  // Resets
  task automatic reset_all(input int unsigned cycles = 5);
    epoch++;
    burst_watch = 0;
    @(negedge clk);
    rst_n = 1'b0;
    peer_rst_n = 1'b0;
    quiet_drivers();
    expected.delete();
    scoreboard_reset();
    host_rd = '0;
    u_mem.host_read_valid = 0;
    u_mem.write_slot = 0;
    write_lock = 0;
    read_lock = 0;
    stream_busy = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    peer_rst_n = 1'b1;
    tb_tbl_reset();
    tb_staging_clear();
    jobs_accepted = 0;
  endtask

  // The peers keep running, so their drivers and the stream source carry on
  task automatic reset_block(input int unsigned cycles = 5);
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    scoreboard_reset();
    host_rd = '0;
    u_mem.host_read_valid = 0;
    u_mem.write_slot = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    tb_tbl_reset();
    tb_staging_clear();
    jobs_accepted = 0;
  endtask

  function automatic void scoreboard_reset();
    staged_deadline = '0;
    burst_record_uci.delete();
    burst_record_slots.delete();
    burst_record_job.delete();
    burst_next = 0;
    burst_partial = 0;
    bursts_checked = 0;
    skipped_job = -1;
    ended_records = 0;
    records_posted = 0;
    records_written = 0;
    write_records.delete();
    burst_log.delete();
  endfunction

  function automatic void quiet_drivers();
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
  endfunction

  task automatic wait_synchronizer();
    while (since_release < 3) @(posedge clk);
  endtask

  // Slave knobs back to a gentle random profile
  task automatic default_knobs();
    u_mem.aw_stall = 20;
    u_mem.w_stall = 20;
    u_mem.b_delay_max = 8;
    u_mem.b_error = 0;
    u_mem.ar_stall = 20;
    u_mem.r_delay_max = 8;
    u_mem.r_stall = 15;
    u_mem.r_error = 0;
    axil_stall = 20;
    stream_gap = 15;
    host_delay = 0;
    host_batch = 0;
    stream_pause_at = -1;
    stream_paused = 0;
    u_mem.b_hold = 0;
  endtask

  // Common start of a test: reset, ring, interrupts and tables
  task automatic start_block(input int tables = 0, input logic [39:0] base = 40'h02_4000_0000,
                             input int unsigned log2_records = 6, input int unsigned thresh = 0);
    reset_all();
    wait_synchronizer();
    setup_ring(base, log2_records, thresh);
    reg_write(RegIrqEnable, 32'h3);
    host_enable = 1;
    if (tables >= 0) setup_tables(tables);
  endtask

  `include "cb_top_tb_tests.svh"
  `include "cb_top_tb_abort.svh"
  `include "cb_top_tb_codes.svh"
  `include "cb_top_tb_sched.svh"
  `include "cb_top_tb_tbl.svh"
  `include "cb_top_tb_stop.svh"
  `include "cb_top_tb_ring.svh"
  `include "cb_top_tb_bucket.svh"
  `include "cb_top_tb_uci.svh"
  `include "cb_top_tb_long.svh"
  `include "cb_top_tb_rules.svh"
  `include "cb_top_tb_idle.svh"
  `include "cb_top_tb_quiesce.svh"
  `include "cb_top_tb_spec.svh"

  // Test runner
  initial begin
    string tests;
    string frames_path;
    string uci_frames_path;
    string names[$];
    string current;
    int seed;
    int watchdog;
    automatic int passed = 0;
    automatic int failed = 0;

    if (!$value$plusargs("tests=%s", tests)) tests = "smoke";
    if (!$value$plusargs("frames=%s", frames_path)) frames_path = "dv/tests/cases/top/frames.txt";
    void'($value$plusargs("images=%s", image_dir));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    tb_seed(seed);
    if (tb_frames_load(frames_path) <= 0) $fatal(1, "no frames in %s", frames_path);
    if (!$value$plusargs("uci_frames=%s", uci_frames_path))
      uci_frames_path = "dv/tests/cases/top/uci_frames.txt";
    if (tb_uci_frames_load(uci_frames_path) <= 0)
      $fatal(1, "no UCI codewords in %s", uci_frames_path);
    load_images();
    $display("top: %0d frames, images from %s, seed %0d", tb_frame_count(), image_dir, seed);

    current = "";
    for (int i = 0; i <= tests.len(); i++) begin
      if (i == tests.len() || tests[i] == ",") begin
        if (current.len() != 0) names.push_back(current);
        current = "";
      end else begin
        current = {current, string'(tests[i])};
      end
    end

    foreach (names[t]) begin
      int unsigned previous;
      bit found;
      test_name = names[t];
      previous = failures();
      default_knobs();
      records_checked = 0;
      foreach (status_count[s]) status_count[s] = 0;
      cycles_max = 0;
      cycles_sum = 0;
      cycles_decodes = 0;
      aborted_decoding = 0;
      generations_seen.delete();
      set_changes = 0;
      last_set = -1;
      arm_watchdog(watchdog);
      $display("[%0d] %s: start", cycle, test_name);
      run_tbl_test(test_name, found);
      if (!found) run_uci_test(test_name, found);
      if (!found) run_long_test(test_name, found);
      if (!found) run_rules_test(test_name, found);
      if (!found) run_idle_test(test_name, found);
      if (!found) run_quiesce_test(test_name, found);
      if (!found) run_spec_test(test_name, found);
      if (!found) begin
        if (stop_test_known(test_name)) run_stop_test(test_name);
        else run_test(test_name);
      end
      watchdog_limit = 0;
      $display("[%0d] %s: %0d records (ok %0d, crc-fail %0d, early-term %0d, invalid %0d, no-table %0d, aborted %0d, skipped %0d), decode cycles max %0d",
               cycle, test_name, records_checked, status_count[0], status_count[1],
               status_count[2], status_count[3], status_count[4], status_count[5],
               status_count[6], cycles_max);
      if (failures() == previous) begin
        $display("top: %s PASS", test_name);
        passed++;
      end else begin
        $display("top: %s FAIL (%0d errors)", test_name, failures() - previous);
        failed++;
      end
      host_enable = 0;
    end

    $display("top: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "top-level tests failed");
    $finish;
  end

endmodule
