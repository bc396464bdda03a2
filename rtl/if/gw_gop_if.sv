// Group operations of Keccak rows, from gw_keccak to gw_decomp
interface gw_gop_if;
  import gw_pkg::*;

  // One operation per trace group, 49 per row in group order. p and q are the
  // 32-bit operands (a split or a limb group reads q only), shift is s of a
  // split, and ctl is the row's control fields, used by a control group.
  // last is set on the final group of the batch's last real row.
  logic valid;
  logic ready;
  gop_kind_e kind;
  logic [1:0] shift;
  logic [31:0] p;
  logic [31:0] q;
  kec_ctl_t ctl;
  logic last;

  modport src(output valid, kind, shift, p, q, ctl, last, input ready);
  modport dst(input valid, kind, shift, p, q, ctl, last, output ready);
endinterface
