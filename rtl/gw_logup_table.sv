// Inverse table of the logUp path: 1/(alpha - v_i) for the 824 entries in
// eight banks, built by batch inversion on one extension multiplier. Each
// bank is a prefix chain over its lines, and the eight chains take turns so
// that the multiplier never waits. The chain totals are combined, inverted
// through their norm and Fermat's theorem, and split back for the backward
// pass, which leaves every entry in the batch's encoding.
//
// match is valid with alpha and encoding equal to the ones the table was built
// for, and the caller skips the build when it is set. valid is cleared by
// reset, by start and by a stop during a build, and the read ports belong to
// the caller only while no build runs. So does the product port, which
// returns a b R^-1 mod p with its tag six cycles after it is given, one
// product a cycle and no backpressure.
module gw_logup_table
  import gw_pkg::*;
#(
    parameter int unsigned ProductTagW = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            stop,
    input  ext_t                            alpha,
    input  encoding_e                       encoding,
    output logic                            busy,
    output logic                            done,
    output logic                            valid,
    output logic                            match,
           gw_inv_if.bank                   rd,
    // Base products while no build runs
    input  logic                            product_valid,
    input  base_t                           product_a,
    input  base_t                           product_b,
    input  logic          [ProductTagW-1:0] product_tag,
    output logic                            product_out_valid,
    output base_t                           product_out_value,
    output logic          [ProductTagW-1:0] product_out_tag
);

  localparam int unsigned BankW = $clog2(MultBanks);
  localparam int unsigned LineW = MultBankAddrW;
  localparam int unsigned HalfW = 2 * BaseW;
  localparam int unsigned KeyW = 17;
  localparam int unsigned PendingW = 3;
  localparam int unsigned InverseSteps = 4;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [KeyW-1:0] key_t;

  // Lines past the table: chain totals, chain inverses and the scratch slots
  // of the combined inverse, each in the bank named
  localparam line_t LastLine = line_t'(MultTableLines - 1);
  localparam line_t TotalLine = line_t'(MultTableLines);
  localparam line_t ChainLine = line_t'(MultTableLines + 1);
  localparam line_t SlotLine = line_t'(MultTableLines + 2);
  localparam bank_t ProductBank = 3'd0;
  localparam bank_t HalfNormBank = 3'd1;
  localparam bank_t NormBank = 3'd2;
  localparam bank_t CofactorBank = 3'd3;
  localparam bank_t RunningBank = 3'd4;
  localparam bank_t LastBank = bank_t'(MultBanks - 1);

  // R mod p, the Montgomery form of 1, and R^-1 mod p
  localparam base_t MontOne = 31'h0fff_fffe;
  localparam base_t RInverse = 31'h3840_0000;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqPrepare,
    SeqQuiet,
    SeqReadA,
    SeqReadB,
    SeqLoad,
    SeqIssue,
    SeqPower,
    SeqFinish
  } seq_e;

  typedef enum logic [2:0] {
    PhaseForward,
    PhaseCombine,
    PhaseInverse,
    PhaseSplit,
    PhaseBackward
  } phase_e;

  typedef enum logic [2:0] {
    SrcRam,
    SrcOne,
    SrcKeep,
    SrcPower,
    SrcKey
  } source_e;

  // Operands read with a sign change: x -> -x on the odd coefficients, or on
  // coefficients 2 and 3
  typedef enum logic [1:0] {
    NegNone,
    NegOdd,
    NegHigh
  } negate_e;

  typedef struct packed {
    bank_t bank;
    line_t line;
  } place_t;

  typedef struct packed {
    source_e a_source;
    negate_e a_negate;
    place_t  a_place;
    source_e b_source;
    negate_e b_negate;
    place_t  b_place;
    place_t  target;
    logic    norm;
    logic    serial;
    logic    last;
  } op_t;

  typedef struct packed {
    logic   norm;
    place_t target;
  } result_tag_t;

  localparam int unsigned ResultTagW = $bits(result_tag_t);

  // Base products of the norm inverse and of the product port share the
  // multiplier, told apart by the top bit of the tag
  typedef struct packed {
    logic                   port;
    logic [ProductTagW-1:0] payload;
  } base_tag_t;

  localparam int unsigned BaseTagW = $bits(base_tag_t);

  if (BaseTagW > ResultTagW) begin : g_bad_tag
    $error("gw_logup_table: ProductTagW must be below %0d", ResultTagW);
  end

  function automatic bank_t line_fold(line_t at);
    return at[2:0] ^ at[5:3] ^ {2'b00, at[6]};
  endfunction

  // Key of the one valid lookup of an entry
  function automatic key_t entry_key(lkp_idx_t index);
    logic [3:0] p;
    logic [3:0] q;
    logic [3:0] z;
    logic [1:0] split;
    logic [3:0] low;
    logic [2:0] high;
    p     = index[7:4];
    q     = index[3:0];
    split = index[5:4];
    case (index[9:8])
      2'd0: z = p ^ q;
      2'd1: z = p & q;
      default: z = ~p & q;
    endcase
    case (split)
      2'd0: begin
        low  = {3'b000, q[0]};
        high = q[3:1];
      end
      2'd1: begin
        low  = {2'b00, q[1:0]};
        high = {1'b0, q[3:2]};
      end
      default: begin
        low  = {1'b0, q[2:0]};
        high = {2'b00, q[3]};
      end
    endcase
    if (index < lkp_idx_t'(LkpSplitBase)) begin
      return {3'b000, z, index};
    end else if (index < lkp_idx_t'(LkpCarryBase)) begin
      return {high, low, index};
    end
    return {4'b0000, index[2:0], lkp_idx_t'(LkpCarryBase)};
  endfunction

  function automatic base_t negate(base_t x);
    return BaseW'(BabyBearP) - x;
  endfunction

  function automatic ext_t apply_negate(ext_t x, negate_e how);
    ext_t y;
    y = x;
    if (how == NegOdd) begin
      y[1] = negate(x[1]);
      y[3] = negate(x[3]);
    end else if (how == NegHigh) begin
      y[2] = negate(x[2]);
      y[3] = negate(x[3]);
    end
    return y;
  endfunction

  function automatic place_t place(bank_t in_bank, line_t in_line);
    place_t at;
    at.bank = in_bank;
    at.line = in_line;
    return at;
  endfunction

  // Build state
  seq_e                                   seq;
  phase_e                                 phase;
  line_t                                  line;
  bank_t                                  bank;
  logic                                   second;
  logic        [$clog2(InverseSteps)-1:0] inverse_step;
  op_t                                    next_op;
  op_t                                    op;
  logic        [            PendingW-1:0] pending;
  ext_t                                   kept_alpha;
  encoding_e                              kept_encoding;
  logic                                   aborting;

  // Operands
  key_t                                   key;
  logic        [                    31:0] key_diff;
  base_t                                  key_wrap;
  logic        [                    31:0] wrap_sum;
  logic        [                    31:0] wrap_carry;
  base_t                                  key_cell;
  ext_t                                   stage_a;
  ext_t                                   stage_b;
  logic                                   read_a;
  logic                                   read_b;
  logic                                   read_a_q;
  logic                                   read_b_q;
  bank_t                                  read_bank_q;
  ext_t                                   read_data;
  base_t                                  power_value;

  // Bank ports
  logic                                   build_re;
  place_t                                 build_read;
  logic        [           MultBanks-1:0] bank_re;
  line_t       [           MultBanks-1:0] bank_raddr;
  ext_t        [           MultBanks-1:0] bank_rdata;
  logic                                   write;
  place_t                                 write_place;
  logic                                   collide;

  // Multiplier
  logic                                   ext_start;
  logic                                   ext_start_ready;
  ext_t                                   ext_a;
  ext_t                                   ext_b;
  logic                                   ext_keep_a;
  logic                                   ext_out_valid;
  ext_t                                   ext_out_value;
  result_tag_t                            ext_out_tag;
  logic        [          ResultTagW-1:0] ext_out_tag_bits;
  logic                                   base_valid;
  base_t                                  base_a;
  base_t                                  base_b;
  base_tag_t                              base_tag;
  logic                                   base_out_valid;
  base_t                                  base_out_value;
  base_tag_t                              base_out_tag;
  logic        [            BaseTagW-1:0] base_out_tag_bits;
  logic                                   power_valid;
  base_t                                  power_a;
  base_t                                  power_b;
  logic                                   power_tag;
  logic                                   power_out_valid;
  logic                                   power_start;
  logic                                   power_busy;
  logic                                   power_done;
  base_t                                  power_result;
  base_t                                  power_scale;

  // Key cells go in plain, not in Montgomery form. Every product adds a
  // factor R^-1, and the inverses absorb them: a chain whose stored total is T
  // starts its backward pass from E/T, with E = R for a Montgomery batch and
  // 1 for a canonical one, and then leaves E/(alpha - v) in every line. The
  // chain totals are treated the same way one level up.
  always_comb begin
    next_op          = '0;
    next_op.a_source = SrcRam;
    next_op.b_source = SrcRam;
    next_op.a_negate = NegNone;
    next_op.b_negate = NegNone;
    case (phase)
      PhaseForward: begin
        // Line l of a chain takes the product of lines 0 to l-1 from line l
        // and leaves the product up to l in line l+1
        next_op.a_source = line == '0 ? SrcOne : SrcRam;
        next_op.a_place  = place(bank, line);
        next_op.b_source = SrcKey;
        next_op.b_place  = place(bank, line);
        next_op.target   = place(bank, line + 1'b1);
      end
      PhaseCombine: begin
        // Products of the chain totals, the first one being total 0 itself
        next_op.a_place = bank == 3'd1 ? place(3'd0, TotalLine) : place(bank, ChainLine);
        next_op.b_place = place(bank, TotalLine);
        next_op.target = bank == LastBank ? place(ProductBank, SlotLine) :
            place(bank + 1'b1, ChainLine);
        next_op.serial = 1'b1;
      end
      PhaseInverse: begin
        next_op.serial = 1'b1;
        case (inverse_step)
          2'd0: begin
            next_op.a_place  = place(ProductBank, SlotLine);
            next_op.b_place  = place(ProductBank, SlotLine);
            next_op.b_negate = NegOdd;
            next_op.target   = place(HalfNormBank, SlotLine);
          end
          2'd1: begin
            next_op.a_place  = place(HalfNormBank, SlotLine);
            next_op.b_place  = place(HalfNormBank, SlotLine);
            next_op.b_negate = NegHigh;
            next_op.target   = place(NormBank, SlotLine);
            next_op.norm     = 1'b1;
          end
          2'd2: begin
            next_op.a_place  = place(ProductBank, SlotLine);
            next_op.a_negate = NegOdd;
            next_op.b_place  = place(HalfNormBank, SlotLine);
            next_op.b_negate = NegHigh;
            next_op.target   = place(CofactorBank, SlotLine);
          end
          default: begin
            next_op.a_source = SrcPower;
            next_op.b_place  = place(CofactorBank, SlotLine);
            next_op.target   = place(RunningBank, SlotLine);
          end
        endcase
      end
      PhaseSplit: begin
        // Inverse of total m from the running inverse and the product of
        // totals 0 to m-1, then the running inverse times total m
        next_op.serial = 1'b1;
        if (!second) begin
          next_op.a_place = place(RunningBank, SlotLine);
          next_op.b_place = bank == 3'd1 ? place(3'd0, TotalLine) : place(bank, ChainLine);
          next_op.target  = place(bank, ChainLine);
        end else begin
          next_op.a_source = SrcKeep;
          next_op.b_place  = place(bank, TotalLine);
          next_op.target   = bank == 3'd1 ? place(3'd0, ChainLine) : place(RunningBank, SlotLine);
        end
      end
      default: begin
        // Running inverse times the key cell, then the entry's inverse from
        // the running inverse and the prefix product stored in its line
        next_op.serial  = line == LastLine && bank == '0 && !second;
        next_op.a_place = place(bank, ChainLine);
        if (line == '0) begin
          next_op.b_source = SrcOne;
          next_op.target   = place(bank, line);
          next_op.last     = bank == LastBank;
        end else if (!second) begin
          next_op.b_source = SrcKey;
          next_op.b_place  = place(bank, line);
          next_op.target   = place(bank, ChainLine);
        end else begin
          next_op.a_source = SrcKeep;
          next_op.b_place  = place(bank, line);
          next_op.target   = place(bank, line);
        end
      end
    endcase
  end

  // Counters, advanced as each op starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= PhaseForward;
      line         <= '0;
      bank         <= '0;
      second       <= 1'b0;
      inverse_step <= '0;
    end else if (seq == SeqIdle && start) begin
      phase        <= PhaseForward;
      line         <= '0;
      bank         <= '0;
      second       <= 1'b0;
      inverse_step <= '0;
    end else if (ext_start && ext_start_ready) begin
      case (phase)
        PhaseForward: begin
          bank <= bank + 1'b1;
          if (bank == LastBank) begin
            line <= line + 1'b1;
            if (line == LastLine) begin
              phase <= PhaseCombine;
              bank  <= 3'd1;
            end
          end
        end
        PhaseCombine: begin
          bank <= bank + 1'b1;
          if (bank == LastBank) begin
            phase <= PhaseInverse;
          end
        end
        PhaseInverse: begin
          inverse_step <= inverse_step + 1'b1;
          if (inverse_step == 2'(InverseSteps - 1)) begin
            phase  <= PhaseSplit;
            bank   <= LastBank;
            second <= 1'b0;
          end
        end
        PhaseSplit: begin
          second <= !second;
          if (second) begin
            bank <= bank - 1'b1;
            if (bank == 3'd1) begin
              phase <= PhaseBackward;
              line  <= LastLine;
              bank  <= '0;
            end
          end
        end
        default: begin
          if (line == '0 || second) begin
            second <= 1'b0;
            bank   <= bank + 1'b1;
            if (bank == LastBank) begin
              line <= line - 1'b1;
            end
          end else begin
            second <= 1'b1;
          end
        end
      endcase
    end
  end

  // Sequence of one op: take it, wait for the multiplier to empty if it
  // needs earlier results, read its operands, start it
  assign aborting = stop && seq != SeqIdle;
  assign collide  = write && write_place == build_read;

  always_ff @(posedge clk) begin
    if (!rst_n || aborting) begin
      seq <= SeqIdle;
    end else begin
      case (seq)
        SeqIdle: begin
          if (start) begin
            seq <= SeqPrepare;
          end
        end
        SeqPrepare: begin
          seq <= SeqQuiet;
        end
        SeqQuiet: begin
          if (!op.serial || (pending == '0 && !power_busy)) begin
            seq <= SeqReadA;
          end
        end
        SeqReadA: begin
          if (!(read_a && collide)) begin
            seq <= SeqReadB;
          end
        end
        SeqReadB: begin
          if (!(read_b && collide)) begin
            seq <= SeqLoad;
          end
        end
        SeqLoad: begin
          seq <= SeqIssue;
        end
        SeqIssue: begin
          if (ext_start_ready) begin
            seq <= op.norm ? SeqPower : op.last ? SeqFinish : SeqPrepare;
          end
        end
        SeqPower: begin
          if (power_done) begin
            seq <= SeqPrepare;
          end
        end
        SeqFinish: begin
          if (pending == '0) begin
            seq <= SeqIdle;
          end
        end
        default: begin
          seq <= SeqIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seq == SeqPrepare) begin
      op <= next_op;
    end
  end

  // Ops in the multiplier, each ending with its write
  always_ff @(posedge clk) begin
    if (!rst_n || aborting) begin
      pending <= '0;
    end else begin
      pending <= pending + PendingW'(ext_start && ext_start_ready) - PendingW'(ext_out_valid);
    end
  end

  // Kept challenge, status
  always_ff @(posedge clk) begin
    if (seq == SeqIdle && start) begin
      kept_alpha    <= alpha;
      kept_encoding <= encoding;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
    end else if (seq == SeqIdle && start) begin
      valid <= 1'b0;
    end else if (done) begin
      valid <= 1'b1;
    end
  end

  assign busy  = seq != SeqIdle;
  assign done  = seq == SeqFinish && pending == '0 && !stop;
  assign match = valid && kept_alpha == alpha && kept_encoding == encoding;

  // Key cell alpha0 - v, one cycle behind the op
  always_comb begin
    key = entry_key({op.b_place.line, op.b_place.bank ^ line_fold(op.b_place.line)});
    key_diff = {1'b0, kept_alpha[0]} - 32'(key);
    wrap_sum = {1'b0, kept_alpha[0]} ^ ~32'(key) ^ BabyBearP;
    wrap_carry = (({1'b0, kept_alpha[0]} & ~32'(key)) | ({1'b0, kept_alpha[0]} & BabyBearP)
        | (~32'(key) & BabyBearP)) << 1;
    key_wrap = BaseW'(wrap_sum + (wrap_carry | 32'd1));
  end

  always_ff @(posedge clk) begin
    key_cell <= key_diff[31] ? key_wrap : BaseW'(key_diff);
  end

  // Operand reads, captured the cycle after
  assign read_a     = seq == SeqReadA && op.a_source == SrcRam;
  assign read_b     = seq == SeqReadB && op.b_source == SrcRam;
  assign build_read = read_a ? op.a_place : op.b_place;
  assign build_re   = (read_a || read_b) && !collide;
  assign read_data  = bank_rdata[read_bank_q];

  always_ff @(posedge clk) begin
    read_a_q    <= build_re && seq == SeqReadA;
    read_b_q    <= build_re && seq == SeqReadB;
    read_bank_q <= build_read.bank;
    if (read_a_q) begin
      stage_a <= apply_negate(read_data, op.a_negate);
    end
    if (read_b_q) begin
      stage_b <= apply_negate(read_data, op.b_negate);
    end
  end

  // Operands into the multiplier
  always_comb begin
    ext_a = stage_a;
    ext_b = stage_b;
    case (op.a_source)
      SrcOne:   ext_a = {{(ExtDegree - 1) {BaseW'(0)}}, MontOne};
      SrcPower: ext_a = {{(ExtDegree - 1) {BaseW'(0)}}, power_value};
      default: begin
      end
    endcase
    case (op.b_source)
      SrcOne: ext_b = {{(ExtDegree - 1) {BaseW'(0)}}, MontOne};
      SrcKey: ext_b = {kept_alpha[3], kept_alpha[2], kept_alpha[1], key_cell};
      default: begin
      end
    endcase
  end

  assign ext_keep_a = op.a_source == SrcKeep;
  assign ext_start  = seq == SeqIssue && !stop;

  gw_logup_ext #(
      .TagW    (ResultTagW),
      .BaseTagW(BaseTagW)
  ) u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (aborting),
      .start         (ext_start),
      .start_ready   (ext_start_ready),
      .in_a          (ext_a),
      .in_b          (ext_b),
      .in_keep_a     (ext_keep_a),
      .in_tag        ({op.norm, op.target}),
      .out_valid     (ext_out_valid),
      .out_value     (ext_out_value),
      .out_tag       (ext_out_tag_bits),
      .base_valid    (base_valid),
      .base_a        (base_a),
      .base_b        (base_b),
      .base_tag      (base_tag),
      .base_out_valid(base_out_valid),
      .base_out_value(base_out_value),
      .base_out_tag  (base_out_tag_bits)
  );

  assign ext_out_tag = result_tag_t'(ext_out_tag_bits);

  // Base products: the norm inverse while it runs, the port otherwise
  always_comb begin
    base_valid = power_valid || product_valid;
    base_a = power_valid ? power_a : product_a;
    base_b = power_valid ? power_b : product_b;
    base_tag.port = !power_valid;
    base_tag.payload = power_valid ? ProductTagW'(power_tag) : product_tag;
  end

  assign base_out_tag      = base_tag_t'(base_out_tag_bits);
  assign power_out_valid   = base_out_valid && !base_out_tag.port;
  assign product_out_valid = base_out_valid && base_out_tag.port;
  assign product_out_value = base_out_value;
  assign product_out_tag   = base_out_tag.payload;

  // Norm inverse. The scale leaves R/N for a Montgomery batch and 1/N for a
  // canonical one, which the next product makes R/Q or 1/Q.
  assign power_start       = ext_out_valid && ext_out_tag.norm;
  assign power_scale       = kept_encoding == EncMontgomery ? BaseW'(1) : RInverse;

  gw_logup_pow u_pow (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (aborting),
      .start         (power_start),
      .in_value      (ext_out_value[0]),
      .scale         (power_scale),
      .busy          (power_busy),
      .done          (power_done),
      .result        (power_result),
      .base_valid    (power_valid),
      .base_a        (power_a),
      .base_b        (power_b),
      .base_tag      (power_tag),
      .base_out_valid(power_out_valid),
      .base_out_value(base_out_value),
      .base_out_tag  (base_out_tag.payload[0])
  );

  always_ff @(posedge clk) begin
    if (power_done) begin
      power_value <= power_result;
    end
  end

  // Banks: results written as they leave the multiplier, reads from the
  // build while it runs and from the read ports otherwise
  assign write       = ext_out_valid && !aborting;
  assign write_place = ext_out_tag.target;

  for (genvar b = 0; b < MultBanks; b++) begin : g_bank
    logic             we;
    logic [HalfW-1:0] low_rdata;
    logic [HalfW-1:0] high_rdata;

    assign we            = write && write_place.bank == bank_t'(b);
    assign bank_re[b]    = busy ? build_re && build_read.bank == bank_t'(b) : rd.re[b];
    assign bank_raddr[b] = busy ? build_read.line : rd.line[b];

    gw_ram_1r1w #(
        .DEPTH      (MultBankDepth),
        .WIDTH      (HalfW),
        .FORCE_MACRO(1'b1)
    ) u_low (
        .clk  (clk),
        .we   (we),
        .waddr(write_place.line),
        .wdata({ext_out_value[1], ext_out_value[0]}),
        .re   (bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(low_rdata)
    );

    gw_ram_1r1w #(
        .DEPTH      (MultBankDepth),
        .WIDTH      (HalfW),
        .FORCE_MACRO(1'b1)
    ) u_high (
        .clk  (clk),
        .we   (we),
        .waddr(write_place.line),
        .wdata({ext_out_value[3], ext_out_value[2]}),
        .re   (bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(high_rdata)
    );

    assign bank_rdata[b] = {high_rdata, low_rdata};
    assign rd.data[b]    = bank_rdata[b];
  end

endmodule
