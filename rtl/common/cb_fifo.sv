// Synchronous FIFO

`include "cb_assert.svh"

module cb_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 32,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] write_ptr_d, write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d, read_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push_fire;
  logic pop_fire;

  // Handshakes
  assign push_ready_o = count_q != FullCount;
  assign pop_valid_o = count_q != '0;
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire = pop_valid_o && pop_ready_i;

  // Advance pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;

    if (push_fire) begin
      write_ptr_d = (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
    end

    if (pop_fire) begin
      read_ptr_d = (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
    end

    if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = mem_q[read_ptr_q];
  assign count_o = count_q;

  // Check handshakes and occupancy
  `CB_ASSERT_INIT(DepthValid, Depth >= 1)
  `CB_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `CB_ASSERT_KNOWN(PopReadyKnown, pop_ready_i)
  `CB_ASSERT(CountInRange, count_q <= FullCount)
  `CB_ASSERT(NoPushWhenFull, push_fire |-> count_q < FullCount)
  `CB_ASSERT(NoPopWhenEmpty, pop_fire |-> count_q != '0)
  `CB_ASSERT(CountFollowsTransfers, $past(rst_ni) |-> count_q == $past(count_q) + CountWidth'($past
                                    (push_fire)) - CountWidth'($past(pop_fire)))
  `CB_ASSERT(PopHeld, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o))
  `CB_COVER(FillToFull, push_fire && count_q == FullCount - 1'b1)
  `CB_COVER(PushPopTogether, push_fire && pop_fire)

endmodule
