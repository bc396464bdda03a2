// Descriptor beats out of gw_rdma's read buffer
interface gw_rddata_if;
  import gw_pkg::*;

  // data comes straight from the buffer macro's read port, which gw_rdma
  // shares with R writes and message reads. valid can therefore fall without
  // a handshake when another access takes the port, or when gw_rdma read the
  // next beat ahead, and rises again on the same beat once it has been read
  // back. While valid is high the data is
  // stable, and the consumer must use it only in the cycle of the handshake.
  // bytes is always 32; err is set when the beat carried SLVERR or DECERR.
  logic valid;
  logic ready;
  data_t data;
  logic [5:0] bytes;
  logic last;
  logic err;

  modport src(output valid, data, bytes, last, err, input ready);
  modport dst(input valid, data, bytes, last, err, output ready);
endinterface
