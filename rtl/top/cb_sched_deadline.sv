// Cycle counter and expiry sum

`include "cb_assert.svh"

module cb_sched_deadline
  import cb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 accept_i,
    input  logic [DeadlineW-2:0] deadline_i,
    output logic [DeadlineW-1:0] now_o,
    output logic [DeadlineW-1:0] expiry_o
);

  localparam int unsigned ExpiryLowW = DeadlineW / 2;
  localparam int unsigned ExpiryHighW = DeadlineW - ExpiryLowW;
  localparam logic [DeadlineW-1:0] AheadCycles = DeadlineW'(2);

  logic [DeadlineW-1:0] now_q;
  logic [DeadlineW-1:0] now_ahead_q;
  logic [DeadlineW-1:0] deadline_full;
  logic [ExpiryLowW:0] expiry_low_sum;
  logic [ExpiryLowW-1:0] expiry_low_q;
  logic expiry_carry_q;
  logic [ExpiryHighW-1:0] ahead_high_q;
  logic [ExpiryHighW-1:0] deadline_high_q;
  logic [DeadlineW-1:0] staged_expiry_q;

  // Count cycles for the deadlines. The counter is one bit wider than a
  // deadline, so an expiry compare matches exactly once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Keep a second counter two cycles ahead for the deadline sum. It leaves now_q
  // to the expiry compares, whose fan-out grows with the reorder buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_ahead_q <= AheadCycles;
    end else begin
      now_ahead_q <= now_ahead_q + 1'b1;
    end
  end

  // Add the deadline in two halves over the two cycles before the queue write.
  // This relies on the staged deadline holding still for two cycles before a
  // doorbell is accepted, which the doorbell check guarantees.
  assign deadline_full = DeadlineW'(deadline_i);
  assign expiry_low_sum = {1'b0, now_ahead_q[ExpiryLowW-1:0]} + {1'b0, deadline_full[ExpiryLowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expiry_carry_q <= 1'b0;
      expiry_low_q <= '0;
      ahead_high_q <= '0;
      deadline_high_q <= '0;
    end else begin
      {expiry_carry_q, expiry_low_q} <= expiry_low_sum;
      ahead_high_q <= now_ahead_q[DeadlineW-1:ExpiryLowW];
      deadline_high_q <= deadline_full[DeadlineW-1:ExpiryLowW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_expiry_q <= '0;
    end else begin
      staged_expiry_q <= {
        ahead_high_q + deadline_high_q + ExpiryHighW'(expiry_carry_q), expiry_low_q
      };
    end
  end

  assign now_o = now_q;
  assign expiry_o = staged_expiry_q;

  // Check the sum against the counter at the acceptance
  `CB_ASSERT(DeadlineSettledAtAccept, accept_i |-> $stable(deadline_i) && (deadline_i == $past
                                      (deadline_i, 2)))
  `CB_ASSERT(ExpiryIsDeadlineAhead,
             accept_i && (deadline_i != '0) |-> staged_expiry_q == now_q + deadline_full)
  `CB_ASSERT(AheadByTwo, now_ahead_q == now_q + AheadCycles)

endmodule
