// Random check of one cb_ram_2p shape

module cb_ram_2p_check #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 32,
    parameter int unsigned Operations = 4000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic we;
  logic [AddrWidth-1:0] waddr;
  logic [Width-1:0] wdata;
  logic re;
  logic [AddrWidth-1:0] raddr;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model[Depth];
  logic [Width-1:0] last_read;
  logic read_seen;
  int unsigned reads;
  int unsigned collisions;

  cb_ram_2p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Compare the held read data, then apply one write and one read
  task automatic step(input logic write, input int unsigned write_address, input logic read,
                      input int unsigned read_address);
    if (read_seen && rdata !== last_read) begin
      $error("cb_ram_2p %0dx%0d: read data %h, expected %h", Depth, Width, rdata, last_read);
      errors_o++;
    end
    we    = write;
    waddr = AddrWidth'(write_address);
    wdata = Width'($urandom);
    re    = read;
    raddr = AddrWidth'(read_address);
    @(posedge clk_i);

    // A read that meets a write on its address returns the old word
    if (read) begin
      last_read = model[read_address];
      read_seen = 1'b1;
      reads++;
      if (write && write_address == read_address) begin
        collisions++;
      end
    end
    if (write) begin
      model[write_address] = wdata;
    end
    @(negedge clk_i);
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    read_seen = 1'b0;
    reads = 0;
    collisions = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(negedge clk_i);

    // Fill every word
    for (int unsigned address = 0; address < Depth; address++) begin
      step(1'b1, address, 1'b0, 0);
    end

    // Random traffic on both ports
    for (int unsigned operation = 0; operation < Operations; operation++) begin
      step($urandom_range(1), $urandom_range(Depth - 1), $urandom_range(1), $urandom_range(Depth - 1
           ));
    end
    step(1'b0, 0, 1'b0, 0);

    $display("cb_ram_2p %0dx%0d: %0d reads, %0d on the write address, %0d errors", Depth, Width,
             reads, collisions, errors_o);
    if (collisions == 0) begin
      $error("cb_ram_2p: no read met a write on its address");
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
