// Compression rounds and chaining update of the hash core. A round feeds its
// terms one per cycle into a carry-save accumulator and resolves new_e and
// new_a on a two-lane carry-propagate adder in two passes, so ce and ca come
// out per half as the trace needs them. The state sits in eight one-word
// register files (slices) that a round rewrites at a new address, and each
// half of them also keeps the other half's H_in, so after round 63 the two
// halves give the operands of H_out = H_in + state word by word. H_out is
// gathered into a macro for the finalization record, and the last block of an
// entry copies it into a one-entry result macro that holds the result slot's
// beat while the next entry goes on.
module gw_round
  import gw_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
         gw_cfg_if.dst   cfg,
         gw_sched_if.dst sched,
         gw_row_if.src   row,
         gw_wsrc_if.src  res,
  output logic           block_done,
  output logic           empty
);

  localparam int unsigned StateWords = 8;
  localparam int unsigned StateW = 32 * StateWords;
  localparam int unsigned RamDepth = 64;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned SliceDepth = 32;
  localparam int unsigned SliceAddrW = $clog2(SliceDepth);
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfWords = StateWords / Halves;
  localparam logic [SliceAddrW-1:0] ZeroAddr = SliceAddrW'(6);
  localparam int unsigned LaneW = CellW + CarryW;
  localparam int unsigned Lanes = 2;
  localparam int unsigned ResultShift = 5;
  localparam logic [4:0] RoundNewEStep = 5'd7;
  localparam logic [4:0] RoundLastStep = 5'd16;
  localparam logic [4:0] FinalSwapStep = 5'd6;
  localparam logic [4:0] FinalLastStep = 5'd15;

  typedef logic [LaneW-1:0] lane_t;
  typedef lane_t [Lanes-1:0] lanes_t;

  typedef enum logic [3:0] {
    StIdle,
    StChain,
    StWait,
    StRound,
    StRoundOut,
    StSettle,
    StFinal,
    StFinalRead,
    StFinalWrite,
    StFinalLoad,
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

  // Slice addresses. The state alternates between 0 and 1. H_in and H_out
  // swap between 2 and 3 at every block, their rotated copies between 4 and
  // 5, and 6 holds zero.
  function automatic logic [SliceAddrW-1:0] next_state_addr(input logic [SliceAddrW-1:0] x);
    return (x == SliceAddrW'(0)) ? SliceAddrW'(1) : SliceAddrW'(0);
  endfunction

  function automatic logic [SliceAddrW-1:0] chain_addr(input logic sel);
    return SliceAddrW'({2'b01, sel});
  endfunction

  function automatic logic [SliceAddrW-1:0] rotated_addr(input logic sel);
    return SliceAddrW'({2'b10, sel});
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
  logic [SliceAddrW-1:0] read_addr_q[Halves];
  logic hin_sel_q;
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
  logic res_cmd_q;
  logic res_data_q;
  logic [AddrW-1:ResultShift] res_addr_q;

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

  logic [31:0] work[StateWords];
  logic [StateWords-1:0] slice_write;
  logic [SliceAddrW-1:0] slice_addr[Halves];
  logic [31:0] slice_word[StateWords];
  logic insert;
  logic zero_write;
  logic final_read;
  logic [1:0] pick;
  logic [SliceAddrW-1:0] slice_read_addr[StateWords];
  logic insert_sel;
  logic [31:0] insert_word;
  logic [StateW-1:0] state_word;
  logic hout_write;
  logic [StateW-1:0] hout_word;
  logic [2:0] word_index;
  logic [31:0] low_half_word;
  logic [31:0] high_half_word;
  logic result_write;
  data_t result_beat;

  logic result_busy;
  logic row_valid;
  logic row_fire;
  logic round_fire;
  logic final_fire;
  logic chain_fire;
  logic final_carry;
  row_rec_t rec;

  // Working state names
  assign a = work[0];
  assign b = work[1];
  assign c = work[2];
  assign d = work[3];
  assign e = work[4];
  assign f = work[5];
  assign g = work[6];
  assign h = work[7];

  assign big_sigma0 = rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22);
  assign big_sigma1 = rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25);
  assign choose = (e & f) ^ (~e & g);
  assign majority = (a & b) ^ (a & c) ^ (b & c);
  assign round_k = ShaK[round_q];

  // Round micro-steps: new_e from K, d, h, S1, Ch, W, then new_a from h, S1,
  // Ch, K, S0, Maj, W. K goes first because the state read after the round
  // update is not back until the second step, and W goes last in each sum to
  // give gw_sched time.
  always_comb begin
    term = TermK;
    csa_op = CsaHold;
    cpa_op = CpaNone;
    if (state_q == StRound) begin
      case (step_q)
        5'd0: csa_op = CsaLoad;
        5'd1: begin
          term = TermD;
          csa_op = CsaAdd;
        end
        5'd2: begin
          term = TermH;
          csa_op = CsaAdd;
        end
        5'd3: begin
          term = TermSigma1;
          csa_op = CsaAdd;
        end
        5'd4: begin
          term = TermCh;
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
      cpa_x = to_lanes(low_half_word);
      cpa_y = to_lanes(high_half_word);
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
  assign result_busy = res_cmd_q || res_data_q;
  assign row_valid = !cfg.stop && ((state_q == StRoundOut) ||
      ((state_q == StFinalOut) && !(last_q && result_busy)));
  assign row_fire = row_valid && row.ready;
  assign round_fire = row_fire && (state_q == StRoundOut);
  assign final_fire = row_fire && (state_q == StFinalOut);

  assign sched.chain_ready = cfg.stop || (state_q inside {StIdle, StChain});
  assign chain_fire = sched.chain_valid && sched.chain_ready && !cfg.stop;
  assign sched.ready = cfg.stop || round_fire;

  assign final_carry = (state_q == StFinal) && (cpa_op == CpaCarry);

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
            state_q <= (round_q == 6'(RoundRows - 1)) ? StSettle : StRound;
          end
        end
        StSettle: state_q <= StFinal;
        StFinal: begin
          step_q <= step_q + 5'd1;
          if (step_q == FinalLastStep) begin
            state_q <= StFinalRead;
          end
        end
        StFinalRead: state_q <= StFinalWrite;
        StFinalWrite: state_q <= StFinalLoad;
        StFinalLoad: state_q <= StFinalOut;
        StFinalOut: begin
          if (final_fire) begin
            state_q <= last_q ? StIdle : StWait;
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

  // Slice read addresses, one per half: the state during rounds, the state
  // and rotated H_in during the finalization, then H_out once it is complete,
  // and H_in for the finalization record and the next block. Word i of the
  // finalization reads the state in its own half and H_in from the other.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      read_addr_q <= '{default: chain_addr(1'b0)};
      hin_sel_q <= 1'b0;
    end else if (round_fire && (round_q == 6'(RoundRows - 1))) begin
      read_addr_q[0] <= next_state_addr(read_addr_q[0]);
      read_addr_q[1] <= rotated_addr(hin_sel_q);
    end else if (round_fire) begin
      read_addr_q <= '{default: next_state_addr(read_addr_q[0])};
    end else if ((state_q == StFinal) && (step_q == FinalSwapStep)) begin
      read_addr_q[0] <= rotated_addr(hin_sel_q);
      read_addr_q[1] <= read_addr_q[0];
    end else if ((state_q == StFinal) && (step_q == FinalLastStep)) begin
      read_addr_q <= '{default: chain_addr(!hin_sel_q)};
    end else if (state_q == StFinalWrite) begin
      read_addr_q <= '{default: chain_addr(hin_sel_q)};
    end else if (final_fire) begin
      read_addr_q <= '{default: chain_addr(!hin_sel_q)};
      hin_sel_q <= !hin_sel_q;
    end
  end

  // Only the two files that hold the next finalization word read the half's
  // address, and the others read zero, so each half gives its word through
  // an OR. The word is picked a cycle ahead of its step.
  assign final_read = state_q inside {StSettle, StFinal};
  assign pick = step_q[2:1] + 2'(step_q[0]);

  always_comb begin
    for (int i = 0; i < StateWords; i++) begin
      slice_read_addr[i] = read_addr_q[i/HalfWords];
      if (final_read && (2'(i) != pick)) begin
        slice_read_addr[i] = ZeroAddr;
      end
    end
  end

  // Slice writes: the whole state after a round, a chaining word or H_out
  // word written in place in its own half and rotated into the other, or the
  // zero word while a block waits for its first round. Every write goes to an
  // address the slices are not reading.
  assign word_index = (state_q == StFinal) ? step_q[3:1] : chain_count_q;
  assign insert = chain_fire || final_carry;
  assign zero_write = (state_q == StWait);
  assign insert_sel = chain_fire ? hin_sel_q : !hin_sel_q;

  always_comb begin
    insert_word = cpa_word;
    if (zero_write) begin
      insert_word = '0;
    end else if (chain_fire) begin
      insert_word = sched.chain_word;
    end
  end

  always_comb begin
    for (int i = 0; i < Halves; i++) begin
      if (round_fire) begin
        slice_addr[i] = next_state_addr(read_addr_q[0]);
      end else if (zero_write) begin
        slice_addr[i] = ZeroAddr;
      end else if (word_index[2] == 1'(i)) begin
        slice_addr[i] = chain_addr(insert_sel);
      end else begin
        slice_addr[i] = rotated_addr(insert_sel);
      end
    end
    for (int i = 0; i < StateWords; i++) begin
      slice_write[i] = round_fire || zero_write || (insert && (word_index[1:0] == 2'(i)));
      slice_word[i] = insert_word;
    end
    if (round_fire) begin
      slice_word[0] = new_a_q;
      slice_word[1] = a;
      slice_word[2] = b;
      slice_word[3] = c;
      slice_word[4] = new_e_q;
      slice_word[5] = e;
      slice_word[6] = f;
      slice_word[7] = g;
    end
  end

  for (genvar i = 0; i < StateWords; i++) begin : g_slice
    gw_ram_1r1w #(
      .DEPTH      (SliceDepth),
      .WIDTH      (32),
      .FORCE_MACRO(1'b1)
    ) u_slice (
      .clk  (clk),
      .we   (slice_write[i]),
      .waddr(slice_addr[i/HalfWords]),
      .wdata(slice_word[i]),
      .re   (1'b1),
      .raddr(slice_read_addr[i]),
      .rdata(work[i])
    );

    assign state_word[32*i+:32] = work[i];
  end

  assign low_half_word = work[0] | work[1] | work[2] | work[3];
  assign high_half_word = work[4] | work[5] | work[6] | work[7];

  // H_out for the finalization record, gathered from the slices once its last
  // word is in. The macro is read in every cycle it is not written.
  assign hout_write = (state_q == StFinalWrite);

  gw_ram_sp #(
    .DEPTH(RamDepth),
    .WIDTH(StateW)
  ) u_hout (
    .clk  (clk),
    .ce   (1'b1),
    .we   (hout_write),
    .addr (RamAddrW'(0)),
    .wdata(state_word),
    .rdata(hout_word)
  );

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
      rec.word[RecA+i] = work[i];
    end
    if (state_q == StFinalOut) begin
      for (int i = 0; i < StateWords; i++) begin
        rec.word[RecHOut+i] = hout_word[32*i+:32];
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

  // Result slot write, command first and then its one beat. The beat waits
  // in its own macro because gw_wdma can order it behind trace bursts that
  // need rows of the next entry, so the rounds must go on while it waits.
  // Only a second result waits for the first.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      res_cmd_q <= 1'b0;
      res_data_q <= 1'b0;
    end else if (final_fire && last_q) begin
      res_cmd_q <= 1'b1;
    end else if (res.cmd_valid && res.cmd_ready) begin
      res_cmd_q <= 1'b0;
      res_data_q <= 1'b1;
    end else if (res.valid && res.ready) begin
      res_data_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (final_fire && last_q) begin
      res_addr_q <= cfg.result_base[AddrW-1:ResultShift] + (AddrW - ResultShift)'(slot_q);
    end
  end

  // H_out goes in big-endian byte order. The macro is read in every cycle
  // the result is owed, so its output holds the beat until it is taken.
  assign result_write = final_fire && last_q;

  always_comb begin
    for (int i = 0; i < StateWords; i++) begin
      for (int j = 0; j < 4; j++) begin
        result_beat[(4*i+j)*8+:8] = hout_word[32*i+31-8*j-:8];
      end
    end
  end

  gw_ram_sp #(
    .DEPTH(RamDepth),
    .WIDTH(DataW)
  ) u_result (
    .clk  (clk),
    .ce   (result_write || result_busy),
    .we   (result_write),
    .addr (RamAddrW'(0)),
    .wdata(result_beat),
    .rdata(res.data)
  );

  assign res.cmd_valid = res_cmd_q && !cfg.stop;
  // The result base is 32-byte aligned, so only bits 47:5 are kept
  assign res.cmd_addr = {res_addr_q, ResultShift'(0)};
  assign res.cmd_beats = 32'd1;
  assign res.valid = res_data_q && !cfg.stop;
  assign res.strb = '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_done <= 1'b0;
    end else begin
      block_done <= final_fire;
    end
  end

  assign empty = (state_q == StIdle) && !result_busy;

endmodule
