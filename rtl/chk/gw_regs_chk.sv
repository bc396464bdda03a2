// Assertions on the register slave, bound into every gw_regs
module gw_regs_chk
  import gw_pkg::*;
#(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                 awvalid,
    input logic                 awready,
    input logic [AxilAddrW-1:0] awaddr,
    input logic                 wvalid,
    input logic                 wready,
    input logic [AxilDataW-1:0] wdata,
    input logic [          3:0] wstrb,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          1:0] bresp,
    input logic                 arvalid,
    input logic                 arready,
    input logic [AxilAddrW-1:0] araddr,
    input logic                 rvalid,
    input logic                 rready,
    input logic [AxilDataW-1:0] rdata,
    input logic [          1:0] rresp,

    input logic       irq,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable
);

  // Outputs are flops with a synchronous reset, so they are low in every
  // cycle after an edge in reset
  logic was_reset;

  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid
      && !irq);

  // Requests from the master hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ));
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  // Address and data of a write are taken together
  assert property (@(posedge clk) disable iff (!rst_n) awready == wready);
  assert property (@(posedge clk) disable iff (!rst_n) awready |-> awvalid && wvalid);
  assert property (@(posedge clk) disable iff (!rst_n) arready |-> arvalid);

  // One access at a time: a new one only after the last response is taken
  assert property (@(posedge clk) disable iff (!rst_n) awready || arready |-> !bvalid && !rvalid);
  assert property (@(posedge clk) disable iff (!rst_n) !(awready && arready));
  assert property (@(posedge clk) disable iff (!rst_n) !(bvalid && rvalid));

  // Responses follow their requests and hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bvalid
  ) && bvalid |-> $past(
      awvalid && awready
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rvalid
  ) && rvalid |-> $past(
      arvalid && arready
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == RespOkay);
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == RespOkay);

  // ID names the hashes and paths of the build
  logic id_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_read <= 1'b0;
    end else if (arvalid && arready) begin
      id_read <= araddr[AxilAddrW-1:2] == RegId[AxilAddrW-1:2];
    end
  end

  a_id_paths :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && id_read |-> rdata[7:3] == {1'b0, LOGUP, RIPEMD, KECCAK, 1'b1});

  // Level interrupt, registered
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) irq == $past(
      |(irq_status & irq_enable)
  ));

endmodule

bind gw_regs gw_regs_chk #(
    .KECCAK(KECCAK),
    .RIPEMD(RIPEMD),
    .LOGUP (LOGUP)
) u_gw_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .awvalid   (s_axil_awvalid),
    .awready   (s_axil_awready),
    .awaddr    (s_axil_awaddr),
    .wvalid    (s_axil_wvalid),
    .wready    (s_axil_wready),
    .wdata     (s_axil_wdata),
    .wstrb     (s_axil_wstrb),
    .bvalid    (s_axil_bvalid),
    .bready    (s_axil_bready),
    .bresp     (s_axil_bresp),
    .arvalid   (s_axil_arvalid),
    .arready   (s_axil_arready),
    .araddr    (s_axil_araddr),
    .rvalid    (s_axil_rvalid),
    .rready    (s_axil_rready),
    .rdata     (s_axil_rdata),
    .rresp     (s_axil_rresp),
    .irq       (irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable)
);
