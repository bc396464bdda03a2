// Verilator model of the one ASAP7 flop that the platform's dff.v lacks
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
