// RIPEMD-160 step sequencer of the hash core. It runs the left and right
// lines of a block one step at a time on gw_round's state flops and shared
// adders, and drives their controls, operands and register loads from here.
// The line being stepped sits in work_q[0..4] and the other line in
// work_q[5..7] and chain_q[0..1], and the two swap at the end of every step,
// so both lines use the same operand wiring. The chaining words h0..h4 sit in
// chain_q[3..7], S in new_e_q and F in new_a_q.
module gw_round_rmd
  import gw_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   stop,
  input  logic                   start,
  input  logic                   row_ready,
  input  logic [           31:0] sched_word,
  input  logic                   first,
  input  logic                   last,
  input  logic                   cont,
  input  logic                   batch_last,
  input  slot_t                  slot,
  input  logic [      7:0][31:0] work,
  input  logic [      7:0][31:0] chain,
  input  logic [           31:0] f_word_q,
  input  logic [           31:0] s_word_q,
  input  logic [RecCarries-1:0][CarryW-1:0] carry,
  output logic                   row_valid,
  output row_rec_t               rec,
  output logic                   block_end,
  output logic [            3:0] index,
  output logic                   release_block,
  output logic                   csa_load,
  output logic                   csa_add,
  output logic                   cpa_split,
  output logic                   cpa_carry,
  output logic                   cpa_direct,
  output logic [           31:0] term_word,
  output logic [           31:0] load_carry_word,
  output logic [           31:0] cpa_x_word,
  output logic [           31:0] cpa_y_word,
  output logic [           31:0] f_word,
  output logic                   load_f,
  output logic                   load_s,
  output logic                   load_t,
  output logic                   init,
  output logic                   feed_shift,
  output logic                   feed_rotate
);

  localparam int unsigned Steps = RmdSteps;
  localparam int unsigned StepW = $clog2(Steps);
  localparam logic [StepW-1:0] LastStep = StepW'(Steps - 1);
  localparam logic [2:0] StepLastMicro = 3'd6;
  localparam logic [1:0] FeedLastMicro = 2'd3;
  localparam logic [2:0] FeedLastWord = 3'(RmdChainWords - 1);
  localparam int unsigned ChainBase = 3;

  // Word orders r and r' and rotation amounts s and s', by step
  localparam logic [Steps-1:0][3:0] OrderLeft = {
      4'd13, 4'd15, 4'd6, 4'd11, 4'd8, 4'd3, 4'd1, 4'd14, 4'd10, 4'd2,
      4'd12, 4'd7, 4'd9, 4'd5, 4'd0, 4'd4, 4'd2, 4'd6, 4'd5, 4'd14,
      4'd15, 4'd7, 4'd3, 4'd13, 4'd4, 4'd12, 4'd8, 4'd0, 4'd10, 4'd11,
      4'd9, 4'd1, 4'd12, 4'd5, 4'd11, 4'd13, 4'd6, 4'd0, 4'd7, 4'd2,
      4'd1, 4'd8, 4'd15, 4'd9, 4'd4, 4'd14, 4'd10, 4'd3, 4'd8, 4'd11,
      4'd14, 4'd2, 4'd5, 4'd9, 4'd0, 4'd12, 4'd3, 4'd15, 4'd6, 4'd10,
      4'd1, 4'd13, 4'd4, 4'd7, 4'd15, 4'd14, 4'd13, 4'd12, 4'd11, 4'd10,
      4'd9, 4'd8, 4'd7, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0
  };

  localparam logic [Steps-1:0][3:0] OrderRight = {
      4'd11, 4'd9, 4'd3, 4'd0, 4'd14, 4'd13, 4'd2, 4'd6, 4'd7, 4'd8,
      4'd5, 4'd1, 4'd4, 4'd10, 4'd15, 4'd12, 4'd14, 4'd10, 4'd7, 4'd9,
      4'd13, 4'd2, 4'd12, 4'd5, 4'd0, 4'd15, 4'd11, 4'd3, 4'd1, 4'd4,
      4'd6, 4'd8, 4'd13, 4'd4, 4'd0, 4'd10, 4'd2, 4'd12, 4'd8, 4'd11,
      4'd9, 4'd6, 4'd14, 4'd7, 4'd3, 4'd1, 4'd5, 4'd15, 4'd2, 4'd1,
      4'd9, 4'd4, 4'd12, 4'd8, 4'd15, 4'd14, 4'd10, 4'd5, 4'd13, 4'd0,
      4'd7, 4'd3, 4'd11, 4'd6, 4'd12, 4'd3, 4'd10, 4'd1, 4'd8, 4'd15,
      4'd6, 4'd13, 4'd4, 4'd11, 4'd2, 4'd9, 4'd0, 4'd7, 4'd14, 4'd5
  };

  localparam logic [Steps-1:0][3:0] ShiftLeft = {
      4'd6, 4'd5, 4'd8, 4'd11, 4'd14, 4'd13, 4'd12, 4'd5, 4'd12, 4'd13,
      4'd8, 4'd6, 4'd11, 4'd5, 4'd15, 4'd9, 4'd12, 4'd5, 4'd6, 4'd8,
      4'd6, 4'd5, 4'd14, 4'd9, 4'd8, 4'd9, 4'd15, 4'd14, 4'd15, 4'd14,
      4'd12, 4'd11, 4'd5, 4'd7, 4'd12, 4'd5, 4'd6, 4'd13, 4'd8, 4'd14,
      4'd15, 4'd13, 4'd9, 4'd14, 4'd7, 4'd6, 4'd13, 4'd11, 4'd12, 4'd13,
      4'd7, 4'd11, 4'd9, 4'd15, 4'd12, 4'd7, 4'd15, 4'd7, 4'd9, 4'd11,
      4'd13, 4'd8, 4'd6, 4'd7, 4'd8, 4'd9, 4'd7, 4'd6, 4'd15, 4'd14,
      4'd13, 4'd11, 4'd9, 4'd7, 4'd8, 4'd5, 4'd12, 4'd15, 4'd14, 4'd11
  };

  localparam logic [Steps-1:0][3:0] ShiftRight = {
      4'd11, 4'd11, 4'd13, 4'd15, 4'd5, 4'd6, 4'd13, 4'd8, 4'd6, 4'd14,
      4'd5, 4'd12, 4'd9, 4'd12, 4'd5, 4'd8, 4'd8, 4'd15, 4'd5, 4'd12,
      4'd9, 4'd12, 4'd9, 4'd6, 4'd14, 4'd6, 4'd14, 4'd14, 4'd11, 4'd8,
      4'd5, 4'd15, 4'd5, 4'd7, 4'd13, 4'd13, 4'd14, 4'd5, 4'd13, 4'd12,
      4'd14, 4'd6, 4'd6, 4'd8, 4'd11, 4'd15, 4'd7, 4'd9, 4'd11, 4'd13,
      4'd15, 4'd6, 4'd7, 4'd12, 4'd7, 4'd7, 4'd11, 4'd9, 4'd8, 4'd12,
      4'd7, 4'd15, 4'd13, 4'd9, 4'd6, 4'd12, 4'd14, 4'd14, 4'd11, 4'd8,
      4'd7, 4'd7, 4'd5, 4'd15, 4'd15, 4'd13, 4'd11, 4'd9, 4'd9, 4'd8
  };
  // Tables padded to the full counter range, so no read falls outside
  localparam int unsigned StepCodes = 1 << StepW;
  localparam logic [StepCodes-1:0][3:0] OrderLeftAll = (4 * StepCodes)'(OrderLeft);
  localparam logic [StepCodes-1:0][3:0] OrderRightAll = (4 * StepCodes)'(OrderRight);
  localparam logic [StepCodes-1:0][3:0] ShiftLeftAll = (4 * StepCodes)'(ShiftLeft);
  localparam logic [StepCodes-1:0][3:0] ShiftRightAll = (4 * StepCodes)'(ShiftRight);
  localparam logic [7:0][31:0] KLeftAll = 256'(RmdKLeft);
  localparam logic [7:0][31:0] KRightAll = 256'(RmdKRight);

  // Steps that introduce their word to the trace, as step-line bits
  localparam logic [15:0] IntroLeft = 16'b0001_0101_0101_1111;
  localparam logic [15:0] IntroRight = 16'b0000_0101_0101_0111;

  typedef enum logic [2:0] {
    PhIdle,
    PhInit,
    PhStep,
    PhOffer,
    PhFeed,
    PhRotate,
    PhFeedOut
  } phase_e;

  function automatic logic [31:0] rotl(input logic [31:0] x, input logic [3:0] n);
    logic [31:0] y;
    y = x;
    for (int b = 0; b < 4; b++) begin
      if (n[b]) begin
        y = (y << (1 << b)) | (y >> (32 - (1 << b)));
      end
    end
    return y;
  endfunction

  function automatic logic [31:0] gate(input logic on, input logic [31:0] x);
    return on ? x : '0;
  endfunction

  phase_e phase_q;
  logic [2:0] micro_q;
  logic [2:0] feed_word_q;
  logic [StepW-1:0] step_q;
  logic right_q;
  logic release_q;
  logic [5:0] row_q;
  logic tail_q;

  logic [31:0] line_a;
  logic [31:0] line_b;
  logic [31:0] line_c;
  logic [31:0] line_d;
  logic [31:0] line_e;
  logic [2:0] round_index;
  logic [2:0] func;
  logic [3:0] shift;
  logic [1:0] split;
  logic [31:0] round_k;
  logic introduces;
  logic step_offer;
  logic feed_offer;
  logic tail_fire;
  logic step_fire;
  logic row_end;
  logic head_rec;
  logic feed_rec;
  logic step_rec;

  assign line_a = work[0];
  assign line_b = work[1];
  assign line_c = work[2];
  assign line_d = work[3];
  assign line_e = work[4];

  // Step constants
  assign round_index = 3'(step_q >> 4);
  assign func = right_q ? 3'd4 - round_index : round_index;
  assign shift = right_q ? ShiftRightAll[step_q] : ShiftLeftAll[step_q];
  assign split = 2'(3'd4 - {1'b0, shift[1:0]});
  assign round_k = right_q ? KRightAll[round_index] : KLeftAll[round_index];
  assign index = right_q ? OrderRightAll[step_q] : OrderLeftAll[step_q];
  assign introduces = (step_q < StepW'(16)) &&
      (right_q ? IntroRight[step_q[3:0]] : IntroLeft[step_q[3:0]]);

  always_comb begin
    case (func)
      3'd0: f_word = line_b ^ line_c ^ line_d;
      3'd1: f_word = (line_b & line_c) | (~line_b & line_d);
      3'd2: f_word = (line_b | ~line_c) ^ line_d;
      3'd3: f_word = (line_b & line_d) | (line_c & ~line_d);
      default: f_word = line_b ^ (line_c | ~line_d);
    endcase
  end

  // Micro-steps of a step: S = A + F + X + K on the carry-save accumulator
  // and both carry-propagate passes, then T = ROL(S, s) + E on the
  // carry-propagate adder alone. Feed-forward words go h4' first, so each
  // takes its chaining word from chain[ChainBase] as the words shift down.
  always_comb begin
    csa_load = 1'b0;
    csa_add = 1'b0;
    cpa_split = 1'b0;
    cpa_carry = 1'b0;
    cpa_direct = 1'b0;
    term_word = line_a;
    load_carry_word = f_word;
    load_f = 1'b0;
    load_s = 1'b0;
    load_t = 1'b0;
    feed_shift = 1'b0;
    if (phase_q == PhStep) begin
      case (micro_q)
        3'd0: begin
          csa_load = 1'b1;
          load_f = 1'b1;
        end
        3'd1: begin
          csa_add = 1'b1;
          term_word = sched_word;
        end
        3'd2: begin
          csa_add = 1'b1;
          term_word = round_k;
        end
        3'd3: cpa_split = 1'b1;
        3'd4: begin
          cpa_carry = 1'b1;
          load_s = 1'b1;
        end
        3'd5: begin
          cpa_split = 1'b1;
          cpa_direct = 1'b1;
        end
        default: begin
          cpa_carry = 1'b1;
          load_t = 1'b1;
        end
      endcase
    end else if (phase_q == PhFeed) begin
      term_word = chain[ChainBase];
      case (feed_word_q)
        3'd0: load_carry_word = work[1];
        3'd1: load_carry_word = work[2];
        3'd2: load_carry_word = work[3];
        3'd3: load_carry_word = work[4];
        default: load_carry_word = work[0];
      endcase
      case (micro_q[1:0])
        2'd0: csa_load = 1'b1;
        2'd1: begin
          csa_add = 1'b1;
          case (feed_word_q)
            3'd0: term_word = work[7];
            3'd1: term_word = chain[0];
            3'd2: term_word = chain[1];
            3'd3: term_word = work[5];
            default: term_word = work[6];
          endcase
        end
        2'd2: cpa_split = 1'b1;
        default: begin
          cpa_carry = 1'b1;
          feed_shift = 1'b1;
        end
      endcase
    end
  end

  assign cpa_x_word = rotl(s_word_q, shift);
  assign cpa_y_word = line_e;
  assign init = phase_q == PhInit;
  assign feed_rotate = phase_q == PhRotate;

  // Records. A tail record waits in front of the step or feed-forward record
  // that was computed behind it.
  assign step_offer = (phase_q == PhOffer) && !tail_q;
  assign feed_offer = (phase_q == PhFeedOut) && !tail_q;
  assign row_valid = !stop && (tail_q || step_offer || feed_offer);
  assign tail_fire = !stop && tail_q && row_ready;
  assign step_fire = !stop && step_offer && row_ready;
  assign block_end = !stop && feed_offer && row_ready;
  assign row_end = right_q && step_q[0];

  // The block can be reloaded once the right line's step 79 has gone, since
  // no step reads a word after that. The release leaves a cycle later from a
  // flop, so gw_decomp's ready stops here.
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      release_q <= 1'b0;
    end else begin
      release_q <= step_fire && right_q && (step_q == LastStep);
    end
  end

  assign release_block = release_q;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      phase_q <= PhIdle;
      micro_q <= '0;
      feed_word_q <= '0;
      step_q <= '0;
      right_q <= 1'b0;
      row_q <= '0;
      tail_q <= 1'b0;
    end else begin
      if (tail_fire) begin
        tail_q <= 1'b0;
        row_q <= row_q + 6'd1;
      end

      case (phase_q)
        PhIdle: begin
          if (start) begin
            phase_q <= PhInit;
          end
        end
        PhInit: begin
          phase_q <= PhStep;
          micro_q <= '0;
          step_q <= '0;
          right_q <= 1'b0;
          row_q <= '0;
        end
        PhStep: begin
          micro_q <= micro_q + 3'd1;
          if (micro_q == StepLastMicro) begin
            phase_q <= PhOffer;
          end
        end
        PhOffer: begin
          if (step_fire) begin
            micro_q <= '0;
            tail_q <= row_end;
            right_q <= !right_q;
            if (right_q && step_q == LastStep) begin
              phase_q <= PhFeed;
              feed_word_q <= '0;
            end else begin
              phase_q <= PhStep;
              if (right_q) begin
                step_q <= step_q + 1'b1;
              end
            end
          end
        end
        PhFeed: begin
          micro_q <= micro_q + 3'd1;
          if (micro_q[1:0] == FeedLastMicro) begin
            micro_q <= '0;
            feed_word_q <= feed_word_q + 3'd1;
            if (feed_word_q == FeedLastWord) begin
              phase_q <= PhRotate;
            end
          end
        end
        PhRotate: phase_q <= PhFeedOut;
        PhFeedOut: begin
          if (block_end) begin
            phase_q <= PhIdle;
          end
        end
        default: phase_q <= PhIdle;
      endcase
    end
  end

  // Record contents. After the swap the stepped line sits in the other
  // line's place as (E, T, B, ROL(C, 10), D), so B, C and D of the step come
  // back from there, C by rotating 10 places back. We OR the three record
  // kinds together with each gated by its own select, because a priority
  // select over them mapped to about 370 more ASAP7 cells.
  assign head_rec = tail_q && (row_q == '0);
  assign feed_rec = !tail_q && (phase_q == PhFeedOut);
  assign step_rec = !tail_q && (phase_q != PhFeedOut);

  always_comb begin
    rec = '0;
    rec.ctrl.round = row_q;
    rec.ctrl.first = first;
    rec.ctrl.last = last;
    rec.ctrl.cont = cont;
    rec.ctrl.batch_last = batch_last;
    rec.ctrl.slot = slot;
    rec.ctrl.final_row = feed_rec;
    rec.ctrl.func = step_rec ? func : '0;
    rec.ctrl.split = step_rec ? split : '0;

    // Step record
    rec.word[RmdRecS] = gate(step_rec, s_word_q);
    rec.word[RmdRecT] = gate(step_rec, work[6]);
    rec.word[RmdRecF] = gate(step_rec, f_word_q);
    rec.word[RmdRecX] = gate(step_rec && introduces, sched_word);
    rec.word[RmdRecB] = gate(step_rec, work[7]);
    rec.word[RmdRecC] = gate(step_rec, {chain[0][9:0], chain[0][31:10]});
    rec.word[RmdRecD] = gate(step_rec, chain[1]);
    rec.carry[RmdRecCsLo] = step_rec ? carry[RmdRecCsLo] : '0;
    rec.carry[RmdRecCsHi] = step_rec ? carry[RmdRecCsHi] : '0;
    rec.carry[RmdRecCtLo] = step_rec ? carry[RmdRecCtLo] : '0;
    rec.carry[RmdRecCtHi] = step_rec ? carry[RmdRecCtHi] : '0;

    // Tail record of row 0
    rec.word[RmdRecH0] |= gate(head_rec, chain[ChainBase]);
    rec.word[RmdRecH1] |= gate(head_rec, chain[ChainBase+1]);
    rec.word[RmdRecH2] |= gate(head_rec, chain[ChainBase+2]);
    rec.word[RmdRecH3] |= gate(head_rec, chain[ChainBase+3]);
    rec.word[RmdRecH4] |= gate(head_rec, chain[ChainBase+4]);

    // Feed-forward record, carries arriving h4' first
    for (int i = 0; i < RmdChainWords; i++) begin
      rec.word[RmdRecOut0+i] |= gate(feed_rec, chain[ChainBase+i]);
    end
    rec.word[RmdRecLeftT] |= gate(feed_rec, work[1]);
    rec.word[RmdRecRightT] |= gate(feed_rec, work[6]);
    for (int i = 0; i < 2 * (RmdChainWords - 1); i++) begin
      rec.carry[i] |= feed_rec ? carry[RecCarries-2*(RmdChainWords-1)+i] : '0;
    end
    rec.carry[2*(RmdChainWords-1)] |= feed_rec ? carry[RecCarries-2*RmdChainWords] : '0;
    rec.carry[2*(RmdChainWords-1)+1] |= feed_rec ? carry[RecCarries-2*RmdChainWords+1] : '0;
  end

endmodule
