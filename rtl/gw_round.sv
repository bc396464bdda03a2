// Compression rounds and chaining update of the hash core. A round feeds its
// terms one per cycle into a carry-save accumulator and resolves new_e and
// new_a on a two-lane carry-propagate adder in two passes, so ce and ca come
// out per half as the trace needs them. After round 63 the same adder forms
// H_out = H_in + state word by word while the working and chaining registers
// rotate, which leaves H_in in the working registers and H_out in the
// chaining registers for the finalization record. The last block of an entry
// hands H_out to gw_result, and the next entry loads no chaining word until
// gw_result has taken it. In a RIPEMD-160 batch gw_round_rmd sequences the
// steps of both lines on the same flops and adders.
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
  localparam int unsigned RmdChainBase = 3;
  localparam int unsigned RmdRecWords = 7;
  localparam int unsigned RmdRecCarries = 2 * RmdChainWords;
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

  // RIPEMD-160 mode
  logic ripemd;
  logic block_start;
  logic chain_last;
  logic rmd_row_valid;
  row_rec_t rmd_rec;
  logic rmd_block_end;
  logic rmd_csa_load;
  logic rmd_csa_add;
  logic rmd_cpa_split;
  logic rmd_cpa_carry;
  logic rmd_cpa_direct;
  logic [31:0] rmd_term_word;
  logic [31:0] rmd_load_carry_word;
  logic [31:0] rmd_cpa_x_word;
  logic [31:0] rmd_cpa_y_word;
  logic [31:0] rmd_f_word;
  logic rmd_load_f;
  logic rmd_load_s;
  logic rmd_load_t;
  logic rmd_init;
  logic rmd_feed_shift;
  logic rmd_feed_rotate;
  data_t rmd_digest;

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
  row_rec_t sha_rec;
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

  assign ripemd = RIPEMD && cfg.hash == HashRipemd160;

  // Round micro-steps: new_e from d, h, S1, Ch, K, W, then new_a from h, S1,
  // Ch, K, S0, Maj, W. W goes last in each sum to give gw_sched time.
  always_comb begin
    term = TermD;
    csa_op = CsaHold;
    cpa_op = CpaNone;
    if ((state_q == StRound) && !ripemd) begin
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
    if (ripemd) begin
      csa_op = rmd_csa_load ? CsaLoad : rmd_csa_add ? CsaAdd : CsaHold;
      cpa_op = rmd_cpa_split ? CpaSplit : rmd_cpa_carry ? CpaCarry : CpaNone;
    end
  end

  // A round waits at a W step until gw_sched has the word
  assign step_stall = (state_q == StRound) && !ripemd && (term == TermW) &&
      (csa_op != CsaHold) && !sched.valid;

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
    if (ripemd) begin
      term_word = rmd_term_word;
    end
  end

  assign term_lanes = to_lanes(term_word);

  // Carry-propagate adder. The first pass of a sum writes both lanes back
  // into the accumulator with the low carry in the high lane, and the second
  // pass then adds it in, so no stage chains the two lanes.
  always_comb begin
    if (ripemd && rmd_cpa_direct) begin
      cpa_x = to_lanes(rmd_cpa_x_word);
      cpa_y = to_lanes(rmd_cpa_y_word);
    end else if ((state_q == StFinal) && (cpa_op == CpaSplit)) begin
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
        csa_carry_q <= ripemd ? to_lanes(rmd_load_carry_word) : '0;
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
  assign row_valid = !cfg.stop && (state_q inside {StRoundOut, StFinalOut} || rmd_row_valid);
  assign row_fire = row_valid && row.ready;
  assign round_fire = row_fire && (state_q == StRoundOut);
  assign final_fire = row_fire && (state_q == StFinalOut) || rmd_block_end;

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

  // A SHA-256 block starts with its first schedule record, a RIPEMD-160
  // block once gw_sched holds all its words
  assign block_start = (state_q == StWait) && (ripemd ? sched.block_valid : sched.valid);
  assign chain_last = chain_count_q == (ripemd ? 3'(RmdChainWords - 1) : 3'(StateWords - 1));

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
            chain_count_q <= (ripemd && chain_last) ? '0 : chain_count_q + 3'd1;
            state_q <= chain_last ? StWait : StChain;
          end
        end
        StCopy: begin
          chain_count_q <= chain_count_q + 3'd1;
          if (chain_count_q == 3'(StateWords - 1)) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          if (block_start) begin
            state_q <= StRound;
            step_q <= '0;
          end
        end
        StRound: begin
          if (ripemd) begin
            if (rmd_block_end) begin
              state_q <= last_q ? StIdle : StWait;
            end
          end else if (!step_stall) begin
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
    if (block_start) begin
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
    end else if (RIPEMD && rmd_init) begin
      // The parameter is named in these conditions so that a build without
      // the path elaborates no extra write ports on the state arrays, which
      // synthesis would otherwise keep as logic.
      for (int i = 0; i < RmdChainWords; i++) begin
        work_q[i] <= chain_q[RmdChainBase+i];
      end
      for (int i = RmdChainWords; i < StateWords; i++) begin
        work_q[i] <= chain_q[RmdChainBase+i-RmdChainWords];
      end
    end else if (RIPEMD && rmd_load_t) begin
      // Lines swap, and the stepped line becomes (E, T, B, ROL(C, 10), D)
      for (int i = 0; i < StateWords - RmdChainWords; i++) begin
        work_q[i] <= work_q[RmdChainWords+i];
      end
      work_q[3] <= chain_q[0];
      work_q[4] <= chain_q[1];
      work_q[5] <= work_q[4];
      work_q[6] <= cpa_word;
      work_q[7] <= work_q[1];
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
    end else if (RIPEMD && rmd_init) begin
      chain_q[0] <= chain_q[StateWords-2];
      chain_q[1] <= chain_q[StateWords-1];
    end else if (RIPEMD && rmd_load_t) begin
      chain_q[0] <= {work_q[2][21:0], work_q[2][31:22]};
      chain_q[1] <= work_q[3];
    end else if (RIPEMD && (rmd_feed_shift || rmd_feed_rotate)) begin
      // Only h0..h4 turn, because chain_q[0..1] still hold the right line
      for (int i = RmdChainBase; i < StateWords - 1; i++) begin
        chain_q[i] <= chain_q[i+1];
      end
      chain_q[StateWords-1] <= rmd_feed_shift ? cpa_word : chain_q[RmdChainBase];
    end
  end

  // New words and carries
  always_ff @(posedge clk) begin
    if (RIPEMD && ripemd) begin
      if (rmd_load_f) begin
        new_a_q <= rmd_f_word;
      end
      if (rmd_load_s) begin
        new_e_q <= cpa_word;
        carry_q[RmdRecCsLo] <= cpa_carry_lo;
        carry_q[RmdRecCsHi] <= cpa_carry_hi;
      end
      if (rmd_load_t) begin
        carry_q[RmdRecCtLo] <= cpa_carry_lo;
        carry_q[RmdRecCtHi] <= cpa_carry_hi;
      end
      if (rmd_feed_shift) begin
        for (int i = 0; i < RecCarries - 2; i++) begin
          carry_q[i] <= carry_q[i+2];
        end
        carry_q[RecCarries-2] <= cpa_carry_lo;
        carry_q[RecCarries-1] <= cpa_carry_hi;
      end
    end else if (cpa_op == CpaCarry) begin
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
    sha_rec = '0;
    sha_rec.ctrl.final_row = (state_q == StFinalOut);
    sha_rec.ctrl.round = round_q;
    sha_rec.ctrl.first = first_q;
    sha_rec.ctrl.last = last_q;
    sha_rec.ctrl.cont = cont_q;
    sha_rec.ctrl.batch_last = batch_last_q;
    sha_rec.ctrl.slot = slot_q;
    for (int i = 0; i < StateWords; i++) begin
      sha_rec.word[RecA+i] = work_q[i];
    end
    if (state_q == StFinalOut) begin
      for (int i = 0; i < StateWords; i++) begin
        sha_rec.word[RecHOut+i] = chain_q[i];
      end
      for (int i = 0; i < RecCarries; i++) begin
        sha_rec.carry[i] = carry_q[i];
      end
    end else if (!RIPEMD || !ripemd) begin
      // A RIPEMD-160 batch turns these off inside their own select, which
      // costs far less than zeroing them after it.
      sha_rec.word[RecW] = sched.w;
      sha_rec.word[RecK] = round_k;
      sha_rec.word[RecNewA] = new_a_q;
      sha_rec.word[RecNewE] = new_e_q;
      sha_rec.word[RecW2] = sched.w2;
      sha_rec.word[RecW7] = sched.w7;
      sha_rec.word[RecW15] = sched.w15;
      sha_rec.word[RecW16] = sched.w16;
      sha_rec.carry[RecCeLo] = carry_q[RecCeLo];
      sha_rec.carry[RecCeHi] = carry_q[RecCeHi];
      sha_rec.carry[RecCaLo] = carry_q[RecCaLo];
      sha_rec.carry[RecCaHi] = carry_q[RecCaHi];
      sha_rec.carry[RecCwLo] = sched.cw_lo;
      sha_rec.carry[RecCwHi] = sched.cw_hi;
    end
  end

  // A RIPEMD-160 record takes words 0 to 6, carries 0 to 9 and the
  // counters from gw_round_rmd, and clears work_q[7] from word 7. The block
  // flags come from the same flops in both kinds, and the rest of sha_rec is
  // already zero in a RIPEMD-160 batch. A build without the path keeps its
  // original select, so its netlist does not move.
  if (RIPEMD) begin : g_rmd_rec
    always_comb begin
      rec = sha_rec;
      if (ripemd) begin
        rec.ctrl.final_row = rmd_rec.ctrl.final_row;
        rec.ctrl.round = rmd_rec.ctrl.round;
        rec.ctrl.func = rmd_rec.ctrl.func;
        rec.ctrl.split = rmd_rec.ctrl.split;
        for (int i = 0; i < RmdRecWords; i++) begin
          rec.word[i] = rmd_rec.word[i];
        end
        rec.word[RmdRecWords] = '0;
        for (int i = 0; i < RmdRecCarries; i++) begin
          rec.carry[i] = rmd_rec.carry[i];
        end
      end
    end
  end else begin : g_sha_rec
    assign rec = ripemd ? rmd_rec : sha_rec;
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
    if (ripemd) begin
      digest.data = rmd_digest;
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

  // RIPEMD-160 step sequencer
  if (RIPEMD) begin : g_rmd
    logic [StateWords-1:0][31:0] work_words;
    logic [StateWords-1:0][31:0] chain_words;
    logic [RecCarries-1:0][CarryW-1:0] carry_words;

    for (genvar i = 0; i < StateWords; i++) begin : g_word
      assign work_words[i] = work_q[i];
      assign chain_words[i] = chain_q[i];
    end

    for (genvar i = 0; i < RecCarries; i++) begin : g_carry
      assign carry_words[i] = carry_q[i];
    end

    // h0' first, each word little-endian, zero above the 20 bytes
    always_comb begin
      rmd_digest = '0;
      for (int i = 0; i < RmdChainWords; i++) begin
        rmd_digest[32*i+:32] = chain_q[RmdChainBase+i];
      end
    end

    gw_round_rmd u_rmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (cfg.stop),
      .start          (ripemd && block_start),
      .row_ready      (row.ready),
      .sched_word     (sched.word),
      .first          (first_q),
      .last           (last_q),
      .cont           (cont_q),
      .batch_last     (batch_last_q),
      .slot           (slot_q),
      .work           (work_words),
      .chain          (chain_words),
      .f_word_q       (new_a_q),
      .s_word_q       (new_e_q),
      .carry          (carry_words),
      .row_valid      (rmd_row_valid),
      .rec            (rmd_rec),
      .block_end      (rmd_block_end),
      .index          (sched.index),
      .release_block  (sched.release_block),
      .csa_load       (rmd_csa_load),
      .csa_add        (rmd_csa_add),
      .cpa_split      (rmd_cpa_split),
      .cpa_carry      (rmd_cpa_carry),
      .cpa_direct     (rmd_cpa_direct),
      .term_word      (rmd_term_word),
      .load_carry_word(rmd_load_carry_word),
      .cpa_x_word     (rmd_cpa_x_word),
      .cpa_y_word     (rmd_cpa_y_word),
      .f_word         (rmd_f_word),
      .load_f         (rmd_load_f),
      .load_s         (rmd_load_s),
      .load_t         (rmd_load_t),
      .init           (rmd_init),
      .feed_shift     (rmd_feed_shift),
      .feed_rotate    (rmd_feed_rotate)
    );
  end else begin : g_no_rmd
    assign rmd_row_valid = 1'b0;
    assign rmd_rec = '0;
    assign rmd_block_end = 1'b0;
    assign rmd_csa_load = 1'b0;
    assign rmd_csa_add = 1'b0;
    assign rmd_cpa_split = 1'b0;
    assign rmd_cpa_carry = 1'b0;
    assign rmd_cpa_direct = 1'b0;
    assign rmd_term_word = '0;
    assign rmd_load_carry_word = '0;
    assign rmd_cpa_x_word = '0;
    assign rmd_cpa_y_word = '0;
    assign rmd_f_word = '0;
    assign rmd_load_f = 1'b0;
    assign rmd_load_s = 1'b0;
    assign rmd_load_t = 1'b0;
    assign rmd_init = 1'b0;
    assign rmd_feed_shift = 1'b0;
    assign rmd_feed_rotate = 1'b0;
    assign rmd_digest = '0;
    assign sched.index = '0;
    assign sched.release_block = 1'b0;
  end

endmodule
