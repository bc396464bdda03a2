// gw_sched, gw_round and gw_result with flat ports for the C++ harness
module tb_core
  import gw_pkg::*;
#(
  parameter bit RIPEMD = 1'b0
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        cfg_start,
  input  logic        cfg_stop,
  input  logic [1:0]  cfg_hash,
  input  addr_t       cfg_result_base,
  input  logic        blk_valid,
  output logic        blk_ready,
  input  logic        blk_kind,
  input  logic [31:0] blk_word,
  input  logic        blk_first,
  input  logic        blk_last,
  input  logic        blk_cont,
  input  logic        blk_batch_last,
  input  slot_t       blk_slot,
  output logic        row_valid,
  input  logic        row_ready,
  output row_rec_t    row_rec,
  output logic        res_cmd_valid,
  input  logic        res_cmd_ready,
  output addr_t       res_cmd_addr,
  output logic [31:0] res_cmd_beats,
  output logic        res_valid,
  input  logic        res_ready,
  output data_t       res_data,
  output strb_t       res_strb,
  output logic        block_done,
  output logic        sched_empty,
  output logic        round_empty,
  output logic        result_empty
);

  gw_cfg_if cfg ();
  gw_blk_if blk ();
  gw_sched_if sched ();
  gw_row_if row ();
  gw_digest_if digest ();
  gw_kdigest_if kec_digest ();
  gw_wsrc_if res ();

  assign cfg.start = cfg_start;
  assign cfg.active = 1'b1;
  assign cfg.stop = cfg_stop;
  assign cfg.hash = hash_e'(cfg_hash);
  assign cfg.layout = LayoutRowMajor;
  assign cfg.field = FieldBabyBear;
  assign cfg.encoding = EncCanonical;
  assign cfg.height = '0;
  assign cfg.real_rows = '0;
  assign cfg.col_stride = '0;
  assign cfg.trace_base = '0;
  assign cfg.result_base = cfg_result_base;
  assign cfg.mult_base = '0;

  assign blk.valid = blk_valid;
  assign blk.kind = blk_kind_e'(blk_kind);
  assign blk.word = blk_word;
  assign blk.first = blk_first;
  assign blk.last = blk_last;
  assign blk.cont = blk_cont;
  assign blk.batch_last = blk_batch_last;
  assign blk.slot = blk_slot;
  assign blk_ready = blk.ready;

  assign row_valid = row.valid;
  assign row.ready = row_ready;
  assign row_rec = row.rec;

  assign res_cmd_valid = res.cmd_valid;
  assign res.cmd_ready = res_cmd_ready;
  assign res_cmd_addr = res.cmd_addr;
  assign res_cmd_beats = res.cmd_beats;
  assign res_valid = res.valid;
  assign res.ready = res_ready;
  assign res_data = res.data;
  assign res_strb = res.strb;
  assign res.done = 1'b0;
  assign res.err = 1'b0;

  gw_sched #(
    .RIPEMD(RIPEMD)
  ) u_sched (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .blk  (blk),
    .sched(sched),
    .empty(sched_empty)
  );

  gw_round #(
    .RIPEMD(RIPEMD)
  ) u_round (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .sched     (sched),
    .row       (row),
    .digest    (digest),
    .block_done(block_done),
    .empty     (round_empty)
  );

  // No Keccak core here
  assign kec_digest.valid = 1'b0;
  assign kec_digest.lane = '0;
  assign kec_digest.data = '0;
  assign kec_digest.last = 1'b0;

  gw_result #(
    .RIPEMD(RIPEMD)
  ) u_result (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .sha  (digest),
    .kec  (kec_digest),
    .res  (res),
    .empty(result_empty)
  );

endmodule
