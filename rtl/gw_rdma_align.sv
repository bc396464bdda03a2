// Byte realignment of the message stream. Each AXI beat is rotated by the
// request's start offset and taken in the cycle it arrives: its upper bytes
// finish the output beat that the previous AXI beat started, and its lower
// bytes start the next one in the other of two output entries. A request
// whose bytes end in the lower part of its last AXI beat finishes there,
// otherwise one more AXI beat (the tail) only finishes the last output beat.
// Error beats are reported here, with their address counted from the
// request's start.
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
  localparam int unsigned BeatAddrW = AddrW - 5;

  typedef enum logic [1:0] {
    EntEmpty,
    EntPart,
    EntFull
  } entry_state_e;

  // Request position
  logic                 first;
  logic [   BeatsW-1:0] out_left_q;
  logic [   BeatsW-1:0] out_left;
  logic [BeatAddrW-1:0] beat_addr_q;
  logic [BeatAddrW-1:0] beat_addr;
  logic                 need_high;
  logic                 need_low;
  logic                 last_out;
  logic                 low_complete;

  assign out_left     = first ? info_beats : out_left_q;
  assign beat_addr    = first ? info_start : beat_addr_q;
  assign need_high    = !first && (info_offset != 5'd0);
  assign need_low     = (out_left != '0);
  assign last_out     = (out_left == BeatsW'(1));
  assign low_complete = (info_offset == 5'd0) || (last_out && !info_tail);

  // Output entries. The low step writes entry low_ptr and the high step
  // finishes the other one, which the previous low step started.
  entry_state_e [      1:0]            entry_state;
  data_t        [      1:0]            entry_data;
  logic         [      1:0][      5:0] entry_bytes;
  logic         [      1:0]            entry_last;
  logic         [      1:0]            entry_err;
  logic         [      1:0][Lanes-1:0] lane_write;
  logic                                low_ptr;
  logic                                high_ptr;
  logic                                out_ptr;
  logic                                out_taken;
  logic                                low_free;
  logic                                consume;
  logic                                do_high;
  logic                                do_low;
  logic                                err_beat;
  data_t                               rotated;
  logic         [Lanes-1:0]            high_lanes;

  assign high_ptr  = ~low_ptr;
  assign out_taken = (entry_state[out_ptr] == EntFull) && out.ready;
  assign low_free  = (entry_state[low_ptr] == EntEmpty) || (out_taken && out_ptr == low_ptr);
  assign take      = info_valid && (!need_low || low_free);
  assign consume   = beat_valid && take;
  assign do_high   = consume && need_high;
  assign do_low    = consume && need_low;
  assign info_pop  = consume && (!need_low || (last_out && !info_tail));
  assign err_beat  = beat_resp[1];

  // Rotate right by the offset, so byte offset + i of the beat lands in lane i
  assign rotated   = DataW'({beat_data, beat_data} >> {info_offset, 3'b000});

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      high_lanes[lane] = (lane + int'(info_offset)) >= Lanes;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_state[0] <= EntEmpty;
      entry_state[1] <= EntEmpty;
      low_ptr        <= 1'b0;
      out_ptr        <= 1'b0;
      first          <= 1'b1;
    end else begin
      if (out_taken) begin
        entry_state[out_ptr] <= EntEmpty;
        out_ptr              <= ~out_ptr;
      end
      if (do_high) begin
        entry_state[high_ptr] <= EntFull;
      end
      if (do_low) begin
        entry_state[low_ptr] <= low_complete ? EntFull : EntPart;
        low_ptr              <= ~low_ptr;
      end
      if (consume) begin
        first <= info_pop;
      end
    end
  end

  // A low step writes every lane of its entry, a high step the upper lanes
  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        lane_write[entry][lane] = (do_low && low_ptr == 1'(entry))
                                  || (do_high && high_ptr == 1'(entry) && high_lanes[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < 2; entry++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_write[entry][lane]) begin
          entry_data[entry][8*lane+:8] <= rotated[8*lane+:8];
        end
      end
      if (do_low && low_ptr == 1'(entry)) begin
        entry_err[entry]   <= err_beat;
        entry_bytes[entry] <= last_out ? info_last_bytes : 6'd32;
        entry_last[entry]  <= last_out;
      end else if (do_high && high_ptr == 1'(entry)) begin
        entry_err[entry] <= entry_err[entry] || err_beat;
      end
    end
    if (do_low) begin
      out_left_q <= out_left - 1'b1;
    end
    if (consume) begin
      beat_addr_q <= beat_addr + 1'b1;
    end
  end

  assign out.valid = (entry_state[out_ptr] == EntFull);
  assign out.data  = entry_data[out_ptr];
  assign out.bytes = entry_bytes[out_ptr];
  assign out.last  = entry_last[out_ptr];
  assign out.err   = entry_err[out_ptr];

  // Read errors of the message destination
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_err <= 1'b0;
    end else begin
      rd_err <= consume && err_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (consume && err_beat) begin
      rd_err_resp <= beat_resp;
      rd_err_addr <= {beat_addr, 5'b0};
    end
  end

  assign idle = (entry_state[0] == EntEmpty) && (entry_state[1] == EntEmpty) && first;

endmodule
