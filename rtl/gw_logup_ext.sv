// Extension products a b R^-1 in F_p[x]/(x^4 - 11) on one gw_logup_mul. A
// product issues for 16 cycles, four base products per coefficient in a row,
// the next one can start in its last issue cycle, and the result leaves 26
// cycles after the start. Each coefficient is summed as its products come
// out, the ones that wrap past x^3 taken 11 times as x + 2x + 8x, then folded
// twice with 2^31 = 2^27 - 1 (mod p) and reduced below p. Base products, with
// a tag narrower than TagW, use the multiplier while no extension product
// issues.
module gw_logup_ext
  import gw_pkg::*;
#(
    parameter int unsigned TagW = 12,
    parameter int unsigned BaseTagW = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    // Extension products
    input  logic                 start,
    output logic                 start_ready,
    input  ext_t                 in_a,
    input  ext_t                 in_b,
    input  logic                 in_keep_a,
    input  logic  [    TagW-1:0] in_tag,
    output logic                 out_valid,
    output ext_t                 out_value,
    output logic  [    TagW-1:0] out_tag,
    // Base products
    input  logic                 base_valid,
    input  base_t                base_a,
    input  base_t                base_b,
    input  logic  [BaseTagW-1:0] base_tag,
    output logic                 base_out_valid,
    output base_t                base_out_value,
    output logic  [BaseTagW-1:0] base_out_tag
);

  localparam int unsigned Steps = ExtDegree * ExtDegree;
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned CoeffW = $clog2(ExtDegree);
  localparam int unsigned SumW = 36;
  localparam int unsigned FoldW = 34;
  localparam int unsigned WordW = 32;
  localparam int unsigned FoldShift = 27;
  localparam int unsigned FirstTopW = SumW - BaseW;
  localparam int unsigned SecondTopW = FoldW - BaseW;

  typedef logic [CoeffW-1:0] coeff_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [FoldW-1:0] fold_t;
  typedef logic [WordW-1:0] word_t;

  // Multiplier tag: what the product is for
  typedef struct packed {
    logic            ext;
    logic            first;
    logic            last;
    logic            wrap;
    coeff_t          coeff;
    logic [TagW-1:0] payload;
  } product_tag_t;

  localparam int unsigned ProductTagW = $bits(product_tag_t);

  function automatic void csa_sum(input sum_t x, input sum_t y, input sum_t z, output sum_t sum,
                                  output sum_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic void csa_fold(input fold_t x, input fold_t y, input fold_t z,
                                   output fold_t sum, output fold_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic void csa_word(input word_t x, input word_t y, input word_t z,
                                   output word_t sum, output word_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Issue
  ext_t                           op_a;
  ext_t                           op_b;
  logic         [       TagW-1:0] op_tag;
  logic                           issuing;
  logic         [      StepW-1:0] step;
  coeff_t                         issue_coeff;
  coeff_t                         issue_a;
  coeff_t                         issue_b;
  logic                           mul_valid;
  base_t                          mul_a;
  base_t                          mul_b;
  product_tag_t                   mul_tag;
  logic                           mul_rst_n;
  logic                           product_valid;
  base_t                          product;
  product_tag_t                   product_tag;
  logic         [ProductTagW-1:0] product_tag_bits;

  // Coefficient sums
  sum_t                           weighted_sum;
  sum_t                           weighted_carry;
  sum_t                           acc_sum;
  sum_t                           acc_carry;
  sum_t                           acc;
  logic                           acc_done;
  coeff_t                         acc_coeff;
  logic         [       TagW-1:0] acc_tag;

  // First fold: V = L + H (2^27 - 1) with V = H 2^31 + L
  logic         [  FirstTopW-1:0] first_top;
  fold_t                          first_sum;
  fold_t                          first_carry;
  fold_t                          folded;
  logic                           folded_valid;
  coeff_t                         folded_coeff;
  logic         [       TagW-1:0] folded_tag;

  // Second fold, below 2p
  logic         [ SecondTopW-1:0] second_top;
  word_t                          second_sum;
  word_t                          second_carry;
  word_t                          narrow;
  logic                           narrow_valid;
  coeff_t                         narrow_coeff;
  logic         [       TagW-1:0] narrow_tag;

  // Final subtraction and the result
  logic         [        WordW:0] narrow_minus_p;
  base_t                          coeff_value;
  logic                           coeff_valid;
  coeff_t                         coeff_index;
  logic         [       TagW-1:0] coeff_tag;
  base_t        [  ExtDegree-2:0] held;

  // Issue order: step 4k + j multiplies a_j by b_(k-j), which lands in
  // coefficient k, or in k + 4 and so folds back with weight 11 when j > k
  assign start_ready = !issuing || step == StepW'(Steps - 1);
  assign issue_coeff = step[StepW-1:CoeffW];
  assign issue_a     = step[CoeffW-1:0];
  assign issue_b     = issue_coeff - issue_a;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issuing <= 1'b0;
      step    <= '0;
    end else if (start && start_ready) begin
      issuing <= 1'b1;
      step    <= '0;
    end else if (issuing) begin
      issuing <= step != StepW'(Steps - 1);
      step    <= step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start && start_ready) begin
      if (!in_keep_a) begin
        op_a <= in_a;
      end
      op_b   <= in_b;
      op_tag <= in_tag;
    end
  end

  always_comb begin
    mul_tag         = '0;
    mul_tag.ext     = issuing;
    mul_tag.first   = issue_a == '0;
    mul_tag.last    = issue_a == coeff_t'(ExtDegree - 1);
    mul_tag.wrap    = issue_a > issue_coeff;
    mul_tag.coeff   = issue_coeff;
    mul_tag.payload = issuing ? op_tag : TagW'(base_tag);
    mul_valid       = issuing || base_valid;
    mul_a           = issuing ? op_a[issue_a] : base_a;
    mul_b           = issuing ? op_b[issue_b] : base_b;
  end

  assign mul_rst_n = rst_n && !clear;

  gw_logup_mul #(
      .TagW(ProductTagW)
  ) u_mul (
      .clk      (clk),
      .rst_n    (mul_rst_n),
      .in_valid (mul_valid),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .in_tag   (mul_tag),
      .out_valid(product_valid),
      .out_value(product),
      .out_tag  (product_tag_bits)
  );

  assign product_tag    = product_tag_t'(product_tag_bits);
  assign base_out_valid = product_valid && !product_tag.ext;
  assign base_out_value = product;
  assign base_out_tag   = product_tag.payload[BaseTagW-1:0];

  // Coefficient sums, below 34p < 2^36
  always_comb begin
    sum_t x;
    sum_t twice;
    sum_t eight;
    sum_t running;
    x       = sum_t'(product);
    twice   = product_tag.wrap ? x << 1 : '0;
    eight   = product_tag.wrap ? x << 3 : '0;
    running = product_tag.first ? '0 : acc;
    csa_sum(x, twice, eight, weighted_sum, weighted_carry);
    csa_sum(weighted_sum, weighted_carry, running, acc_sum, acc_carry);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= product_valid && product_tag.ext && product_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid && product_tag.ext) begin
      acc <= acc_sum + acc_carry;
    end
    acc_coeff <= product_tag.coeff;
    acc_tag   <= product_tag.payload;
  end

  // First fold, below 2^33
  always_comb begin
    first_top = acc[SumW-1:BaseW];
    csa_fold(fold_t'(acc[BaseW-1:0]), fold_t'(first_top) << FoldShift, ~fold_t'(first_top),
             first_sum, first_carry);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      folded_valid <= 1'b0;
    end else begin
      folded_valid <= acc_done;
    end
  end

  always_ff @(posedge clk) begin
    folded       <= first_sum + (first_carry | fold_t'(1));
    folded_coeff <= acc_coeff;
    folded_tag   <= acc_tag;
  end

  // Second fold, below 2^31 + 2^29 < 2p
  always_comb begin
    second_top = folded[FoldW-1:BaseW];
    csa_word(word_t'(folded[BaseW-1:0]), word_t'(second_top) << FoldShift, ~word_t'(second_top),
             second_sum, second_carry);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      narrow_valid <= 1'b0;
    end else begin
      narrow_valid <= folded_valid;
    end
  end

  always_ff @(posedge clk) begin
    narrow       <= second_sum + (second_carry | word_t'(1));
    narrow_coeff <= folded_coeff;
    narrow_tag   <= folded_tag;
  end

  // Final subtraction
  assign narrow_minus_p = {1'b0, narrow} - {1'b0, BabyBearP};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      coeff_valid <= 1'b0;
    end else begin
      coeff_valid <= narrow_valid;
    end
  end

  always_ff @(posedge clk) begin
    coeff_value <= narrow_minus_p[WordW] ? BaseW'(narrow) : BaseW'(narrow_minus_p);
    coeff_index <= narrow_coeff;
    coeff_tag   <= narrow_tag;
  end

  // The result goes out with its last coefficient
  always_ff @(posedge clk) begin
    if (coeff_valid && coeff_index != coeff_t'(ExtDegree - 1)) begin
      held[coeff_index] <= coeff_value;
    end
  end

  assign out_valid = coeff_valid && coeff_index == coeff_t'(ExtDegree - 1);
  assign out_value = {coeff_value, held};
  assign out_tag   = coeff_tag;

endmodule
