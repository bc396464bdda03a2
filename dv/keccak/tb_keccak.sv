// gw_keccak with flat ports for the C++ testbench
module tb_keccak
  import gw_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  logic              cfg_start,
  input  logic              cfg_active,
  input  logic              cfg_stop,
  input  logic        [1:0] cfg_hash,
  input  logic              cfg_layout,
  input  logic        [1:0] cfg_field,
  input  logic              cfg_encoding,
  input  rows_t             cfg_height,
  input  rows_t             cfg_real_rows,
  input  logic       [31:0] cfg_col_stride,
  input  addr_t             cfg_trace_base,
  input  addr_t             cfg_result_base,
  input  addr_t             cfg_mult_base,
  input  logic              blk_valid,
  output logic              blk_ready,
  input  logic              blk_kind,
  input  logic       [31:0] blk_word,
  input  logic              blk_first,
  input  logic              blk_last,
  input  logic              blk_cont,
  input  logic              blk_batch_last,
  input  slot_t             blk_slot,
  output logic              gop_valid,
  input  logic              gop_ready,
  output logic        [2:0] gop_kind,
  output logic        [1:0] gop_shift,
  output logic       [31:0] gop_p,
  output logic       [31:0] gop_q,
  output slot_t             gop_ctl_slot,
  output logic        [7:0] gop_ctl_row,
  output logic        [4:0] gop_ctl_round,
  output logic        [2:0] gop_ctl_step,
  output logic              gop_ctl_absorb,
  output logic              gop_ctl_first,
  output logic              gop_ctl_last,
  output logic              gop_last,
  output logic              digest_valid,
  input  logic              digest_ready,
  output logic        [1:0] digest_lane,
  output logic       [63:0] digest_data,
  output logic              digest_last,
  output logic              block_done,
  output logic              empty
);

  gw_cfg_if cfg ();
  gw_blk_if blk ();
  gw_gop_if gop ();
  gw_kdigest_if digest ();

  // Batch configuration
  assign cfg.start = cfg_start;
  assign cfg.active = cfg_active;
  assign cfg.stop = cfg_stop;
  assign cfg.hash = hash_e'(cfg_hash);
  assign cfg.layout = layout_e'(cfg_layout);
  assign cfg.field = field_e'(cfg_field);
  assign cfg.encoding = encoding_e'(cfg_encoding);
  assign cfg.height = cfg_height;
  assign cfg.real_rows = cfg_real_rows;
  assign cfg.col_stride = cfg_col_stride;
  assign cfg.trace_base = cfg_trace_base;
  assign cfg.result_base = cfg_result_base;
  assign cfg.mult_base = cfg_mult_base;

  // Block words
  assign blk.valid = blk_valid;
  assign blk.kind = blk_kind_e'(blk_kind);
  assign blk.word = blk_word;
  assign blk.first = blk_first;
  assign blk.last = blk_last;
  assign blk.cont = blk_cont;
  assign blk.batch_last = blk_batch_last;
  assign blk.slot = blk_slot;
  assign blk_ready = blk.ready;

  // Group operations
  assign gop_valid = gop.valid;
  assign gop.ready = gop_ready;
  assign gop_kind = gop.kind;
  assign gop_shift = gop.shift;
  assign gop_p = gop.p;
  assign gop_q = gop.q;
  assign gop_last = gop.last;
  assign {gop_ctl_slot, gop_ctl_row, gop_ctl_round, gop_ctl_step, gop_ctl_absorb, gop_ctl_first,
          gop_ctl_last} = gop.control(gop.p, gop.q);

  // Digest lanes
  assign digest_valid = digest.valid;
  assign digest.ready = digest_ready;
  assign digest_lane = digest.lane;
  assign digest_data = digest.data;
  assign digest_last = digest.last;

  gw_keccak u_keccak (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .blk       (blk),
    .gop       (gop),
    .digest    (digest),
    .block_done(block_done),
    .empty     (empty)
  );

endmodule
