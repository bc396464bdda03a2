// Burst cutter of gw_rdma's message reads. It takes one range of AXI beats
// at a time and offers it burst by burst to the AR arbiter, at most
// MaxBeats beats and never across 4 KiB. The beat address it holds drives
// ARADDR while its burst waits on the bus, so it only moves when the burst
// has been accepted.
module gw_rdma_req
  import gw_pkg::*;
#(
    parameter int unsigned BeatsW   = 28,
    parameter int unsigned MaxBeats = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Range in, as first beat and beat count minus one
    input  logic              load,
    input  logic [ AddrW-6:0] load_beat,
    input  logic [BeatsW-1:0] load_beats_m1,
    output logic              idle,

    // Next burst
    output logic             burst_valid,
    output logic [AddrW-6:0] burst_beat_addr,
    output logic [      2:0] burst_len,
    output logic [      3:0] burst_beats,
    input  logic             burst_take
);

  localparam int unsigned BeatAddrW = AddrW - 5;
  localparam int unsigned PageBeatW = 7;
  localparam int unsigned LenW = 3;
  localparam logic [PageBeatW-1:0] MaxLen = PageBeatW'(MaxBeats - 1);

  typedef enum logic {
    StIdle,
    StRun
  } state_e;

  state_e                 state;
  logic   [BeatAddrW-1:0] cur_beat;
  logic   [   BeatsW-1:0] remaining;

  // Burst size. Both counts are kept minus one, so the beats left to the
  // page end are just the inverted beat-in-page field.
  logic   [PageBeatW-1:0] to_page;
  logic   [     LenW-1:0] cap;
  logic                   fits;
  logic   [  PageBeatW:0] page_sum;

  assign to_page         = ~cur_beat[PageBeatW-1:0];
  assign cap             = (to_page >= MaxLen) ? LenW'(MaxLen) : to_page[LenW-1:0];
  assign fits            = (remaining[BeatsW-1:LenW] == '0) && (remaining[LenW-1:0] <= cap);
  assign burst_len       = fits ? remaining[LenW-1:0] : cap;
  assign burst_beats     = {1'b0, burst_len} + 4'd1;

  assign burst_valid     = (state == StRun);
  assign burst_beat_addr = cur_beat;
  assign page_sum        = {1'b0, cur_beat[PageBeatW-1:0]} + 8'(burst_beats);
  assign idle            = (state == StIdle);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= StIdle;
    end else begin
      case (state)
        StIdle: begin
          if (load) begin
            state <= StRun;
          end
        end
        StRun: begin
          if (burst_take && fits) begin
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_beat  <= load_beat;
      remaining <= load_beats_m1;
    end
    if (burst_take) begin
      remaining <= remaining - BeatsW'(burst_beats);
      // A burst ends at most at the page end, so only a carry out of the
      // beat-in-page field moves the page number.
      if (page_sum[PageBeatW]) begin
        cur_beat <= {cur_beat[BeatAddrW-1:PageBeatW] + 1'b1, PageBeatW'(0)};
      end else begin
        cur_beat[PageBeatW-1:0] <= page_sum[PageBeatW-1:0];
      end
    end
  end

endmodule
