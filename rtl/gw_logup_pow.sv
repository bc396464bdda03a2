// Base-field inverse by Fermat's theorem on the multiplier, for the inverse
// table's build. From n it gives n^(p-2) R^(2-p) = R^2 / n in Montgomery
// products, right to left (one square and at most one multiply a bit), and
// then one product by the scale input.
module gw_logup_pow
  import gw_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    input  logic  start,
    input  base_t in_value,
    input  base_t scale,
    output logic  busy,
    output logic  done,
    output base_t result,
    // Base products on gw_logup_ext
    output logic  base_valid,
    output base_t base_a,
    output base_t base_b,
    output logic  base_tag,
    input  logic  base_out_valid,
    input  base_t base_out_value,
    input  logic  base_out_tag
);

  localparam int unsigned ExpW = BaseW;
  localparam int unsigned BitW = $clog2(ExpW);
  // Every code of position reads a bit, the one past the exponent zero
  localparam logic [(1 << BitW)-1:0] Exponent = BabyBearP - 32'd2;
  // R mod p, the Montgomery form of 1
  localparam base_t MontOne = 31'h0fff_fffe;
  localparam logic TagSquare = 1'b0;
  localparam logic TagAcc = 1'b1;

  typedef enum logic [2:0] {
    PowIdle,
    PowSquare,
    PowMultiply,
    PowWait,
    PowScale,
    PowScaleWait
  } state_e;

  state_e            state;
  logic   [BitW-1:0] position;
  logic   [     1:0] outstanding;
  base_t             square;
  base_t             acc;
  logic              issue;
  logic              last_bit;

  assign last_bit = position == BitW'(ExpW - 1);

  always_comb begin
    issue    = 1'b0;
    base_tag = TagSquare;
    base_a   = square;
    base_b   = square;
    case (state)
      PowSquare: begin
        issue = 1'b1;
      end
      PowMultiply: begin
        issue    = Exponent[position];
        base_tag = TagAcc;
        base_a   = acc;
      end
      PowScale: begin
        issue    = 1'b1;
        base_tag = TagAcc;
        base_a   = acc;
        base_b   = scale;
      end
      default: begin
      end
    endcase
  end

  assign base_valid = issue;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state       <= PowIdle;
      position    <= '0;
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(issue) - 2'(base_out_valid);
      case (state)
        PowIdle: begin
          if (start) begin
            state    <= PowSquare;
            position <= '0;
          end
        end
        PowSquare: begin
          state <= PowMultiply;
        end
        PowMultiply: begin
          state <= PowWait;
        end
        PowWait: begin
          if (outstanding == 2'(base_out_valid)) begin
            position <= position + 1'b1;
            state    <= last_bit ? PowScale : PowSquare;
          end
        end
        PowScale: begin
          state <= PowScaleWait;
        end
        PowScaleWait: begin
          if (base_out_valid) begin
            state <= PowIdle;
          end
        end
        default: begin
          state <= PowIdle;
        end
      endcase
    end
  end

  // Operands: the square and the running product hold until their results
  always_ff @(posedge clk) begin
    if (state == PowIdle && start) begin
      square <= in_value;
      acc    <= MontOne;
    end else if (base_out_valid) begin
      if (base_out_tag == TagAcc) begin
        acc <= base_out_value;
      end else begin
        square <= base_out_value;
      end
    end
  end

  assign busy   = state != PowIdle;
  assign done   = state == PowScaleWait && base_out_valid;
  assign result = base_out_value;

endmodule
