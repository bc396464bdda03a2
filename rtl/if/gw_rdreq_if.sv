// Read requests into gw_rdma: a byte range at any alignment
interface gw_rdreq_if;
  import gw_pkg::*;

  logic valid;
  logic ready;
  addr_t addr;
  logic [32:0] len;

  modport src(output valid, addr, len, input ready);
  modport dst(input valid, addr, len, output ready);
endinterface
