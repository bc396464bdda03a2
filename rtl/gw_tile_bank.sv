// One bank of a tile buffer: 128 words of a whole row group in two macros
module gw_tile_bank #(
    parameter int unsigned BankAddrW = 7,
    parameter int unsigned WordW = 128
) (
    input  logic                 clk,
    input  logic                 ce_low,
    input  logic                 ce_high,
    input  logic                 we,
    input  logic [BankAddrW-1:0] addr,
    input  logic [    WordW-1:0] wdata,
    output logic [    WordW-1:0] rdata
);

  localparam int unsigned HalfW = WordW / 2;

  // Lanes 0 to 3 in one macro and lanes 4 to 7 in the other. A read enables
  // only the half that holds the wanted lane.
  gw_ram_sp #(
      .DEPTH(1 << BankAddrW),
      .WIDTH(HalfW)
  ) u_low (
      .clk  (clk),
      .ce   (ce_low),
      .we   (we),
      .addr (addr),
      .wdata(wdata[HalfW-1:0]),
      .rdata(rdata[HalfW-1:0])
  );

  gw_ram_sp #(
      .DEPTH(1 << BankAddrW),
      .WIDTH(HalfW)
  ) u_high (
      .clk  (clk),
      .ce   (ce_high),
      .we   (we),
      .addr (addr),
      .wdata(wdata[WordW-1:HalfW]),
      .rdata(rdata[WordW-1:HalfW])
  );

endmodule
