// Read request front end of gw_rdma for one destination. It takes one byte
// range at a time, works out how many AXI beats and output beats it spans,
// and offers it burst by burst (at most 8 beats, never across 4 KiB) to the
// AR arbiter. The output side gets the request's shape from a small FIFO.
module gw_rdma_req
  import gw_pkg::*;
#(
    parameter int unsigned BeatsW = 28,
    parameter int unsigned InfoDepth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Byte range in
    input  logic         req_valid,
    output logic         req_ready,
    input  addr_t        req_addr,
    input  logic  [32:0] req_len,

    // Next burst
    output logic             burst_valid,
    output logic [AddrW-6:0] burst_beat_addr,
    output logic [      3:0] burst_beats,
    input  logic             burst_take,

    // Shape of the oldest request not yet delivered
    output logic              info_valid,
    output logic [       4:0] info_offset,
    output logic [BeatsW-1:0] info_beats,
    output logic [       5:0] info_last_bytes,
    output logic              info_tail,
    output logic [ AddrW-6:0] info_start,
    input  logic              info_pop,

    output logic idle
);

  localparam int unsigned BeatAddrW = AddrW - 5;
  localparam int unsigned InfoW = 5 + BeatsW + 6 + 1 + BeatAddrW;
  localparam int unsigned PtrW = $clog2(InfoDepth);
  localparam int unsigned PageBeatW = 7;

  typedef enum logic {
    StIdle,
    StRun
  } state_e;

  state_e                 state;
  logic   [BeatAddrW-1:0] cur_beat;
  logic   [   BeatsW-1:0] remaining;

  logic   [    InfoW-1:0] info_mem   [InfoDepth];
  logic   [     PtrW-1:0] info_wr;
  logic   [     PtrW-1:0] info_rd;
  logic   [       PtrW:0] info_count;
  logic                   info_full;
  logic                   info_push;
  logic   [    InfoW-1:0] info_in;

  // Request shape. With len = 32 * whole + part, the output side takes
  // whole + (part != 0) beats and the AXI side one more when the last
  // output beat spills past the end of an AXI beat (the tail).
  logic   [   BeatsW-1:0] whole;
  logic                   partial;
  logic   [          5:0] last_bytes;
  logic                   tail;
  logic   [   BeatsW-1:0] out_beats;
  logic   [   BeatsW-1:0] axi_beats;

  assign whole      = BeatsW'(req_len[32:5]);
  assign partial    = (req_len[4:0] != 5'd0);
  assign last_bytes = partial ? {1'b0, req_len[4:0]} : 6'd32;
  assign tail       = ({1'b0, req_addr[4:0]} + last_bytes) > 6'd32;
  assign out_beats  = whole + BeatsW'(partial);
  assign axi_beats  = whole + BeatsW'({partial && tail, partial ^ tail});
  assign info_in    = {req_addr[4:0], out_beats, last_bytes, tail, req_addr[AddrW-1:5]};

  // Burst size
  logic [PageBeatW:0] to_page;
  logic [        3:0] cap;
  logic [PageBeatW:0] page_sum;
  logic [ BeatsW+3:0] remaining_ext;
  logic [ BeatsW+3:0] cap_ext;
  logic [ BeatsW+3:0] beats_ext;

  assign to_page         = 8'd128 - {1'b0, cur_beat[PageBeatW-1:0]};
  assign cap             = (to_page < 8'd8) ? to_page[3:0] : 4'd8;

  assign remaining_ext   = {4'd0, remaining};
  assign cap_ext         = {BeatsW'(0), cap};
  assign beats_ext       = {BeatsW'(0), burst_beats};
  assign burst_beats     = (remaining_ext < cap_ext) ? remaining[3:0] : cap;

  assign burst_valid     = (state == StRun);
  assign burst_beat_addr = cur_beat;
  assign page_sum        = {1'b0, cur_beat[PageBeatW-1:0]} + 8'(burst_beats);

  // Intake
  assign info_full       = (info_count == (PtrW + 1)'(InfoDepth));
  assign req_ready       = flush || (state == StIdle && !info_full);
  assign info_push       = (state == StIdle) && req_valid && !info_full;
  assign idle            = (state == StIdle) && (info_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= StIdle;
    end else begin
      case (state)
        StIdle: begin
          if (info_push) begin
            state <= StRun;
          end
        end
        StRun: begin
          if (burst_take && remaining_ext == beats_ext) begin
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (info_push) begin
      cur_beat  <= req_addr[AddrW-1:5];
      remaining <= axi_beats;
    end
    if (burst_take) begin
      remaining <= remaining - beats_ext[BeatsW-1:0];
      // A burst ends at most at the page end, so only a carry out of the
      // beat-in-page field moves the page number.
      if (page_sum[PageBeatW]) begin
        cur_beat <= {cur_beat[BeatAddrW-1:PageBeatW] + 1'b1, PageBeatW'(0)};
      end else begin
        cur_beat[PageBeatW-1:0] <= page_sum[PageBeatW-1:0];
      end
    end
  end

  // Request shapes
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      info_wr    <= '0;
      info_rd    <= '0;
      info_count <= '0;
    end else begin
      if (info_push) begin
        info_wr <= info_wr + 1'b1;
      end
      if (info_pop) begin
        info_rd <= info_rd + 1'b1;
      end
      info_count <= info_count + (PtrW + 1)'(info_push) - (PtrW + 1)'(info_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (info_push) begin
      info_mem[info_wr] <= info_in;
    end
  end

  assign info_valid = (info_count != '0);
  assign {info_offset, info_beats, info_last_bytes, info_tail, info_start} = info_mem[info_rd];

endmodule
