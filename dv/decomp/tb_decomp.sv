// Flat-port wrapper of gw_decomp for the C++ testbench
module tb_decomp
  import gw_pkg::*;
#(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP  = 1'b0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  cfg_start,
    input  logic                                  cfg_stop,
    input  logic     [           1:0]             cfg_field,
    input  logic     [           1:0]             cfg_hash,
    input  logic                                  cfg_logup,
    input  rows_t                                 cfg_real_rows,
    output logic                                  keccak_build,
    output logic                                  ripemd_build,
    output logic                                  logup_build,
    input  logic                                  row_valid,
    output logic                                  row_ready,
    input  logic     [  RecWords-1:0][      31:0] row_word,
    input  logic     [RecCarries-1:0][CarryW-1:0] row_carry,
    input  logic                                  row_final,
    input  logic     [           5:0]             row_round,
    input  logic                                  row_first,
    input  logic                                  row_last,
    input  logic                                  row_cont,
    input  logic                                  row_batch_last,
    input  slot_t                                 row_slot,
    input  logic     [           2:0]             row_func,
    input  logic     [           1:0]             row_split,
    input  logic                                  gop_valid,
    output logic                                  gop_ready,
    input  logic     [           2:0]             gop_kind,
    input  logic     [           1:0]             gop_shift,
    input  logic     [          31:0]             gop_p,
    input  logic     [          31:0]             gop_q,
    input  kec_ctl_t                              gop_ctl,
    input  logic                                  gop_last,
    output logic                                  cell_valid,
    input  logic                                  cell_ready,
    output group_t                                cell_cells,
    output logic     [GroupCells-1:0]             cell_mask,
    output logic                                  cell_row_end,
    output logic                                  lkp_valid,
    input  logic                                  lkp_ready,
    output logic     [  LkpLanes-1:0]             lkp_lane_valid,
    output lkp_idx_t [  LkpLanes-1:0]             lkp_idx,
    output logic                                  lkp_last,
    output logic                                  hlkp_valid,
    input  logic                                  hlkp_ready,
    output logic     [  LkpLanes-1:0]             hlkp_lane_valid,
    output lkp_idx_t [  LkpLanes-1:0]             hlkp_idx,
    output logic     [LogupSlotW-1:0]             hlkp_slot,
    output logic                                  hlkp_row_last,
    output logic                                  hlkp_batch_end,
    output logic                                  empty
);

  gw_cfg_if cfg_bus ();
  gw_row_if row_bus ();
  gw_gop_if gop_bus ();
  gw_cell_if cell_bus ();
  gw_lkp_if lkp_bus ();
  gw_hlkp_if hlkp_bus ();

  // Batch configuration
  assign cfg_bus.start               = cfg_start;
  assign cfg_bus.active              = 1'b1;
  assign cfg_bus.stop                = cfg_stop;
  assign cfg_bus.layout              = LayoutRowMajor;
  assign cfg_bus.field               = field_e'(cfg_field);
  assign cfg_bus.hash                = hash_e'(cfg_hash);
  assign cfg_bus.encoding            = EncCanonical;
  assign cfg_bus.height              = '0;
  assign cfg_bus.real_rows           = cfg_real_rows;
  assign cfg_bus.col_stride          = '0;
  assign cfg_bus.trace_base          = '0;
  assign cfg_bus.result_base         = '0;
  assign cfg_bus.mult_base           = '0;
  assign cfg_bus.logup               = cfg_logup;

  // Row records
  assign row_bus.valid               = row_valid;
  assign row_ready                   = row_bus.ready;
  assign row_bus.rec.word            = row_word;
  assign row_bus.rec.carry           = row_carry;
  assign row_bus.rec.ctrl.final_row  = row_final;
  assign row_bus.rec.ctrl.round      = row_round;
  assign row_bus.rec.ctrl.first      = row_first;
  assign row_bus.rec.ctrl.last       = row_last;
  assign row_bus.rec.ctrl.cont       = row_cont;
  assign row_bus.rec.ctrl.batch_last = row_batch_last;
  assign row_bus.rec.ctrl.slot       = row_slot;
  assign row_bus.rec.ctrl.func       = row_func;
  assign row_bus.rec.ctrl.split      = row_split;
  assign ripemd_build                = RIPEMD;

  // Keccak group operations
  assign keccak_build                = KECCAK;
  assign gop_bus.valid               = gop_valid;
  assign gop_ready                   = gop_bus.ready;
  assign gop_bus.kind                = gop_kind_e'(gop_kind);
  assign gop_bus.shift               = gop_shift;
  assign {gop_bus.p, gop_bus.q}      = (gop_bus.kind == GopControl) ? gop_bus.operands(gop_ctl)
                                                                    : {gop_p, gop_q};
  assign gop_bus.last                = gop_last;

  // Cell groups and lookups
  assign cell_valid                  = cell_bus.valid;
  assign cell_bus.ready              = cell_ready;
  assign cell_cells                  = cell_bus.cells;
  assign cell_mask                   = cell_bus.mask;
  assign cell_row_end                = cell_bus.row_end;
  assign lkp_valid                   = lkp_bus.valid;
  assign lkp_bus.ready               = lkp_ready;
  assign lkp_lane_valid              = lkp_bus.lane_valid;
  assign lkp_idx                     = lkp_bus.idx;
  assign lkp_last                    = lkp_bus.last;

  // Helper groups of a logUp pass
  assign logup_build                 = LOGUP;
  assign hlkp_valid                  = hlkp_bus.valid;
  assign hlkp_bus.ready              = hlkp_ready;
  assign hlkp_lane_valid             = hlkp_bus.lane_valid;
  assign hlkp_idx                    = hlkp_bus.idx;
  assign hlkp_slot                   = hlkp_bus.slot;
  assign hlkp_row_last               = hlkp_bus.row_last;
  assign hlkp_batch_end              = hlkp_bus.batch_end;

  gw_decomp #(
      .KECCAK(KECCAK),
      .RIPEMD(RIPEMD),
      .LOGUP (LOGUP)
  ) u_decomp (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .row  (row_bus),
      .gop  (gop_bus),
      .cells(cell_bus),
      .lkp  (lkp_bus),
      .hlkp (hlkp_bus),
      .empty(empty)
  );

endmodule
