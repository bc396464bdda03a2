// Read data out of gw_rdma, realigned so the first byte of a request is lane 0
interface gw_rddata_if;
  import gw_pkg::*;

  // bytes counts the valid lanes from lane 0 (1 to 32); err is set when any
  // AXI beat that contributed to this beat carried SLVERR or DECERR.
  logic valid;
  logic ready;
  data_t data;
  logic [5:0] bytes;
  logic last;
  logic err;

  modport src(output valid, data, bytes, last, err, input ready);
  modport dst(input valid, data, bytes, last, err, output ready);
endinterface
