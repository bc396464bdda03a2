// One skewed bank of a tile buffer: 400 words of two cells in two macros
module gw_tile_bank #(
    parameter int unsigned BankAddrW = 9,
    parameter int unsigned WordW = 32
) (
    input  logic                   clk,
    input  logic                   ce,
    input  logic                   we,
    input  logic [  BankAddrW-1:0] addr,
    input  logic [      WordW-1:0] wdata,
    output logic [2*WordW-1:0]     rdata
);

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

  // Both macro words go out, upper above lower, and the reader picks one
  // with its own copy of the top address bit. That folds the macro select
  // into the reader's cell select.
  gw_ram_sp #(
      .DEPTH(MacroDepth),
      .WIDTH(WordW)
  ) u_lower (
      .clk  (clk),
      .ce   (ce && !addr[MacroAddrW]),
      .we   (we),
      .addr (addr[MacroAddrW-1:0]),
      .wdata(wdata),
      .rdata(rdata[WordW-1:0])
  );

  gw_ram_sp #(
      .DEPTH(MacroDepth),
      .WIDTH(WordW)
  ) u_upper (
      .clk  (clk),
      .ce   (ce && addr[MacroAddrW]),
      .we   (we),
      .addr (addr[MacroAddrW-1:0]),
      .wdata(wdata),
      .rdata(rdata[2*WordW-1:WordW])
  );

endmodule
