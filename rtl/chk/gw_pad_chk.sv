// Assertions for gw_pad
module gw_pad_chk
  import gw_pkg::*;
#(
    parameter int unsigned WordPosW = 4
) (
    input logic clk,
    input logic rst_n,
    input logic stop,
    input logic keccak,
    input logic ripemd,

    input logic             job_valid,
    input logic             job_ready,
    input logic             msg_valid,
    input logic             msg_ready,
    input logic             blk_valid,
    input logic             blk_ready,
    input blk_kind_e        blk_kind,
    input logic      [31:0] blk_word,
    input logic             blk_first,
    input logic             blk_last,
    input logic             blk_cont,
    input logic             blk_batch_last,
    input slot_t            blk_slot,
    input logic             kec_valid,
    input logic             kec_ready,
    input blk_kind_e        kec_kind,
    input logic      [31:0] kec_word,
    input logic             kec_first,
    input logic             kec_last,
    input logic             kec_cont,
    input logic             kec_batch_last,
    input slot_t            kec_slot,

    input logic                idle,
    input logic                wants_word,
    input logic                consuming,
    input logic                out_room,
    input logic                message,
    input logic                data_word,
    input logic                pad_start_word,
    input logic                last_block,
    input logic [WordPosW-1:0] word_pos,
    input logic                empty
);

  localparam logic [5:0] KecLastWord = 6'(KecRateWords - 1);

  typedef struct packed {
    logic  first;
    logic  last;
    logic  cont;
    logic  batch_last;
    slot_t slot;
  } flags_t;

  flags_t       flags;
  flags_t       prev_flags;
  flags_t       kec_flags;
  flags_t       kec_prev_flags;
  logic   [3:0] chain_count;
  logic   [4:0] block_words;
  logic   [5:0] kec_words;
  logic         blk_fire;
  logic         kec_fire;
  logic         out_valid;
  logic         out_ready;
  logic   [3:0] chain_words;

  assign flags     = '{blk_first, blk_last, blk_cont, blk_batch_last, blk_slot};
  assign kec_flags = '{kec_first, kec_last, kec_cont, kec_batch_last, kec_slot};
  assign blk_fire  = blk_valid && blk_ready;
  assign kec_fire  = kec_valid && kec_ready;
  assign out_valid = blk_valid || kec_valid;
  assign out_ready = keccak ? kec_ready : blk_ready;
  assign chain_words = ripemd ? 4'(RmdChainWords) : 4'd8;

  // Block structure as seen on the output
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      chain_count <= '0;
      block_words <= '0;
    end else if (blk_fire) begin
      prev_flags <= flags;
      if (blk_kind == BlkChainWord) begin
        chain_count <= chain_count + 4'd1;
      end else begin
        chain_count <= '0;
        block_words <= (block_words == 5'd15) ? 5'd0 : block_words + 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      kec_words <= '0;
    end else if (kec_fire) begin
      kec_prev_flags <= kec_flags;
      kec_words      <= (kec_words == KecLastWord) ? '0 : kec_words + 6'd1;
    end
  end

  // Output handshake
  a_blk_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    blk_valid && !blk_ready |=> blk_valid && $stable(
      blk_word
  ) && $stable(
      blk_kind
  ) && $stable(
      flags
  ));
  a_kec_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    kec_valid && !kec_ready |=> kec_valid && $stable(
      kec_word
  ) && $stable(
      kec_flags
  ));
  a_quiet_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stop && $past(stop) |-> !out_valid);

  // One port a batch, picked by its hash
  a_port_sha :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid |-> !keccak);
  a_port_keccak :
  assert property (@(posedge clk) disable iff (!rst_n) kec_valid |-> keccak);
  a_one_hash :
  assert property (@(posedge clk) disable iff (!rst_n) !(keccak && ripemd));

  // Keccak blocks: 34 message words with steady flags, and bit 7 of byte 135
  // set in the last block
  a_kec_kind :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    kec_valid |-> kec_kind == BlkMsgWord && !kec_cont);
  a_kec_flags :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    kec_fire && kec_words != '0 |-> kec_flags == kec_prev_flags);
  a_kec_final_bit :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    kec_fire && kec_last && kec_words == KecLastWord |-> kec_word[31]);

  // Eight chaining words (five for RIPEMD-160) open every job, only at a
  // block boundary
  a_chain_place :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    blk_fire && blk_kind == BlkChainWord |-> block_words == 5'd0 && chain_count < chain_words
                                             && blk_first);
  a_chain_count :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    blk_fire && blk_kind == BlkMsgWord && block_words == 5'd0
    |-> chain_count == (blk_first ? chain_words : 4'd0));
  a_chain_flags :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    blk_fire && chain_count != 4'd0 |-> flags == prev_flags);
  a_block_flags :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    blk_fire && blk_kind == BlkMsgWord && block_words != 5'd0 |-> flags == prev_flags);

  // The length words of a last block are never taken by data or 0x80
  a_length_room :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !keccak && message && last_block && (data_word || pad_start_word)
      |-> word_pos < WordPosW'(14));

  // Inputs are taken only when they are needed
  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n || stop) job_valid && job_ready |-> idle);
  a_job_drained :
  assert property (@(posedge clk) disable iff (!rst_n || stop) job_valid && job_ready |-> !out_valid);
  a_word_needed :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_valid && msg_ready |-> consuming);
  a_ready_needed :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_ready |-> wants_word && out_room);

  // Output skid: the spare entry only ever holds a word behind a waiting head,
  // and it drains before the head takes anything new
  a_spare_behind :
  assert property (@(posedge clk) disable iff (!rst_n || stop) !out_room |-> out_valid);
  a_spare_filled :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    out_room && !(out_valid && !out_ready) |=> out_room);
  a_spare_drained :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !out_room && out_ready |=> out_room && out_valid);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid && idle);

  c_two_blocks_padding :
  cover property (@(posedge clk) disable iff (!rst_n || stop)
    !keccak && message && pad_start_word && word_pos >= WordPosW'(14));
  c_keccak_shared_byte :
  cover property (@(posedge clk) disable iff (!rst_n || stop)
    kec_fire && kec_last && kec_words == KecLastWord && kec_word[31:24] != 8'h80);
  c_keccak_padding_block :
  cover property (@(posedge clk) disable iff (!rst_n || stop)
    keccak && pad_start_word && word_pos == '0);
  c_continuation :
  cover property (@(posedge clk) disable iff (!rst_n || stop) blk_fire && blk_cont && blk_last);
  c_spare_used :
  cover property (@(posedge clk) disable iff (!rst_n || stop) !out_room && out_ready);

endmodule

bind gw_pad gw_pad_chk #(
    .WordPosW(WordPosW)
) u_gw_pad_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .stop          (cfg.stop),
    .keccak        (keccak),
    .ripemd        (ripemd),
    .job_valid     (job.valid),
    .job_ready     (job.ready),
    .msg_valid     (msg.valid),
    .msg_ready     (msg.ready),
    .blk_valid     (blk.valid),
    .blk_ready     (blk.ready),
    .blk_kind      (blk.kind),
    .blk_word      (blk.word),
    .blk_first     (blk.first),
    .blk_last      (blk.last),
    .blk_cont      (blk.cont),
    .blk_batch_last(blk.batch_last),
    .blk_slot      (blk.slot),
    .kec_valid     (kec.valid),
    .kec_ready     (kec.ready),
    .kec_kind      (kec.kind),
    .kec_word      (kec.word),
    .kec_first     (kec.first),
    .kec_last      (kec.last),
    .kec_cont      (kec.cont),
    .kec_batch_last(kec.batch_last),
    .kec_slot      (kec.slot),
    .idle          (state == StIdle),
    .wants_word    (need_word),
    .consuming     (emit && need_word),
    .out_room      (out_room),
    .message       (kind == JobMessage),
    .data_word     (emit && state == StData),
    .pad_start_word(emit && state == StPadStart),
    .last_block    (last_block),
    .word_pos      (word_pos),
    .empty         (empty)
);
