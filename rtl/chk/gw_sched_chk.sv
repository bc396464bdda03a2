// Assertions on gw_sched, bound into every instance
module gw_sched_chk
  import gw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        stop,
  input logic        ripemd,
  input logic        blk_valid,
  input logic        blk_ready,
  input blk_kind_e   blk_kind,
  input logic [31:0] blk_word,
  input logic        blk_first,
  input logic        blk_last,
  input logic        blk_cont,
  input logic        blk_batch_last,
  input slot_t       blk_slot,
  input logic        sched_valid,
  input logic        sched_ready,
  input logic [ 5:0] sched_round,
  input logic [31:0] sched_w,
  input logic [31:0] sched_w2,
  input logic [31:0] sched_w7,
  input logic [31:0] sched_w15,
  input logic [31:0] sched_w16,
  input logic [ 2:0] sched_cw_lo,
  input logic [ 2:0] sched_cw_hi,
  input logic        sched_first,
  input logic        sched_last,
  input logic        sched_cont,
  input logic        sched_batch_last,
  input slot_t       sched_slot,
  input logic        chain_valid,
  input logic        chain_ready,
  input logic [31:0] chain_word,
  input logic        empty,
  input logic        window_write,
  input logic [ 3:0] window_waddr,
  input logic [ 3:0] window_raddr,
  input logic        block_valid,
  input logic [ 3:0] block_index,
  input logic [31:0] block_word,
  input logic        release_block
);

  localparam int unsigned BlockWords = 16;

  localparam int unsigned ChainWords = 8;

  logic msg_fire;
  logic chain_in;
  logic chain_fire;
  logic advance;
  logic [4:0] loads_q;
  logic [5:0] next_round;
  logic [3:0] chain_count_q;
  logic written_q;
  logic [3:0] chain_last;
  logic [BlockWords-1:0][31:0] block_q;
  logic [3:0] index_q;
  logic read_q;

  assign msg_fire = blk_valid && blk_ready && (blk_kind == BlkMsgWord) && !stop;
  assign chain_in = blk_valid && blk_ready && (blk_kind == BlkChainWord) && !stop;
  assign chain_fire = chain_valid && chain_ready && !stop;
  assign advance = sched_valid && sched_ready;
  assign next_round = sched_round + 6'd1;
  assign chain_last = ripemd ? 4'(RmdChainWords - 1) : 4'(ChainWords - 1);

  // Chaining words passed on since the entry began
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      chain_count_q <= '0;
    end else if (chain_fire) begin
      chain_count_q <= (chain_count_q == chain_last) ? '0 : chain_count_q + 4'd1;
    end
  end

  // Whether the record on offer has had its W written to the window
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      written_q <= 1'b0;
    end else if (advance) begin
      written_q <= 1'b0;
    end else if (window_write) begin
      written_q <= 1'b1;
    end
  end

  // Message words taken since the last block ended
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      loads_q <= '0;
    end else if (advance && (sched_round == 6'(RoundRows - 1)) || release_block && block_valid) begin
      loads_q <= '0;
    end else if (msg_fire) begin
      loads_q <= loads_q + 5'd1;
    end
  end

  // Copy of a RIPEMD-160 block, to check reads by index
  always_ff @(posedge clk) begin
    if (msg_fire && ripemd) begin
      block_q[loads_q[3:0]] <= blk_word;
    end
    index_q <= block_index;
    read_q <= block_valid && !stop;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_blk_stable :
  assert property (blk_valid && !blk_ready && !stop ##1 !stop |->
      blk_valid && $stable(blk_kind) && $stable(blk_word))
  else $error("block word changed before it was taken");

  a_sched_stable :
  assert property (sched_valid && !sched_ready ##1 !stop |->
      sched_valid && $stable(sched_round) && $stable(sched_w) && $stable(sched_w2) &&
      $stable(sched_w7) && $stable(sched_w15) && $stable(sched_w16) && $stable(sched_cw_lo) &&
      $stable(sched_cw_hi) && $stable(sched_slot))
  else $error("schedule record changed before it was taken");

  a_chain_stable :
  assert property (chain_valid && !chain_ready ##1 !stop |-> chain_valid && $stable(chain_word))
  else $error("chaining word changed before it was taken");

  // Window loads
  a_load_count :
  assert property (msg_fire && !ripemd |->
      (loads_q < 5'(BlockWords)) && (loads_q == 5'(sched_round)))
  else $error("message word taken outside rounds 0 to 15");

  a_window_full :
  assert property (advance && (sched_round == 6'(BlockWords - 1)) |-> loads_q == 5'(BlockWords))
  else $error("schedule started without a full window");

  // A chaining word is taken from gw_pad only in the cycle gw_round takes
  // it, which rests on gw_round holding its ready until the eighth word
  a_chain_through :
  assert property (chain_in |-> chain_fire)
  else $error("chaining word taken but not passed on");

  a_chain_offer :
  assert property (chain_valid && !stop |-> chain_ready)
  else $error("chaining word offered while gw_round cannot take it");

  a_chain_ready_held :
  assert property (chain_ready && !stop ##1 !chain_ready && !stop |->
      $past(chain_fire) && ($past(chain_count_q) == $past(chain_last)))
  else $error("gw_round dropped its chaining ready before the last chaining word");

  a_chain_between_blocks :
  assert property (chain_valid |-> empty && (loads_q == '0))
  else $error("chaining word inside a block");

  a_flags_steady :
  assert property (msg_fire && (loads_q != '0) |->
      (blk_first == sched_first) && (blk_last == sched_last) && (blk_cont == sched_cont) &&
      (blk_batch_last == sched_batch_last) && (blk_slot == sched_slot))
  else $error("block flags changed inside a block");

  // The register file's read data is undefined when a read meets a write
  a_window_hazard :
  assert property (window_write |-> window_raddr != window_waddr)
  else $error("window read meets the write to its address");

  a_window_own :
  assert property (window_write && !stop |-> sched_valid && (window_waddr == sched_round[3:0]))
  else $error("window written outside the record on offer");

  a_window_before_advance :
  assert property (advance && !stop |-> written_q || window_write)
  else $error("record left before its W reached the window");

  // Round counter
  a_round_step :
  assert property (advance ##1 !stop && sched_valid |-> sched_round == $past(next_round))
  else $error("schedule record skipped a round");

  a_zero_inputs :
  assert property (sched_valid && (sched_round < 6'(BlockWords)) |->
      (sched_w2 == '0) && (sched_w7 == '0) && (sched_w15 == '0) && (sched_w16 == '0) &&
      (sched_cw_lo == '0) && (sched_cw_hi == '0))
  else $error("schedule inputs not zero in rounds 0 to 15");

  // RIPEMD-160 blocks are held whole and read by index
  a_rmd_quiet :
  assert property (ripemd |-> !sched_valid && !window_write)
  else $error("schedule record in a RIPEMD-160 batch");

  a_block_load :
  assert property (msg_fire && ripemd |-> !block_valid && (loads_q < 5'(BlockWords)))
  else $error("message word taken while a RIPEMD-160 block is held");

  a_block_full :
  assert property ($rose(block_valid) |-> ripemd && (loads_q == 5'(BlockWords)))
  else $error("RIPEMD-160 block offered before its 16 words");

  a_block_held :
  assert property (block_valid && !release_block ##1 !stop |-> block_valid &&
      $stable(sched_first) && $stable(sched_last) && $stable(sched_cont) &&
      $stable(sched_batch_last) && $stable(sched_slot))
  else $error("RIPEMD-160 block dropped before its release");

  a_block_word :
  assert property (read_q && block_valid |-> block_word == block_q[index_q])
  else $error("RIPEMD-160 word read by index does not match the block");

  // Batch stop
  a_stop_quiet :
  assert property (stop |-> !sched_valid && !chain_valid && blk_ready)
  else $error("schedule active during batch stop");

  a_stop_empty :
  assert property (stop ##1 stop |-> empty)
  else $error("schedule not empty during batch stop");

endmodule

bind gw_sched gw_sched_chk u_gw_sched_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .stop            (cfg.stop),
  .blk_valid       (blk.valid),
  .blk_ready       (blk.ready),
  .blk_kind        (blk.kind),
  .blk_word        (blk.word),
  .blk_first       (blk.first),
  .blk_last        (blk.last),
  .blk_cont        (blk.cont),
  .blk_batch_last  (blk.batch_last),
  .blk_slot        (blk.slot),
  .sched_valid     (sched.valid),
  .sched_ready     (sched.ready),
  .sched_round     (sched.round),
  .sched_w         (sched.w),
  .sched_w2        (sched.w2),
  .sched_w7        (sched.w7),
  .sched_w15       (sched.w15),
  .sched_w16       (sched.w16),
  .sched_cw_lo     (sched.cw_lo),
  .sched_cw_hi     (sched.cw_hi),
  .sched_first     (sched.first),
  .sched_last      (sched.last),
  .sched_cont      (sched.cont),
  .sched_batch_last(sched.batch_last),
  .sched_slot      (sched.slot),
  .chain_valid     (sched.chain_valid),
  .chain_ready     (sched.chain_ready),
  .chain_word      (sched.chain_word),
  .empty           (empty),
  .window_write    (window_write_q),
  .window_waddr    (round_q[3:0]),
  .window_raddr    (read_index),
  .ripemd          (ripemd),
  .block_valid     (sched.block_valid),
  .block_index     (sched.index),
  .block_word      (sched.word),
  .release_block   (sched.release_block)
);
