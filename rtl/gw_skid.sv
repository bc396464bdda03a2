// Two-entry skid buffer: full throughput with registered valid and ready
module gw_skid #(
  parameter int unsigned Width = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             flush,
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [Width-1:0] in_data,
  output logic             out_valid,
  input  logic             out_ready,
  output logic [Width-1:0] out_data
);

  logic             spare_valid;
  logic [Width-1:0] spare_data;

  assign in_ready = !spare_valid;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (!out_valid || out_ready) begin
        out_valid   <= in_valid || spare_valid;
        spare_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // Data. The output entry keeps its beat, takes the spare or takes the
  // input, one-hot, so every bit is one AND-OR gate in front of its flop.
  logic out_keep;
  logic out_from_spare;
  logic out_from_in;

  assign out_keep       = out_valid && !out_ready;
  assign out_from_spare = !out_keep && spare_valid;
  assign out_from_in    = !out_keep && !spare_valid;

  always_ff @(posedge clk) begin
    out_data <= ({Width{out_keep}} & out_data) | ({Width{out_from_spare}} & spare_data)
              | ({Width{out_from_in}} & in_data);
    if (in_valid && in_ready && out_keep) begin
      spare_data <= in_data;
    end
  end

endmodule
