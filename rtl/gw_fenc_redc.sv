// Montgomery multiply-reduce for the multiplicity counts. A count c leaves
// Latency cycles after it enters as REDC(c * (R^2 mod p)) = c * 2^32 mod p,
// canonical, with its tag. Every product is a constant multiply written as a
// carry-save sum of shifted copies, and each stage resolves at most 32 bits
// with one carry-propagate add, so the pipeline takes one operand a cycle and
// never stalls.
module gw_fenc_redc
  import gw_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            koala,
    input  logic            in_valid,
    input  logic     [31:0] in_value,
    input  lkp_idx_t        in_tag,
    output logic            out_valid,
    output logic     [31:0] out_value,
    output lkp_idx_t        out_tag,
    output logic            idle
);

  localparam int unsigned Latency = 5;
  localparam int unsigned WideW = 64;
  localparam int unsigned Digits = 10;
  localparam int unsigned BabyBearK = 27;
  localparam int unsigned KoalaBearK = 24;

  typedef logic [WideW-1:0] wide_t;

  // R^2 mod p in signed-digit form, one slot per shifted copy of c. BabyBear
  // 0x45dddde3 takes ten digits and KoalaBear 0x17f7efe4 six; the slots that
  // share a digit are lined up so they need no multiplexer.
  typedef int unsigned shift_table_t[Digits];
  typedef bit digit_table_t[Digits];

  localparam shift_table_t BabyBearShift = '{0, 2, 5, 9, 13, 17, 21, 25, 27, 30};
  localparam digit_table_t BabyBearNeg = '{1, 0, 1, 1, 1, 1, 1, 1, 0, 0};
  localparam digit_table_t BabyBearPresent = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  localparam shift_table_t KoalaBearShift = '{0, 2, 5, 12, 19, 27, 29, 0, 0, 0};
  localparam digit_table_t KoalaBearNeg = '{0, 0, 1, 1, 1, 1, 0, 0, 0, 0};
  localparam digit_table_t KoalaBearPresent = '{0, 1, 1, 1, 1, 1, 1, 0, 0, 0};

  // A negative digit adds (~c) << s, which is -(c << s) - 2^s + 2^(s+32), so
  // the difference is added back once as a constant.
  function automatic wide_t correction(input shift_table_t shift, input digit_table_t neg,
                                       input digit_table_t present);
    wide_t sum = '0;
    for (int i = 0; i < Digits; i++) begin
      if (present[i] && neg[i]) begin
        sum = sum + (wide_t'(1) << shift[i]) - (wide_t'(1) << (shift[i] + 32));
      end
    end
    return sum;
  endfunction

  localparam wide_t BabyBearCorrection = correction(BabyBearShift, BabyBearNeg, BabyBearPresent);
  localparam wide_t KoalaBearCorrection = correction(
      KoalaBearShift, KoalaBearNeg, KoalaBearPresent
  );

  function automatic wide_t digit(input logic [31:0] value, input int unsigned shift, input bit neg,
                                  input bit present);
    logic [31:0] operand;
    operand = neg ? ~value : value;
    return present ? wide_t'(operand) << shift : '0;
  endfunction

  function automatic void csa(input wide_t a, input wide_t b, input wide_t c, output wide_t sum,
                              output wide_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic     [Latency-1:0] valid;
  lkp_idx_t               tag           [ Latency];

  // Stage 0 registers
  logic     [       31:0] count;

  // Stage 1: T = c * R^2, low half resolved
  wide_t                  term          [Digits+1];
  wide_t                  level1        [       6];
  wide_t                  level2        [       4];
  wide_t                  level3        [       4];
  wide_t                  level4        [       2];
  wide_t                  tree_sum;
  wide_t                  tree_carry;
  logic     [       32:0] product_low;
  logic     [       31:0] t_low;
  logic     [       31:0] t_sum_high;
  logic     [       31:0] t_carry_high;
  logic                   t_carry_in;

  // Stage 2: m = T * p' mod 2^32 and the high half of T
  logic     [       31:0] m_op_a;
  logic     [       31:0] m_op_b;
  logic     [       31:0] m_op_c;
  logic     [       31:0] m_sum;
  logic     [       31:0] m_carry;
  logic     [       31:0] m;
  logic     [       31:0] t_high;
  logic                   t_low_nonzero;

  // Stage 3: (T + m * p) / 2^32 in carry-save form
  wide_t                  mp_term       [       4];
  wide_t                  mp_sum1;
  wide_t                  mp_carry1;
  wide_t                  mp_sum2;
  wide_t                  mp_carry2;
  logic     [       32:0] mp_low;
  logic     [       31:0] r_sum;
  logic     [       31:0] r_carry;
  logic                   r_carry_in;

  // Stage 4: final subtraction of p
  logic     [       31:0] r_plain;
  logic     [       31:0] r_minus_sum;
  logic     [       30:0] r_minus_major;
  logic     [       31:0] r_minus_carry;
  logic     [       31:0] r_minus_p;
  logic     [       31:0] prime;
  logic     [       31:0] result;

  assign prime = koala ? KoalaBearP : BabyBearP;

  // Valid and tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Latency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    for (int i = 1; i < Latency; i++) begin
      tag[i] <= tag[i-1];
    end
  end

  // Stage 0
  always_ff @(posedge clk) begin
    count <= in_value;
  end

  // Stage 1
  always_comb begin
    for (int i = 0; i < Digits; i++) begin
      if (koala) begin
        term[i] = digit(count, KoalaBearShift[i], KoalaBearNeg[i], KoalaBearPresent[i]);
      end else begin
        term[i] = digit(count, BabyBearShift[i], BabyBearNeg[i], BabyBearPresent[i]);
      end
    end
    term[Digits] = koala ? KoalaBearCorrection : BabyBearCorrection;

    csa(term[0], term[1], term[2], level1[0], level1[1]);
    csa(term[3], term[4], term[5], level1[2], level1[3]);
    csa(term[6], term[7], term[8], level1[4], level1[5]);
    csa(level1[0], level1[1], level1[2], level2[0], level2[1]);
    csa(level1[3], level1[4], level1[5], level2[2], level2[3]);
    csa(level2[0], level2[1], level2[2], level3[0], level3[1]);
    csa(level2[3], term[9], term[10], level3[2], level3[3]);
    csa(level3[0], level3[1], level3[2], level4[0], level4[1]);
    csa(level4[0], level4[1], level3[3], tree_sum, tree_carry);

    product_low = {1'b0, tree_sum[31:0]} + {1'b0, tree_carry[31:0]};
  end

  always_ff @(posedge clk) begin
    t_low        <= product_low[31:0];
    t_carry_in   <= product_low[32];
    t_sum_high   <= tree_sum[WideW-1:32];
    t_carry_high <= tree_carry[WideW-1:32];
  end

  // Stage 2: p' = 2^31 - 2^k - 1, so m = (T << 31) - (T << k) - T mod 2^32,
  // with the two +1 of the negations folded into the first operand
  always_comb begin
    m_op_a  = {t_low[0], 29'd0, 2'b10};
    m_op_b  = ~(t_low << (koala ? KoalaBearK : BabyBearK));
    m_op_c  = ~t_low;
    m_sum   = m_op_a ^ m_op_b ^ m_op_c;
    m_carry = ((m_op_a & m_op_b) | (m_op_a & m_op_c) | (m_op_b & m_op_c)) << 1;
  end

  always_ff @(posedge clk) begin
    m             <= m_sum + m_carry;
    t_high        <= t_sum_high + t_carry_high + 32'(t_carry_in);
    t_low_nonzero <= t_low != '0;
  end

  // Stage 3: T + m * p = 2^32 * (T_high + [T_low != 0]) + m * p - T_low, and
  // m * p = (m << 31) - (m << k) + m. The low 32 bits only pass a carry on.
  always_comb begin
    mp_term[0] = wide_t'(m) << 31;
    mp_term[1] = {31'd0, t_low_nonzero, m};
    mp_term[2] = ~(wide_t'(m) << (koala ? KoalaBearK : BabyBearK));
    mp_term[3] = {t_high, 31'd0, 1'b1};
    csa(mp_term[0], mp_term[1], mp_term[2], mp_sum1, mp_carry1);
    csa(mp_sum1, mp_carry1, mp_term[3], mp_sum2, mp_carry2);
    mp_low = {1'b0, mp_sum2[31:0]} + {1'b0, mp_carry2[31:0]};
  end

  always_ff @(posedge clk) begin
    r_sum      <= mp_sum2[WideW-1:32];
    r_carry    <= mp_carry2[WideW-1:32];
    r_carry_in <= mp_low[32];
  end

  // Stage 4: r < 2p, and r - p taken mod 2^32 has bit 31 set exactly when r < p
  always_comb begin
    r_plain = r_sum + r_carry + 32'(r_carry_in);
    r_minus_sum = r_sum ^ r_carry ^ ~prime;
    r_minus_major = (r_sum[30:0] & r_carry[30:0]) | (r_sum[30:0] & ~prime[30:0])
                  | (r_carry[30:0] & ~prime[30:0]);
    r_minus_carry = {r_minus_major, r_carry_in};
    r_minus_p = r_minus_sum + r_minus_carry + 32'd1;
    result = r_minus_p[31] ? r_plain : r_minus_p;
  end

  always_ff @(posedge clk) begin
    out_value <= result;
  end

  assign out_valid = valid[Latency-1];
  assign out_tag   = tag[Latency-1];
  assign idle      = valid == '0;

endmodule
