// Tags of jobs with records in flight

`include "cb_assert.svh"

module cb_sched_live
  import cb_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [JobTagW-1:0] push_tag_i,
    input  logic               pop_i,
    input  logic [JobTagW-1:0] probe_tag_i,
    output logic               probe_hit_o
);

  localparam int unsigned PtrW = $clog2(LiveTagDepth);
  localparam int unsigned CountW = $clog2(LiveTagDepth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(LiveTagDepth - 1);

  logic [LiveTagDepth-1:0][JobTagW-1:0] tag_q;
  logic [LiveTagDepth-1:0] valid_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [LiveTagDepth-1:0] match;

  // Push at the last record of a job, pop at its job-done event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_i) begin
        valid_q[write_ptr_q] <= 1'b1;
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      tag_q[write_ptr_q] <= push_tag_i;
    end
  end

  // Compare every held tag
  always_comb begin
    for (int unsigned entry = 0; entry < LiveTagDepth; entry++) begin
      match[entry] = valid_q[entry] && (tag_q[entry] == probe_tag_i);
    end
  end

  assign probe_hit_o = |match;

  `CB_ASSERT(NoOverflow, push_i |-> (count_q != CountW'(LiveTagDepth)) || pop_i)
  `CB_ASSERT(NoUnderflow, pop_i |-> count_q != '0)
  `CB_ASSERT(CountMatchesValid, 32'(count_q) == 32'($countones(valid_q)))
  `CB_COVER(Full, count_q == CountW'(LiveTagDepth))

endmodule
