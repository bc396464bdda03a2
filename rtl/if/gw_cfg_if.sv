// Batch configuration and batch stop, from gw_desc to every unit
interface gw_cfg_if;
  import gw_pkg::*;

  // start pulses once when the checked batch begins its run pass; the fields
  // are stable from start until the completion is posted. logup and alpha are
  // 0 in a build without the logUp path.
  logic start;
  logic active;
  logic stop;
  hash_e hash;
  layout_e layout;
  field_e field;
  encoding_e encoding;
  rows_t height;
  rows_t real_rows;
  logic [31:0] col_stride;
  addr_t trace_base;
  addr_t result_base;
  addr_t mult_base;
  logic logup;
  ext_t alpha;

  modport src(output start, active, stop, hash, layout, field, encoding, height, real_rows,
              col_stride, trace_base, result_base, mult_base, logup, alpha);
  modport dst(input start, active, stop, hash, layout, field, encoding, height, real_rows,
              col_stride, trace_base, result_base, mult_base, logup, alpha);
endinterface
