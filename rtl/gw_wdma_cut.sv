// Burst cutter for one write source. It holds the command being cut and
// offers one INCR burst at a time, at most 16 beats and never across a 4 KiB
// page. The address is kept as a page number and a beat offset within the
// page, and a burst that ends on a page end only sets wrap, so the page
// number is stepped by the one incrementer in gw_wdma behind the source
// select. The burst length follows from the beats left and the offset with
// small compares. Sources whose commands are always one beat (BeatsW of 1)
// only hold the address. A command of zero beats is taken and dropped.
module gw_wdma_cut
  import gw_pkg::*;
#(
    parameter int unsigned BeatsW = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              cmd_valid,
    output logic                              cmd_ready,
    input  addr_t                             cmd_addr,
    input  logic  [               BeatsW-1:0] cmd_beats,
    output logic                              burst_valid,
    input  logic                              burst_grant,
    output logic  [               AddrW-1:12] burst_page,
    output logic                              burst_wrap,
    output logic  [     11:$clog2(BeatBytes)] burst_offset,
    output logic  [$clog2(MaxBurstBeats)-1:0] burst_len,
    output logic                              burst_last,
    input  logic  [               AddrW-1:12] next_page
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBeatW = 12 - BeatShift;
  localparam int unsigned BurstCountW = $clog2(MaxBurstBeats) + 1;

  typedef logic [AddrW-1:12] page_t;
  typedef logic [PageBeatW-1:0] offset_t;
  typedef logic [BurstCountW-1:0] count_t;

  localparam count_t FullBurst = count_t'(MaxBurstBeats);

  logic    valid;
  logic    load;
  page_t   page;
  offset_t offset;

  assign load         = cmd_valid && cmd_ready && !flush;
  assign cmd_ready    = !valid || flush;

  assign burst_valid  = valid;
  assign burst_page   = page;
  assign burst_offset = offset;

  if (BeatsW == 1) begin : g_one
    page_t unused_next_page;

    assign unused_next_page = next_page;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid <= 1'b0;
      end else if (load) begin
        valid <= cmd_beats[0];
      end else if (burst_grant) begin
        valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        page   <= cmd_addr[AddrW-1:12];
        offset <= cmd_addr[11:BeatShift];
      end
    end

    assign burst_wrap = 1'b0;
    assign burst_len  = '0;
    assign burst_last = 1'b1;
  end else begin : g_many
    logic   [ BeatsW-1:0] remaining;
    logic                 wrap;
    logic                 fits;
    logic   [PageBeatW:0] to_page;
    count_t               cap;
    count_t               count;
    logic   [PageBeatW:0] offset_sum;

    // Burst on offer: up to 16 beats and no further than the page end
    assign fits = remaining[BeatsW-1:BurstCountW-1] == '0 || remaining == BeatsW'(FullBurst);
    assign to_page = (PageBeatW + 1)'(1 << PageBeatW) - (PageBeatW + 1)'(offset);
    assign cap = fits ? count_t'(remaining) : FullBurst;
    assign count = ((PageBeatW + 1)'(cap) <= to_page) ? cap : count_t'(to_page);

    assign offset_sum = {1'b0, offset} + (PageBeatW + 1)'(count);

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid <= 1'b0;
      end else if (load) begin
        valid <= cmd_beats != '0;
      end else if (burst_grant && burst_last) begin
        valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        page      <= cmd_addr[AddrW-1:12];
        offset    <= cmd_addr[11:BeatShift];
        wrap      <= 1'b0;
        remaining <= cmd_beats;
      end else if (burst_grant) begin
        page           <= next_page;
        {wrap, offset} <= offset_sum;
        remaining      <= remaining - BeatsW'(count);
      end
    end

    assign burst_wrap = wrap;
    assign burst_len  = $bits(burst_len)'(count - count_t'(1));
    assign burst_last = fits && (PageBeatW + 1)'(cap) <= to_page;
  end

endmodule
