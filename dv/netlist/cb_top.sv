// Top level around the synthesized netlist

module cb_top
  import cb_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 1,
    parameter int unsigned SLOT_UNITS  = 64,
    parameter int unsigned ROB_ENTRIES = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // LLR stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [  LlrBeatW-1:0] s_axis_tdata,
    input  logic [  FillTagW-1:0] s_axis_tuser,
    input  logic                  s_axis_tlast,
    // host registers
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          15:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [          15:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    // host memory
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AxiAddrW-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [  AxiDataW-1:0] m_axi_wdata,
    output logic [AxiDataW/8-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AxiAddrW-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AxiDataW-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    // interrupt
    output logic                  irq_o
);

  // The control outputs must be known from this rising edge after the release of rst_ni
  localparam int unsigned KnownAfterEdges = 4;
  localparam int unsigned NumControls = 14;
  localparam string ControlNames[NumControls] = '{
      "s_axis_tready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_bresp",
      "s_axil_arready",
      "s_axil_rvalid",
      "s_axil_rresp",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "irq_o"
  };

  logic            [1:0] control_values     [NumControls];
  longint unsigned       since_release = 0;
  longint unsigned       cycles = 0;
  longint unsigned       checked_cycles = 0;
  longint unsigned       unknown_cycles = 0;
  int unsigned           releases = 0;
  string                 last_unknown = "";

  // Check the build against the synthesized one
  localparam bit CoresMatch = NUM_CORES == `CB_NETLIST_NUM_CORES;
  localparam bit SlotsMatch = SLOT_UNITS == `CB_NETLIST_SLOT_UNITS;
  localparam bit EntriesMatch = ROB_ENTRIES == `CB_NETLIST_ROB_ENTRIES;

  initial begin
    if (!(CoresMatch && SlotsMatch && EntriesMatch)) begin
      $fatal(1, "netlist: testbench build %0d/%0d/%0d is not the synthesized %0d/%0d/%0d",
             NUM_CORES, SLOT_UNITS, ROB_ENTRIES, `CB_NETLIST_NUM_CORES, `CB_NETLIST_SLOT_UNITS,
             `CB_NETLIST_ROB_ENTRIES);
    end
  end

  cb_top_netlist u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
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

  assign control_values = '{
          {1'b0, s_axis_tready},
          {1'b0, s_axil_awready},
          {1'b0, s_axil_wready},
          {1'b0, s_axil_bvalid},
          s_axil_bresp,
          {1'b0, s_axil_arready},
          {1'b0, s_axil_rvalid},
          s_axil_rresp,
          {1'b0, m_axi_awvalid},
          {1'b0, m_axi_wvalid},
          {1'b0, m_axi_bready},
          {1'b0, m_axi_arvalid},
          {1'b0, m_axi_rready},
          {1'b0, irq_o}
      };

  // Check the control outputs on every edge from the fixed one until the next reset. Values
  // are sampled before the edge, because cell outputs change in the same time step.
  always @(posedge clk_i) begin
    string unknown;

    cycles++;
    if ($sampled(rst_ni) !== 1'b1) begin
      since_release = 0;
      last_unknown  = "";
    end else begin
      since_release++;
    end

    if (since_release >= KnownAfterEdges) begin
      unknown = "";
      foreach (control_values[i]) begin
        if ($isunknown($sampled(control_values[i]))) begin
          unknown = {unknown, " ", ControlNames[i]};
        end
      end
      checked_cycles++;
      if (since_release == KnownAfterEdges) begin
        releases++;
        if (unknown == "") begin
          $display("netlist: control outputs known %0d edges after reset release %0d",
                   KnownAfterEdges, releases);
        end
      end
      if (unknown != "") begin
        unknown_cycles++;
      end

      // Report a change of the unknown set only, to keep a stuck X from flooding the log
      if (unknown != "" && unknown != last_unknown) begin
        $error("netlist: control outputs unknown %0d edges after reset release %0d:%s",
               since_release, releases, unknown);
      end
      last_unknown = unknown;
    end
  end

  final begin
    $display("netlist: %0d cycles, control outputs checked on %0d, unknown on %0d", cycles,
             checked_cycles, unknown_cycles);
  end

endmodule
