// Reset of the synthesized gw_top netlist from unknown state
`timescale 1ns / 1ps

module tb_gate_reset;

  // Widths as in gw_pkg, which Icarus cannot read
  localparam int AxilAddrW = 12;
  localparam int AxilDataW = 32;
  localparam int AddrW = 48;
  localparam int DataW = 256;
  localparam int StrbW = DataW / 8;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 200;
  localparam int Controls = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Register port
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [AxilAddrW-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [AxilDataW-1:0] s_axil_wdata = '0;
  logic [AxilDataW/8-1:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AxilAddrW-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // Read master
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b1;
  logic [AddrW-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic [DataW-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;

  // Write master
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b1;
  logic [AddrW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b1;
  logic [DataW-1:0] m_axi_wdata;
  logic [StrbW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [1:0] m_axi_bresp = '0;

  logic irq;

  gw_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

  always #1 clk = ~clk;

  // Control outputs, in the order of the names below
  wire [Controls-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  function automatic string control_name(input int index);
    case (index)
      10: return "s_axil_awready";
      9: return "s_axil_wready";
      8: return "s_axil_bvalid";
      7: return "s_axil_arready";
      6: return "s_axil_rvalid";
      5: return "m_axi_arvalid";
      4: return "m_axi_rready";
      3: return "m_axi_awvalid";
      2: return "m_axi_wvalid";
      1: return "m_axi_bready";
      default: return "irq";
    endcase
  endfunction

  logic [Controls-1:0] unknown_seen = '0;
  int cycle;

  // Every control output must be known from the first edge after reset
  // is released, and stay known while the ports are idle
  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < IdleCycles; cycle++) begin
      @(posedge clk);
      #0.5;
      for (int index = 0; index < Controls; index++) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          if (!unknown_seen[index]) begin
            $display("cycle %0d after reset: %s is %b", cycle, control_name(index),
                     controls[index]);
          end
          unknown_seen[index] = 1'b1;
        end
      end
    end

    if (unknown_seen != '0) begin
      $display("FAIL gate_reset: %0d of %0d control outputs unknown after reset",
               $countones(unknown_seen), Controls);
      $fatal(1);
    end
    $display("PASS gate_reset: %0d control outputs known for %0d cycles after reset", Controls,
             IdleCycles);
    $finish;
  end

endmodule
