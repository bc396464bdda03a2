// Two gw_top instances with flat ports for the C++ harness
module gw_harness
  import gw_pkg::*;
#(
    parameter int unsigned INSTANCES = 1,
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP = 1'b0
) (
    input  logic clk,
    input  logic i0_rst_n,
    input  logic i0_s_axil_awvalid,
    output logic i0_s_axil_awready,
    input  logic [AxilAddrW-1:0] i0_s_axil_awaddr,
    input  logic [2:0] i0_s_axil_awprot,
    input  logic i0_s_axil_wvalid,
    output logic i0_s_axil_wready,
    input  logic [AxilDataW-1:0] i0_s_axil_wdata,
    input  logic [AxilDataW/8-1:0] i0_s_axil_wstrb,
    output logic i0_s_axil_bvalid,
    input  logic i0_s_axil_bready,
    output logic [1:0] i0_s_axil_bresp,
    input  logic i0_s_axil_arvalid,
    output logic i0_s_axil_arready,
    input  logic [AxilAddrW-1:0] i0_s_axil_araddr,
    input  logic [2:0] i0_s_axil_arprot,
    output logic i0_s_axil_rvalid,
    input  logic i0_s_axil_rready,
    output logic [AxilDataW-1:0] i0_s_axil_rdata,
    output logic [1:0] i0_s_axil_rresp,
    output logic i0_m_axi_arvalid,
    input  logic i0_m_axi_arready,
    output logic [AddrW-1:0] i0_m_axi_araddr,
    output logic [7:0] i0_m_axi_arlen,
    output logic [2:0] i0_m_axi_arsize,
    output logic [1:0] i0_m_axi_arburst,
    output logic [3:0] i0_m_axi_arcache,
    output logic [2:0] i0_m_axi_arprot,
    input  logic i0_m_axi_rvalid,
    output logic i0_m_axi_rready,
    input  logic [DataW-1:0] i0_m_axi_rdata,
    input  logic [1:0] i0_m_axi_rresp,
    input  logic i0_m_axi_rlast,
    output logic i0_m_axi_awvalid,
    input  logic i0_m_axi_awready,
    output logic [AddrW-1:0] i0_m_axi_awaddr,
    output logic [7:0] i0_m_axi_awlen,
    output logic [2:0] i0_m_axi_awsize,
    output logic [1:0] i0_m_axi_awburst,
    output logic [3:0] i0_m_axi_awcache,
    output logic [2:0] i0_m_axi_awprot,
    output logic i0_m_axi_wvalid,
    input  logic i0_m_axi_wready,
    output logic [DataW-1:0] i0_m_axi_wdata,
    output logic [StrbW-1:0] i0_m_axi_wstrb,
    output logic i0_m_axi_wlast,
    input  logic i0_m_axi_bvalid,
    output logic i0_m_axi_bready,
    input  logic [1:0] i0_m_axi_bresp,
    output logic i0_irq,
    input  logic i1_rst_n,
    input  logic i1_s_axil_awvalid,
    output logic i1_s_axil_awready,
    input  logic [AxilAddrW-1:0] i1_s_axil_awaddr,
    input  logic [2:0] i1_s_axil_awprot,
    input  logic i1_s_axil_wvalid,
    output logic i1_s_axil_wready,
    input  logic [AxilDataW-1:0] i1_s_axil_wdata,
    input  logic [AxilDataW/8-1:0] i1_s_axil_wstrb,
    output logic i1_s_axil_bvalid,
    input  logic i1_s_axil_bready,
    output logic [1:0] i1_s_axil_bresp,
    input  logic i1_s_axil_arvalid,
    output logic i1_s_axil_arready,
    input  logic [AxilAddrW-1:0] i1_s_axil_araddr,
    input  logic [2:0] i1_s_axil_arprot,
    output logic i1_s_axil_rvalid,
    input  logic i1_s_axil_rready,
    output logic [AxilDataW-1:0] i1_s_axil_rdata,
    output logic [1:0] i1_s_axil_rresp,
    output logic i1_m_axi_arvalid,
    input  logic i1_m_axi_arready,
    output logic [AddrW-1:0] i1_m_axi_araddr,
    output logic [7:0] i1_m_axi_arlen,
    output logic [2:0] i1_m_axi_arsize,
    output logic [1:0] i1_m_axi_arburst,
    output logic [3:0] i1_m_axi_arcache,
    output logic [2:0] i1_m_axi_arprot,
    input  logic i1_m_axi_rvalid,
    output logic i1_m_axi_rready,
    input  logic [DataW-1:0] i1_m_axi_rdata,
    input  logic [1:0] i1_m_axi_rresp,
    input  logic i1_m_axi_rlast,
    output logic i1_m_axi_awvalid,
    input  logic i1_m_axi_awready,
    output logic [AddrW-1:0] i1_m_axi_awaddr,
    output logic [7:0] i1_m_axi_awlen,
    output logic [2:0] i1_m_axi_awsize,
    output logic [1:0] i1_m_axi_awburst,
    output logic [3:0] i1_m_axi_awcache,
    output logic [2:0] i1_m_axi_awprot,
    output logic i1_m_axi_wvalid,
    input  logic i1_m_axi_wready,
    output logic [DataW-1:0] i1_m_axi_wdata,
    output logic [StrbW-1:0] i1_m_axi_wstrb,
    output logic i1_m_axi_wlast,
    input  logic i1_m_axi_bvalid,
    output logic i1_m_axi_bready,
    input  logic [1:0] i1_m_axi_bresp,
    output logic i1_irq
);

  // Builds without the logUp path leave LOGUP off the instances, so they
  // elaborate against a gw_top that does not have the parameter yet
  gw_top #(
      .INSTANCE_ID(0),
      .KECCAK(KECCAK),
