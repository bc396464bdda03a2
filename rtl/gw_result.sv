// Result slot writer. A hash core hands over each finished digest, already
// in memory byte order, and we hold it in a one-entry buffer until gw_wdma
// has taken its command and its one beat, so the core can go on with the
// next entry meanwhile. Digest m of a batch, counted from 0, goes to slot m,
// and we count slots as an address that loads the result base at batch start
// and steps by one slot per command. A Keccak digest arrives as four 64-bit
// lanes that fill the same buffer one lane at a time, and its last lane
// starts the write. A RIPEMD-160 digest comes whole through the SHA-256
// port, already zero-filled above its 20 bytes.
module gw_result
  import gw_pkg::*;
#(
  parameter bit KECCAK = 1'b0,
  parameter bit RIPEMD = 1'b0
) (
  input  logic             clk,
  input  logic             rst_n,
         gw_cfg_if.dst     cfg,
         gw_digest_if.dst  sha,
         gw_kdigest_if.dst kec,
         gw_wsrc_if.src    res,
  output logic             empty
);

  localparam int unsigned SlotShift = 5;
  localparam int unsigned LaneW = 64;
  localparam int unsigned Lanes = DataW / LaneW;

  typedef logic [AddrW-1:SlotShift] slot_addr_t;

  logic write_ready;
  logic write_fire;
  logic keccak;
  logic lane_fire;
  logic cmd_fire;
  logic beat_fire;

  logic cmd_q;
  logic beat_q;
  logic [Lanes-1:0][LaneW-1:0] buffer_q;
  slot_addr_t slot_addr_q;

  // Write ports. Only one hash runs in a batch, so the batch's hash picks the
  // port, and a digest waits only while the one before it is still held.
  // Batch stop takes and drops whatever is offered.
  assign keccak = KECCAK && (RIPEMD ? cfg.hash inside {HashKeccak256, HashSha3_256}
                                    : cfg.hash != HashSha256);
  assign write_ready = cfg.stop || !(cmd_q || beat_q);
  assign sha.ready = write_ready;
  assign kec.ready = write_ready && (keccak || cfg.stop);

  assign lane_fire = keccak && kec.valid && kec.ready && !cfg.stop;
  assign write_fire = !cfg.stop && (keccak ? lane_fire && kec.last : sha.valid && sha.ready);

  assign cmd_fire = res.cmd_valid && res.cmd_ready;
  assign beat_fire = res.valid && res.ready;

  // Command first, then its one beat
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      cmd_q <= 1'b0;
      beat_q <= 1'b0;
    end else if (write_fire) begin
      cmd_q <= 1'b1;
    end else if (cmd_fire) begin
      cmd_q <= 1'b0;
      beat_q <= 1'b1;
    end else if (beat_fire) begin
      beat_q <= 1'b0;
    end
  end

  // A Keccak lane goes to bits 64 * lane up, so byte 0 of lane 0 is byte 0
  // of the slot. The three choices are one-hot, so every bit is one AND-OR
  // gate in front of its flop.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic take_lane;
    logic take_digest;
    logic keep;

    assign take_lane = lane_fire && kec.lane == 2'(lane);
    assign take_digest = write_fire && !keccak;
    assign keep = !take_lane && !take_digest;

    always_ff @(posedge clk) begin
      buffer_q[lane] <= ({LaneW{take_lane}} & kec.data) |
          ({LaneW{take_digest}} & sha.data[LaneW*lane+:LaneW]) | ({LaneW{keep}} & buffer_q[lane]);
    end
  end

  // Slot address. The result base is 32-byte aligned, so only bits 47:5 count.
  always_ff @(posedge clk) begin
    if (cfg.start) begin
      slot_addr_q <= cfg.result_base[AddrW-1:SlotShift];
    end else if (cmd_fire) begin
      slot_addr_q <= slot_addr_q + 1'b1;
    end
  end

  assign res.cmd_valid = cmd_q && !cfg.stop;
  assign res.cmd_addr = {slot_addr_q, SlotShift'(0)};
  assign res.cmd_beats = 32'd1;
  assign res.valid = beat_q && !cfg.stop;
  assign res.data = buffer_q;
  assign res.strb = '1;

  assign empty = !(cmd_q || beat_q);

endmodule
