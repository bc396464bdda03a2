// Flop model of DFFHQx4 for the harness run, which the platform's dff.v lacks
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
