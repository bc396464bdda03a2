// Group operations of Keccak rows, from gw_keccak to gw_decomp
interface gw_gop_if;
  import gw_pkg::*;

  // One operation per trace group, 49 per row in group order. p and q are the
  // 32-bit operands (a split or a limb group reads q only), and shift is s of a
  // split. A control group has no operands and carries the row's control
  // fields in {p, q} instead, packed and unpacked by the functions below.
  // last is set on the final group of the batch's last real row.
  logic valid;
  logic ready;
  gop_kind_e kind;
  logic [1:0] shift;
  logic [31:0] p;
  logic [31:0] q;
  logic last;

  // Control fields in {p, q}
  function automatic logic [63:0] operands(kec_ctl_t ctl);
    return 64'(ctl);
  endfunction

  function automatic kec_ctl_t control(logic [31:0] high, logic [31:0] low);
    return kec_ctl_t'($bits(kec_ctl_t)'({high, low}));
  endfunction

  modport src(output valid, kind, shift, p, q, last, input ready, import operands, control);
  modport dst(input valid, kind, shift, p, q, last, output ready, import control);
endinterface
