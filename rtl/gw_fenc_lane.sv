// One trace-cell lane of the field encoder. The Montgomery form x * 2^32 mod p
// of a 16-bit cell uses the closed form of the Field encodings section: with
// 2x = dq + s (d = 15 for BabyBear, 127 for KoalaBear) it is
// s * 2^k - (q * 2^w + s), or p - q * 2^w when s is 0. The first stage finds q
// by a reciprocal multiply, the second takes s from the low bits and the third
// does the one subtraction, so canonical and Montgomery cells see the same
// latency.
module gw_fenc_lane
  import gw_pkg::*;
(
    input  logic         clk,
    input  logic         advance,
    input  logic         koala,
    input  logic         montgomery,
    input  cell_t        value,
    output logic  [31:0] encoded,
    output cell_t        held
);

  // y + 1 = 2x + 1 times the reciprocal, taken at bit 22: 0x44444 / 2^22 for
  // 1/15 and 0x8102 / 2^22 for 1/127. The error term stays below one for
  // every 17-bit y, so the quotient is exact.
  localparam int unsigned ProductW = 36;
  localparam int unsigned QuotientLsb = 22;
  localparam int unsigned QuotientW = 14;
  localparam int unsigned BabyBearRemW = 4;
  localparam int unsigned KoalaBearRemW = 7;
  localparam int unsigned BabyBearShift = 27;
  localparam int unsigned KoalaBearShift = 24;

  typedef logic [ProductW-1:0] product_t;
  typedef logic [QuotientW-1:0] quotient_t;

  function automatic void csa(input product_t a, input product_t b, input product_t c,
                              output product_t sum, output product_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  product_t                      odd;
  product_t                      term       [5];
  product_t                      sum1;
  product_t                      carry1;
  product_t                      sum2;
  product_t                      carry2;
  product_t                      sum3;
  product_t                      carry3;
  product_t                      product;

  quotient_t                     quotient1;
  cell_t                         cell1;
  quotient_t                     quotient2;
  logic      [KoalaBearRemW-1:0] remainder2;
  cell_t                         cell2;

  logic      [             30:0] minuend;
  logic      [             17:0] subtrahend;
  logic      [KoalaBearRemW-1:0] remainder;

  // Stage 1: quotient
  always_comb begin
    odd = ProductW'({value, 1'b1});
    if (koala) begin
      term[0] = odd << 1;
      term[1] = odd << 8;
      term[2] = odd << 15;
      term[3] = '0;
      term[4] = '0;
    end else begin
      term[0] = odd << 2;
      term[1] = odd << 6;
      term[2] = odd << 10;
      term[3] = odd << 14;
      term[4] = odd << 18;
    end
    csa(term[0], term[1], term[2], sum1, carry1);
    csa(sum1, carry1, term[3], sum2, carry2);
    csa(sum2, carry2, term[4], sum3, carry3);
    product = sum3 + carry3;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      quotient1 <= product[QuotientLsb+:QuotientW];
      cell1     <= value;
    end
  end

  // Stage 2: remainder from the low bits, since s = (y + q) mod 2^w
  always_comb begin
    remainder = {cell1[KoalaBearRemW-2:0], 1'b0} + quotient1[KoalaBearRemW-1:0];
    if (!koala) begin
      remainder[KoalaBearRemW-1:BabyBearRemW] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      quotient2  <= quotient1;
      remainder2 <= remainder;
      cell2      <= cell1;
    end
  end

  // Stage 3: one subtraction
  always_comb begin
    if (koala) begin
      subtrahend = {quotient2[10:0], remainder2};
      if (remainder2 != '0) begin
        minuend = {remainder2, KoalaBearShift'(0)};
      end else begin
        minuend = (cell2 != '0) ? KoalaBearP[30:0] : '0;
      end
    end else begin
      subtrahend = {quotient2, remainder2[BabyBearRemW-1:0]};
      if (remainder2 != '0) begin
        minuend = {remainder2[BabyBearRemW-1:0], BabyBearShift'(0)};
      end else begin
        minuend = (cell2 != '0) ? BabyBearP[30:0] : '0;
      end
    end
    encoded = montgomery ? 32'(minuend - 31'(subtrahend)) : 32'(cell2);
  end

  assign held = cell2;

endmodule
