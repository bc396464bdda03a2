// One skewed bank of a tile buffer: 400 words of two cells in two macros
module gw_tile_bank #(
    parameter int unsigned BankAddrW = 9,
    parameter int unsigned WordW = 32
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [BankAddrW-1:0] addr,
    input  logic [    WordW-1:0] wdata,
    output logic [    WordW-1:0] rdata
);

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

  logic [WordW-1:0] lower_rdata;
  logic [WordW-1:0] upper_rdata;
  logic             upper_read;

  gw_ram_sp #(
      .DEPTH(MacroDepth),
      .WIDTH(WordW)
  ) u_lower (
      .clk  (clk),
      .ce   (ce && !addr[MacroAddrW]),
      .we   (we),
      .addr (addr[MacroAddrW-1:0]),
      .wdata(wdata),
      .rdata(lower_rdata)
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
      .rdata(upper_rdata)
  );

  always_ff @(posedge clk) begin
    if (ce && !we) begin
      upper_read <= addr[MacroAddrW];
    end
  end

  assign rdata = upper_read ? upper_rdata : lower_rdata;

endmodule
