// gw_logup_mul with flat ports for the C++ testbench
module tb_logup_mul
  import gw_pkg::*;
#(
    parameter int unsigned TagW = 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  base_t            in_a,
    input  base_t            in_b,
    input  logic  [TagW-1:0] in_tag,
    output logic             out_valid,
    output base_t            out_value,
    output logic  [TagW-1:0] out_tag,
    output logic  [     7:0] latency
);

  gw_logup_mul #(
      .TagW(TagW)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a     (in_a),
      .in_b     (in_b),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_value(out_value),
      .out_tag  (out_tag)
  );

  assign latency = 8'(u_dut.Latency);

endmodule
