// Byte realignment of the message stream into 32-bit words. It walks the
// 4-byte lanes of each buffered beat while the beat sits on the buffer's read
// port, so only one lane is selected at a time. With the stream starting at
// byte s of a lane, the upper bytes of every lane wait in a 24-bit holding
// register and are completed by the low s bytes of the next lane, which can
// be the first lane of the next beat. One more request can wait behind the
// open one once every beat of the open one is stored.
module gw_rdma_align
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Requests. A request taken while another is open waits, and load_left
    // then counts the beats of the open one still stored.
    input  logic       load,
    input  logic [4:0] load_offset,
    input  logic [4:0] load_end,
    input  logic [5:0] load_left,
    output logic       open,
    output logic       waiting,

    // Oldest stored beat, valid while it sits on the read port. last_alone
    // marks the last beat of a request that has none waiting behind it.
    input  logic  beat_valid,
    input  data_t beat_data,
    input  logic  beat_err,
    input  logic  last_alone,
    output logic  beat_done,
    output logic  beat_ends,
    output logic  want_beat,

    gw_msg_if.src out,

    output logic idle
);

  localparam int unsigned Lanes = BeatBytes / 4;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned HeldW = 24;

  // Request position
  logic             fresh;
  logic             tail_pending;
  logic [LaneW-1:0] lane;
  logic [      1:0] shift;
  logic [      4:0] end_pos;
  logic [      4:0] wait_offset;
  logic [      4:0] wait_end;
  logic [      5:0] left;
  logic             beat_last;
  logic             last_lane;
  logic             tail_word;
  logic             prime;
  logic [      2:0] last_bytes;

  assign beat_last  = waiting ? (left == 6'd1) : last_alone;
  assign last_lane  = beat_last && (lane == end_pos[4:2]);
  assign last_bytes = {1'b0, end_pos[1:0] - shift} + 3'd1;

  // An unaligned stream spends its first lane filling the holding register,
  // and ends with a word of held bytes alone when the last lane holds more
  // than s of its bytes.
  assign prime      = fresh && (shift != '0);
  assign tail_word  = (shift != '0) && (end_pos[1:0] >= shift);

  // Steps
  logic word_free;
  logic lane_step;
  logic tail_step;
  logic word_load;
  logic word_last;
  logic closing;

  assign word_free = !out.valid || out.ready;
  assign lane_step = open && !tail_pending && beat_valid && (prime || word_free);
  assign tail_step = tail_pending && word_free;
  assign word_load = (lane_step && !prime) || tail_step;
  assign word_last = tail_step || (lane_step && last_lane && !tail_word);
  assign beat_done = lane_step && (lane == '1 || last_lane);
  assign closing   = lane_step && last_lane && tail_word;

  // What gw_rdma may know before out.ready: whether a step would finish the
  // beat, and whether a beat can be used at all
  assign beat_ends = open && !tail_pending && (lane == '1 || last_lane);
  assign want_beat = !tail_pending;

  // Lane select and byte merge. The held bytes sit at the top of the holding
  // register, so the word is a 4-byte window into {lane, held} that starts
  // s - 1 bytes up, or 3 for an aligned stream.
  logic [     31:0] lane_data;
  logic [HeldW-1:0] held;
  logic             held_err;
  logic [     55:0] window;
  logic [      1:0] window_pos;
  logic [     31:0] merged;

  assign lane_data  = beat_data[32*lane+:32];
  assign window     = {lane_data, held};
  assign window_pos = shift - 2'd1;
  assign merged     = window[8*window_pos+:32];

  // Request state. A request taken as the open one finishes goes straight
  // in, otherwise it waits.
  logic take_now;
  logic take_later;
  logic switch_over;

  assign take_now    = load && (!open || (word_last && !waiting));
  assign take_later  = load && !take_now;
  assign switch_over = word_last && waiting;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open         <= 1'b0;
      waiting      <= 1'b0;
      tail_pending <= 1'b0;
    end else begin
      open         <= (open && !word_last) || load || waiting;
      waiting      <= take_later || (waiting && !word_last);
      tail_pending <= closing || (tail_pending && !tail_step);
    end
  end

  always_ff @(posedge clk) begin
    if (take_now) begin
      fresh   <= 1'b1;
      lane    <= load_offset[4:2];
      shift   <= load_offset[1:0];
      end_pos <= load_end;
    end else if (switch_over) begin
      fresh   <= 1'b1;
      lane    <= wait_offset[4:2];
      shift   <= wait_offset[1:0];
      end_pos <= wait_end;
    end else if (lane_step) begin
      fresh <= 1'b0;
      lane  <= lane + 1'b1;
    end
    if (lane_step) begin
      held     <= lane_data[31:8];
      held_err <= beat_err;
    end
    if (take_later) begin
      wait_offset <= load_offset;
      wait_end    <= load_end;
      left        <= load_left;
    end else if (beat_done) begin
      left <= left - 1'b1;
    end
  end

  // Output word
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out.valid <= 1'b0;
    end else if (word_load) begin
      out.valid <= 1'b1;
    end else if (out.ready) begin
      out.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_load) begin
      out.data  <= merged;
      out.bytes <= word_last ? last_bytes : 3'd4;
      out.last  <= word_last;
      out.err   <= tail_step ? held_err : beat_err || (shift != '0 && held_err);
    end
  end

  assign idle = !open && !out.valid;

endmodule
