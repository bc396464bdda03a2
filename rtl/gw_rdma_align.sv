// Byte realignment of the message stream. Each AXI beat is rotated by the
// request's start offset as it arrives, and its lower lanes wait in a holding
// register until the next AXI beat supplies the upper lanes (32 - offset and
// up) on the way into the output register. A request whose bytes end in the
// lower part of its last AXI beat finishes there, otherwise one more AXI beat
// (the tail) only finishes the last output beat.
module gw_rdma_align
  import gw_pkg::*;
#(
    parameter int unsigned BeatsW = 28
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // AXI beats of the message destination, in order. A beat is only offered
    // when take was high in this cycle or, for a buffer read, in the last one.
    input  logic        beat_valid,
    input  data_t       beat_data,
    input  logic  [1:0] beat_resp,
    output logic        take,

    // Shape of the current request
    input  logic              info_valid,
    input  logic [       4:0] info_offset,
    input  logic [BeatsW-1:0] info_beats,
    input  logic [       5:0] info_last_bytes,
    input  logic              info_tail,
    input  logic [ AddrW-6:0] info_start,
    output logic              info_pop,

    gw_rddata_if.src out,

    output logic        rd_err,
    output logic  [1:0] rd_err_resp,
    output addr_t       rd_err_addr,

    output logic idle
);

  localparam int unsigned Lanes = BeatBytes;
  localparam int unsigned OffsetW = $clog2(Lanes);
  localparam int unsigned BeatAddrW = AddrW - 5;

  typedef enum logic [1:0] {
    HoldEmpty,
    HoldPart,
    HoldFull
  } hold_state_e;

  // Request position
  logic                 first;
  logic [   BeatsW-1:0] out_left_q;
  logic [   BeatsW-1:0] out_left;
  logic [BeatAddrW-1:0] taken_addr;
  logic [BeatAddrW-1:0] beat_addr;
  logic                 need_high;
  logic                 need_low;
  logic                 last_out;
  logic                 low_complete;

  assign out_left     = first ? info_beats : out_left_q;
  assign beat_addr    = first ? info_start : taken_addr + 1'b1;
  assign need_high    = !first && (info_offset != '0);
  assign need_low     = (out_left != '0);
  assign last_out     = (out_left == BeatsW'(1));
  assign low_complete = (info_offset == '0) || (last_out && !info_tail);

  // Holding and output registers
  hold_state_e             hold_state;
  data_t                   hold_data;
  logic        [      5:0] hold_bytes;
  logic                    hold_last;
  logic                    hold_err;
  logic                    out_valid;
  data_t                   out_data;
  logic        [      5:0] out_bytes;
  logic                    out_last;
  logic                    out_err;

  logic                    out_free;
  logic                    hold_free;
  logic                    consume;
  logic                    do_high;
  logic                    do_low;
  logic                    err_beat;
  logic                    low_to_out;
  logic                    move;
  logic                    out_load;
  logic                    hold_load;
  logic        [      5:0] low_bytes;
  data_t                   rotated;
  logic        [Lanes-1:0] high_lanes;
  logic        [Lanes-1:0] lane_rotated;
  logic        [Lanes-1:0] lane_held;

  assign out_free  = !out_valid || out.ready;
  assign hold_free = (hold_state == HoldEmpty) || (hold_state == HoldFull && out_free);
  assign take      = info_valid && (need_high ? out_free : (!need_low || hold_free));
  assign consume   = beat_valid && take;
  assign do_high   = consume && need_high;
  assign do_low    = consume && need_low;
  assign info_pop  = consume && (!need_low || (last_out && !info_tail));
  assign err_beat  = beat_resp[1];
  assign low_bytes = last_out ? info_last_bytes : 6'd32;

  // A complete low step goes straight out when nothing is held and the
  // output is free, and a full holding register moves out when it can.
  assign move       = (hold_state == HoldFull) && out_free;
  assign low_to_out = do_low && low_complete && (hold_state == HoldEmpty) && out_free;
  assign out_load   = do_high || move || low_to_out;
  assign hold_load  = do_low && !low_to_out;

  // Rotate right by the offset, so byte offset + i of the beat lands in lane
  // i. Every select below is written as AND-OR so that each bit maps to one
  // AO22 or AO222 cell.
  always_comb begin
    rotated = beat_data;
    for (int level = 0; level < OffsetW; level++) begin
      rotated = (DataW'({rotated, rotated} >> (8 << level)) & {DataW{info_offset[level]}})
                | (rotated & {DataW{!info_offset[level]}});
    end
  end

  assign high_lanes = ~({Lanes{1'b1}} >> info_offset);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_rotated[lane] = low_to_out || (do_high && high_lanes[lane]);
      lane_held[lane]    = out_load && !lane_rotated[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_state <= HoldEmpty;
      out_valid  <= 1'b0;
      first      <= 1'b1;
    end else begin
      if (out_load) begin
        out_valid <= 1'b1;
      end else if (out.ready) begin
        out_valid <= 1'b0;
      end
      if (hold_load) begin
        hold_state <= low_complete ? HoldFull : HoldPart;
      end else if (do_high || move) begin
        hold_state <= HoldEmpty;
      end
      if (consume) begin
        first <= info_pop;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      out_data[8*lane+:8] <= (rotated[8*lane+:8] & {8{lane_rotated[lane]}})
                             | (hold_data[8*lane+:8] & {8{lane_held[lane]}})
                             | (out_data[8*lane+:8] & {8{!out_load}});
    end
    if (low_to_out) begin
      out_bytes <= low_bytes;
      out_last  <= last_out;
      out_err   <= err_beat;
    end else if (out_load) begin
      out_bytes <= hold_bytes;
      out_last  <= hold_last;
      out_err   <= hold_err || (do_high && err_beat);
    end
    hold_data <= (rotated & {DataW{hold_load}}) | (hold_data & {DataW{!hold_load}});
    if (hold_load) begin
      hold_bytes <= low_bytes;
      hold_last  <= last_out;
      hold_err   <= err_beat;
    end
    if (do_low) begin
      out_left_q <= out_left - 1'b1;
    end
    if (consume) begin
      taken_addr <= beat_addr;
    end
  end

  assign out.valid = out_valid;
  assign out.data  = out_data;
  assign out.bytes = out_bytes;
  assign out.last  = out_last;
  assign out.err   = out_err;

  // Read errors of the message destination. The response and address are
  // only valid while rd_err is high, so neither is held after the pulse.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_err <= 1'b0;
    end else begin
      rd_err <= consume && err_beat;
    end
  end

  always_ff @(posedge clk) begin
    rd_err_resp <= beat_resp;
  end

  assign rd_err_addr = {taken_addr, 5'b0};

  assign idle = (hold_state == HoldEmpty) && !out_valid && first;

endmodule
