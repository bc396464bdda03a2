// Assertions on gw_round, bound into every instance
module gw_round_chk
  import gw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        stop,
  input addr_t       result_base,
  input logic        sched_valid,
  input logic        sched_ready,
  input logic [ 5:0] sched_round,
  input logic        chain_valid,
  input logic        chain_ready,
  input logic        row_valid,
  input logic        row_ready,
  input row_rec_t    row_rec,
  input logic        cmd_valid,
  input logic        cmd_ready,
  input addr_t       cmd_addr,
  input logic [31:0] cmd_beats,
  input logic        res_valid,
  input logic        res_ready,
  input data_t       res_data,
  input strb_t       res_strb,
  input logic        block_done,
  input logic        empty,
  input logic [ 7:0] slice_write,
  input logic [ 4:0] slice_waddr [2],
  input logic [ 4:0] slice_raddr [8]
);

  localparam int unsigned StateWords = 8;
  localparam int unsigned MaxTerms = 7;
  localparam logic [6:0] FinalIndex = 7'(RoundRows);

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
  logic cmd_fire;
  logic data_fire;
  logic is_final;
  logic [6:0] row_index_q;
  logic entry_open_q;
  logic [1:0] results_owed_q;
  logic [1:0] beats_owed_q;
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
  logic [StateWords-1:0][31:0] result_word;

  assign row_fire = row_valid && row_ready;
  assign cmd_fire = cmd_valid && cmd_ready;
  assign data_fire = res_valid && res_ready;
  assign is_final = row_rec.ctrl.final_row;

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
        result_word[i][31-8*j-:8] = res_data[(4*i+j)*8+:8];
      end
    end
  end

  // Rows of the current block and results owed
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      row_index_q <= '0;
      entry_open_q <= 1'b0;
      results_owed_q <= '0;
      beats_owed_q <= '0;
    end else begin
      if (row_fire) begin
        row_index_q <= is_final ? '0 : row_index_q + 7'd1;
        entry_open_q <= !(is_final && row_rec.ctrl.last);
      end
      results_owed_q <= results_owed_q + 2'(row_fire && is_final && row_rec.ctrl.last) -
          2'(cmd_fire);
      beats_owed_q <= beats_owed_q + 2'(cmd_fire) - 2'(data_fire);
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

  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready ##1 !stop |->
      cmd_valid && $stable(cmd_addr) && $stable(cmd_beats))
  else $error("result command changed before it was taken");

  a_data_stable :
  assert property (res_valid && !res_ready ##1 !stop |->
      res_valid && $stable(res_data) && $stable(res_strb))
  else $error("result beat changed before it was taken");

  a_sched_with_row :
  assert property (row_valid && !is_final |->
      sched_valid && (sched_round == row_rec.ctrl.round) && (sched_ready == row_ready))
  else $error("round record without its schedule record");

  a_chain_idle :
  assert property (chain_valid && chain_ready && !stop |-> !entry_open_q && (row_index_q == '0))
  else $error("chaining word taken inside an entry");

  // Round counter
  a_row_index :
  assert property (row_index_q <= FinalIndex)
  else $error("row index out of range");

  a_row_order :
  assert property (row_valid |->
      (is_final == (row_index_q == FinalIndex)) &&
      (is_final ? (row_rec.ctrl.round == '0) : (7'(row_rec.ctrl.round) == row_index_q)))
  else $error("row out of order");

  a_round_step :
  assert property (row_valid && (row_index_q != '0) |-> !prev_ctrl_q.final_row &&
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
  assert property (row_valid && !is_final |-> new_e_ok && new_a_ok && sched_ok &&
      (row_rec.word[RecK] == ShaK[row_rec.ctrl.round]) && (row_rec.carry[15:6] == '0))
  else $error("round record does not add up");

  a_round_chain :
  assert property (row_valid && !is_final |-> chain_ok)
  else $error("round record does not follow the previous row");

  a_final_sums :
  assert property (row_valid && is_final |-> final_ok)
  else $error("finalization record does not add up");

  // One result per entry
  a_result_order :
  assert property (cmd_fire |-> (results_owed_q == 2'd1) && (beats_owed_q == '0))
  else $error("result command without a finished entry");

  a_result_beat :
  assert property (data_fire |-> (beats_owed_q == 2'd1) && !cmd_valid)
  else $error("result beat without its command");

  a_result_once :
  assert property (row_fire && is_final && row_rec.ctrl.last |->
      (results_owed_q == '0) && (beats_owed_q == '0))
  else $error("entry finished with its previous result still owed");

  a_result_content :
  assert property (cmd_valid |->
      (cmd_beats == 32'd1) && (cmd_addr == result_base + addr_t'({result_slot_q, 5'd0})))
  else $error("result command to the wrong slot");

  a_result_data :
  assert property (res_valid |-> (res_strb == '1) && (result_word == result_q))
  else $error("result beat is not the entry's H_out");

  a_block_done :
  assert property (block_done == $past(row_fire && is_final && !stop))
  else $error("block_done not one pulse per block");

  // A slice's read data is undefined when a read meets a write to its
  // address, which only the chaining load may do
  for (genvar i = 0; i < StateWords; i++) begin : g_slice_hazard
    a_slice_hazard :
    assert property (slice_write[i] && !chain_ready |-> slice_waddr[i/4] != slice_raddr[i])
    else $error("slice read meets the write to its address");
  end

  // Batch stop
  a_stop_quiet :
  assert property (stop |-> !row_valid && !cmd_valid && !res_valid && sched_ready && chain_ready)
  else $error("hash core active during batch stop");

  a_stop_empty :
  assert property (stop ##1 stop |-> empty)
  else $error("hash core not empty during batch stop");

endmodule

bind gw_round gw_round_chk u_gw_round_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .stop       (cfg.stop),
  .result_base(cfg.result_base),
  .sched_valid(sched.valid),
  .sched_ready(sched.ready),
  .sched_round(sched.round),
  .chain_valid(sched.chain_valid),
  .chain_ready(sched.chain_ready),
  .row_valid  (row.valid),
  .row_ready  (row.ready),
  .row_rec    (row.rec),
  .cmd_valid  (res.cmd_valid),
  .cmd_ready  (res.cmd_ready),
  .cmd_addr   (res.cmd_addr),
  .cmd_beats  (res.cmd_beats),
  .res_valid  (res.valid),
  .res_ready  (res.ready),
  .res_data   (res.data),
  .res_strb   (res.strb),
  .block_done (block_done),
  .empty      (empty),
  .slice_write(slice_write),
  .slice_waddr(slice_addr),
  .slice_raddr(slice_read_addr)
);
