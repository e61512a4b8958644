// Quiescing under CTRL.STOP

  // The interface specification gives no delay from quiet ports to STATUS.IDLE. A read whose
  // address is taken this many cycles after the reference cycle must see it. The reference is
  // the latest of the last handshake or tlast at the ports, the acceptance of the STOP write
  // plus the cycles that a register write is given to take effect, and any status read that
  // the test waited for.
  localparam int unsigned IdleBound = 8;
  localparam int unsigned IdleWriteEffect = 8;

  // Cycles to keep reading STATUS after a missed bound, to report whether IDLE rises late
  localparam int unsigned IdleGiveUp = 4000;

  // Port bookkeeping, cleared only by a reset of the peers
  int unsigned quiesce_aw = 0;
  int unsigned quiesce_wlast = 0;
  int unsigned quiesce_b = 0;
  int unsigned quiesce_ar = 0;
  int unsigned quiesce_rlast = 0;
  bit quiesce_w_open = 0;
  bit quiesce_fill_open = 0;
  longint unsigned quiesce_quiet_since = 0;
  bit quiesce_stop_watch = 0;
  bit quiesce_reset_watch = 0;
  bit [2:0] quiesce_reported = '0;
  int unsigned quiesce_idle_reads = 0;
  logic [15:0] quiesce_read_addr[$];
  logic quiesce_rst_seen = 1'b1;

  // Something outstanding at the ports in the current cycle
  function automatic bit quiesce_busy();
    return quiesce_aw != quiesce_b || quiesce_wlast != quiesce_b || quiesce_w_open
           || m_axi_awvalid || m_axi_wvalid || quiesce_ar != quiesce_rlast || m_axi_arvalid
           || quiesce_fill_open;
  endfunction

  function automatic string quiesce_state();
    string text = "";
    if (quiesce_aw != quiesce_b || quiesce_wlast != quiesce_b || quiesce_w_open || m_axi_awvalid
        || m_axi_wvalid)
      text = {text, $sformatf(" a write burst (%0d addresses, %0d last beats, %0d responses, awvalid %0d, wvalid %0d)",
                              quiesce_aw, quiesce_wlast, quiesce_b, m_axi_awvalid, m_axi_wvalid)};
    if (quiesce_ar != quiesce_rlast || m_axi_arvalid)
      text = {text, $sformatf(" a read burst (%0d addresses, %0d last beats, arvalid %0d)",
                              quiesce_ar, quiesce_rlast, m_axi_arvalid)};
    if (quiesce_fill_open) text = {text, " a fill"};
    return text == "" ? " nothing" : text;
  endfunction

  always @(posedge clk) begin
    bit busy;
    busy = quiesce_busy();
    if (!peer_rst_n) begin
      quiesce_aw = 0;
      quiesce_wlast = 0;
      quiesce_b = 0;
      quiesce_ar = 0;
      quiesce_rlast = 0;
      quiesce_w_open = 0;
      quiesce_fill_open = 0;
      quiesce_read_addr.delete();
      quiesce_quiet_since = cycle + 1;
    end else begin

      // Block reset while the peers run
      if (!rst_n && quiesce_rst_seen && quiesce_reset_watch && busy)
        fail($sformatf("the block is reset while%s is outstanding", quiesce_state()));

      // IDLE read back under STOP
      if (s_axil_rvalid && s_axil_rready && quiesce_read_addr.size() != 0) begin
        logic [15:0] addr;
        addr = quiesce_read_addr.pop_front();
        if (rst_n && addr == RegStatus && s_axil_rdata[0] && quiesce_stop_watch) begin
          quiesce_idle_reads++;
          if (busy)
            fail($sformatf("STATUS.IDLE reads 1 while%s is outstanding", quiesce_state()));
        end
      end
      if (s_axil_arvalid && s_axil_arready) quiesce_read_addr.push_back(s_axil_araddr);

      // Nothing may start under STOP
      if (quiesce_stop_watch && rst_n) begin
        if ((m_axi_awvalid || m_axi_wvalid) && quiesce_aw == quiesce_b
            && quiesce_wlast == quiesce_b && !quiesce_w_open && !quiesce_reported[0]) begin
          quiesce_reported[0] = 1;
          fail("a write burst starts under CTRL.STOP");
        end
        if (m_axi_arvalid && quiesce_ar == quiesce_rlast && !quiesce_reported[1]) begin
          quiesce_reported[1] = 1;
          fail("a read burst starts under CTRL.STOP");
        end
        if (s_axis_tvalid && s_axis_tready && !quiesce_fill_open && !quiesce_reported[2]) begin
          quiesce_reported[2] = 1;
          fail("a fill starts under CTRL.STOP");
        end
      end

      // Handshakes
      if (m_axi_awvalid && m_axi_awready) quiesce_aw++;
      if (m_axi_wvalid && m_axi_wready) begin
        quiesce_w_open = !m_axi_wlast;
        if (m_axi_wlast) quiesce_wlast++;
      end
      if (m_axi_bvalid && m_axi_bready) quiesce_b++;
      if (m_axi_arvalid && m_axi_arready) quiesce_ar++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) quiesce_rlast++;
      if (!rst_n) begin
        quiesce_fill_open = 0;
        quiesce_read_addr.delete();
      end else if (s_axis_tvalid && s_axis_tready) begin
        quiesce_fill_open = !s_axis_tlast;
      end
      if (busy) quiesce_quiet_since = cycle + 1;
    end
    quiesce_rst_seen = rst_n;
  end

  function automatic void quiesce_watch(bit on);
    quiesce_stop_watch = on;
    quiesce_reported = '0;
    quiesce_idle_reads = 0;
  endfunction

  // Write CTRL and return the cycle in which its address and data had both been taken
  task automatic quiesce_ctrl(input logic [31:0] value, output longint unsigned taken);
    reg_write(RegCtrl, value);
    taken = aw_cycle > w_cycle ? aw_cycle : w_cycle;
  endtask

  // Read STATUS until IDLE reads 1. Every read whose address is taken IdleBound cycles or
  // more after the reference cycle must see it.
  task automatic expect_idle(input longint unsigned quiet_from, output bit seen);
    logic [31:0] status;
    int resp;
    int unsigned saved_stall = axil_stall;
    bit missed = 0;
    seen = 0;
    axil_stall = 0;
    while (!seen) begin
      axil_read(RegStatus, status, resp);
      if (resp != Okay) begin
        fail($sformatf("read of STATUS got response %0d", resp));
        break;
      end
      if (status[0]) begin
        seen = 1;
      end else if (ar_cycle >= quiet_from + IdleBound && !missed) begin
        missed = 1;
        fail($sformatf("STATUS.IDLE reads 0 (STATUS %h) under CTRL.STOP with quiet ports, in a read taken %0d cycles after the reference cycle %0d, bound %0d",
                       status, ar_cycle - quiet_from, quiet_from, IdleBound));
      end
      if (!seen && ar_cycle > quiet_from + IdleGiveUp) break;
    end
    axil_stall = saved_stall;
    if (seen)
      note($sformatf("STATUS.IDLE reads 1 in the read taken in cycle %0d, reference cycle %0d",
                     ar_cycle, quiet_from));
    else
      note($sformatf("STATUS.IDLE still reads 0 %0d cycles after the reference cycle", IdleGiveUp));
  endtask

  // IDLE stays 1 while nothing may start, and the monitor checks the ports at every read
  task automatic hold_idle(input int unsigned reads);
    logic [31:0] status;
    repeat (reads) begin
      reg_read(RegStatus, status);
      if (!status[0]) begin
        fail($sformatf("STATUS.IDLE falls back to 0 under CTRL.STOP (STATUS %h)", status));
        break;
      end
      idle_cycles($urandom % 20);
    end
    if (quiesce_idle_reads == 0) fail("the port monitor saw no STATUS read with IDLE set");
    note($sformatf("%0d STATUS reads with IDLE set checked against the ports", quiesce_idle_reads));
  endtask

  // Case A up to IDLE: six valid pairs at levels 4 to 16, STOP written in the cycle after the
  // tlast of their fill, so that every decode runs under STOP
  task automatic idle_stop_job(input int fill_tag, output bit seen);
    int fill;
    int job;
    int resp;
    int unsigned writes;
    int unsigned idle_while_busy = 0;
    int unsigned saved_stall = axil_stall;
    longint unsigned stop_taken;
    longint unsigned quiet_from;
    longint unsigned start;
    logic [31:0] status;
    job_desc desc;

    start_block(0, 40'h02_c000_0000, 10);
    fill = new_fill(64, 4, 10);
    place(fill, 0, frame(0, 40, 4, 0));
    place(fill, 4, frame(0, 140, 4, 0));
    place(fill, 8, frame(0, 140, 8, 0));
    place(fill, 16, frame(0, 12, 8, 0));
    place(fill, 32, frame(0, 40, 16, 0));
    place(fill, 48, frame(0, 140, 16, 0));
    desc = new_job(fill_tag, 3);
    desc.size_word[0] = size_word(40);
    desc.size_word[1] = size_word(140);
    desc.size_word[2] = size_word(12);
    desc.cand.push_back(cand_word(0, 4, 4'b0001));
    desc.cand.push_back(cand_word(4, 4, 4'b0010));
    desc.cand.push_back(cand_word(8, 8, 4'b0010));
    desc.cand.push_back(cand_word(16, 8, 4'b0100));
    desc.cand.push_back(cand_word(32, 16, 4'b0001));
    desc.cand.push_back(cand_word(48, 16, 4'b0010));
    stage(desc);
    post(fill, job);

    // Stream the fill and present STOP in the cycle after its tlast is taken
    writes = quiesce_aw;
    send_fill_background(fill, fill_tag, 64);
    do @(posedge clk); while (!(s_axis_tvalid && s_axis_tready && s_axis_tlast));
    start = cycle;
    axil_stall = 0;
    quiesce_ctrl(32'h1, stop_taken);
    axil_stall = saved_stall;
    quiesce_watch(1);
    note($sformatf("tlast taken in cycle %0d, STOP taken %0d cycles later", start,
                   stop_taken - start));
    if (quiesce_aw != writes || records_written != 0)
      fail("a record went out before STOP was taken, so the case does not hold");

    // Wait for the decodes, which go on under STOP
    start = cycle;
    do begin
      idle_cycles(8);
      axil_read(RegStatus, status, resp);
      if (status[0] && (status & 32'h270) != 0) idle_while_busy++;
    end while ((resp != Okay || (status & 32'h270) != 0) && cycle - start < 40000);
    quiet_from = ar_cycle;
    note($sformatf("decodes done %0d cycles after STOP, STATUS %h, IDLE read 1 in %0d reads while cores or the queue were busy",
                   cycle - stop_taken, status, idle_while_busy));
    if ((status & 32'h270) != 0) fail($sformatf("the decodes never finished (STATUS %h)", status));
    if (!status[10]) fail($sformatf("no record pending after the decodes (STATUS %h)", status));
    if (quiesce_busy())
      fail($sformatf("the case needs quiet ports, but%s is outstanding", quiesce_state()));
    if (quiesce_aw != writes || records_written != 0) fail("a record was written under STOP");

    // IDLE within the bound, and then kept
    if (quiesce_quiet_since > quiet_from) quiet_from = quiesce_quiet_since;
    if (stop_taken + IdleWriteEffect > quiet_from) quiet_from = stop_taken + IdleWriteEffect;
    expect_idle(quiet_from, seen);
    if (seen) hold_idle(12);
    reg_check(RegRingWr, 32'h0, 32'hFFFF);
  endtask

  // Reset the block alone with the peers running, then check that it comes out clean and
  // decodes a job whose fill starts in the first cycle after the synchronizer
  task automatic quiesce_block_reset(input int fill_tag);
    int fill;
    int job;
    int unsigned writes;
    int unsigned reads;
    int unsigned checked;
    int unsigned slots = 0;
    job_desc desc;

    fill = new_fill(64, 4, 9);
    place(fill, 4, frame(0, 40, 4, 0, 1));
    place(fill, 16, frame(0, 140, 8, 0, 1));
    while (host_active) @(posedge clk);
    host_enable = 0;
    quiesce_reset_watch = 1;
    reset_block();
    quiesce_reset_watch = 0;
    quiesce_watch(0);
    writes = quiesce_aw;
    reads = quiesce_ar;
    host_enable = 1;

    // First-cycle accesses and reset values
    first_cycle_access(fill, fill_tag);
    while (stream_busy) @(posedge clk);
    check_reset_values();
    reg_check(RegCtrl, 32'h0);
    if (quiesce_aw != writes || quiesce_ar != reads)
      fail($sformatf("%0d write and %0d read bursts after the block reset, before any job or load",
                     quiesce_aw - writes, quiesce_ar - reads));

    // Ring, tables and a job of two pairs
    setup_ring(40'h02_d000_0000, 10);
    reg_write(RegIrqEnable, 32'h3);
    setup_tables(0);
    if (quiesce_aw != writes)
      fail($sformatf("%0d write bursts after the block reset, before any job", quiesce_aw - writes));
    checked = records_checked;
    desc = new_job(fill_tag, 3);
    desc.size_word[0] = size_word(40);
    desc.size_word[1] = size_word(140);
    desc.cand.push_back(cand_word(4, 4, 4'b0001));
    desc.cand.push_back(cand_word(16, 8, 4'b0010));
    stage(desc);
    post(fill, job);
    wait_records();

    // Nothing of the lost job follows
    idle_cycles(2000);
    foreach (burst_log[i]) slots += burst_log[i];
    if (records_checked - checked != 2 || records_written != 2 || slots != 2)
      fail($sformatf("after the block reset: %0d records checked, %0d written, %0d in bursts, expected 2",
                     records_checked - checked, records_written, slots));
    reg_check(RegRingWr, 32'h2, 32'hFFFF);
    note($sformatf("after the block reset: %0d records checked, bursts %p", records_checked - checked,
                   burst_log));
  endtask

  // Case A, then STOP cleared (A1) or the block reset (A2)
  task automatic test_idle_stop();
    bit seen;

    note("case A1: six pairs decoded under STOP, then STOP cleared");
    idle_stop_job(220, seen);
    quiesce_watch(0);
    reg_write(RegCtrl, 32'h0);
    wait_records();
    if (records_checked != 6)
      fail($sformatf("%0d records checked after STOP was cleared, expected 6", records_checked));

    note("case A2: the same job, then the block reset alone");
    idle_stop_job(221, seen);
    if (!seen) note("IDLE never read 1, so the block is reset on the testbench's quiet ports");
    quiesce_block_reset(222);
  endtask

  // Case B: a ring of 8 slots that the host does not read, filled by 8 of 20 invalid pairs
  task automatic test_idle_ring();
    int fill;
    int job;
    bit seen;
    longint unsigned stop_taken;
    longint unsigned quiet_from;
    longint unsigned start;
    logic [31:0] status;
    logic [255:0] record;
    logic [127:0] beat;
    job_desc desc;

    start_block(-1, 40'h02_e000_0000, 3);
    host_enable = 0;
    fill = new_fill(8, 4, 10);
    desc = new_job(240, 3);
    desc.size_word[0] = size_word(40);
    for (int c = 0; c < 20; c++) desc.cand.push_back(cand_word(c % 8, 3, 4'b0001));
    run_job(desc, fill, 8, job);

    // Eight records fill the ring and the ninth waits for space
    start = cycle;
    while (records_written < 8 && cycle - start < 20000) @(posedge clk);
    if (records_written != 8)
      fail($sformatf("%0d records written into a ring of 8, expected 8", records_written));
    poll(RegIrqStatus, 32'(1 << IrqRingStall), 32'(1 << IrqRingStall), 2000);
    reg_check(RegRingWr, 32'h8, 32'hFFFF);
    reg_read(RegStatus, status);
    if (!status[10]) fail($sformatf("no record pending behind the full ring (STATUS %h)", status));
    for (int slot = 0; slot < 8; slot++) begin
      tb_mem_read(longint'(ring_base) + 32 * slot, beat);
      record[127:0] = beat;
      tb_mem_read(longint'(ring_base) + 32 * slot + 16, beat);
      record[255:128] = beat;
      check_record(record, slot);
    end

    // STOP with nothing outstanding, then IDLE within the bound
    start = cycle;
    while (quiesce_busy() && cycle - start < 1000) @(posedge clk);
    if (quiesce_busy())
      fail($sformatf("the case needs quiet ports, but%s is outstanding", quiesce_state()));
    quiesce_ctrl(32'h1, stop_taken);
    quiesce_watch(1);
    quiet_from = quiesce_quiet_since;
    if (stop_taken + IdleWriteEffect > quiet_from) quiet_from = stop_taken + IdleWriteEffect;
    note($sformatf("STOP taken in cycle %0d, ports quiet since cycle %0d", stop_taken,
                   quiesce_quiet_since));
    expect_idle(quiet_from, seen);
    if (seen) hold_idle(12);
    if (records_written != 8) fail("a record was written under STOP");
    if (!seen) note("IDLE never read 1, so the block is reset on the testbench's quiet ports");
    quiesce_block_reset(241);
  endtask

  task automatic run_idle_test(input string name, output bit found);
    found = 1;
    case (name)
      "idle_stop": test_idle_stop();
      "idle_ring": test_idle_ring();
      default: found = 0;
    endcase
  endtask
