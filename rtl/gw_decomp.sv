// Expands each row record into the 49 cell groups of its trace row, one group
// a cycle, and sends the lookups of every group that makes any. A constant
// table keyed by group index and row kind picks the packed words or the two
// nibble operands of the group, and the nibble operation, cells and lookup
// indices are formed in the same cycle straight into the output registers.
// Groups 0 to 20 read the record in place on the row interface, and we take
// the record at group 21 after keeping only the words, carries and control
// fields that the later groups use. In a RIPEMD-160 batch a row takes five
// records (four step-lines and the block groups) or one (the feed-forward
// row), each read in place for its first group and taken at its second, and
// a second table builds their groups. In a Keccak batch each group arrives
// instead as a group operation from gw_keccak, through a one-entry skid, and
// names its own table entry and operands. In a logUp pass the cell groups go
// nowhere, and every group with a helper slot goes to gw_logup beside its
// lookups, the row's last one held until the row's control group has told
// whether it ends the batch.
module gw_decomp
  import gw_pkg::*;
#(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP  = 1'b0
) (
    input  logic          clk,
    input  logic          rst_n,
           gw_cfg_if.dst  cfg,
           gw_row_if.dst  row,
           gw_gop_if.dst  gop,
           gw_cell_if.src cells,
           gw_lkp_if.src  lkp,
           gw_hlkp_if.src hlkp,
    output logic          empty
);

  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam int unsigned NibbleW = 4;
  localparam int unsigned WordW = 32;
  localparam logic [RoundW-1:0] FinalRound = RoundW'(RoundRows);
  // Taking the record at group 21, which reads nothing from the interface,
  // leaves gw_round the 28 remaining groups to form the next record. A round
  // needs 18 cycles, but the first round of a new entry needs up to 27, and
  // rows must go out without a gap between blocks too.
  localparam logic [GroupIdxW-1:0] TakeGroup = GroupIdxW'(21);

  // Words read after the record is taken, in both row kinds
  localparam int unsigned KeptWords = 8;
  localparam int unsigned KeptA = 0;
  localparam int unsigned KeptB = 1;
  localparam int unsigned KeptC = 2;
  localparam int unsigned KeptE = 3;
  localparam int unsigned KeptF = 4;
  localparam int unsigned KeptG = 5;
  localparam int unsigned KeptW2 = 6;
  localparam int unsigned KeptW15 = 7;
  localparam int unsigned KeptIndex[KeptWords] = '{
    RecA, RecB, RecC, RecE, RecF, RecG, RecW2, RecW15
  };

  // A RIPEMD-160 record's later groups read record words 0, 1 and 4 to 6,
  // which the SHA-256 copy already keeps in the slots of A, B, E, F and G
  localparam int unsigned KeptLineB = KeptE;
  localparam int unsigned KeptLineC = KeptF;
  localparam int unsigned KeptLineD = KeptG;
  localparam int unsigned KeptOut4 = KeptE;

  typedef logic [WordW-1:0] word_t;

  // Packed groups: four words as halves, or the control lanes
  typedef enum logic [3:0] {
    QuadZero,
    QuadWords0,
    QuadWords4,
    QuadWords8,
    QuadWords12,
    QuadBigSigma,
    QuadSmallSigma,
    QuadControl,
    QuadOut4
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
    OpdSmallSigma1Part,
    OpdOperation,
    OpdSecondKey
  } opd_sel_e;

  // RIPEMD-160 names of the kept words
  localparam opd_sel_e OpdS = OpdA;
  localparam opd_sel_e OpdT = OpdB;
  localparam opd_sel_e OpdLineB = OpdE;
  localparam opd_sel_e OpdLineC = OpdF;
  localparam opd_sel_e OpdLineD = OpdG;
  localparam opd_sel_e OpdH1 = OpdE;
  localparam opd_sel_e OpdH2 = OpdF;
  localparam opd_sel_e OpdH3 = OpdG;
  localparam opd_sel_e OpdLeftT = OpdF;
  localparam opd_sel_e OpdRightT = OpdG;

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

  // RIPEMD-160 step-lines. Group m of a step-line reads its step record in
  // place for m = 0 and the kept words after that.
  function automatic group_entry_t step_entry(logic [3:0] member, logic [2:0] func,
                                              logic [1:0] split);
    case (member)
      4'd0: return packed_words(QuadWords0);
      4'd1: return first_function_entry(func);
      4'd2: return limbs(OpdS);
      4'd3: return second_function_entry(func);
      4'd4: return limbs(OpdT);
      4'd5: return split == 2'd0 ? bitwise(LimbXor, OpdS, OpdZero) : split_lo(OpdS, split);
      4'd6: return split == 2'd0 ? ZeroEntry : split_hi(OpdS, split);
      4'd7: return split_lo(OpdLineC, 2'd2);
      4'd8: return split_hi(OpdLineC, 2'd2);
      4'd9: return carries(OpdCarryLo, 8'h0f);
      default: return ZeroEntry;
    endcase
  endfunction

  function automatic group_entry_t first_function_entry(logic [2:0] func);
    case (func)
      3'd0: return bitwise(LimbXor, OpdLineB, OpdLineC);
      3'd1: return bitwise(LimbAnd, OpdLineB, OpdLineC);
      3'd2: return bitwise(LimbAndNot, OpdLineB, OpdLineC);
      3'd3: return bitwise(LimbAnd, OpdLineB, OpdLineD);
      default: return bitwise(LimbAndNot, OpdLineC, OpdLineD);
    endcase
  endfunction

  // f1, f3 and f5 key their second group on the first group's limbs, or on
  // their complement
  function automatic group_entry_t second_function_entry(logic [2:0] func);
    case (func)
      3'd0: return bitwise(LimbXor, OpdSecondKey, OpdLineD);
      3'd1: return bitwise(LimbAndNot, OpdLineB, OpdLineD);
      3'd2: return bitwise(LimbXor, OpdSecondKey, OpdLineD);
      3'd3: return bitwise(LimbAndNot, OpdLineD, OpdLineC);
      default: return bitwise(LimbXor, OpdSecondKey, OpdLineB);
    endcase
  endfunction

  function automatic group_entry_t ripemd_entry(logic [GroupIdxW-1:0] group, logic final_row,
                                                logic [2:0] func, logic [1:0] split);
    if (final_row) begin
      case (group)
        6'd0: return packed_words(QuadWords0);
        6'd1: return carries(OpdCarryLo, 8'hff);
        6'd2: return packed_words(QuadOut4);
        6'd3: return carries(OpdCarryHi, 8'h03);
        6'd5: return bitwise(LimbXor, OpdLeftT, OpdZero);
        6'd7: return bitwise(LimbXor, OpdRightT, OpdZero);
        6'd48: return packed_words(QuadControl);
        default: return ZeroEntry;
      endcase
    end
    case (group)
      6'd40: return packed_words(QuadWords0);
      6'd41: return limbs(OpdH1);
      6'd42: return limbs(OpdH2);
      6'd43: return limbs(OpdH3);
      6'd48: return packed_words(QuadControl);
      default: begin
        if (group < GroupIdxW'(RmdTailGroup)) begin
          return step_entry(step_member(group), func, split);
        end
        return ZeroEntry;
      end
    endcase
  endfunction

  // Group of a step row within its step-line
  function automatic logic [3:0] step_member(logic [GroupIdxW-1:0] group);
    if (group >= 6'd30) begin
      return 4'(group - 6'd30);
    end else if (group >= 6'd20) begin
      return 4'(group - 6'd20);
    end else if (group >= 6'd10) begin
      return 4'(group - 6'd10);
    end
    return 4'(group);
  endfunction

  // Keccak group operations
  function automatic group_entry_t operation_entry(gop_kind_e kind, logic [1:0] shift);
    case (kind)
      GopLimbs:   return limbs(OpdOperation);
      GopXor:     return bitwise(LimbXor, OpdOperation, OpdOperation);
      GopAndNot:  return bitwise(LimbAndNot, OpdOperation, OpdOperation);
      GopSplitLo: return split_lo(OpdOperation, shift);
      GopSplitHi: return split_hi(OpdOperation, shift);
      GopControl: return packed_words(QuadControl);
      default:    return ZeroEntry;
    endcase
  endfunction

  function automatic word_t rotr(word_t x, int unsigned amount);
    return (x >> amount) | (x << (WordW - amount));
  endfunction

  // Row state and the part of the record kept after it is taken
  logic                 taken_q;
  logic [GroupIdxW-1:0] group_idx;
  word_t                keep_q    [KeptWords];
  logic [RecCarries-1:0][CarryW-1:0] carry_q;
  row_ctrl_t            ctrl_q;

  logic                 cur_valid;
  logic                 keep;
  logic                 load;
  logic                 row_done;
  logic                 row_take;
  logic                 record_first;
  logic                 record_take;
  logic                 record_done;

  // Keccak operation skid
  typedef struct packed {
    gop_kind_e  kind;
    logic [1:0] shift;
    logic       last;
    word_t      p;
    word_t      q;
  } operation_t;

  logic       keccak;
  logic       operation_valid;
  logic       operation_held;
  operation_t operation;
  kec_ctl_t   operation_ctl;

  // Only the full build must tell a Keccak batch from a RIPEMD-160 one
  assign keccak = KECCAK && (RIPEMD ? cfg.hash == HashKeccak256 || cfg.hash == HashSha3_256
                                    : cfg.hash != HashSha256);

  if (KECCAK) begin : g_operation
    operation_t operation_in;
    operation_t spare_q;
    logic       spare_valid_q;

    assign operation_in = '{
        kind: gop.kind,
        shift: gop.shift,
        last: gop.last,
        p: gop.p,
        q: gop.q
    };

    // One spare entry. gw_keccak holds its offer steady, so we work on it in
    // place and keep a copy only when it is taken in a cycle we cannot load.
    always_ff @(posedge clk) begin
      if (!rst_n || cfg.stop) begin
        spare_valid_q <= 1'b0;
      end else if (spare_valid_q) begin
        spare_valid_q <= !(keccak && load);
      end else begin
        spare_valid_q <= gop.valid && !(keccak && load);
      end
    end

    // The selected operation is the spare itself while the spare is held
    always_ff @(posedge clk) begin
      spare_q <= operation;
    end

    assign operation_valid = spare_valid_q || gop.valid;
    assign operation_held  = spare_valid_q;
    assign operation       = spare_valid_q ? spare_q : operation_in;

    // The ready comes from our own flop, so gw_tile's and gw_mult's readies
    // never reach gw_keccak's register file.
    assign gop.ready     = rst_n && (cfg.stop || !spare_valid_q);
    assign operation_ctl = gop.control(operation.p, operation.q);
  end else begin : g_no_operation
    assign gop.ready       = 1'b0;
    assign operation_valid = 1'b0;
    assign operation_held  = 1'b0;
    assign operation       = '0;
    assign operation_ctl   = '0;
  end

  // Record boundaries. A SHA-256 row is one record. A RIPEMD-160 step row
  // starts a record at groups 0, 10, 20, 30 and 40, and a feed-forward row at
  // group 0 only, which ctrl_q tells from group 1 on.
  logic ripemd;

  if (RIPEMD) begin : g_ripemd_records
    logic line_first;
    logic line_take;
    logic line_done;

    assign ripemd = cfg.hash == HashRipemd160;
    assign line_first = group_idx == 6'd10 || group_idx == 6'd20 || group_idx == 6'd30
                        || group_idx == 6'd40;
    assign line_take = group_idx == 6'd11 || group_idx == 6'd21 || group_idx == 6'd31
                       || group_idx == 6'd41;
    assign line_done = group_idx == 6'd9 || group_idx == 6'd19 || group_idx == 6'd29
                       || group_idx == 6'd39;
    assign record_first = group_idx == '0 || (ripemd && !ctrl_q.final_row && line_first);
    assign record_take = ripemd ? group_idx == 6'd1 || (!ctrl_q.final_row && line_take)
                                : group_idx == TakeGroup;
    assign record_done = row_done || (ripemd && !ctrl_q.final_row && line_done);
  end else begin : g_sha_records
    assign ripemd = 1'b0;
    assign record_first = group_idx == '0;
    assign record_take = group_idx == TakeGroup;
    assign record_done = row_done;
  end

  // No ready while in reset, and every record is taken and dropped during a
  // batch stop. Otherwise ready depends only on our own registers, and gw_round
  // holds the record steady until it is taken.
  assign row.ready = rst_n && (cfg.stop || (!keccak && !taken_q && record_take));
  assign row_done = group_idx == LastGroup;
  assign row_take = row.valid && row.ready && !cfg.stop;
  assign cur_valid = keccak ? operation_valid : (taken_q || row.valid);

  // A RIPEMD-160 record starting mid-row must not load ctrl_q from an idle
  // interface, because ctrl_q itself places the record boundaries there.
  assign keep = !taken_q && record_first && (!ripemd || row.valid);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      taken_q   <= 1'b0;
      group_idx <= '0;
    end else begin
      if (load) begin
        group_idx <= row_done ? '0 : group_idx + 1'b1;
      end
      if (load && record_done) begin
        taken_q <= 1'b0;
      end else if (row_take) begin
        taken_q <= 1'b1;
      end
    end
  end

  // The copy follows the interface until the record's first group goes out
  always_ff @(posedge clk) begin
    if (keep) begin
      for (int i = 0; i < KeptWords; i++) begin
        keep_q[i] <= row.rec.word[KeptIndex[i]];
      end
      carry_q <= row.rec.carry;
      ctrl_q <= row.rec.ctrl;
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
  group_t keccak_control;

  assign word_a            = keep_q[KeptA];
  assign word_b            = keep_q[KeptB];
  assign word_c            = keep_q[KeptC];
  assign word_e            = keep_q[KeptE];
  assign word_f            = keep_q[KeptF];
  assign word_g            = keep_q[KeptG];
  assign word_w2           = keep_q[KeptW2];
  assign word_w15          = keep_q[KeptW15];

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
  // must read zero whatever the record holds in those slots. Likewise a
  // RIPEMD-160 step has four carries and a feed-forward row ten.
  always_comb begin
    for (int lane = 0; lane < GroupCells; lane++) begin
      carry_lo[NibbleW*lane+:NibbleW] = NibbleW'(carry_q[lane]);
      carry_hi[NibbleW*lane+:NibbleW] = NibbleW'(carry_q[GroupCells+lane]);
    end
    if (!ctrl_q.final_row) begin
      carry_lo[WordW-1-:2*NibbleW] = '0;
    end
    if (ripemd && !ctrl_q.final_row) begin
      carry_lo[WordW-1-:4*NibbleW] = '0;
    end
    if (ripemd && ctrl_q.final_row) begin
      carry_hi[WordW-1-:6*NibbleW] = '0;
    end
  end

  // RIPEMD-160 rows put the row number where SHA-256 rows have the round, and
  // keep lane 3 at zero
  always_comb begin
    control           = '0;
    control[CtlReal]  = cell_t'(1'b1);
    control[CtlRound] = ctrl_q.final_row && !ripemd ? cell_t'(FinalRound) : cell_t'(ctrl_q.round);
    control[CtlFinal] = cell_t'(ctrl_q.final_row);
    control[CtlSched] = cell_t'(!ripemd && !ctrl_q.final_row && ctrl_q.round >= 6'd16);
    control[CtlFirst] = cell_t'(ctrl_q.first);
    control[CtlLast]  = cell_t'(ctrl_q.last);
    control[CtlCont]  = cell_t'(ctrl_q.cont);
    control[CtlSlot]  = ctrl_q.slot;
  end

  always_comb begin
    keccak_control               = '0;
    keccak_control[KecCtlReal]   = cell_t'(1'b1);
    keccak_control[KecCtlRow]    = cell_t'(operation_ctl.row);
    keccak_control[KecCtlRound]  = cell_t'(operation_ctl.round);
    keccak_control[KecCtlAbsorb] = cell_t'(operation_ctl.absorb);
    keccak_control[KecCtlFirst]  = cell_t'(operation_ctl.first);
    keccak_control[KecCtlLast]   = cell_t'(operation_ctl.last);
    keccak_control[KecCtlStep]   = cell_t'(operation_ctl.step);
    keccak_control[KecCtlSlot]   = operation_ctl.slot;
  end

  // Operand selection
  group_entry_t cur_entry;
  group_t       cur_quad;
  word_t        opd_p;
  word_t        opd_q;

  // Operands and packed words that only RIPEMD-160 rows select. They sit in
  // the default arms of the shared selects, so a build without the path keeps
  // exactly its own selects.
  group_t       ripemd_quad;
  word_t        ripemd_p;

  if (RIPEMD) begin : g_ripemd_operands
    word_t second_key;

    // First function group of f1, and the complement of that of f3 and f5
    always_comb begin
      case (ctrl_q.func)
        3'd0:    second_key = keep_q[KeptLineB] ^ keep_q[KeptLineC];
        3'd2:    second_key = keep_q[KeptLineB] | ~keep_q[KeptLineC];
        default: second_key = keep_q[KeptLineC] | ~keep_q[KeptLineD];
      endcase
    end

    always_comb begin
      case (cur_entry.p)
        OpdLineC:     ripemd_p = keep_q[KeptLineC];
        OpdLineD:     ripemd_p = keep_q[KeptLineD];
        OpdSecondKey: ripemd_p = second_key;
        default:      ripemd_p = '0;
      endcase
    end

    assign ripemd_quad = cur_entry.quad == QuadOut4
                         ? group_t'({{3 * WordW{1'b0}}, keep_q[KeptOut4]}) : '0;
  end else begin : g_sha_operands
    assign ripemd_quad = '0;
    assign ripemd_p    = '0;
  end

  always_comb begin
    if (keccak) begin
      cur_entry = operation_entry(operation.kind, operation.shift);
    end else if (ripemd) begin
      cur_entry = ripemd_entry(group_idx, ctrl_q.final_row, ctrl_q.func, ctrl_q.split);
    end else if (ctrl_q.final_row) begin
      cur_entry = final_entry(group_idx);
    end else begin
      cur_entry = round_entry(group_idx);
    end
  end

  always_comb begin
    case (cur_entry.quad)
      QuadWords0:     cur_quad = group_t'(row.rec.word[3:0]);
      QuadWords4:     cur_quad = group_t'(row.rec.word[7:4]);
      QuadWords8:     cur_quad = group_t'(row.rec.word[11:8]);
      QuadWords12:    cur_quad = group_t'(row.rec.word[15:12]);
      QuadBigSigma:   cur_quad = group_t'({majority, choose, big_sigma1, big_sigma0});
      QuadSmallSigma: cur_quad = group_t'({{2 * WordW{1'b0}}, small_sigma1, small_sigma0});
      QuadControl:    cur_quad = keccak ? keccak_control : control;
      default:        cur_quad = ripemd_quad;
    endcase
  end

  always_comb begin
    case (cur_entry.p)
      OpdOperation:       opd_p = operation.p;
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
      default:            opd_p = ripemd_p;
    endcase
  end

  always_comb begin
    case (cur_entry.q)
      OpdOperation:  opd_q = operation.q;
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

  // Group lookups
  logic has_lkp;
  logic last_lkp;

  assign last_lkp = keccak ? operation.last : row_done && ctrl_q.final_row && ctrl_q.batch_last;
  assign has_lkp  = |cur_entry.lkp_lanes || last_lkp;

  // Nibble operations, cells and lookup indices
  group_t                  group_cells;
  lkp_idx_t [LkpLanes-1:0] idx;
  logic     [ NibbleW-1:0] nibble_lo_mask;

  assign nibble_lo_mask = NibbleW'((1 << cur_entry.shift) - 1);

  always_comb begin
    for (int lane = 0; lane < GroupCells; lane++) begin
      logic [NibbleW-1:0] nibble_p;
      logic [NibbleW-1:0] nibble_q;
      logic [NibbleW-1:0] limb;

      nibble_p = opd_p[NibbleW*lane+:NibbleW];
      nibble_q = opd_q[NibbleW*lane+:NibbleW];
      case (cur_entry.op)
        LimbXor:     limb = nibble_p ^ nibble_q;
        LimbAnd:     limb = nibble_p & nibble_q;
        LimbAndNot:  limb = ~nibble_p & nibble_q;
        LimbSplitLo: limb = nibble_q & nibble_lo_mask;
        LimbSplitHi: limb = nibble_q >> cur_entry.shift;
        default:     limb = nibble_q;
      endcase

      group_cells[lane] = cur_entry.limb ? cell_t'(limb) : cur_quad[lane];
      idx[lane] = cur_entry.lkp_base | lkp_idx_t'(nibble_q);
      if (cur_entry.lkp_use_p) begin
        idx[lane] = idx[lane] | lkp_idx_t'({nibble_p, 4'd0});
      end
    end
  end

  // Helper slot groups of a logUp pass
  logic cell_send;
  logic helper_free;
  logic helper_busy;

  if (LOGUP) begin : g_helper
    localparam logic [GroupIdxW-1:0] ShaLastSlotGroup = GroupIdxW'(47);
    localparam logic [GroupIdxW-1:0] RipemdLastSlotGroup = GroupIdxW'(39);
    localparam logic [GroupIdxW-1:0] KeccakLastSlotGroup = GroupIdxW'(47);

    logic                  logup;
    logic                  has_slot;
    logic                  last_slot;
    logic [LogupSlotW-1:0] slot;
    logic                  helper_full;
    logic                  helper_held;

    assign logup = cfg.logup;

    // Keccak operation k sits in group k + floor(k / 6), so every seventh
    // group has no slot and the slot is the group less the spacers before it
    function automatic logic keccak_spacer(logic [GroupIdxW-1:0] group);
      return group == 6'd6 || group == 6'd13 || group == 6'd20 || group == 6'd27
          || group == 6'd34 || group == 6'd41 || group == 6'd48;
    endfunction

    function automatic logic [LogupSlotW-1:0] keccak_slot(logic [GroupIdxW-1:0] group);
      logic [LogupSlotW-1:0] slot_of = group;
      for (int spacer = 6; spacer < RowGroups; spacer += 7) begin
        if (group > GroupIdxW'(spacer)) begin
          slot_of = slot_of - 1'b1;
        end
      end
      return slot_of;
    endfunction

    // SHA-256 slots are the odd groups 1 to 47 and RIPEMD-160 slots the odd
    // groups 1 to 39, group 2k + 1 in slot k
    always_comb begin
      if (keccak) begin
        has_slot  = !keccak_spacer(group_idx);
        last_slot = group_idx == KeccakLastSlotGroup;
        slot      = keccak_slot(group_idx);
      end else if (ripemd) begin
        has_slot  = group_idx[0] && group_idx <= RipemdLastSlotGroup;
        last_slot = group_idx == RipemdLastSlotGroup;
        slot      = group_idx >> 1;
      end else begin
        has_slot  = group_idx[0];
        last_slot = group_idx == ShaLastSlotGroup;
        slot      = group_idx >> 1;
      end
    end

    // The row's last slot group waits in the register, not yet offered,
    // until the row's last group loads. Only then do we know whether it ends
    // the batch, because a Keccak row learns that from its control group.
    assign hlkp.valid  = helper_full && !helper_held;
    assign helper_free = !logup || !has_slot || !helper_full || (hlkp.ready && !helper_held);
    assign helper_busy = helper_full;
    assign cell_send   = !logup;

    always_ff @(posedge clk) begin
      if (!rst_n || cfg.stop) begin
        helper_full <= 1'b0;
        helper_held <= 1'b0;
      end else if (cfg.start) begin
        helper_full <= logup && cfg.real_rows == '0;
        helper_held <= 1'b0;
      end else begin
        if (load && logup && has_slot) begin
          helper_full <= 1'b1;
          helper_held <= last_slot;
        end else if (hlkp.valid && hlkp.ready) begin
          helper_full <= 1'b0;
        end
        if (load && logup && row_done) begin
          helper_held <= 1'b0;
        end
      end
    end

    // A batch without real rows sends its end alone, with every lane idle
    always_ff @(posedge clk) begin
      if (cfg.start) begin
        hlkp.lane_valid <= '0;
        hlkp.slot       <= '0;
        hlkp.row_last   <= 1'b0;
        hlkp.batch_end  <= 1'b1;
      end else if (load && logup && has_slot) begin
        hlkp.lane_valid <= cur_entry.lkp_lanes;
        hlkp.idx        <= idx;
        hlkp.slot       <= slot;
        hlkp.row_last   <= last_slot;
        hlkp.batch_end  <= 1'b0;
      end else if (load && logup && row_done) begin
        hlkp.batch_end <= last_lkp;
      end
    end
  end else begin : g_no_helper
    assign hlkp.valid      = 1'b0;
    assign hlkp.lane_valid = '0;
    assign hlkp.idx        = '0;
    assign hlkp.slot       = '0;
    assign hlkp.row_last   = 1'b0;
    assign hlkp.batch_end  = 1'b0;
    assign helper_free     = 1'b1;
    assign helper_busy     = 1'b0;
    assign cell_send       = 1'b1;
  end

  // Output registers. A Goldilocks group is two write beats, so in that field
  // a group is loaded only into an empty register, at most one every two
  // cycles. Both lookup registers must be able to take a group before it
  // loads into either.
  logic cell_valid;
  logic lkp_valid;
  logic cell_free;
  logic lkp_free;
  logic goldilocks;

  assign goldilocks = cfg.field == FieldGoldilocks;
  assign cell_free  = !cell_valid || (cells.ready && !goldilocks);
  assign lkp_free   = !lkp_valid || lkp.ready;
  assign load       = cur_valid && cell_free && (lkp_free || !has_lkp) && helper_free && !cfg.stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      lkp_valid  <= 1'b0;
    end else if (cfg.stop) begin
      cell_valid <= 1'b0;
      lkp_valid  <= 1'b0;
    end else begin
      if (load && cell_send) begin
        cell_valid <= 1'b1;
      end else if (cells.ready) begin
        cell_valid <= 1'b0;
      end
      if (load && has_lkp) begin
        lkp_valid <= 1'b1;
      end else if (lkp.ready) begin
        lkp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cells.cells   <= group_cells;
      cells.row_end <= row_done;
    end
    if (load && has_lkp) begin
      lkp.lane_valid <= cur_entry.lkp_lanes;
      lkp.idx        <= idx;
      lkp.last       <= last_lkp;
    end
  end

  assign cells.valid = cell_valid;
  assign cells.mask = '1;
  assign lkp.valid = lkp_valid;

  assign empty = !(taken_q || group_idx != '0 || cell_valid || lkp_valid || operation_held
                   || helper_busy);

endmodule
