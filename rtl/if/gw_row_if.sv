// Row records from the hash core to gw_decomp
interface gw_row_if;
  import gw_pkg::*;

  logic valid;
  logic ready;
  row_rec_t rec;

  modport src(output valid, rec, input ready);
  modport dst(input valid, rec, output ready);
endinterface
