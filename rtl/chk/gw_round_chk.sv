// Assertions on gw_round, bound into every instance
module gw_round_chk
  import gw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        start,
  input logic        stop,
  input logic        ripemd,
  input logic        sched_valid,
  input logic        sched_ready,
  input logic [ 5:0] sched_round,
  input logic        chain_valid,
  input logic        chain_ready,
  input logic        row_valid,
  input logic        row_ready,
  input row_rec_t    row_rec,
  input logic        digest_valid,
  input logic        digest_ready,
  input data_t       digest_data,
  input logic        block_done,
  input logic        empty
);

  localparam int unsigned StateWords = 8;
  localparam int unsigned MaxTerms = 7;
  localparam logic [7:0] FinalIndex = 8'(RoundRows);
  localparam int unsigned RmdLines = 5;

  typedef logic [MaxTerms-1:0][31:0] terms_t;

  function automatic logic [31:0] rotr(input logic [31:0] x, input int unsigned r);
    return (x >> r) | (x << (32 - r));
  endfunction

  // Both half equations of a sum with its carry cells
  function automatic logic halves_ok(input terms_t terms, input logic [31:0] sum,
                                     input logic [CarryW-1:0] carry_lo,
                                     input logic [CarryW-1:0] carry_hi);
    logic [19:0] lo;
    logic [19:0] hi;
    lo = '0;
    hi = 20'(carry_lo);
    for (int i = 0; i < MaxTerms; i++) begin
      lo += 20'(terms[i][15:0]);
      hi += 20'(terms[i][31:16]);
    end
    return (lo[15:0] == sum[15:0]) && (lo[19:16] == 4'(carry_lo)) &&
        (hi[15:0] == sum[31:16]) && (hi[19:16] == 4'(carry_hi));
  endfunction

  logic row_fire;
  logic digest_fire;
  logic is_final;
  logic final_last;
  logic [7:0] row_index_q;
  logic entry_open_q;
  logic digest_owed_q;
  slot_t digest_count_q;
  logic [RecWords-1:0][31:0] prev_word_q;
  row_ctrl_t prev_ctrl_q;
  logic [StateWords-1:0][31:0] h_in_q;
  logic [StateWords-1:0][31:0] h_out_q;
  logic [StateWords-1:0][31:0] result_q;
  slot_t result_slot_q;

  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic [31:0] e;
  logic [31:0] f;
  logic [31:0] g;
  logic [31:0] sum1;
  logic [31:0] sum0;
  logic [31:0] choose;
  logic [31:0] majority;
  logic [31:0] small0;
  logic [31:0] small1;
  logic new_e_ok;
  logic new_a_ok;
  logic sched_ok;
  logic final_ok;
  logic chain_ok;
  logic [StateWords-1:0][31:0] prev_state;
  logic [StateWords-1:0][31:0] digest_word;

  assign row_fire = row_valid && row_ready;
  assign digest_fire = digest_valid && digest_ready;
  assign is_final = row_rec.ctrl.final_row;
  assign final_last = row_valid && is_final && row_rec.ctrl.last;

  // Round row arithmetic
  assign a = row_rec.word[RecA];
  assign b = row_rec.word[RecB];
  assign c = row_rec.word[RecC];
  assign e = row_rec.word[RecE];
  assign f = row_rec.word[RecF];
  assign g = row_rec.word[RecG];
  assign sum0 = rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22);
  assign sum1 = rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25);
  assign choose = (e & f) ^ (~e & g);
  assign majority = (a & b) ^ (a & c) ^ (b & c);
  assign small0 = rotr(row_rec.word[RecW15], 7) ^ rotr(row_rec.word[RecW15], 18) ^
      (row_rec.word[RecW15] >> 3);
  assign small1 = rotr(row_rec.word[RecW2], 17) ^ rotr(row_rec.word[RecW2], 19) ^
      (row_rec.word[RecW2] >> 10);

  assign new_e_ok = halves_ok(
      {32'd0, row_rec.word[RecD], row_rec.word[RecH], sum1, choose, row_rec.word[RecK],
       row_rec.word[RecW]},
      row_rec.word[RecNewE], row_rec.carry[RecCeLo], row_rec.carry[RecCeHi]);
  assign new_a_ok = halves_ok(
      {row_rec.word[RecH], sum1, choose, row_rec.word[RecK], row_rec.word[RecW], sum0, majority},
      row_rec.word[RecNewA], row_rec.carry[RecCaLo], row_rec.carry[RecCaHi]);
  assign sched_ok = (row_rec.ctrl.round < 6'd16) ?
      ((row_rec.word[RecW2] == '0) && (row_rec.word[RecW7] == '0) &&
       (row_rec.word[RecW15] == '0) && (row_rec.word[RecW16] == '0) &&
       (row_rec.carry[RecCwLo] == '0) && (row_rec.carry[RecCwHi] == '0)) :
      halves_ok({96'd0, small1, row_rec.word[RecW7], small0, row_rec.word[RecW16]},
                row_rec.word[RecW], row_rec.carry[RecCwLo], row_rec.carry[RecCwHi]);

  // State after the previous round
  always_comb begin
    prev_state[0] = prev_word_q[RecNewA];
    prev_state[1] = prev_word_q[RecA];
    prev_state[2] = prev_word_q[RecB];
    prev_state[3] = prev_word_q[RecC];
    prev_state[4] = prev_word_q[RecNewE];
    prev_state[5] = prev_word_q[RecE];
    prev_state[6] = prev_word_q[RecF];
    prev_state[7] = prev_word_q[RecG];
  end

  always_comb begin
    final_ok = 1'b1;
    chain_ok = 1'b1;
    for (int i = 0; i < StateWords; i++) begin
      final_ok &= (row_rec.word[RecHIn+i] == h_in_q[i]);
      final_ok &= halves_ok({160'd0, row_rec.word[RecHIn+i], prev_state[i]},
                            row_rec.word[RecHOut+i], row_rec.carry[2*i], row_rec.carry[2*i+1]);
      if (row_index_q == '0) begin
        chain_ok &= row_rec.ctrl.first || (row_rec.word[RecA+i] == h_out_q[i]);
      end else begin
        chain_ok &= (row_rec.word[RecA+i] == prev_state[i]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < StateWords; i++) begin
      for (int j = 0; j < 4; j++) begin
        digest_word[i][31-8*j-:8] = digest_data[(4*i+j)*8+:8];
      end
    end
  end

  // RIPEMD-160 records: four step-lines and a tail per step row, then the
  // feed-forward record
  logic [2:0] rmd_line_q;
  logic [5:0] rmd_row_q;
  logic [6:0] rmd_step;
  logic rmd_right;
  logic [2:0] rmd_func;
  logic [31:0] rmd_b;
  logic [31:0] rmd_c;
  logic [31:0] rmd_d;
  logic [31:0] rmd_f;
  logic [1:0][31:0] last_t_q;
  logic [RmdChainWords-1:0][31:0] rmd_result_q;
  logic rmd_step_ok;
  logic rmd_tail_ok;
  logic rmd_feed_ok;

  assign rmd_step = {rmd_row_q, rmd_line_q[1]};
  assign rmd_right = rmd_line_q[0];
  assign rmd_func = rmd_right ? 3'd4 - 3'(rmd_step >> 4) : 3'(rmd_step >> 4);
  assign rmd_b = row_rec.word[RmdRecB];
  assign rmd_c = row_rec.word[RmdRecC];
  assign rmd_d = row_rec.word[RmdRecD];

  always_comb begin
    case (rmd_func)
      3'd0: rmd_f = rmd_b ^ rmd_c ^ rmd_d;
      3'd1: rmd_f = (rmd_b & rmd_c) | (~rmd_b & rmd_d);
      3'd2: rmd_f = (rmd_b | ~rmd_c) ^ rmd_d;
      3'd3: rmd_f = (rmd_b & rmd_d) | (rmd_c & ~rmd_d);
      default: rmd_f = rmd_b ^ (rmd_c | ~rmd_d);
    endcase
  end

  always_comb begin
    rmd_step_ok = (row_rec.ctrl.func == rmd_func) && (row_rec.word[RmdRecF] == rmd_f) &&
        (row_rec.carry[RmdRecCsLo] <= 3'd3) && (row_rec.carry[RmdRecCsHi] <= 3'd3) && (row_rec.carry[RmdRecCtLo] <= 3'd1) &&
        (row_rec.carry[RmdRecCtHi] <= 3'd1) && (row_rec.carry[RecCarries-1:RmdRecCtHi+1] == '0);
    rmd_tail_ok = (row_rec.ctrl.func == '0) && (row_rec.ctrl.split == '0) &&
        (row_rec.carry == '0) && (row_rec.word[RecWords-1:RmdRecD+1] == '0) &&
        (row_rec.word[3:2] == '0) && ((rmd_row_q == '0) || (row_rec.word == '0));
    rmd_feed_ok = (row_rec.ctrl.func == '0) && (row_rec.ctrl.split == '0) &&
        (row_rec.word[RmdRecLeftT] == last_t_q[0]) && (row_rec.word[RmdRecRightT] == last_t_q[1]) &&
        (row_rec.word[RecWords-1:RmdRecRightT+1] == '0) &&
        (row_rec.carry[RecCarries-1:2*RmdChainWords] == '0);
    for (int i = 0; i < 2 * RmdChainWords; i++) begin
      rmd_feed_ok &= row_rec.carry[i] <= 3'd2;
    end
    for (int i = RmdRecD + 1; i < RecWords; i++) begin
      rmd_step_ok &= row_rec.word[i] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      rmd_line_q <= '0;
      rmd_row_q <= '0;
    end else if (row_fire && ripemd) begin
      if (is_final) begin
        rmd_line_q <= '0;
        rmd_row_q <= '0;
      end else if (rmd_line_q == 3'(RmdLines - 1)) begin
        rmd_line_q <= '0;
        rmd_row_q <= rmd_row_q + 6'd1;
      end else begin
        rmd_line_q <= rmd_line_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_fire && ripemd && (rmd_line_q < 3'(RmdLines - 1)) && !is_final) begin
      last_t_q[rmd_right] <= row_rec.word[RmdRecT];
    end
    if (row_fire && ripemd && is_final && row_rec.ctrl.last) begin
      rmd_result_q <= row_rec.word[RmdChainWords-1:0];
    end
  end

  // Rows of the current block and the digest of the last entry
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      row_index_q <= '0;
      entry_open_q <= 1'b0;
      digest_owed_q <= 1'b0;
    end else begin
      if (row_fire) begin
        row_index_q <= is_final ? '0 : row_index_q + 8'd1;
        entry_open_q <= !(is_final && row_rec.ctrl.last);
      end
      if (row_fire && final_last) begin
        digest_owed_q <= 1'b1;
      end else if (digest_fire) begin
        digest_owed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      digest_count_q <= '0;
    end else if (digest_fire) begin
      digest_count_q <= digest_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_fire) begin
      prev_word_q <= row_rec.word;
      prev_ctrl_q <= row_rec.ctrl;
      if (row_index_q == '0) begin
        for (int i = 0; i < StateWords; i++) begin
          h_in_q[i] <= row_rec.word[RecA+i];
        end
      end
      if (is_final) begin
        for (int i = 0; i < StateWords; i++) begin
          h_out_q[i] <= row_rec.word[RecHOut+i];
        end
      end
      if (is_final && row_rec.ctrl.last) begin
        for (int i = 0; i < StateWords; i++) begin
          result_q[i] <= row_rec.word[RecHOut+i];
        end
        result_slot_q <= row_rec.ctrl.slot;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_row_stable :
  assert property (row_valid && !row_ready ##1 !stop |-> row_valid && $stable(row_rec))
  else $error("row record changed before it was taken");

  a_sched_with_row :
  assert property (!ripemd && row_valid && !is_final |->
      sched_valid && (sched_round == row_rec.ctrl.round) && !sched_ready)
  else $error("round record without its schedule record");

  // The schedule record is released from a flop in the cycle after its row
  a_sched_after_row :
  assert property (!stop && !ripemd |-> sched_ready == $past(row_fire && !is_final && !stop))
  else $error("schedule record not released exactly once after its row");

  a_chain_idle :
  assert property (chain_valid && chain_ready && !stop |->
      !entry_open_q && (row_index_q == '0) && !digest_owed_q)
  else $error("chaining word taken inside an entry or over its digest");

  // Round counter
  a_row_index :
  assert property (!ripemd |-> row_index_q <= FinalIndex)
  else $error("row index out of range");

  a_row_order :
  assert property (row_valid && !ripemd |->
      (is_final == (row_index_q == FinalIndex)) &&
      (is_final ? (row_rec.ctrl.round == '0) : (8'(row_rec.ctrl.round) == row_index_q)))
  else $error("row out of order");

  a_round_step :
  assert property (row_valid && !ripemd && (row_index_q != '0) |-> !prev_ctrl_q.final_row &&
      (prev_ctrl_q.func == '0) && (prev_ctrl_q.split == '0) &&
      (is_final ? (prev_ctrl_q.round == 6'(RoundRows - 1)) :
                  (row_rec.ctrl.round == prev_ctrl_q.round + 6'd1)))
  else $error("round did not rise by one");

  a_flags_block :
  assert property (row_valid && (row_index_q != '0) |->
      (row_rec.ctrl.first == prev_ctrl_q.first) && (row_rec.ctrl.last == prev_ctrl_q.last) &&
      (row_rec.ctrl.cont == prev_ctrl_q.cont) &&
      (row_rec.ctrl.batch_last == prev_ctrl_q.batch_last) &&
      (row_rec.ctrl.slot == prev_ctrl_q.slot))
  else $error("block flags changed inside a block");

  // Record contents
  a_round_sums :
  assert property (!ripemd && row_valid && !is_final |-> new_e_ok && new_a_ok && sched_ok &&
      (row_rec.word[RecK] == ShaK[row_rec.ctrl.round]) && (row_rec.carry[15:6] == '0))
  else $error("round record does not add up");

  a_round_chain :
  assert property (!ripemd && row_valid && !is_final |-> chain_ok)
  else $error("round record does not follow the previous row");

  a_final_sums :
  assert property (!ripemd && row_valid && is_final |-> final_ok)
  else $error("finalization record does not add up");

  // One digest per entry, after its finalization row
  a_digest_due :
  assert property (digest_valid |-> digest_owed_q)
  else $error("digest offered without a finished entry");

  a_digest_offered :
  assert property (digest_owed_q && !stop |-> digest_valid)
  else $error("finished entry without its digest on offer");

  a_digest_once :
  assert property (row_fire && final_last |-> !digest_owed_q)
  else $error("entry finished with the previous digest still owed");

  a_digest_stable :
  assert property (digest_valid && !digest_ready ##1 !stop |->
      digest_valid && $stable(digest_data))
  else $error("digest changed before it was taken");

  a_digest_content :
  assert property (!ripemd && digest_valid |-> digest_word == result_q)
  else $error("digest is not the entry's H_out");

  a_digest_slot :
  assert property (digest_fire |-> result_slot_q == digest_count_q)
  else $error("digest out of slot order");

  a_block_done :
  assert property (block_done == $past(rst_n && row_fire && is_final && !stop))
  else $error("block_done not one pulse per block");

  // RIPEMD-160 records
  a_rmd_order :
  assert property (row_valid && ripemd |->
      (is_final == (rmd_row_q == 6'(RmdStepRows))) &&
      (row_rec.ctrl.round == rmd_row_q) && (is_final -> (rmd_line_q == '0)))
  else $error("RIPEMD-160 record out of order");

  a_rmd_step :
  assert property (row_valid && ripemd && !is_final && (rmd_line_q < 3'(RmdLines - 1)) |->
      rmd_step_ok)
  else $error("RIPEMD-160 step record inconsistent");

  a_rmd_tail :
  assert property (row_valid && ripemd && !is_final && (rmd_line_q == 3'(RmdLines - 1)) |->
      rmd_tail_ok)
  else $error("RIPEMD-160 tail record not as specified");

  a_rmd_feed :
  assert property (row_valid && ripemd && is_final |-> rmd_feed_ok)
  else $error("RIPEMD-160 feed-forward record inconsistent");

  a_rmd_sched_idle :
  assert property (ripemd |-> !sched_ready || stop)
  else $error("schedule record taken in a RIPEMD-160 batch");

  a_rmd_digest :
  assert property (ripemd && digest_valid |->
      (digest_data[DataW-1:32*RmdChainWords] == '0) &&
      (digest_data[32*RmdChainWords-1:0] == rmd_result_q))
  else $error("RIPEMD-160 digest is not the entry's h0' to h4'");

  // Batch stop
  a_stop_quiet :
  assert property (stop |-> !row_valid && !digest_valid && sched_ready && chain_ready)
  else $error("hash core active during batch stop");

  a_stop_empty :
  assert property (stop ##1 stop |-> empty)
  else $error("hash core not empty during batch stop");

endmodule

bind gw_round gw_round_chk u_gw_round_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .start       (cfg.start),
  .stop        (cfg.stop),
  .ripemd      (ripemd),
  .sched_valid (sched.valid),
  .sched_ready (sched.ready),
  .sched_round (sched.round),
  .chain_valid (sched.chain_valid),
  .chain_ready (sched.chain_ready),
  .row_valid   (row.valid),
  .row_ready   (row.ready),
  .row_rec     (row.rec),
  .digest_valid(digest.valid),
  .digest_ready(digest.ready),
  .digest_data (digest.data),
  .block_done  (block_done),
  .empty       (empty)
);
