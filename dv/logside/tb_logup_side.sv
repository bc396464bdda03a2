// gw_logup_side on the multiplier and banks of a real gw_logup_table, with
// flat ports for the C++ testbench
module tb_logup_side
  import gw_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            stop,
    // Table
    input  logic            table_start,
    input  ext_t            alpha,
    input  logic            encoding,
    output logic            table_busy,
    output logic            table_done,
    output logic            table_valid,
    // Side
    input  logic            side_start,
    input  addr_t           mult_base,
    output logic            side_busy,
    output logic            side_done,
    output logic            side_err,
    // Counts
    input  logic            cnt_valid,
    output logic            cnt_ready,
    input  lkp_idx_t        cnt_idx,
    input  base_t           cnt_value,
    input  logic            cnt_last,
    // Writes
    output logic            cmd_valid,
    input  logic            cmd_ready,
    output addr_t           cmd_addr,
    output logic     [31:0] cmd_beats,
    output logic            data_valid,
    input  logic            data_ready,
    output data_t           data,
    output strb_t           strb,
    input  logic            write_done,
    input  logic            write_err,
    // Multiplier use
    output logic            product_valid
);

  localparam int unsigned ProductTagW = 3;

  gw_inv_if inv ();
  gw_cnt_if cnt ();
  gw_wsrc_if table_src ();

  logic                    table_match;
  base_t                   product_a;
  base_t                   product_b;
  logic  [ProductTagW-1:0] product_tag;
  logic                    product_out_valid;
  base_t                   product_out_value;
  logic  [ProductTagW-1:0] product_out_tag;

  assign cnt.valid           = cnt_valid;
  assign cnt.idx             = cnt_idx;
  assign cnt.value           = cnt_value;
  assign cnt.last            = cnt_last;
  assign cnt_ready           = cnt.ready;

  assign cmd_valid           = table_src.cmd_valid;
  assign cmd_addr            = table_src.cmd_addr;
  assign cmd_beats           = table_src.cmd_beats;
  assign table_src.cmd_ready = cmd_ready;
  assign data_valid          = table_src.valid;
  assign data                = table_src.data;
  assign strb                = table_src.strb;
  assign table_src.ready     = data_ready;
  assign table_src.done      = write_done;
  assign table_src.err       = write_err;

  gw_logup_table #(
      .ProductTagW(ProductTagW)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (table_start),
      .stop             (stop),
      .alpha            (alpha),
      .encoding         (encoding_e'(encoding)),
      .busy             (table_busy),
      .done             (table_done),
      .valid            (table_valid),
      .match            (table_match),
      .rd               (inv),
      .product_valid    (product_valid),
      .product_a        (product_a),
      .product_b        (product_b),
      .product_tag      (product_tag),
      .product_out_valid(product_out_valid),
      .product_out_value(product_out_value),
      .product_out_tag  (product_out_tag)
  );

  gw_logup_side #(
      .ProductTagW(ProductTagW)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (side_start),
      .stop             (stop),
      .mult_base        (mult_base),
      .busy             (side_busy),
      .done             (side_done),
      .err              (side_err),
      .cnt              (cnt),
      .inv              (inv),
      .product_valid    (product_valid),
      .product_a        (product_a),
      .product_b        (product_b),
      .product_tag      (product_tag),
      .product_out_valid(product_out_valid),
      .product_out_value(product_out_value),
      .product_out_tag  (product_out_tag),
      .table_src        (table_src)
  );

endmodule
