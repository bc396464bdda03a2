// Montgomery multiply-reduce for the multiplicity counts. A count c leaves
// Latency cycles after it enters as REDC(c * (R^2 mod p)) = c * 2^32 mod p,
// canonical, with its tag. Both moduli are 1 mod 2^24, so the reduction runs
// as two steps of 24 and 8 bits whose m needs no multiply, and every product
// is a carry-save sum of shifted copies. Each stage resolves at most 32 bits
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

  localparam int unsigned FirstShift = 24;
  localparam int unsigned SecondShift = 8;
  localparam int unsigned FirstW = 40;
  localparam int unsigned TopW = FirstW - 32;

  typedef logic [WideW-1:0] wide_t;
  typedef logic [FirstW-1:0] first_t;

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

  function automatic void csa_first(input first_t a, input first_t b, input first_t c,
                                    output first_t sum, output first_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic void csa_word(input logic [31:0] a, input logic [31:0] b, input logic [31:0] c,
                                   output logic [31:0] sum, output logic [31:0] carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic     [    Latency-1:0] valid;
  lkp_idx_t                   tag            [ Latency];

  // Stage 0 registers
  logic     [           31:0] count;

  // Stage 1: T = c * R^2, low half resolved
  wide_t                      term           [Digits+1];
  wide_t                      level1         [       6];
  wide_t                      level2         [       4];
  wide_t                      level3         [       4];
  wide_t                      level4         [       2];
  wide_t                      tree_sum;
  wide_t                      tree_carry;
  logic     [           32:0] product_low;
  logic     [           31:0] t_low;
  logic     [           31:0] t_sum_high;
  logic     [           31:0] t_carry_high;
  logic                       t_carry_in;

  // Stage 2: first step, T1 = (T + m1 * p) / 2^24 below 2^40
  first_t                     first_term     [       5];
  first_t                     first_sum1;
  first_t                     first_carry1;
  first_t                     first_sum2;
  first_t                     first_carry2;
  first_t                     first_sum3;
  first_t                     first_carry3;
  logic     [           32:0] first_low;
  logic                       first_nonzero;
  logic     [           31:0] t1_low;
  logic     [       TopW-1:0] t1_sum_top;
  logic     [       TopW-1:0] t1_carry_top;
  logic                       t1_carry_in;

  // Stage 3: second step, t = (T1 + m2 * p) / 2^8 below 2p
  logic     [           31:0] second_term    [       6];
  logic     [           31:0] second_sum1;
  logic     [           31:0] second_carry1;
  logic     [           31:0] second_sum2;
  logic     [           31:0] second_carry2;
  logic     [           31:0] second_sum3;
  logic     [           31:0] second_carry3;
  logic     [           31:0] second_sum4;
  logic     [           31:0] second_carry4;
  logic     [SecondShift-1:0] t1_step;
  logic                       second_nonzero;
  logic     [           31:0] r;

  // Stage 4: final subtraction of p
  logic     [           31:0] r_minus_p;
  logic     [           31:0] prime;
  logic     [           31:0] result;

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

  // Stage 2: with L = T mod 2^24, T1 = T / 2^24 + [L != 0] * p - L * d * 2^(k-24),
  // and d * 2^(k-24) is 2^7 - 2^3 for BabyBear and 2^7 - 1 for KoalaBear. The
  // carry into bit 32 of T rides in a clear bit of p, and the +1 of the
  // negation in the free carry bit.
  always_comb begin
    first_nonzero = t_low[FirstShift-1:0] != '0;
    first_term[0] = {t_sum_high, t_low[31:FirstShift]};
    first_term[1] = {t_carry_high, (32 - FirstShift)'(0)};
    if (koala) begin
      first_term[2] = first_t'(t_low[FirstShift-1:0]) << (KoalaBearK - FirstShift);
    end else begin
      first_term[2] = first_t'(t_low[FirstShift-1:0]) << (BabyBearK - FirstShift);
    end
    first_term[3] = ~(first_t'(t_low[FirstShift-1:0]) << 7);
    first_term[4] = first_nonzero ? first_t'(prime) : '0;
    first_term[4][32-FirstShift] = t_carry_in;
    csa_first(first_term[0], first_term[1], first_term[2], first_sum1, first_carry1);
    csa_first(first_sum1, first_carry1 | first_t'(1), first_term[3], first_sum2, first_carry2);
    csa_first(first_sum2, first_carry2, first_term[4], first_sum3, first_carry3);
    first_low = {1'b0, first_sum3[31:0]} + {1'b0, first_carry3[31:0]};
  end

  always_ff @(posedge clk) begin
    t1_low       <= first_low[31:0];
    t1_carry_in  <= first_low[32];
    t1_sum_top   <= first_sum3[FirstW-1:32];
    t1_carry_top <= first_carry3[FirstW-1:32];
  end

  // Stage 3: with L = T1 mod 2^8, t = T1 / 2^8 + [L != 0] * p - L * d * 2^(k-8),
  // and d * 2^(k-8) is 2^23 - 2^19 for BabyBear and 2^23 - 2^16 for KoalaBear
  always_comb begin
    t1_step        = t1_low[SecondShift-1:0];
    second_nonzero = t1_step != '0;
    second_term[0] = {t1_sum_top, t1_low[31:SecondShift]};
    second_term[1] = {t1_carry_top, (32 - TopW)'(0)};
    second_term[2] = 32'(t1_carry_in) << (32 - TopW);
    if (koala) begin
      second_term[3] = 32'(t1_step) << (KoalaBearK - SecondShift);
    end else begin
      second_term[3] = 32'(t1_step) << (BabyBearK - SecondShift);
    end
    second_term[4] = ~(32'(t1_step) << 23);
    second_term[5] = second_nonzero ? prime : '0;
    csa_word(second_term[0], second_term[1], second_term[2], second_sum1, second_carry1);
    csa_word(second_sum1, second_carry1, second_term[3], second_sum2, second_carry2);
    csa_word(second_sum2, second_carry2 | 32'd1, second_term[4], second_sum3, second_carry3);
    csa_word(second_sum3, second_carry3, second_term[5], second_sum4, second_carry4);
  end

  always_ff @(posedge clk) begin
    r <= second_sum4 + second_carry4;
  end

  // Stage 4: r < 2p, and r - p taken mod 2^32 has bit 31 set exactly when r < p
  always_comb begin
    r_minus_p = r - prime;
    result    = r_minus_p[31] ? r : r_minus_p;
  end

  always_ff @(posedge clk) begin
    out_value <= result;
  end

  assign out_valid = valid[Latency-1];
  assign out_tag   = tag[Latency-1];
  assign idle      = valid == '0;

endmodule
