// Random check of one cb_ram_sp shape

module cb_ram_sp_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned Operations = 4000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic req;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model[Depth];
  logic [Width-1:0] last_read;
  logic read_seen;
  int unsigned reads;
  int unsigned writes;

  cb_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  // Compare the held read data, then apply one operation
  task automatic step(input logic request, input logic write, input int unsigned address);
    if (read_seen && rdata !== last_read) begin
      $error("cb_ram_sp %0dx%0d: read data %h, expected %h", Depth, Width, rdata, last_read);
      errors_o++;
    end
    req   = request;
    we    = write;
    addr  = AddrWidth'(address);
    wdata = random_word();
    @(posedge clk_i);
    if (request && write) begin
      model[address] = wdata;
      writes++;
    end else if (request) begin
      last_read = model[address];
      read_seen = 1'b1;
      reads++;
    end
    @(negedge clk_i);
  endtask

  initial begin
    int unsigned choice;

    done_o = 1'b0;
    errors_o = 0;
    read_seen = 1'b0;
    reads = 0;
    writes = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(negedge clk_i);

    // Fill every word
    for (int unsigned address = 0; address < Depth; address++) begin
      step(1'b1, 1'b1, address);
    end

    // Mix reads, writes and idle cycles
    for (int unsigned operation = 0; operation < Operations; operation++) begin
      choice = $urandom_range(99);
      step(choice < 80, choice < 35, $urandom_range(Depth - 1));
    end
    step(1'b0, 1'b0, 0);

    $display("cb_ram_sp %0dx%0d: %0d writes, %0d reads, %0d errors", Depth, Width, writes, reads,
             errors_o);
    done_o = 1'b1;
  end

endmodule
