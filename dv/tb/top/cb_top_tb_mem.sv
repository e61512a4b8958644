// Host memory slave for the top-level testbench

module cb_top_tb_mem (
  input  logic         clk_i,
  input  logic         rst_ni,
  // write channels
  input  logic         awvalid,
  output logic         awready,
  input  logic [39:0]  awaddr,
  input  logic [7:0]   awlen,
  input  logic [2:0]   awsize,
  input  logic [1:0]   awburst,
  input  logic         wvalid,
  output logic         wready,
  input  logic [127:0] wdata,
  input  logic [15:0]  wstrb,
  input  logic         wlast,
  output logic         bvalid,
  input  logic         bready,
  output logic [1:0]   bresp,
  // read channels
  input  logic         arvalid,
  output logic         arready,
  input  logic [39:0]  araddr,
  input  logic [7:0]   arlen,
  input  logic [2:0]   arsize,
  input  logic [1:0]   arburst,
  output logic         rvalid,
  input  logic         rready,
  output logic [127:0] rdata,
  output logic [1:0]   rresp,
  output logic         rlast
);

  import "DPI-C" function void tb_mem_write(input longint addr, input bit [127:0] data);
  import "DPI-C" function void tb_mem_read(input longint addr, output bit [127:0] data);

  // Knobs, in percent and cycles
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned b_delay_max = 0;
  int unsigned b_error = 0;
  int unsigned ar_stall = 0;
  int unsigned r_delay_max = 0;
  int unsigned r_stall = 0;
  int unsigned r_error = 0;
  bit b_hold = 0;

  // Offer no read beat once read_beats reaches r_hold_at, -1 for no hold
  int r_hold_at = -1;

  // Ring window and image windows that the block may touch
  logic [39:0] ring_base = '0;
  int unsigned ring_records = 8;
  logic [39:0] image_base[$];

  // Counters for the tests
  int unsigned errors = 0;
  int unsigned write_bursts = 0;
  int unsigned write_beats = 0;
  int unsigned read_bursts = 0;
  int unsigned b_errors_sent = 0;
  int unsigned r_errors_sent = 0;
  int read_beats = 0;
  longint unsigned last_b_cycle = 0;
  longint unsigned cycle = 0;
  longint unsigned write_slot = 0;
  int unsigned host_read_index = 0;
  int unsigned writer_read_index = 0;
  bit host_read_valid = 0;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
  } burst_t;

  burst_t aw_queue[$];
  burst_t ar_queue[$];
  int unsigned w_beat;
  int unsigned r_beat;
  int unsigned b_pending;
  int unsigned b_wait;
  int unsigned r_wait;
  int unsigned write_outstanding;
  int unsigned read_outstanding;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%0t] host memory: %s", $time, message);
  endfunction

  function automatic bit burst_rules(string channel, logic [39:0] addr, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst);
    logic [39:0] last;
    bit ok = 1;
    last = addr + 40'((int'(len) + 1) * 16) - 1;
    if (burst != 2'd1) begin
      fail($sformatf("%s burst type %0d, expected INCR", channel, burst));
      ok = 0;
    end
    if (size != 3'd4) begin
      fail($sformatf("%s size %0d, expected 16-byte beats", channel, size));
      ok = 0;
    end
    if (len > 8'd15) begin
      fail($sformatf("%s length %0d beats, at most 16", channel, len + 1));
      ok = 0;
    end
    if (addr[3:0] != 4'd0) begin
      fail($sformatf("%s address %h not beat aligned", channel, addr));
      ok = 0;
    end
    if (addr[39:12] != last[39:12]) begin
      fail($sformatf("%s burst %h + %0d beats crosses 4 KB", channel, addr, len + 1));
      ok = 0;
    end
    return ok;
  endfunction

  // Check a record burst against the ring
  function automatic void ring_rules(logic [39:0] addr, logic [7:0] len);
    longint unsigned offset;
    longint unsigned span;
    int unsigned records;
    span = 32 * longint'(ring_records);
    records = (int'(len) + 1) / 2;
    if (len[0] != 1'b1) fail($sformatf("write burst of %0d beats is not whole records", len + 1));
    if (addr < ring_base || addr + 16 * (longint'(len) + 1) > ring_base + span) begin
      fail($sformatf("write burst %h + %0d beats outside the ring %h..%h", addr, len + 1,
                     ring_base, ring_base + span - 1));
      return;
    end
    offset = (addr - ring_base) / 32;
    if (offset != write_slot % ring_records)
      fail($sformatf("write burst at ring slot %0d, expected slot %0d", offset,
                     write_slot % ring_records));
    // Check against RING_RD as the block can have seen it, not as the host has advanced it
    if (host_read_valid && write_slot + records > longint'(writer_read_index) + ring_records)
      fail($sformatf("write burst of %0d records at index %0d overruns read index %0d, ring %0d",
                     records, write_slot, writer_read_index, ring_records));
    write_slot += records;
  endfunction

  function automatic bit readable(logic [39:0] addr, logic [7:0] len);
    foreach (image_base[i]) begin
      if (addr >= image_base[i] && addr + 16 * (longint'(len) + 1) <= image_base[i] + 1024)
        return 1;
    end
    return 0;
  endfunction

  // Write channels, with blocking updates of the model state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= 2'd0;
      aw_queue.delete();
      w_beat = 0;
      b_pending = 0;
      b_wait = 0;
      write_outstanding = 0;
    end else begin
      cycle = cycle + 1;

      // Response taken
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        last_b_cycle = cycle;
        write_outstanding--;
      end

      // Address
      if (awvalid && awready) begin
        burst_t burst;
        if (write_outstanding != 0) fail("second write burst while one is outstanding");
        void'(burst_rules("write", awaddr, awlen, awsize, awburst));
        ring_rules(awaddr, awlen);
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        aw_queue.push_back(burst);
        write_outstanding++;
        write_bursts++;
      end
      awready <= !chance(aw_stall);

      // Data, taken only behind an address
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          fail("write data without an address");
        end else begin
          if (wstrb != '1) fail($sformatf("write strobes %h, expected all ones", wstrb));
          if ($isunknown({wdata, wlast})) fail($sformatf("write data with unknown bits: %h", wdata));
          if (wlast != (w_beat == aw_queue[0].beats - 1))
            fail($sformatf("wlast %0d on beat %0d of %0d", wlast, w_beat, aw_queue[0].beats));
          tb_mem_write(longint'(aw_queue[0].addr) + 16 * w_beat, wdata);
          write_beats++;
          if (w_beat == aw_queue[0].beats - 1) begin
            void'(aw_queue.pop_front());
            w_beat = 0;
            b_pending++;
          end else begin
            w_beat++;
          end
        end
      end
      wready <= (aw_queue.size() != 0) && !chance(w_stall);

      // Response after a random delay
      if ((!bvalid || bready) && b_pending != 0 && !b_hold) begin
        if (b_wait == 0) b_wait = (b_delay_max == 0) ? 1 : 1 + $urandom % b_delay_max;
        b_wait--;
        if (b_wait == 0) begin
          bit error;
          error = chance(b_error);
          if (error) b_errors_sent++;
          bvalid <= 1'b1;
          bresp <= error ? 2'd2 : 2'd0;
          b_pending--;
        end
      end
    end
  end

  // Read channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rdata <= '0;
      rresp <= 2'd0;
      rlast <= 1'b0;
      ar_queue.delete();
      r_beat = 0;
      r_wait = 0;
      read_outstanding = 0;
    end else begin
      bit beat_taken;
      beat_taken = rvalid && rready;
      if (beat_taken) begin
        rvalid <= 1'b0;
        read_beats++;
        if (rlast) begin
          void'(ar_queue.pop_front());
          read_outstanding--;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end

      if (arvalid && arready) begin
        burst_t burst;
        if (read_outstanding != 0) fail("second read burst while one is outstanding");
        void'(burst_rules("read", araddr, arlen, arsize, arburst));
        if (arlen != 8'd15) fail($sformatf("image read of %0d beats, expected 16", arlen + 1));
        if (!readable(araddr, arlen)) fail($sformatf("read at %h outside every image", araddr));
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        ar_queue.push_back(burst);
        read_outstanding++;
        read_bursts++;
      end
      arready <= !chance(ar_stall);

      // Data beats after a first delay, with random gaps
      if ((!rvalid || beat_taken) && ar_queue.size() != 0
          && !(r_hold_at >= 0 && read_beats >= r_hold_at)) begin
        if (r_beat == 0 && r_wait == 0) r_wait = (r_delay_max == 0) ? 1 : 1 + $urandom % r_delay_max;
        if (r_wait > 1) begin
          r_wait--;
        end else if (!chance(r_stall)) begin
          logic [127:0] beat;
          bit error;
          tb_mem_read(longint'(ar_queue[0].addr) + 16 * r_beat, beat);
          error = chance(r_error);
          if (error) r_errors_sent++;
          rvalid <= 1'b1;
          rdata <= beat;
          rresp <= error ? 2'd2 : 2'd0;
          rlast <= (r_beat == ar_queue[0].beats - 1);
          r_wait = 0;
        end
      end
    end
  end

  // Hold every master payload until it is taken
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [52:0] aw_payload;
  logic [144:0] w_payload;
  logic [52:0] ar_payload;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (aw_held && (!awvalid || {awaddr, awlen, awsize, awburst} != aw_payload))
        fail("AW payload changed or valid dropped before ready");
      if (w_held && (!wvalid || {wdata, wlast} != w_payload))
        fail("W payload changed or valid dropped before ready");
      if (ar_held && (!arvalid || {araddr, arlen, arsize, arburst} != ar_payload))
        fail("AR payload changed or valid dropped before ready");
      aw_held <= awvalid && !awready;
      w_held <= wvalid && !wready;
      ar_held <= arvalid && !arready;
      aw_payload <= {awaddr, awlen, awsize, awburst};
      w_payload <= {wdata, wlast};
      ar_payload <= {araddr, arlen, arsize, arburst};
    end
  end

endmodule