`ifdef GW_HARNESS_LOGUP
      .LOGUP(LOGUP),
`endif
      .RIPEMD(RIPEMD)
  ) u_top0 (
      .clk(clk),
      .rst_n(i0_rst_n),
      .s_axil_awvalid(i0_s_axil_awvalid),
      .s_axil_awready(i0_s_axil_awready),
      .s_axil_awaddr(i0_s_axil_awaddr),
      .s_axil_awprot(i0_s_axil_awprot),
      .s_axil_wvalid(i0_s_axil_wvalid),
      .s_axil_wready(i0_s_axil_wready),
      .s_axil_wdata(i0_s_axil_wdata),
      .s_axil_wstrb(i0_s_axil_wstrb),
      .s_axil_bvalid(i0_s_axil_bvalid),
      .s_axil_bready(i0_s_axil_bready),
      .s_axil_bresp(i0_s_axil_bresp),
      .s_axil_arvalid(i0_s_axil_arvalid),
      .s_axil_arready(i0_s_axil_arready),
      .s_axil_araddr(i0_s_axil_araddr),
      .s_axil_arprot(i0_s_axil_arprot),
      .s_axil_rvalid(i0_s_axil_rvalid),
      .s_axil_rready(i0_s_axil_rready),
      .s_axil_rdata(i0_s_axil_rdata),
      .s_axil_rresp(i0_s_axil_rresp),
      .m_axi_arvalid(i0_m_axi_arvalid),
      .m_axi_arready(i0_m_axi_arready),
      .m_axi_araddr(i0_m_axi_araddr),
      .m_axi_arlen(i0_m_axi_arlen),
      .m_axi_arsize(i0_m_axi_arsize),
      .m_axi_arburst(i0_m_axi_arburst),
      .m_axi_arcache(i0_m_axi_arcache),
      .m_axi_arprot(i0_m_axi_arprot),
      .m_axi_rvalid(i0_m_axi_rvalid),
      .m_axi_rready(i0_m_axi_rready),
      .m_axi_rdata(i0_m_axi_rdata),
      .m_axi_rresp(i0_m_axi_rresp),
      .m_axi_rlast(i0_m_axi_rlast),
      .m_axi_awvalid(i0_m_axi_awvalid),
      .m_axi_awready(i0_m_axi_awready),
      .m_axi_awaddr(i0_m_axi_awaddr),
      .m_axi_awlen(i0_m_axi_awlen),
      .m_axi_awsize(i0_m_axi_awsize),
      .m_axi_awburst(i0_m_axi_awburst),
      .m_axi_awcache(i0_m_axi_awcache),
      .m_axi_awprot(i0_m_axi_awprot),
      .m_axi_wvalid(i0_m_axi_wvalid),
      .m_axi_wready(i0_m_axi_wready),
      .m_axi_wdata(i0_m_axi_wdata),
      .m_axi_wstrb(i0_m_axi_wstrb),
      .m_axi_wlast(i0_m_axi_wlast),
      .m_axi_bvalid(i0_m_axi_bvalid),
      .m_axi_bready(i0_m_axi_bready),
      .m_axi_bresp(i0_m_axi_bresp),
      .irq(i0_irq)
  );

  if (INSTANCES > 1) begin : g_second
    gw_top #(
        .INSTANCE_ID(1),
        .KECCAK(KECCAK),
