// Two-port RAM with one write and one read port on the same clock. Up to
// 4 kbit it is a plain flop array unless FORCE_MACRO asks for the macro,
// above that the ASAP7 register-file macro of the same depth, with a
// narrower word zero-padded. Read data is only defined in the cycle after a
// read, and a read of the address written in the same cycle returns
// undefined data, so users bypass that case.
module gw_ram_1r1w #(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned WIDTH       = 32,
    parameter bit          FORCE_MACRO = 1'b0
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned MaxFlopBits = 4096;

  if (DEPTH * WIDTH <= MaxFlopBits && !FORCE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
`ifndef SYNTHESIS
      // Return scrambled data wherever the macro would return undefined data,
      // so a user that depends on it fails in simulation.
      if (!re) begin
        rdata <= ~rdata;
      end else if (we && waddr == raddr) begin
        rdata <= ~mem[raddr];
      end
`endif
    end

  end else if ((DEPTH == 32 && WIDTH <= 46) || (DEPTH == 64 && WIDTH <= 64)
      || (DEPTH == 128 && WIDTH <= 64)) begin : g_macro
    localparam int unsigned MacroWidth = DEPTH == 32 ? 46 : 64;

    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata;

    always_comb begin
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = wdata;
    end
    assign rdata = macro_rdata[WIDTH-1:0];

    if (DEPTH == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (macro_wdata),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(macro_rdata)
      );
    end else if (DEPTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (macro_wdata),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(macro_rdata)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (macro_wdata),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(macro_rdata)
      );
    end

  end else begin : g_unsupported
    $error("gw_ram_1r1w: no register-file macro for %0d x %0d bits", DEPTH, WIDTH);
  end

endmodule
