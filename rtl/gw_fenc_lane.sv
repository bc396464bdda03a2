// One trace-cell lane of the field encoder, all combinational. The Montgomery
// form x * 2^32 mod p of a 16-bit cell is the closed form of the Field
// encodings section, rearranged so that the quotient never appears: we find
// s = 2x mod d straight from an end-around-carry sum of the cell's chunks, and
// one 18-bit carry-propagate add gives the low bits of the result.
module gw_fenc_lane
  import gw_pkg::*;
(
    input  logic         koala,
    input  logic         montgomery,
    input  cell_t        value,
    output logic  [30:0] encoded
);

  // With d = 2^w - 1 (15 or 127) and p = d * 2^k + 1, let t be 2x mod d taken
  // in [1, d], so t = d when d divides 2x. Then x * 2^32 mod p equals
  // (t - 1) * 2^k + 2^k - e with e = (2^(w+1) * x - t) / d, and 1 <= e < 2^18.
  // The division is exact, so it is a product with d^-1 = -E mod 2^18 (E is
  // 0x11111 or 0x4081), and -e mod 2^18 = x * 2^(w+1) * E - t * E. Bits 18 to
  // k - 1 of 2^k - e are all ones. A zero cell has no t in [1, d]. Its low
  // bits come out zero anyway, so only the high bits are cleared.
  localparam int unsigned LowW = 18;
  localparam int unsigned TopW = 7;
  localparam int unsigned OnesW = 6;
  localparam int unsigned HighW = TopW + OnesW;
  localparam int unsigned BabyBearW = 4;
  localparam int unsigned KoalaBearW = 7;

  typedef logic [LowW-1:0] low_t;
  typedef logic [BabyBearW-1:0] nibble_t;
  typedef logic [KoalaBearW-1:0] chunk_t;

  // Sums modulo 2^w - 1, where the carry out of the top bit weighs 2^w = 1
  // and wraps around to bit 0
  function automatic void csa_nibble(input nibble_t a, input nibble_t b, input nibble_t c,
                                     output nibble_t sum, output nibble_t carry);
    nibble_t major;
    sum   = a ^ b ^ c;
    major = (a & b) | (a & c) | (b & c);
    carry = {major[BabyBearW-2:0], major[BabyBearW-1]};
  endfunction

  function automatic void csa_chunk(input chunk_t a, input chunk_t b, input chunk_t c,
                                    output chunk_t sum, output chunk_t carry);
    chunk_t major;
    sum   = a ^ b ^ c;
    major = (a & b) | (a & c) | (b & c);
    carry = {major[KoalaBearW-2:0], major[KoalaBearW-1]};
  endfunction

  // Both sums are formed at once and the carry out picks one, so the wrap
  // costs a multiplexer rather than a second add
  function automatic nibble_t wrap_nibble(input nibble_t a, input nibble_t b);
    logic [BabyBearW:0] plain;
    nibble_t plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + nibble_t'(1);
    return plain[BabyBearW] ? plus_one : plain[BabyBearW-1:0];
  endfunction

  function automatic chunk_t wrap_chunk(input chunk_t a, input chunk_t b);
    logic [KoalaBearW:0] plain;
    chunk_t plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + chunk_t'(1);
    return plain[KoalaBearW] ? plus_one : plain[KoalaBearW-1:0];
  endfunction

  function automatic void csa(input low_t a, input low_t b, input low_t c, output low_t sum,
                              output low_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  nibble_t             nibble_sum1;
  nibble_t             nibble_carry1;
  nibble_t             nibble_sum2;
  nibble_t             nibble_carry2;
  nibble_t             residue15;
  nibble_t             twice15;
  chunk_t              chunk_sum;
  chunk_t              chunk_carry;
  chunk_t              residue127;
  chunk_t              twice127;

  low_t                term          [4];
  low_t                pattern;
  low_t                sum1;
  low_t                carry1;
  low_t                sum2;
  low_t                carry2;
  low_t                sum3;
  low_t                carry3;
  low_t                low;
  logic    [ TopW-1:0] top;
  logic    [ TopW-1:0] top_minus_one;
  logic    [HighW-1:0] high;

  // 2x mod 15 and mod 127, where doubling is a rotate by one place
  always_comb begin
    csa_nibble(value[3:0], value[7:4], value[11:8], nibble_sum1, nibble_carry1);
    csa_nibble(nibble_sum1, nibble_carry1, value[15:12], nibble_sum2, nibble_carry2);
    residue15 = wrap_nibble(nibble_sum2, nibble_carry2);
    twice15   = {residue15[BabyBearW-2:0], residue15[BabyBearW-1]};

    csa_chunk(value[6:0], value[13:7], chunk_t'(value[15:14]), chunk_sum, chunk_carry);
    residue127 = wrap_chunk(chunk_sum, chunk_carry);
    twice127   = {residue127[KoalaBearW-2:0], residue127[KoalaBearW-1]};
  end

  // Low bits: x * 2^(w+1) * E - t * E, where t * E is t repeated every w bits
  always_comb begin
    if (koala) begin
      term[0] = low_t'(value) << 8;
      term[1] = low_t'(value) << 15;
      term[2] = '0;
      term[3] = '0;
      pattern = {twice127[3:0], twice127, twice127};
      top     = twice127;
    end else begin
      term[0] = low_t'(value) << 5;
      term[1] = low_t'(value) << 9;
      term[2] = low_t'(value) << 13;
      term[3] = low_t'(value) << 17;
      pattern = {twice15[1:0], {4{twice15}}};
      top     = {twice15, 3'b000};
    end

    // The late pattern goes in last, and its +1 takes the free carry bit
    csa(term[0], term[1], term[2], sum1, carry1);
    csa(sum1, carry1, term[3], sum2, carry2);
    csa(sum2, carry2, ~pattern, sum3, carry3);
    low = sum3 + (carry3 | low_t'(1));
  end

  // High bits: t - 1 in bits 30 to k, then ones down to bit 18. The BabyBear
  // t sits three places up, so the same decrement fills bits 26 to 24.
  always_comb begin
    top_minus_one = top - 1'b1;
    high          = (value != '0) ? {top_minus_one, {OnesW{1'b1}}} : '0;
    encoded       = montgomery ? {high, low} : 31'(value);
  end

endmodule
