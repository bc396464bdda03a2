// Expands each row record into the 49 cell groups of its trace row, one group
// a cycle, and sends the lookups of every group that makes any. A constant
// table keyed by group index and row kind picks the packed words or the two
// nibble operands of the group, and the stage after it applies the nibble
// operation and forms the cells and lookup indices. The record is double
// buffered, so the next record is taken while the current row goes out and
// rows follow each other without a gap.
module gw_decomp
  import gw_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
           gw_cfg_if.dst  cfg,
           gw_row_if.dst  row,
           gw_cell_if.src cells,
           gw_lkp_if.src  lkp,
    output logic          empty
);

  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam int unsigned NibbleW = 4;
  localparam int unsigned WordW = 32;
  localparam logic [RoundW-1:0] FinalRound = RoundW'(RoundRows);

  typedef logic [WordW-1:0] word_t;

  // Packed groups: four words as halves, or the control lanes
  typedef enum logic [2:0] {
    QuadZero,
    QuadWords0,
    QuadWords4,
    QuadWords8,
    QuadWords12,
    QuadBigSigma,
    QuadSmallSigma,
    QuadControl
  } quad_sel_e;

  // Nibble operands of limb groups
  typedef enum logic [4:0] {
    OpdZero,
    OpdA,
    OpdB,
    OpdC,
    OpdE,
    OpdF,
    OpdG,
    OpdW2,
    OpdW15,
    OpdAXorB,
    OpdCarryLo,
    OpdCarryHi,
    OpdRotA2,
    OpdRotA13,
    OpdRotA22,
    OpdRotE6,
    OpdRotE11,
    OpdRotE25,
    OpdRotW15By7,
    OpdRotW15By18,
    OpdShrW15By3,
    OpdRotW2By17,
    OpdRotW2By19,
    OpdShrW2By10,
    OpdBigSigma0Part,
    OpdBigSigma1Part,
    OpdSmallSigma0Part,
    OpdSmallSigma1Part
  } opd_sel_e;

  typedef enum logic [2:0] {
    LimbPass,
    LimbXor,
    LimbAnd,
    LimbAndNot,
    LimbSplitLo,
    LimbSplitHi
  } limb_op_e;

  typedef struct packed {
    logic                limb;
    quad_sel_e           quad;
    opd_sel_e            p;
    opd_sel_e            q;
    limb_op_e            op;
    logic [1:0]          shift;
    lkp_idx_t            lkp_base;
    logic                lkp_use_p;
    logic [LkpLanes-1:0] lkp_lanes;
  } group_entry_t;

  localparam group_entry_t ZeroEntry = '{
      limb: 1'b0,
      quad: QuadZero,
      p: OpdZero,
      q: OpdZero,
      op: LimbPass,
      shift: 2'd0,
      lkp_base: '0,
      lkp_use_p: 1'b0,
      lkp_lanes: '0
  };

  // Group table entry builders
  function automatic group_entry_t packed_words(quad_sel_e quad);
    group_entry_t entry = ZeroEntry;
    entry.quad = quad;
    return entry;
  endfunction

  function automatic group_entry_t limbs(opd_sel_e source);
    group_entry_t entry = ZeroEntry;
    entry.limb = 1'b1;
    entry.q    = source;
    return entry;
  endfunction

  function automatic group_entry_t split_hi(opd_sel_e source, logic [1:0] shift);
    group_entry_t entry = limbs(source);
    entry.op    = LimbSplitHi;
    entry.shift = shift;
    return entry;
  endfunction

  // A split lookup keys on (s, x), so the source limb goes in the low nibble
  // of the index and s - 1 sits in the base.
  function automatic group_entry_t split_lo(opd_sel_e source, logic [1:0] shift);
    group_entry_t entry = limbs(source);
    entry.op        = LimbSplitLo;
    entry.shift     = shift;
    entry.lkp_base  = lkp_idx_t'(LkpSplitBase) | lkp_idx_t'({shift - 2'd1, 4'd0});
    entry.lkp_lanes = '1;
    return entry;
  endfunction

  function automatic group_entry_t bitwise(limb_op_e op, opd_sel_e p, opd_sel_e q);
    group_entry_t entry = limbs(q);
    entry.op = op;
    entry.p  = p;
    case (op)
      LimbAnd:    entry.lkp_base = lkp_idx_t'(LkpAndBase);
      LimbAndNot: entry.lkp_base = lkp_idx_t'(LkpAndNotBase);
      default:    entry.lkp_base = lkp_idx_t'(LkpXorBase);
    endcase
    entry.lkp_use_p = 1'b1;
    entry.lkp_lanes = '1;
    return entry;
  endfunction

  function automatic group_entry_t carries(opd_sel_e source, logic [LkpLanes-1:0] lanes);
    group_entry_t entry = limbs(source);
    entry.lkp_base  = lkp_idx_t'(LkpCarryBase);
    entry.lkp_lanes = lanes;
    return entry;
  endfunction

  // Group table
  function automatic group_entry_t round_entry(logic [GroupIdxW-1:0] group);
    case (group)
      6'd0: return packed_words(QuadWords0);
      6'd1: return split_lo(OpdA, 2'd2);
      6'd2: return limbs(OpdA);
      6'd3: return split_lo(OpdE, 2'd2);
      6'd4: return packed_words(QuadWords4);
      6'd5: return bitwise(LimbAnd, OpdE, OpdF);
      6'd6: return limbs(OpdE);
      6'd7: return split_lo(OpdW15, 2'd3);
      6'd8: return limbs(OpdW15);
      6'd9: return bitwise(LimbXor, OpdA, OpdB);
      6'd10: return limbs(OpdB);
      6'd11: return split_lo(OpdW2, 2'd1);
      6'd12: return packed_words(QuadWords8);
      6'd13: return split_lo(OpdA, 2'd1);
      6'd14: return limbs(OpdF);
      6'd15: return bitwise(LimbAndNot, OpdE, OpdG);
      6'd16: return limbs(OpdW2);
      6'd17: return split_lo(OpdE, 2'd3);
      6'd18: return limbs(OpdC);
      6'd19: return bitwise(LimbAnd, OpdA, OpdB);
      6'd20: return packed_words(QuadWords12);
      6'd21: return split_lo(OpdW15, 2'd2);
      6'd22: return limbs(OpdG);
      6'd23: return split_lo(OpdW2, 2'd3);
      6'd24: return packed_words(QuadBigSigma);
      6'd25: return carries(OpdCarryLo, 8'h3f);
      6'd26: return split_hi(OpdA, 2'd2);
      6'd27: return split_lo(OpdE, 2'd1);
      6'd28: return split_hi(OpdA, 2'd1);
      6'd29: return bitwise(LimbAnd, OpdC, OpdAXorB);
      6'd30: return split_hi(OpdE, 2'd2);
      6'd31: return split_lo(OpdW2, 2'd2);
      6'd32: return split_hi(OpdE, 2'd3);
      6'd33: return bitwise(LimbXor, OpdRotA2, OpdRotA13);
      6'd34: return split_hi(OpdE, 2'd1);
      6'd35: return bitwise(LimbXor, OpdRotE6, OpdRotE11);
      6'd36: return split_hi(OpdW15, 2'd3);
      6'd37: return bitwise(LimbXor, OpdRotW15By7, OpdRotW15By18);
      6'd38: return split_hi(OpdW15, 2'd2);
      6'd39: return bitwise(LimbXor, OpdRotW2By17, OpdRotW2By19);
      6'd40: return split_hi(OpdW2, 2'd1);
      6'd41: return bitwise(LimbXor, OpdBigSigma0Part, OpdRotA22);
      6'd42: return split_hi(OpdW2, 2'd3);
      6'd43: return bitwise(LimbXor, OpdBigSigma1Part, OpdRotE25);
      6'd44: return split_hi(OpdW2, 2'd2);
      6'd45: return bitwise(LimbXor, OpdSmallSigma0Part, OpdShrW15By3);
      6'd46: return packed_words(QuadSmallSigma);
      6'd47: return bitwise(LimbXor, OpdSmallSigma1Part, OpdShrW2By10);
      6'd48: return packed_words(QuadControl);
      default: return ZeroEntry;
    endcase
  endfunction

  function automatic group_entry_t final_entry(logic [GroupIdxW-1:0] group);
    case (group)
      6'd0: return packed_words(QuadWords0);
      6'd4: return packed_words(QuadWords4);
      6'd12: return packed_words(QuadWords8);
      6'd20: return packed_words(QuadWords12);
      6'd25: return carries(OpdCarryLo, 8'hff);
      6'd27: return carries(OpdCarryHi, 8'hff);
      6'd48: return packed_words(QuadControl);
      default: return ZeroEntry;
    endcase
  endfunction

  function automatic word_t rotr(word_t x, int unsigned amount);
    return (x >> amount) | (x << (WordW - amount));
  endfunction

  // Record buffers
  row_rec_t                 next_rec;
  logic                     next_valid;
  row_rec_t                 cur_rec;
  logic                     cur_valid;
  logic     [GroupIdxW-1:0] group_idx;

  logic                     fire;
  logic                     row_done;
  logic                     next_to_cur;

  // No ready while in reset, and every record is taken and dropped during a
  // batch stop.
  assign row.ready   = rst_n && (!next_valid || cfg.stop);
  assign row_done    = group_idx == LastGroup;
  assign next_to_cur = next_valid && (!cur_valid || (fire && row_done));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (cfg.stop) begin
      next_valid <= 1'b0;
    end else if (row.valid && row.ready) begin
      next_valid <= 1'b1;
    end else if (next_to_cur) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row.valid && !next_valid) begin
      next_rec <= row.rec;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      group_idx <= '0;
    end else if (cfg.stop) begin
      cur_valid <= 1'b0;
      group_idx <= '0;
    end else if (next_to_cur) begin
      cur_valid <= 1'b1;
      group_idx <= '0;
    end else if (fire) begin
      cur_valid <= !row_done;
      group_idx <= row_done ? '0 : group_idx + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (next_to_cur) begin
      cur_rec <= next_rec;
    end
  end

  // Record words and derived words
  word_t  word_a;
  word_t  word_b;
  word_t  word_c;
  word_t  word_e;
  word_t  word_f;
  word_t  word_g;
  word_t  word_w2;
  word_t  word_w15;
  word_t  big_sigma0_part;
  word_t  big_sigma1_part;
  word_t  small_sigma0_part;
  word_t  small_sigma1_part;
  word_t  big_sigma0;
  word_t  big_sigma1;
  word_t  small_sigma0;
  word_t  small_sigma1;
  word_t  choose;
  word_t  majority;
  word_t  carry_lo;
  word_t  carry_hi;
  group_t control;

  assign word_a            = cur_rec.word[RecA];
  assign word_b            = cur_rec.word[RecB];
  assign word_c            = cur_rec.word[RecC];
  assign word_e            = cur_rec.word[RecE];
  assign word_f            = cur_rec.word[RecF];
  assign word_g            = cur_rec.word[RecG];
  assign word_w2           = cur_rec.word[RecW2];
  assign word_w15          = cur_rec.word[RecW15];

  assign big_sigma0_part   = rotr(word_a, 2) ^ rotr(word_a, 13);
  assign big_sigma1_part   = rotr(word_e, 6) ^ rotr(word_e, 11);
  assign small_sigma0_part = rotr(word_w15, 7) ^ rotr(word_w15, 18);
  assign small_sigma1_part = rotr(word_w2, 17) ^ rotr(word_w2, 19);
  assign big_sigma0        = big_sigma0_part ^ rotr(word_a, 22);
  assign big_sigma1        = big_sigma1_part ^ rotr(word_e, 25);
  assign small_sigma0      = small_sigma0_part ^ (word_w15 >> 3);
  assign small_sigma1      = small_sigma1_part ^ (word_w2 >> 10);
  assign choose            = (word_e & word_f) | (~word_e & word_g);
  assign majority          = (word_a & word_b) | (word_c & (word_a ^ word_b));

  // A round record has six carries, and lanes 6 and 7 of its carry group
  // must read zero whatever the record holds in those slots.
  always_comb begin
    for (int lane = 0; lane < GroupCells; lane++) begin
      carry_lo[NibbleW*lane+:NibbleW] = NibbleW'(cur_rec.carry[lane]);
      carry_hi[NibbleW*lane+:NibbleW] = NibbleW'(cur_rec.carry[GroupCells+lane]);
    end
    if (!cur_rec.ctrl.final_row) begin
      carry_lo[WordW-1-:2*NibbleW] = '0;
    end
  end

  always_comb begin
    control           = '0;
    control[CtlReal]  = cell_t'(1'b1);
    control[CtlRound] = cur_rec.ctrl.final_row ? cell_t'(FinalRound) : cell_t'(cur_rec.ctrl.round);
    control[CtlFinal] = cell_t'(cur_rec.ctrl.final_row);
    control[CtlSched] = cell_t'(!cur_rec.ctrl.final_row && cur_rec.ctrl.round >= 6'd16);
    control[CtlFirst] = cell_t'(cur_rec.ctrl.first);
    control[CtlLast]  = cell_t'(cur_rec.ctrl.last);
    control[CtlCont]  = cell_t'(cur_rec.ctrl.cont);
    control[CtlSlot]  = cur_rec.ctrl.slot;
  end

  // Operand selection
  group_entry_t cur_entry;
  group_t       cur_quad;
  word_t        opd_p;
  word_t        opd_q;

  assign cur_entry = cur_rec.ctrl.final_row ? final_entry(group_idx) : round_entry(group_idx);

  always_comb begin
    case (cur_entry.quad)
      QuadWords0:     cur_quad = group_t'(cur_rec.word[3:0]);
      QuadWords4:     cur_quad = group_t'(cur_rec.word[7:4]);
      QuadWords8:     cur_quad = group_t'(cur_rec.word[11:8]);
      QuadWords12:    cur_quad = group_t'(cur_rec.word[15:12]);
      QuadBigSigma:   cur_quad = group_t'({majority, choose, big_sigma1, big_sigma0});
      QuadSmallSigma: cur_quad = group_t'({{2 * WordW{1'b0}}, small_sigma1, small_sigma0});
      QuadControl:    cur_quad = control;
      default:        cur_quad = '0;
    endcase
  end

  always_comb begin
    case (cur_entry.p)
      OpdA:               opd_p = word_a;
      OpdC:               opd_p = word_c;
      OpdE:               opd_p = word_e;
      OpdRotA2:           opd_p = rotr(word_a, 2);
      OpdRotE6:           opd_p = rotr(word_e, 6);
      OpdRotW15By7:       opd_p = rotr(word_w15, 7);
      OpdRotW2By17:       opd_p = rotr(word_w2, 17);
      OpdBigSigma0Part:   opd_p = big_sigma0_part;
      OpdBigSigma1Part:   opd_p = big_sigma1_part;
      OpdSmallSigma0Part: opd_p = small_sigma0_part;
      OpdSmallSigma1Part: opd_p = small_sigma1_part;
      default:            opd_p = '0;
    endcase
  end

  always_comb begin
    case (cur_entry.q)
      OpdA:          opd_q = word_a;
      OpdB:          opd_q = word_b;
      OpdC:          opd_q = word_c;
      OpdE:          opd_q = word_e;
      OpdF:          opd_q = word_f;
      OpdG:          opd_q = word_g;
      OpdW2:         opd_q = word_w2;
      OpdW15:        opd_q = word_w15;
      OpdAXorB:      opd_q = word_a ^ word_b;
      OpdCarryLo:    opd_q = carry_lo;
      OpdCarryHi:    opd_q = carry_hi;
      OpdRotA13:     opd_q = rotr(word_a, 13);
      OpdRotA22:     opd_q = rotr(word_a, 22);
      OpdRotE11:     opd_q = rotr(word_e, 11);
      OpdRotE25:     opd_q = rotr(word_e, 25);
      OpdRotW15By18: opd_q = rotr(word_w15, 18);
      OpdShrW15By3:  opd_q = word_w15 >> 3;
      OpdRotW2By19:  opd_q = rotr(word_w2, 19);
      OpdShrW2By10:  opd_q = word_w2 >> 10;
      default:       opd_q = '0;
    endcase
  end

  // Operand stage
  logic                    sel_valid;
  logic                    sel_take;
  logic                    sel_limb;
  group_t                  sel_quad;
  word_t                   sel_p;
  word_t                   sel_q;
  limb_op_e                sel_op;
  logic     [         1:0] sel_shift;
  lkp_idx_t                sel_lkp_base;
  logic                    sel_lkp_use_p;
  logic     [LkpLanes-1:0] sel_lkp_lanes;
  logic                    sel_row_end;
  logic                    sel_last;
  logic                    sel_has_lkp;
  logic                    load;

  assign sel_take    = !sel_valid || load;
  assign fire        = cur_valid && sel_take;
  assign sel_has_lkp = |sel_lkp_lanes || sel_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else if (cfg.stop) begin
      sel_valid <= 1'b0;
    end else if (sel_take) begin
      sel_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      sel_limb      <= cur_entry.limb;
      sel_quad      <= cur_quad;
      sel_p         <= opd_p;
      sel_q         <= opd_q;
      sel_op        <= cur_entry.op;
      sel_shift     <= cur_entry.shift;
      sel_lkp_base  <= cur_entry.lkp_base;
      sel_lkp_use_p <= cur_entry.lkp_use_p;
      sel_lkp_lanes <= cur_entry.lkp_lanes;
      sel_row_end   <= row_done;
      sel_last      <= row_done && cur_rec.ctrl.final_row && cur_rec.ctrl.batch_last;
    end
  end

  // Nibble operations, cells and lookup indices
  group_t                  group_cells;
  lkp_idx_t [LkpLanes-1:0] idx;
  logic     [ NibbleW-1:0] nibble_lo_mask;

  assign nibble_lo_mask = NibbleW'((1 << sel_shift) - 1);

  always_comb begin
    for (int lane = 0; lane < GroupCells; lane++) begin
      logic [NibbleW-1:0] nibble_p;
      logic [NibbleW-1:0] nibble_q;
      logic [NibbleW-1:0] limb;

      nibble_p = sel_p[NibbleW*lane+:NibbleW];
      nibble_q = sel_q[NibbleW*lane+:NibbleW];
      case (sel_op)
        LimbXor:     limb = nibble_p ^ nibble_q;
        LimbAnd:     limb = nibble_p & nibble_q;
        LimbAndNot:  limb = ~nibble_p & nibble_q;
        LimbSplitLo: limb = nibble_q & nibble_lo_mask;
        LimbSplitHi: limb = nibble_q >> sel_shift;
        default:     limb = nibble_q;
      endcase

      group_cells[lane] = sel_limb ? cell_t'(limb) : sel_quad[lane];
      idx[lane] = sel_lkp_base | lkp_idx_t'(nibble_q);
      if (sel_lkp_use_p) begin
        idx[lane] = idx[lane] | lkp_idx_t'({nibble_p, 4'd0});
      end
    end
  end

  // Output registers. A Goldilocks group is two write beats, so in that field
  // a group is loaded only into an empty register, at most one every two
  // cycles.
  logic cell_valid;
  logic lkp_valid;
  logic cell_free;
  logic lkp_free;
  logic goldilocks;

  assign goldilocks = cfg.field == FieldGoldilocks;
  assign cell_free  = !cell_valid || (cells.ready && !goldilocks);
  assign lkp_free   = !lkp_valid || lkp.ready;
  assign load       = sel_valid && cell_free && (lkp_free || !sel_has_lkp) && !cfg.stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      lkp_valid  <= 1'b0;
    end else if (cfg.stop) begin
      cell_valid <= 1'b0;
      lkp_valid  <= 1'b0;
    end else begin
      if (load) begin
        cell_valid <= 1'b1;
      end else if (cells.ready) begin
        cell_valid <= 1'b0;
      end
      if (load && sel_has_lkp) begin
        lkp_valid <= 1'b1;
      end else if (lkp.ready) begin
        lkp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cells.cells   <= group_cells;
      cells.row_end <= sel_row_end;
    end
    if (load && sel_has_lkp) begin
      lkp.lane_valid <= sel_lkp_lanes;
      lkp.idx        <= idx;
      lkp.last       <= sel_last;
    end
  end

  assign cells.valid = cell_valid;
  assign cells.mask = '1;
  assign lkp.valid = lkp_valid;

  assign empty = !(next_valid || cur_valid || sel_valid || cell_valid || lkp_valid);

endmodule
