// Assertions on gw_result, bound into every instance
module gw_result_chk
  import gw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        start,
  input logic        stop,
  input logic        keccak,
  input addr_t       result_base,
  input logic        digest_valid,
  input logic        digest_ready,
  input data_t       digest_data,
  input logic        kec_valid,
  input logic        kec_ready,
  input logic [1:0]  kec_lane,
  input logic [63:0] kec_data,
  input logic        kec_last,
  input logic        cmd_valid,
  input logic        cmd_ready,
  input addr_t       cmd_addr,
  input logic [31:0] cmd_beats,
  input logic        res_valid,
  input logic        res_ready,
  input data_t       res_data,
  input strb_t       res_strb,
  input logic        empty
);

  logic sha_fire;
  logic lane_fire;
  logic digest_fire;
  logic cmd_fire;
  logic beat_fire;
  logic held_q;
  logic cmd_sent_q;
  slot_t slot_count_q;
  slot_t held_slot_q;
  data_t held_data_q;
  logic [3:0] lanes_seen_q;
  logic [3:0][63:0] lanes_q;
  logic [3:0][63:0] lanes_next;

  assign sha_fire = digest_valid && digest_ready && !stop && !keccak;
  assign lane_fire = kec_valid && kec_ready && !stop;
  assign digest_fire = sha_fire || (lane_fire && kec_last);
  assign cmd_fire = cmd_valid && cmd_ready;
  assign beat_fire = res_valid && res_ready;

  // Digest held and how far its write has gone
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      held_q <= 1'b0;
      cmd_sent_q <= 1'b0;
    end else begin
      if (digest_fire) begin
        held_q <= 1'b1;
      end else if (beat_fire) begin
        held_q <= 1'b0;
      end
      if (cmd_fire) begin
        cmd_sent_q <= 1'b1;
      end else if (beat_fire) begin
        cmd_sent_q <= 1'b0;
      end
    end
  end

  // Slot of each digest, counted from batch start
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      slot_count_q <= '0;
    end else if (digest_fire) begin
      slot_count_q <= slot_count_q + 1'b1;
    end
  end

  // Keccak lanes gathered for the digest they belong to
  always_comb begin
    lanes_next = lanes_q;
    lanes_next[kec_lane] = kec_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      lanes_seen_q <= '0;
    end else if (lane_fire) begin
      lanes_seen_q <= kec_last ? '0 : lanes_seen_q | (4'b1 << kec_lane);
    end
    if (lane_fire) begin
      lanes_q <= lanes_next;
    end
  end

  always_ff @(posedge clk) begin
    if (digest_fire) begin
      held_slot_q <= slot_count_q;
      held_data_q <= keccak ? data_t'(lanes_next) : digest_data;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_digest_stable :
  assert property (digest_valid && !digest_ready ##1 !stop |->
      digest_valid && $stable(digest_data))
  else $error("digest changed before it was taken");

  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready ##1 !stop |->
      cmd_valid && $stable(cmd_addr) && $stable(cmd_beats))
  else $error("result command changed before it was taken");

  a_beat_stable :
  assert property (res_valid && !res_ready ##1 !stop |->
      res_valid && $stable(res_data) && $stable(res_strb))
  else $error("result beat changed before it was taken");

  // gw_keccak hands a lane over as it lands from its register file, so the
  // ready must not fall between the lanes of a digest
  a_lane_ready_held :
  assert property (keccak && kec_ready && !(lane_fire && kec_last) ##1 !stop && keccak |->
      kec_ready)
  else $error("Keccak lane ready fell inside a digest");

  a_lane_stable :
  assert property (kec_valid && !kec_ready ##1 !stop |->
      kec_valid && $stable(kec_lane) && $stable(kec_data) && $stable(kec_last))
  else $error("Keccak lane changed before it was taken");

  // Each hash on its own port, and each Keccak lane once per digest
  a_sha_port :
  assert property (disable iff (!rst_n || stop) digest_valid |-> !keccak)
  else $error("SHA-256 digest offered in a Keccak batch");

  a_kec_port :
  assert property (disable iff (!rst_n || stop) kec_valid |-> keccak)
  else $error("Keccak lane offered in a SHA-256 batch");

  a_lane_once :
  assert property (lane_fire |-> !lanes_seen_q[kec_lane])
  else $error("Keccak lane taken twice for one digest");

  a_lanes_complete :
  assert property (lane_fire && kec_last |-> (lanes_seen_q | (4'b1 << kec_lane)) == 4'hf)
  else $error("Keccak digest ended before all four lanes");

  a_lane_free :
  assert property (lane_fire |-> !held_q)
  else $error("Keccak lane written over a digest still held");

  // One digest at a time, command before beat
  a_one_held :
  assert property (digest_fire |-> !held_q)
  else $error("digest taken over one still held");

  a_cmd_owed :
  assert property (cmd_valid |-> held_q && !cmd_sent_q)
  else $error("result command without a held digest");

  a_beat_owed :
  assert property (res_valid |-> held_q && cmd_sent_q && !cmd_valid)
  else $error("result beat without its command");

  a_empty :
  assert property (empty == !held_q)
  else $error("empty does not match the held digest");

  // Contents
  a_cmd_content :
  assert property (cmd_valid |->
      (cmd_beats == 32'd1) && (cmd_addr == result_base + addr_t'({held_slot_q, 5'd0})))
  else $error("result command to the wrong slot");

  a_beat_content :
  assert property (res_valid |-> (res_strb == '1) && (res_data == held_data_q))
  else $error("result beat is not the digest taken");

  // Batch stop
  a_stop_quiet :
  assert property (stop |-> !cmd_valid && !res_valid && digest_ready && kec_ready)
  else $error("result writer active during batch stop");

  a_stop_empty :
  assert property (stop ##1 stop |-> empty)
  else $error("result writer not empty during batch stop");

endmodule

bind gw_result gw_result_chk u_gw_result_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .start       (cfg.start),
  .stop        (cfg.stop),
  .keccak      (keccak),
  .result_base (cfg.result_base),
  .digest_valid(sha.valid),
  .digest_ready(sha.ready),
  .digest_data (sha.data),
  .kec_valid   (kec.valid),
  .kec_ready   (kec.ready),
  .kec_lane    (kec.lane),
  .kec_data    (kec.data),
  .kec_last    (kec.last),
  .cmd_valid   (res.cmd_valid),
  .cmd_ready   (res.cmd_ready),
  .cmd_addr    (res.cmd_addr),
  .cmd_beats   (res.cmd_beats),
  .res_valid   (res.valid),
  .res_ready   (res.ready),
  .res_data    (res.data),
  .res_strb    (res.strb),
  .empty       (empty)
);
