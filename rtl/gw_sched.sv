// Message schedule of the hash core. Message words from gw_pad go straight
// into the record register for rounds 0 to 15, and every round's W is kept in
// a 16-word window in a register-file macro, addressed by round modulo 16.
// For rounds 16 to 63 we read the four taps one a cycle into the record's tap
// registers and add them on a two-lane adder as they arrive, so the half
// carries cw.lo and cw.hi come out with W. Chaining words pass through to
// gw_round between entries whenever gw_round was ready for them in the cycle
// before, which holds because it stays ready until it has all eight. A
// RIPEMD-160 block computes no schedule: its 16 words go into the window and
// gw_round reads them by index until it releases the block.
module gw_sched
  import gw_pkg::*;
#(
  parameter bit RIPEMD = 1'b0
) (
  input  logic           clk,
  input  logic           rst_n,
         gw_cfg_if.dst   cfg,
         gw_blk_if.dst   blk,
         gw_sched_if.src sched,
  output logic           empty
);

  localparam int unsigned WindowWords = 16;
  localparam int unsigned WindowW = $clog2(WindowWords);
  localparam int unsigned RamDepth = 32;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned LaneW = CellW + CarryW;
  localparam int unsigned SchedStartRound = 16;

  // Tap distances back from the round being scheduled
  localparam logic [WindowW-1:0] TapW2 = WindowW'(2);
  localparam logic [WindowW-1:0] TapW7 = WindowW'(7);
  localparam logic [WindowW-1:0] TapW15 = WindowW'(15);
  localparam logic [WindowW-1:0] TapW16 = WindowW'(16);

  typedef logic [LaneW-1:0] lane_t;
  typedef lane_t [1:0] lanes_t;

  typedef enum logic [2:0] {
    StLoad,
    StTakeW2,
    StAddW7,
    StAddSigma0,
    StAddW16,
    StCarry,
    StOut
  } state_e;

  function automatic logic [31:0] sigma0(input logic [31:0] x);
    return {x[6:0], x[31:7]} ^ {x[17:0], x[31:18]} ^ (x >> 3);
  endfunction

  function automatic logic [31:0] sigma1(input logic [31:0] x);
    return {x[16:0], x[31:17]} ^ {x[18:0], x[31:19]} ^ (x >> 10);
  endfunction

  function automatic lanes_t to_lanes(input logic [31:0] x);
    lanes_t y;
    y[0] = lane_t'(x[15:0]);
    y[1] = lane_t'(x[31:16]);
    return y;
  endfunction

  state_e state_q;
  logic [5:0] round_q;
  lanes_t acc_q;
  logic [31:0] w2_q;
  logic [31:0] w7_q;
  logic [31:0] w15_q;
  logic [31:0] w16_q;
  logic first_q;
  logic last_q;
  logic cont_q;
  logic batch_last_q;
  slot_t slot_q;
  logic chain_due_q;
  logic chain_open_q;
  logic window_write_q;
  logic block_valid_q;

  logic sched_on;
  logic ripemd;
  logic block_full;
  logic window_we;
  logic [RamAddrW-1:0] window_raddr;
  logic [31:0] window_wdata;
  logic msg_word;
  logic chain_word;
  logic load;
  logic advance;
  logic [WindowW-1:0] tap;
  logic [WindowW-1:0] read_index;
  logic [31:0] window_word;
  lanes_t add_x;
  lanes_t add_y;
  lanes_t add_sum;

  assign sched_on = round_q >= 6'(SchedStartRound);
  assign ripemd = RIPEMD && cfg.hash == HashRipemd160;

  // Block words. The ready comes from our own flops only, so it must not
  // look at the word kind: while chaining words are due it waits for
  // gw_round, and otherwise a word is taken whenever a round has room.
  assign msg_word = blk.valid && (blk.kind == BlkMsgWord);
  assign chain_word = blk.valid && (blk.kind == BlkChainWord);
  assign load = msg_word && (state_q == StLoad) && !block_valid_q && !cfg.stop;
  assign blk.ready = cfg.stop ||
      ((state_q == StLoad) && !block_valid_q && (!chain_due_q || chain_open_q));

  // Chaining words are due from reset and after the last block of an entry,
  // until gw_round's chaining ready falls after the eighth
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      chain_due_q <= 1'b1;
      chain_open_q <= 1'b0;
    end else begin
      chain_open_q <= sched.chain_ready;
      if ((advance && (round_q == 6'(RoundRows - 1)) || sched.release_block && block_valid_q) &&
          last_q) begin
        chain_due_q <= 1'b1;
      end else if (chain_open_q && !sched.chain_ready) begin
        chain_due_q <= 1'b0;
      end
    end
  end

  assign sched.chain_valid = chain_word && (state_q == StLoad) && chain_open_q && !cfg.stop;
  assign sched.chain_word = blk.word;

  // Schedule record
  assign sched.valid = (state_q == StOut) && !cfg.stop;
  assign sched.round = round_q;
  assign sched.w = {acc_q[1][CellW-1:0], acc_q[0][CellW-1:0]};
  assign sched.cw_lo = acc_q[0][LaneW-1:CellW];
  assign sched.cw_hi = acc_q[1][LaneW-1:CellW];
  assign sched.w2 = sched_on ? w2_q : '0;
  assign sched.w7 = sched_on ? w7_q : '0;
  assign sched.w15 = sched_on ? w15_q : '0;
  assign sched.w16 = sched_on ? w16_q : '0;
  assign sched.first = first_q;
  assign sched.last = last_q;
  assign sched.cont = cont_q;
  assign sched.batch_last = batch_last_q;
  assign sched.slot = slot_q;

  assign advance = sched.valid && sched.ready;

  // Window reads, one tap a cycle. In StOut round_q is still the round on
  // offer, so the first tap of the next round is one further back.
  always_comb begin
    case (state_q)
      StTakeW2: tap = TapW7;
      StAddW7: tap = TapW15;
      StAddSigma0: tap = TapW16;
      default: tap = TapW2 - WindowW'(1);
    endcase
  end

  assign read_index = round_q[WindowW-1:0] - tap;

  // The round's own W is written in its first cycle on offer, so that
  // gw_round's ready never reaches the macro. The read in that cycle is the
  // round before, so a read never meets the write to its address.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      window_write_q <= 1'b0;
    end else begin
      window_write_q <= (load && !ripemd) || (state_q == StCarry);
    end
  end

  gw_ram_1r1w #(
    .DEPTH      (RamDepth),
    .WIDTH      (32),
    .FORCE_MACRO(1'b1)
  ) u_window (
    .clk  (clk),
    .we   (window_we),
    .waddr(RamAddrW'(round_q[WindowW-1:0])),
    .wdata(window_wdata),
    .re   (1'b1),
    .raddr(window_raddr),
    .rdata(window_word)
  );

  // Two-lane adder operands
  always_comb begin
    add_x = acc_q;
    add_y = '0;
    unique case (state_q)
      StAddW7: begin
        add_x = to_lanes(sigma1(w2_q));
        add_y = to_lanes(window_word);
      end
      StAddSigma0: add_y = to_lanes(sigma0(window_word));
      StAddW16: add_y = to_lanes(window_word);
      StCarry: add_y[1] = lane_t'(acc_q[0][LaneW-1:CellW]);
      StLoad, StTakeW2, StOut: ;
    endcase
  end

  for (genvar i = 0; i < 2; i++) begin : g_lane
    assign add_sum[i] = add_x[i] + add_y[i];
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      state_q <= StLoad;
      round_q <= '0;
    end else begin
      unique case (state_q)
        StLoad: begin
          if (load && !ripemd) begin
            state_q <= StOut;
          end else if (load || block_valid_q && sched.release_block) begin
            round_q <= block_full ? '0 : round_q + 6'd1;
          end
        end
        StTakeW2: state_q <= StAddW7;
        StAddW7: state_q <= StAddSigma0;
        StAddSigma0: state_q <= StAddW16;
        StAddW16: state_q <= StCarry;
        StCarry: state_q <= StOut;
        StOut: begin
          if (advance) begin
            round_q <= round_q + 6'd1;
            if (round_q >= 6'(SchedStartRound - 1) && round_q != 6'(RoundRows - 1)) begin
              state_q <= StTakeW2;
            end else begin
              state_q <= StLoad;
            end
          end
        end
      endcase
    end
  end

  // Record word and carries
  always_ff @(posedge clk) begin
    if (load) begin
      acc_q <= to_lanes(blk.word);
      first_q <= blk.first;
      last_q <= blk.last;
      cont_q <= blk.cont;
      batch_last_q <= blk.batch_last;
      slot_q <= blk.slot;
    end else if (state_q inside {StAddW7, StAddSigma0, StAddW16, StCarry}) begin
      acc_q <= add_sum;
    end
  end

  // Taps of the record, each taken as it is read
  always_ff @(posedge clk) begin
    case (state_q)
      StTakeW2: w2_q <= window_word;
      StAddW7: w7_q <= window_word;
      StAddSigma0: w15_q <= window_word;
      StAddW16: w16_q <= window_word;
      default: ;
    endcase
  end

  assign empty = (state_q == StLoad) && (round_q == '0);

  // RIPEMD-160 block. Message words go straight into the window at their
  // index, and round_q counts them. Reads are made only while the block is
  // held and writes only while it is not, so the two never meet.
  assign block_full = block_valid_q || (round_q == 6'(WindowWords - 1));

  if (RIPEMD) begin : g_rmd_block
    always_ff @(posedge clk) begin
      if (!rst_n || cfg.stop) begin
        block_valid_q <= 1'b0;
      end else if (block_valid_q) begin
        block_valid_q <= !sched.release_block;
      end else begin
        block_valid_q <= load && ripemd && block_full;
      end
    end

    assign window_we = ripemd ? load : window_write_q;
    assign window_wdata = ripemd ? blk.word : sched.w;
    assign window_raddr = ripemd ? RamAddrW'(sched.index) : RamAddrW'(read_index);
  end else begin : g_sha_window
    assign block_valid_q = 1'b0;
    assign window_we = window_write_q;
    assign window_wdata = sched.w;
    assign window_raddr = RamAddrW'(read_index);
  end

  assign sched.block_valid = block_valid_q && !cfg.stop;
  assign sched.word = window_word;

endmodule