`ifdef GW_HARNESS_LOGUP
        .LOGUP(LOGUP),
`endif
        .RIPEMD(RIPEMD)
    ) u_top1 (
        .clk(clk),
        .rst_n(i1_rst_n),
        .s_axil_awvalid(i1_s_axil_awvalid),
        .s_axil_awready(i1_s_axil_awready),
        .s_axil_awaddr(i1_s_axil_awaddr),
        .s_axil_awprot(i1_s_axil_awprot),
        .s_axil_wvalid(i1_s_axil_wvalid),
        .s_axil_wready(i1_s_axil_wready),
        .s_axil_wdata(i1_s_axil_wdata),
        .s_axil_wstrb(i1_s_axil_wstrb),
        .s_axil_bvalid(i1_s_axil_bvalid),
        .s_axil_bready(i1_s_axil_bready),
        .s_axil_bresp(i1_s_axil_bresp),
        .s_axil_arvalid(i1_s_axil_arvalid),
        .s_axil_arready(i1_s_axil_arready),
        .s_axil_araddr(i1_s_axil_araddr),
        .s_axil_arprot(i1_s_axil_arprot),
        .s_axil_rvalid(i1_s_axil_rvalid),
        .s_axil_rready(i1_s_axil_rready),
        .s_axil_rdata(i1_s_axil_rdata),
        .s_axil_rresp(i1_s_axil_rresp),
        .m_axi_arvalid(i1_m_axi_arvalid),
        .m_axi_arready(i1_m_axi_arready),
        .m_axi_araddr(i1_m_axi_araddr),
        .m_axi_arlen(i1_m_axi_arlen),
        .m_axi_arsize(i1_m_axi_arsize),
        .m_axi_arburst(i1_m_axi_arburst),
        .m_axi_arcache(i1_m_axi_arcache),
        .m_axi_arprot(i1_m_axi_arprot),
        .m_axi_rvalid(i1_m_axi_rvalid),
        .m_axi_rready(i1_m_axi_rready),
        .m_axi_rdata(i1_m_axi_rdata),
        .m_axi_rresp(i1_m_axi_rresp),
        .m_axi_rlast(i1_m_axi_rlast),
        .m_axi_awvalid(i1_m_axi_awvalid),
        .m_axi_awready(i1_m_axi_awready),
        .m_axi_awaddr(i1_m_axi_awaddr),
        .m_axi_awlen(i1_m_axi_awlen),
        .m_axi_awsize(i1_m_axi_awsize),
        .m_axi_awburst(i1_m_axi_awburst),
        .m_axi_awcache(i1_m_axi_awcache),
        .m_axi_awprot(i1_m_axi_awprot),
        .m_axi_wvalid(i1_m_axi_wvalid),
        .m_axi_wready(i1_m_axi_wready),
        .m_axi_wdata(i1_m_axi_wdata),
        .m_axi_wstrb(i1_m_axi_wstrb),
        .m_axi_wlast(i1_m_axi_wlast),
        .m_axi_bvalid(i1_m_axi_bvalid),
        .m_axi_bready(i1_m_axi_bready),
        .m_axi_bresp(i1_m_axi_bresp),
        .irq(i1_irq)
    );
  end else begin : g_single
    assign i1_s_axil_awready = '0;
    assign i1_s_axil_wready = '0;
    assign i1_s_axil_bvalid = '0;
    assign i1_s_axil_bresp = '0;
    assign i1_s_axil_arready = '0;
    assign i1_s_axil_rvalid = '0;
    assign i1_s_axil_rdata = '0;
    assign i1_s_axil_rresp = '0;
    assign i1_m_axi_arvalid = '0;
    assign i1_m_axi_araddr = '0;
    assign i1_m_axi_arlen = '0;
    assign i1_m_axi_arsize = '0;
    assign i1_m_axi_arburst = '0;
    assign i1_m_axi_arcache = '0;
    assign i1_m_axi_arprot = '0;
    assign i1_m_axi_rready = '0;
    assign i1_m_axi_awvalid = '0;
    assign i1_m_axi_awaddr = '0;
    assign i1_m_axi_awlen = '0;
    assign i1_m_axi_awsize = '0;
    assign i1_m_axi_awburst = '0;
    assign i1_m_axi_awcache = '0;
    assign i1_m_axi_awprot = '0;
    assign i1_m_axi_wvalid = '0;
    assign i1_m_axi_wdata = '0;
    assign i1_m_axi_wstrb = '0;
    assign i1_m_axi_wlast = '0;
    assign i1_m_axi_bready = '0;
    assign i1_irq = '0;
  end

endmodule
