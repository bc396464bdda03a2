// Assertions on gw_logup_mul: fixed latency, tags in order, canonical results
module gw_logup_mul_chk
  import gw_pkg::*;
#(
    parameter int unsigned Latency = 6,
    parameter int unsigned TagW = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic  [TagW-1:0] in_tag,
    input logic             out_valid,
    input base_t            out_value,
    input logic  [TagW-1:0] out_tag
);

  logic [Latency-1:0]           taken;
  logic [Latency-1:0][TagW-1:0] tags;

  // Products in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      taken <= {taken[Latency-2:0], in_valid};
    end
    tags <= {tags[Latency-2:0], in_tag};
  end

  a_latency :
  assert property (@(posedge clk) !rst_n || out_valid == taken[Latency-1]);

  a_tag :
  assert property (@(posedge clk) !rst_n || !out_valid || out_tag == tags[Latency-1]);

  a_canonical :
  assert property (@(posedge clk) !rst_n || !out_valid || {1'b0, out_value} < BabyBearP);

endmodule

bind gw_logup_mul gw_logup_mul_chk #(
    .Latency(Latency),
    .TagW   (TagW)
) u_gw_logup_mul_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .out_valid(out_valid),
    .out_value(out_value),
    .out_tag  (out_tag)
);
