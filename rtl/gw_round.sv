// Compression rounds and chaining update of the hash core. A round feeds its
// terms one per cycle into a carry-save accumulator and resolves new_e and
// new_a on a two-lane carry-propagate adder in two passes, so ce and ca come
// out per half as the trace needs them. After round 63 the same adder forms
// H_out = H_in + state word by word while the working and chaining registers
// rotate, which leaves H_in in the working registers and H_out in the
// chaining registers for the finalization record. The last block of an entry
// hands H_out to gw_result, and the next entry loads no chaining word until
// gw_result has taken it.
module gw_round
  import gw_pkg::*;
#(
  parameter bit RIPEMD = 1'b0
) (
  input  logic            clk,
  input  logic            rst_n,
         gw_cfg_if.dst    cfg,
         gw_sched_if.dst  sched,
         gw_row_if.src    row,
         gw_digest_if.src digest,
  output logic            block_done,
  output logic            empty
);

  localparam int unsigned StateWords = 8;
  localparam int unsigned LaneW = CellW + CarryW;
  localparam int unsigned Lanes = 2;
  localparam logic [4:0] RoundNewEStep = 5'd7;
  localparam logic [4:0] RoundLastStep = 5'd16;
  localparam logic [4:0] FinalLastStep = 5'd15;

  typedef logic [LaneW-1:0] lane_t;
  typedef lane_t [Lanes-1:0] lanes_t;

  typedef enum logic [2:0] {
    StIdle,
    StChain,
    StCopy,
    StWait,
    StRound,
    StRoundOut,
    StFinal,
    StFinalOut
  } state_e;

  typedef enum logic [2:0] {
    TermD,
    TermH,
    TermSigma1,
    TermCh,
    TermK,
    TermW,
    TermSigma0,
    TermMaj
  } term_e;

  typedef enum logic [1:0] {
    CsaHold,
    CsaLoad,
    CsaAdd
  } csa_op_e;

  typedef enum logic [1:0] {
    CpaNone,
    CpaSplit,
    CpaCarry
  } cpa_op_e;

  function automatic logic [31:0] rotr(input logic [31:0] x, input int unsigned r);
    return (x >> r) | (x << (32 - r));
  endfunction

  function automatic lanes_t to_lanes(input logic [31:0] x);
    lanes_t y;
    y[0] = lane_t'(x[15:0]);
    y[1] = lane_t'(x[31:16]);
    return y;
  endfunction

  state_e state_q;
  logic [4:0] step_q;
  logic [5:0] round_q;
  logic [2:0] chain_count_q;
  logic [31:0] work_q[StateWords];
  logic [31:0] chain_q[StateWords];
  logic [31:0] new_a_q;
  logic [31:0] new_e_q;
  logic [CarryW-1:0] carry_q[RecCarries];
  lanes_t csa_sum_q;
  lanes_t csa_carry_q;
  logic first_q;
  logic last_q;
  logic cont_q;
  logic batch_last_q;
  slot_t slot_q;
  logic digest_owed_q;
  logic sched_ready_q;

  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic [31:0] d;
  logic [31:0] e;
  logic [31:0] f;
  logic [31:0] g;
  logic [31:0] h;
  logic [31:0] big_sigma0;
  logic [31:0] big_sigma1;
  logic [31:0] choose;
  logic [31:0] majority;
  logic [31:0] round_k;

  term_e term;
  csa_op_e csa_op;
  cpa_op_e cpa_op;
  logic step_stall;
  logic [31:0] term_word;
  lanes_t term_lanes;
  lanes_t cpa_x;
  lanes_t cpa_y;
  lanes_t cpa_sum;
  logic [31:0] cpa_word;
  logic [CarryW-1:0] cpa_carry_lo;
  logic [CarryW-1:0] cpa_carry_hi;

  logic row_valid;
  logic row_fire;
  logic round_fire;
  logic final_fire;
  logic chain_fire;
  logic final_carry;
  logic rotate;
  row_rec_t rec;

  // Working state names
  assign a = work_q[0];
  assign b = work_q[1];
  assign c = work_q[2];
  assign d = work_q[3];
  assign e = work_q[4];
  assign f = work_q[5];
  assign g = work_q[6];
  assign h = work_q[7];

  assign big_sigma0 = rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22);
  assign big_sigma1 = rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25);
  assign choose = (e & f) ^ (~e & g);
  assign majority = (a & b) ^ (a & c) ^ (b & c);
  assign round_k = ShaK[round_q];

  // Round micro-steps: new_e from d, h, S1, Ch, K, W, then new_a from h, S1,
  // Ch, K, S0, Maj, W. W goes last in each sum to give gw_sched time.
  always_comb begin
    term = TermD;
    csa_op = CsaHold;
    cpa_op = CpaNone;
    if (state_q == StRound) begin
      case (step_q)
        5'd0: csa_op = CsaLoad;
        5'd1: begin
          term = TermH;
          csa_op = CsaAdd;
        end
        5'd2: begin
          term = TermSigma1;
          csa_op = CsaAdd;
        end
        5'd3: begin
          term = TermCh;
          csa_op = CsaAdd;
        end
        5'd4: begin
          term = TermK;
          csa_op = CsaAdd;
        end
        5'd5: begin
          term = TermW;
          csa_op = CsaAdd;
        end
        5'd6: cpa_op = CpaSplit;
        5'd7: cpa_op = CpaCarry;
        5'd8: begin
          term = TermH;
          csa_op = CsaLoad;
        end
        5'd9: begin
          term = TermSigma1;
          csa_op = CsaAdd;
        end
        5'd10: begin
          term = TermCh;
          csa_op = CsaAdd;
        end
        5'd11: begin
          term = TermK;
          csa_op = CsaAdd;
        end
        5'd12: begin
          term = TermSigma0;
          csa_op = CsaAdd;
        end
        5'd13: begin
          term = TermMaj;
          csa_op = CsaAdd;
        end
        5'd14: begin
          term = TermW;
          csa_op = CsaAdd;
        end
        5'd15: cpa_op = CpaSplit;
        5'd16: cpa_op = CpaCarry;
        default: ;
      endcase
    end else if (state_q == StFinal) begin
      cpa_op = step_q[0] ? CpaCarry : CpaSplit;
    end
  end

  // A round waits at a W step until gw_sched has the word
  assign step_stall = (state_q == StRound) && (term == TermW) && (csa_op != CsaHold) &&
      !sched.valid;

  always_comb begin
    unique case (term)
      TermD: term_word = d;
      TermH: term_word = h;
      TermSigma1: term_word = big_sigma1;
      TermCh: term_word = choose;
      TermK: term_word = round_k;
      TermW: term_word = sched.w;
      TermSigma0: term_word = big_sigma0;
      TermMaj: term_word = majority;
    endcase
  end

  assign term_lanes = to_lanes(term_word);

  // Carry-propagate adder. The first pass of a sum writes both lanes back
  // into the accumulator with the low carry in the high lane, and the second
  // pass then adds it in, so no stage chains the two lanes.
  always_comb begin
    if ((state_q == StFinal) && (cpa_op == CpaSplit)) begin
      cpa_x = to_lanes(chain_q[0]);
      cpa_y = to_lanes(work_q[0]);
    end else begin
      cpa_x = csa_sum_q;
      cpa_y = csa_carry_q;
    end
  end

  for (genvar i = 0; i < Lanes; i++) begin : g_cpa_lane
    assign cpa_sum[i] = cpa_x[i] + cpa_y[i];
  end

  assign cpa_word = {cpa_sum[1][CellW-1:0], cpa_sum[0][CellW-1:0]};
  assign cpa_carry_lo = cpa_sum[0][LaneW-1:CellW];
  assign cpa_carry_hi = cpa_sum[1][LaneW-1:CellW];

  // Carry-save accumulator. Each lane sum stays below 2^19, so the carry
  // leaving the top of a lane is dropped.
  always_ff @(posedge clk) begin
    if (cpa_op == CpaSplit) begin
      csa_sum_q <= cpa_sum;
      csa_carry_q <= '{lane_t'(cpa_carry_lo), '0};
    end else if (!step_stall) begin
      if (csa_op == CsaLoad) begin
        csa_sum_q <= term_lanes;
        csa_carry_q <= '0;
      end else if (csa_op == CsaAdd) begin
        for (int i = 0; i < Lanes; i++) begin
          csa_sum_q[i] <= csa_sum_q[i] ^ csa_carry_q[i] ^ term_lanes[i];
          csa_carry_q[i] <= {
            (csa_sum_q[i][LaneW-2:0] & csa_carry_q[i][LaneW-2:0]) |
            (csa_sum_q[i][LaneW-2:0] & term_lanes[i][LaneW-2:0]) |
            (csa_carry_q[i][LaneW-2:0] & term_lanes[i][LaneW-2:0]),
            1'b0
          };
        end
      end
    end
  end

  // Handshakes
  assign row_valid = !cfg.stop && (state_q inside {StRoundOut, StFinalOut});
  assign row_fire = row_valid && row.ready;
  assign round_fire = row_fire && (state_q == StRoundOut);
  assign final_fire = row_fire && (state_q == StFinalOut);

  assign sched.chain_ready = cfg.stop || ((state_q inside {StIdle, StChain}) && !digest_owed_q);
  assign chain_fire = sched.chain_valid && sched.chain_ready && !cfg.stop;

  // The schedule record is released one cycle after its row has gone, from a
  // flop, so gw_decomp's ready stops here. The record stays on offer in that
  // cycle, which is harmless because step 0 of the next round reads no W.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      sched_ready_q <= 1'b0;
    end else begin
      sched_ready_q <= round_fire;
    end
  end

  assign sched.ready = cfg.stop || sched_ready_q;

  assign final_carry = (state_q == StFinal) && (cpa_op == CpaCarry);
  assign rotate = final_carry || (state_q == StCopy);

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      state_q <= StIdle;
      step_q <= '0;
      round_q <= '0;
      chain_count_q <= '0;
    end else begin
      unique case (state_q)
        StIdle, StChain: begin
          if (chain_fire) begin
            chain_count_q <= chain_count_q + 3'd1;
            state_q <= (chain_count_q == 3'(StateWords - 1)) ? StWait : StChain;
          end
        end
        StCopy: begin
          chain_count_q <= chain_count_q + 3'd1;
          if (chain_count_q == 3'(StateWords - 1)) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          if (sched.valid) begin
            state_q <= StRound;
            step_q <= '0;
          end
        end
        StRound: begin
          if (!step_stall) begin
            step_q <= step_q + 5'd1;
            if (step_q == RoundLastStep) begin
              state_q <= StRoundOut;
            end
          end
        end
        StRoundOut: begin
          if (round_fire) begin
            step_q <= '0;
            round_q <= round_q + 6'd1;
            state_q <= (round_q == 6'(RoundRows - 1)) ? StFinal : StRound;
          end
        end
        StFinal: begin
          step_q <= step_q + 5'd1;
          if (step_q == FinalLastStep) begin
            state_q <= StFinalOut;
          end
        end
        StFinalOut: begin
          if (final_fire) begin
            state_q <= last_q ? StIdle : StCopy;
          end
        end
      endcase
    end
  end

  // Block flags, taken from the first schedule record of the block
  always_ff @(posedge clk) begin
    if ((state_q == StWait) && sched.valid) begin
      first_q <= sched.first;
      last_q <= sched.last;
      cont_q <= sched.cont;
      batch_last_q <= sched.batch_last;
      slot_q <= sched.slot;
    end
  end

  // Working state: the round update, a chaining word, or a rotation that
  // takes in the next chaining register word
  always_ff @(posedge clk) begin
    if (round_fire) begin
      work_q[0] <= new_a_q;
      work_q[1] <= a;
      work_q[2] <= b;
      work_q[3] <= c;
      work_q[4] <= new_e_q;
      work_q[5] <= e;
      work_q[6] <= f;
      work_q[7] <= g;
    end else if (chain_fire || rotate) begin
      for (int i = 0; i < StateWords - 1; i++) begin
        work_q[i] <= work_q[i+1];
      end
      work_q[StateWords-1] <= chain_fire ? sched.chain_word : chain_q[0];
    end
  end

  // Chaining state. Chaining words shift into it alongside the working
  // registers, so it holds the block's start state without a copy at round
  // 0, and it takes H_out during the finalization. A following block of the
  // same entry copies H_out back into the working registers by rotating both
  // sets once more, which leaves H_out here as that block's start state.
  always_ff @(posedge clk) begin
    if (chain_fire || rotate) begin
      for (int i = 0; i < StateWords - 1; i++) begin
        chain_q[i] <= chain_q[i+1];
      end
      if (chain_fire) begin
        chain_q[StateWords-1] <= sched.chain_word;
      end else if (final_carry) begin
        chain_q[StateWords-1] <= cpa_word;
      end else begin
        chain_q[StateWords-1] <= chain_q[0];
      end
    end
  end

  // New words and carries
  always_ff @(posedge clk) begin
    if (cpa_op == CpaCarry) begin
      if (state_q == StFinal) begin
        for (int i = 0; i < RecCarries - 2; i++) begin
          carry_q[i] <= carry_q[i+2];
        end
        carry_q[RecCarries-2] <= cpa_carry_lo;
        carry_q[RecCarries-1] <= cpa_carry_hi;
      end else if (step_q == RoundNewEStep) begin
        new_e_q <= cpa_word;
        carry_q[RecCeLo] <= cpa_carry_lo;
        carry_q[RecCeHi] <= cpa_carry_hi;
      end else begin
        new_a_q <= cpa_word;
        carry_q[RecCaLo] <= cpa_carry_lo;
        carry_q[RecCaHi] <= cpa_carry_hi;
      end
    end
  end

  // Row record
  always_comb begin
    rec = '0;
    rec.ctrl.final_row = (state_q == StFinalOut);
    rec.ctrl.round = round_q;
    rec.ctrl.first = first_q;
    rec.ctrl.last = last_q;
    rec.ctrl.cont = cont_q;
    rec.ctrl.batch_last = batch_last_q;
    rec.ctrl.slot = slot_q;
    for (int i = 0; i < StateWords; i++) begin
      rec.word[RecA+i] = work_q[i];
    end
    if (state_q == StFinalOut) begin
      for (int i = 0; i < StateWords; i++) begin
        rec.word[RecHOut+i] = chain_q[i];
      end
      for (int i = 0; i < RecCarries; i++) begin
        rec.carry[i] = carry_q[i];
      end
    end else begin
      rec.word[RecW] = sched.w;
      rec.word[RecK] = round_k;
      rec.word[RecNewA] = new_a_q;
      rec.word[RecNewE] = new_e_q;
      rec.word[RecW2] = sched.w2;
      rec.word[RecW7] = sched.w7;
      rec.word[RecW15] = sched.w15;
      rec.word[RecW16] = sched.w16;
      rec.carry[RecCeLo] = carry_q[RecCeLo];
      rec.carry[RecCeHi] = carry_q[RecCeHi];
      rec.carry[RecCaLo] = carry_q[RecCaLo];
      rec.carry[RecCaHi] = carry_q[RecCaHi];
      rec.carry[RecCwLo] = sched.cw_lo;
      rec.carry[RecCwHi] = sched.cw_hi;
    end
  end

  assign row.valid = row_valid;
  assign row.rec = rec;

  // The digest goes once the finalization record has been taken, straight
  // from the chaining registers in big-endian byte order. They keep H_out
  // until the next entry's chaining words come in, so only those wait for
  // gw_result to take it.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      digest_owed_q <= 1'b0;
    end else if (final_fire && last_q) begin
      digest_owed_q <= 1'b1;
    end else if (digest.ready) begin
      digest_owed_q <= 1'b0;
    end
  end

  assign digest.valid = digest_owed_q && !cfg.stop;

  always_comb begin
    for (int i = 0; i < StateWords; i++) begin
      for (int j = 0; j < 4; j++) begin
        digest.data[(4*i+j)*8+:8] = chain_q[i][31-8*j-:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_done <= 1'b0;
    end else begin
      block_done <= final_fire;
    end
  end

  assign empty = (state_q == StIdle) && !digest_owed_q;

  assign sched.index = '0;
  assign sched.release_block = 1'b0;

endmodule
