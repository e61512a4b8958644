// Round-robin choice of a free core

`include "cb_assert.svh"

module cb_sched_pick #(
    parameter int unsigned NumCores = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumCores-1:0] free_i,
    input  logic                dispatch_i,
    output logic [NumCores-1:0] grant_o,
    output logic                any_o
);

  localparam int unsigned CoreIdxW = (NumCores > 1) ? $clog2(NumCores) : 1;

  logic [NumCores-1:0] core_grant;
  logic [CoreIdxW-1:0] rr_q;
  logic any_core;

  // Pick a free online core round-robin, first from the last one served upwards
  always_comb begin
    logic [NumCores-1:0] upper;
    for (int unsigned core = 0; core < NumCores; core++) begin
      upper[core] = free_i[core] && (CoreIdxW'(core) >= rr_q);
    end
    core_grant = '0;
    any_core   = 1'b0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!any_core && upper[core]) begin
        any_core = 1'b1;
        core_grant[core] = 1'b1;
      end
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!any_core && free_i[core]) begin
        any_core = 1'b1;
        core_grant[core] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (dispatch_i) begin
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (core_grant[core]) begin
          rr_q <= (core == NumCores - 1) ? '0 : CoreIdxW'(core + 1);
        end
      end
    end
  end

  assign grant_o = core_grant;
  assign any_o   = any_core;

  // Check the grant against the free cores
  `CB_ASSERT(GrantOneFree, $onehot0(core_grant) && ((core_grant & ~free_i) == '0))
  `CB_ASSERT(GrantWhenFree, any_core == (free_i != '0))
  `CB_ASSERT(DispatchGranted, dispatch_i |-> any_core)

endmodule
