// Byte realignment of the message stream into 32-bit words. It walks the
// 4-byte lanes of each buffered beat while the beat sits on the buffer's read
// port, so only one lane is selected at a time. With the stream starting at
// byte s of a lane, the upper 4 - s bytes of every lane wait in a 24-bit
// holding register and are completed by the low s bytes of the next lane,
// which can be the first lane of the next beat.
module gw_rdma_align
  import gw_pkg::*;
#(
    parameter int unsigned BeatsW = 28
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Oldest stored beat of the message destination, valid while it sits on
    // the read port
    input  logic        beat_valid,
    input  data_t       beat_data,
    input  logic  [1:0] beat_resp,
    output logic        beat_done,
    output logic        want_beat,

    // Next request
    input  logic              info_valid,
    input  logic [       4:0] info_offset,
    input  logic [       4:0] info_end,
    input  logic [BeatsW-1:0] info_beats_m1,
    input  logic [ AddrW-6:0] info_start,
    output logic              info_pop,

    gw_msg_if.src out,

    output logic        rd_err,
    output logic  [1:0] rd_err_resp,
    output addr_t       rd_err_addr,

    output logic idle
);

  localparam int unsigned Lanes = BeatBytes / 4;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatAddrW = AddrW - 5;
  localparam int unsigned HeldW = 24;

  // Current request, loaded from the next request at its first lane
  logic                 busy;
  logic                 tail_pending;
  logic [    LaneW-1:0] lane_q;
  logic [          1:0] shift_q;
  logic [          4:0] end_q;
  logic [   BeatsW-1:0] beats_q;
  logic [BeatAddrW-1:0] taken_addr;

  logic [    LaneW-1:0] lane;
  logic [          1:0] shift;
  logic [          4:0] end_pos;
  logic [   BeatsW-1:0] beats_m1;
  logic                 last_lane;
  logic                 tail_word;
  logic                 prime;
  logic                 beat_first;
  logic [          2:0] last_bytes;

  assign lane       = busy ? lane_q : info_offset[4:2];
  assign shift      = busy ? shift_q : info_offset[1:0];
  assign end_pos    = busy ? end_q : info_end;
  assign beats_m1   = busy ? beats_q : info_beats_m1;
  assign last_lane  = (beats_m1 == '0) && (lane == end_pos[4:2]);
  assign beat_first = !busy || (lane == '0);
  assign last_bytes = {1'b0, end_pos[1:0] - shift} + 3'd1;

  // An unaligned stream spends its first lane filling the holding register,
  // and ends with a word of held bytes alone when the last lane holds more
  // than s of its bytes.
  assign prime      = !busy && (shift != '0);
  assign tail_word  = (shift != '0) && (end_pos[1:0] >= shift);

  // Steps
  logic word_free;
  logic lane_step;
  logic tail_step;
  logic word_load;
  logic word_last;

  assign word_free = !out.valid || out.ready;
  assign lane_step = !tail_pending && (busy || info_valid) && beat_valid && (prime || word_free);
  assign tail_step = tail_pending && word_free;
  assign word_load = (lane_step && !prime) || tail_step;
  assign word_last = tail_step || (lane_step && last_lane && !tail_word);
  assign beat_done = lane_step && (lane == '1 || last_lane);
  assign info_pop  = lane_step && !busy;

  // The beat on the read port is only worth keeping there while a word can
  // move on in the next cycle
  assign want_beat = word_free && !tail_pending && !(lane_step && last_lane && tail_word);

  // Lane select and byte merge
  logic [     31:0] lane_data;
  logic [HeldW-1:0] held;
  logic             held_err;
  logic [     31:0] merged;
  logic [HeldW-1:0] held_next;
  logic             lane_err;

  assign lane_data = beat_data[32*lane+:32];
  assign lane_err  = beat_resp[1];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      if (shift == '0) begin
        merged[8*k+:8] = lane_data[8*k+:8];
      end else if (k < 4 - int'(shift)) begin
        merged[8*k+:8] = held[8*k+:8];
      end else begin
        merged[8*k+:8] = lane_data[8*(k+int'(shift)-4)+:8];
      end
    end
    for (int k = 0; k < 3; k++) begin
      held_next[8*k+:8] = (k + int'(shift) < 4) ? lane_data[8*(k+int'(shift))+:8] : 8'd0;
    end
  end

  // Request state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy         <= 1'b0;
      tail_pending <= 1'b0;
    end else if (tail_step) begin
      busy         <= 1'b0;
      tail_pending <= 1'b0;
    end else if (lane_step) begin
      busy         <= !(last_lane && !tail_word);
      tail_pending <= last_lane && tail_word;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_step) begin
      lane_q   <= lane + 1'b1;
      shift_q  <= shift;
      end_q    <= end_pos;
      beats_q  <= beat_done ? beats_m1 - 1'b1 : beats_m1;
      held     <= held_next;
      held_err <= lane_err;
    end
    if (lane_step && beat_first) begin
      taken_addr <= busy ? taken_addr + 1'b1 : info_start;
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
      out.err   <= tail_step ? held_err : lane_err || (shift != '0 && held_err);
    end
  end

  // Read errors, one pulse per message beat at its first lane. The response
  // and address are only valid while rd_err is high.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_err <= 1'b0;
    end else begin
      rd_err <= lane_step && beat_first && lane_err;
    end
  end

  always_ff @(posedge clk) begin
    rd_err_resp <= beat_resp;
  end

  assign rd_err_addr = {taken_addr, 5'b0};

  assign idle = !busy && !tail_pending && !out.valid;

endmodule
