// Assertions on gw_keccak, bound into every instance
module gw_keccak_chk
  import gw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        stop,

  input logic        blk_valid,
  input logic        blk_ready,
  input blk_kind_e   blk_kind,
  input logic [31:0] blk_word,
  input logic        blk_first,
  input logic        blk_last,
  input logic        blk_cont,
  input logic        blk_batch_last,
  input slot_t       blk_slot,

  input logic        gop_valid,
  input logic        gop_ready,
  input gop_kind_e   gop_kind,
  input logic [1:0]  gop_shift,
  input logic [31:0] gop_p,
  input logic [31:0] gop_q,
  input kec_ctl_t    gop_ctl,
  input logic        gop_last,

  input logic        digest_valid,
  input logic        digest_ready,
  input logic [1:0]  digest_lane,
  input logic        digest_last,

  input logic        ram_we,
  input logic [6:0]  ram_waddr,
  input logic        ram_re,
  input logic [6:0]  ram_raddr,
  input logic        digest_start,
  input logic        digest_wait,
  input logic        block_done,
  input logic        empty
);

  localparam logic [5:0] ControlGroup = 6'(RowGroups - 1);
  localparam logic [7:0] LastRow = 8'(KecBlockRows - 1);
  localparam logic [2:0] LastRoundRow = 3'(KecRoundRows - 1);

  logic gop_fire;
  logic digest_fire;
  logic blk_fire;
  logic zero_slot;
  logic [5:0] group_q;
  logic [7:0] row_q;
  logic [4:0] round_q;
  logic [2:0] step_q;
  logic block_first_q;
  logic block_last_q;
  slot_t block_slot_q;
  logic [3:0] lanes_q;
  logic [1:0] owed_q;
  logic [5:0] words_q;

  assign gop_fire = gop_valid && gop_ready;
  assign digest_fire = digest_valid && digest_ready;
  assign blk_fire = blk_valid && blk_ready;
  assign zero_slot = (group_q != ControlGroup) && (group_q % 6'd7 == 6'd6);

  // Position of the group on offer
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      group_q <= '0;
      row_q <= '0;
      round_q <= '0;
      step_q <= '0;
    end else if (gop_fire) begin
      group_q <= (group_q == ControlGroup) ? '0 : group_q + 6'd1;
      if (group_q == ControlGroup) begin
        row_q <= (row_q == LastRow) ? '0 : row_q + 8'd1;
        step_q <= step_q + 3'd1;
        if (row_q == 8'd1 || row_q == LastRow) begin
          step_q <= '0;
          round_q <= '0;
        end else if (row_q > 8'd1 && step_q == LastRoundRow) begin
          step_q <= '0;
          round_q <= round_q + 5'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gop_fire && gop_kind == GopControl && row_q == '0) begin
      block_first_q <= gop_ctl.first;
      block_last_q <= gop_ctl.last;
      block_slot_q <= gop_ctl.slot;
    end
  end

  // Digest lanes of the entry being handed over, and digests owed
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      lanes_q <= '0;
      owed_q <= '0;
    end else begin
      if (digest_fire) begin
        lanes_q <= digest_last ? '0 : (lanes_q | (4'd1 << digest_lane));
      end
      owed_q <= owed_q + 2'(digest_start) - 2'(digest_fire && digest_last);
    end
  end

  // Words of the block being received
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      words_q <= '0;
    end else if (blk_fire) begin
      words_q <= (words_q == 6'(KecRateWords - 1)) ? '0 : words_q + 6'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset and batch stop
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !gop_valid && !digest_valid && !blk_ready)
  else $error("gw_keccak handshake active in reset");

  a_stop_quiet :
  assert property (stop |-> !gop_valid && !digest_valid)
  else $error("gw_keccak active during batch stop");

  a_stop_takes :
  assert property (stop && $past(rst_n) |-> blk_ready)
  else $error("gw_keccak holds a block word back during batch stop");

  a_stop_empty :
  assert property (stop ##1 stop |-> empty)
  else $error("gw_keccak not empty during batch stop");

  a_empty :
  assert property (empty |-> !gop_valid && !digest_valid && words_q == '0)
  else $error("gw_keccak empty while it holds batch data");

  // Handshakes
  // Only the operands that the kind reads must hold, because a slot that no
  // waiting operation reads may be loaded under it.
  a_gop_hold :
  assert property (gop_valid && !gop_ready ##1 !stop |-> gop_valid && $stable(gop_kind) &&
      $stable(gop_shift) && $stable(gop_last) &&
      (!(gop_kind inside {GopXor, GopAndNot}) || $stable(gop_p)) &&
      (gop_kind inside {GopZero, GopControl} || $stable(gop_q)) &&
      (gop_kind != GopControl || $stable(gop_ctl)))
  else $error("group operation changed before it was taken");

  a_digest_taken :
  assert property (digest_valid |-> digest_ready)
  else $error("digest lane offered while gw_result is not ready");

  a_blk_hold :
  assert property (blk_valid && !blk_ready ##1 !stop |-> blk_valid && $stable(blk_word) &&
      $stable(blk_first) && $stable(blk_last) && $stable(blk_batch_last) && $stable(blk_slot))
  else $error("block word changed before it was taken");

  a_blk_words :
  assert property (blk_valid && !stop |-> blk_kind == BlkMsgWord && !blk_cont)
  else $error("gw_keccak offered a word that is not a message word");

  // Row shape
  a_zero_groups :
  assert property (gop_valid && zero_slot |-> gop_kind == GopZero)
  else $error("zero group missing at group %0d", group_q);

  a_control_group :
  assert property (gop_valid |-> (gop_kind == GopControl) == (group_q == ControlGroup))
  else $error("control group not at group 48");

  a_operation_groups :
  assert property (gop_valid && !zero_slot && group_q != ControlGroup |->
      gop_kind inside {GopLimbs, GopXor, GopAndNot, GopSplitLo, GopSplitHi})
  else $error("operation group of kind %0d", gop_kind);

  a_split_shift :
  assert property (gop_valid && gop_kind inside {GopSplitLo, GopSplitHi} |-> gop_shift != '0)
  else $error("split with shift 0");

  a_control_fields :
  assert property (gop_valid && gop_kind == GopControl |-> gop_ctl.row == row_q &&
      gop_ctl.absorb == (row_q < 8'd2) && gop_ctl.round == round_q &&
      gop_ctl.step == ((row_q < 8'd2) ? 3'(row_q) : step_q))
  else $error("control group fields out of order in row %0d", row_q);

  a_block_flags :
  assert property (gop_valid && gop_kind == GopControl && row_q != '0 |->
      gop_ctl.first == block_first_q && gop_ctl.last == block_last_q &&
      gop_ctl.slot == block_slot_q)
  else $error("block flags changed inside a block");

  a_last_group :
  assert property (gop_valid && gop_last |-> group_q == ControlGroup && row_q == LastRow)
  else $error("batch-last flag away from the block's final group");

  a_block_done :
  assert property (block_done |=> !block_done)
  else $error("block_done longer than one cycle");

  // Digest lanes, each once per entry, the last one flagged
  a_digest_due :
  assert property (digest_valid |-> owed_q != '0)
  else $error("digest lane without a finished entry");

  a_digest_once :
  assert property (digest_valid |-> !lanes_q[digest_lane])
  else $error("digest lane %0d handed over twice", digest_lane);

  a_digest_last :
  assert property (digest_valid |-> digest_last == ((lanes_q | (4'd1 << digest_lane)) == 4'hf))
  else $error("digest last flag not on the fourth lane");

  // The register file is never read at the entry written in the same cycle,
  // so no read needs a bypass
  a_ram_same_entry :
  assert property (ram_re && ram_we |-> ram_raddr != ram_waddr)
  else $error("register-file entry %0d read and written in one cycle", ram_raddr);

  c_gop_stall :
  cover property (gop_valid && !gop_ready);
  // Reached by the unit testbench only. gw_cover asserts that gw_top never gets
  // here.
  c_digest_wait :
  cover property (digest_wait);
  c_blk_held :
  cover property (blk_valid && !blk_ready && !stop);
  c_back_to_back :
  cover property (gop_fire && gop_ctl.row == '0 && gop_kind == GopControl && !gop_ctl.first);

endmodule

bind gw_keccak gw_keccak_chk u_gw_keccak_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .stop          (cfg.stop),
  .blk_valid     (blk.valid),
  .blk_ready     (blk.ready),
  .blk_kind      (blk.kind),
  .blk_word      (blk.word),
  .blk_first     (blk.first),
  .blk_last      (blk.last),
  .blk_cont      (blk.cont),
  .blk_batch_last(blk.batch_last),
  .blk_slot      (blk.slot),
  .gop_valid     (gop.valid),
  .gop_ready     (gop.ready),
  .gop_kind      (gop.kind),
  .gop_shift     (gop.shift),
  .gop_p         (gop.p),
  .gop_q         (gop.q),
  .gop_ctl       (gop.control(gop.p, gop.q)),
  .gop_last      (gop.last),
  .digest_valid  (digest.valid),
  .digest_ready  (digest.ready),
  .digest_lane   (digest.lane),
  .digest_last   (digest.last),
  .ram_we        (ram_we),
  .ram_waddr     (ram_waddr),
  .ram_re        (ram_re),
  .ram_raddr     (ram_raddr),
  .digest_start  (digest_start),
  .digest_wait   (digest_busy_q && !digest_ready_q),
  .block_done    (block_done),
  .empty         (empty)
);
