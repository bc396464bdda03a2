// Pipelined BabyBear Montgomery multiplier for the logUp path: r = a b R^-1
// mod p with R = 2^32, canonical, one product a cycle and Latency cycles from
// in_valid to out_valid, with a tag carried alongside. The 31 x 31 product is
// built from four 16 x 16 partial products, and the reduction uses
// p = 2^31 - 2^27 + 1 and p' = 2^31 - 2^27 - 1, so m and m p are shifted
// copies in carry-save form. Any inputs below 2^31 give a canonical result.
module gw_logup_mul
  import gw_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  base_t            in_a,
    input  base_t            in_b,
    input  logic  [TagW-1:0] in_tag,
    output logic             out_valid,
    output base_t            out_value,
    output logic  [TagW-1:0] out_tag
);

  localparam int unsigned Latency = 6;
  localparam int unsigned WideW = 64;
  localparam int unsigned HalfW = 16;
  localparam int unsigned WordW = 32;
  localparam int unsigned PShift = 27;
  localparam int unsigned PTop = 31;

  typedef logic [WideW-1:0] wide_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [2*HalfW-1:0] partial_t;

  function automatic void csa(input wide_t a, input wide_t b, input wide_t c, output wide_t sum,
                              output wide_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic void csa_word(input word_t a, input word_t b, input word_t c,
                                   output word_t sum, output word_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic     [Latency-1:0] valid;
  logic     [   TagW-1:0] tag           [Latency];

  // Stage 0: operands
  base_t                  op_a;
  base_t                  op_b;

  // Stage 1: partial products
  partial_t               pp_low;
  partial_t               pp_cross_a;
  partial_t               pp_cross_b;
  partial_t               pp_high;

  // Stage 2: T = a b, low word resolved
  wide_t                  t_term        [      4];
  wide_t                  t_sum1;
  wide_t                  t_carry1;
  wide_t                  t_sum;
  wide_t                  t_carry;
  logic     [    WordW:0] t_low_sum;
  word_t                  t_low;
  word_t                  t_sum_high;
  word_t                  t_carry_high;
  logic                   t_carry_in;

  // Stage 3: m = T p' mod 2^32
  word_t                  m_term        [      3];
  word_t                  m_sum;
  word_t                  m_carry;
  word_t                  m;
  word_t                  m_t_low;
  word_t                  m_sum_high;
  word_t                  m_carry_high;
  logic                   m_carry_in;

  // Stage 4: (T + m p) / 2^32, below 2p
  wide_t                  r_term        [      5];
  wide_t                  r_sum1;
  wide_t                  r_carry1;
  wide_t                  r_sum2;
  wide_t                  r_carry2;
  wide_t                  r_sum;
  wide_t                  r_carry;
  logic                   r_low_nonzero;
  word_t                  r_high_sum;
  word_t                  r_high_carry;
  word_t                  r;

  // Stage 5: final subtraction
  logic     [    WordW:0] r_minus_p;
  base_t                  result;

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
    op_a <= in_a;
    op_b <= in_b;
  end

  // Stage 1
  always_ff @(posedge clk) begin
    pp_low     <= partial_t'(op_a[HalfW-1:0]) * partial_t'(op_b[HalfW-1:0]);
    pp_cross_a <= partial_t'(op_a[HalfW-1:0]) * partial_t'(op_b[BaseW-1:HalfW]);
    pp_cross_b <= partial_t'(op_a[BaseW-1:HalfW]) * partial_t'(op_b[HalfW-1:0]);
    pp_high    <= partial_t'(op_a[BaseW-1:HalfW]) * partial_t'(op_b[BaseW-1:HalfW]);
  end

  // Stage 2
  always_comb begin
    t_term[0] = wide_t'(pp_low);
    t_term[1] = wide_t'(pp_cross_a) << HalfW;
    t_term[2] = wide_t'(pp_cross_b) << HalfW;
    t_term[3] = wide_t'(pp_high) << WordW;
    csa(t_term[0], t_term[1], t_term[2], t_sum1, t_carry1);
    csa(t_sum1, t_carry1, t_term[3], t_sum, t_carry);
    t_low_sum = {1'b0, t_sum[WordW-1:0]} + {1'b0, t_carry[WordW-1:0]};
  end

  always_ff @(posedge clk) begin
    t_low        <= t_low_sum[WordW-1:0];
    t_carry_in   <= t_low_sum[WordW];
    t_sum_high   <= t_sum[WideW-1:WordW];
    t_carry_high <= t_carry[WideW-1:WordW];
  end

  // Stage 3: m = (t << 31) - (t << 27) - t, with the two +1 of the
  // negations and the 2^27 left over by the shifted one in the first term
  always_comb begin
    m_term[0] = (t_low << PTop) | (word_t'(1) << PShift) | word_t'(1);
    m_term[1] = ~t_low << PShift;
    m_term[2] = ~t_low;
    csa_word(m_term[0], m_term[1], m_term[2], m_sum, m_carry);
  end

  always_ff @(posedge clk) begin
    m            <= m_sum + m_carry;
    m_t_low      <= t_low;
    m_sum_high   <= t_sum_high;
    m_carry_high <= t_carry_high;
    m_carry_in   <= t_carry_in;
  end

  // Stage 4: T + (m << 31) - (m << 27) + m. The low word of the sum is zero,
  // so its carry into the high word is set exactly when either carry-save
  // half of it is nonzero. The 2^27 of the negation rides in a clear bit of
  // m << 31 and the carry of T's low word in a clear bit of m.
  always_comb begin
    r_term[0] = {m_sum_high, m_t_low};
    r_term[1] = {m_carry_high, word_t'(0)};
    r_term[2] = (wide_t'(m) << PTop) | (wide_t'(1) << PShift);
    r_term[3] = ~wide_t'(m) << PShift;
    r_term[4] = {(WordW - 1)'(0), m_carry_in, m};
    csa(r_term[0], r_term[1], r_term[2], r_sum1, r_carry1);
    csa(r_sum1, r_carry1, r_term[3], r_sum2, r_carry2);
    csa(r_sum2, r_carry2, r_term[4], r_sum, r_carry);
    r_low_nonzero = (r_sum[WordW-1:0] | r_carry[WordW-1:0]) != '0;
    csa_word(r_sum[WideW-1:WordW], r_carry[WideW-1:WordW], word_t'(r_low_nonzero), r_high_sum,
             r_high_carry);
  end

  always_ff @(posedge clk) begin
    r <= r_high_sum + r_high_carry;
  end

  // Stage 5
  always_comb begin
    r_minus_p = {1'b0, r} - {1'b0, BabyBearP};
    result    = r_minus_p[WordW] ? BaseW'(r) : BaseW'(r_minus_p);
  end

  always_ff @(posedge clk) begin
    out_value <= result;
  end

  assign out_valid = valid[Latency-1];
  assign out_tag   = tag[Latency-1];

endmodule
