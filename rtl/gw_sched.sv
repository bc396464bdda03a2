// Message schedule of the hash core. Message words from gw_pad go straight
// into the record register for rounds 0 to 15 and then into a 16-word shift
// window, and for rounds 16 to 63 we build W from the window taps in four
// cycles on a two-lane adder, so the half carries cw.lo and cw.hi come out
// with it. Chaining words pass through to gw_round between blocks.
module gw_sched
  import gw_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
         gw_cfg_if.dst   cfg,
         gw_blk_if.dst   blk,
         gw_sched_if.src sched,
  output logic           empty
);

  localparam int unsigned WindowWords = 16;
  localparam int unsigned LaneW = CellW + CarryW;
  localparam int unsigned SchedStartRound = 16;

  typedef logic [LaneW-1:0] lane_t;
  typedef lane_t [1:0] lanes_t;

  typedef enum logic [2:0] {
    StLoad,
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
  logic [31:0] window_q[WindowWords];
  lanes_t acc_q;
  logic first_q;
  logic last_q;
  logic cont_q;
  logic batch_last_q;
  slot_t slot_q;

  logic sched_on;
  logic msg_word;
  logic chain_word;
  logic load;
  logic advance;
  logic [31:0] w2;
  logic [31:0] w7;
  logic [31:0] w15;
  logic [31:0] w16;
  lanes_t add_x;
  lanes_t add_y;
  lanes_t add_sum;

  assign sched_on = round_q >= 6'(SchedStartRound);
  assign w2 = window_q[WindowWords-2];
  assign w7 = window_q[WindowWords-7];
  assign w15 = window_q[WindowWords-15];
  assign w16 = window_q[WindowWords-16];

  // Block words
  assign msg_word = blk.valid && (blk.kind == BlkMsgWord);
  assign chain_word = blk.valid && (blk.kind == BlkChainWord);
  assign load = msg_word && (state_q == StLoad) && !cfg.stop;
  assign blk.ready = cfg.stop || ((blk.kind == BlkMsgWord) && (state_q == StLoad)) ||
      ((blk.kind == BlkChainWord) && sched.chain_ready && (state_q == StLoad) && (round_q == '0));

  // Chaining words are only passed between blocks
  assign sched.chain_valid = chain_word && (state_q == StLoad) && (round_q == '0) && !cfg.stop;
  assign sched.chain_word = blk.word;

  // Schedule record
  assign sched.valid = (state_q == StOut) && !cfg.stop;
  assign sched.round = round_q;
  assign sched.w = {acc_q[1][CellW-1:0], acc_q[0][CellW-1:0]};
  assign sched.cw_lo = acc_q[0][LaneW-1:CellW];
  assign sched.cw_hi = acc_q[1][LaneW-1:CellW];
  assign sched.w2 = sched_on ? w2 : '0;
  assign sched.w7 = sched_on ? w7 : '0;
  assign sched.w15 = sched_on ? w15 : '0;
  assign sched.w16 = sched_on ? w16 : '0;
  assign sched.first = first_q;
  assign sched.last = last_q;
  assign sched.cont = cont_q;
  assign sched.batch_last = batch_last_q;
  assign sched.slot = slot_q;

  assign advance = sched.valid && sched.ready;

  // Two-lane adder operands
  always_comb begin
    add_x = acc_q;
    add_y = '0;
    unique case (state_q)
      StAddW7: begin
        add_x = to_lanes(sigma1(w2));
        add_y = to_lanes(w7);
      end
      StAddSigma0: add_y = to_lanes(sigma0(w15));
      StAddW16: add_y = to_lanes(w16);
      StCarry: add_y[1] = lane_t'(acc_q[0][LaneW-1:CellW]);
      StLoad, StOut: ;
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
          if (load) begin
            state_q <= StOut;
          end
        end
        StAddW7: state_q <= StAddSigma0;
        StAddSigma0: state_q <= StAddW16;
        StAddW16: state_q <= StCarry;
        StCarry: state_q <= StOut;
        StOut: begin
          if (advance) begin
            round_q <= round_q + 6'd1;
            if (round_q >= 6'(SchedStartRound - 1) && round_q != 6'(RoundRows - 1)) begin
              state_q <= StAddW7;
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

  // Window shifts once per round
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < WindowWords - 1; i++) begin
        window_q[i] <= window_q[i+1];
      end
      window_q[WindowWords-1] <= sched.w;
    end
  end

  assign empty = (state_q == StLoad) && (round_q == '0);

endmodule
