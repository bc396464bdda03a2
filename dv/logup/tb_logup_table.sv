// gw_logup_table with flat ports for the C++ testbench
module tb_logup_table
  import gw_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  logic                                    stop,
    input  ext_t                                    alpha,
    input  logic                                    encoding,
    output logic                                    busy,
    output logic                                    done,
    output logic                                    valid,
    output logic                                    match,
    input  logic [MultBanks-1:0]                    rd_re,
    input  logic [MultBanks-1:0][MultBankAddrW-1:0] rd_line,
    output ext_t [MultBanks-1:0]                    rd_data
);

  gw_inv_if inv ();

  logic        product_out_valid;
  base_t       product_out_value;
  logic  [2:0] product_out_tag;

  assign inv.re   = rd_re;
  assign inv.line = rd_line;
  assign rd_data  = inv.data;

  gw_logup_table u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .stop             (stop),
      .alpha            (alpha),
      .encoding         (encoding_e'(encoding)),
      .busy             (busy),
      .done             (done),
      .valid            (valid),
      .match            (match),
      .rd               (inv),
      .product_valid    (1'b0),
      .product_a        ('0),
      .product_b        ('0),
      .product_tag      ('0),
      .product_out_valid(product_out_valid),
      .product_out_value(product_out_value),
      .product_out_tag  (product_out_tag)
  );

endmodule
