// Register-file macro as the gw_mult proof sees it. Only the tracked line is
// stored, and any other read returns a free value. The counters never act on
// the data they hold, so nothing else needs to be kept.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [ 6:0] line;
  logic [63:0] word;
  logic [63:0] stored;

  assign line   = gw_mult_formal.track_line;
  assign stored = raddr_in == line ? word : gw_mult_formal.ram_junk;

  always_ff @(posedge wclk) begin
    if (wen_in && waddr_in == line) begin
      word <= (word & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Same read rules as the simulation model: an idle port and a read that
  // meets a write to its address return the inverted word
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= ~rdata_out;
    end else if (wen_in && waddr_in == raddr_in) begin
      rdata_out <= ~stored;
    end else begin
      rdata_out <= stored;
    end
  end

endmodule
