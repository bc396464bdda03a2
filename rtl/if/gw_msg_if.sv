// Message words from gw_rdma to gw_pad
interface gw_msg_if;
  // Bytes run in stream order from bits 7:0 up. bytes counts the valid bytes
  // (1 to 4) and is below 4 only on the last word of a read request, which
  // carries last. err is set when any AXI beat that gave the word a byte
  // answered SLVERR or DECERR.
  logic valid;
  logic ready;
  logic [31:0] data;
  logic [2:0] bytes;
  logic last;
  logic err;

  modport src(output valid, data, bytes, last, err, input ready);
  modport dst(input valid, data, bytes, last, err, output ready);
endinterface
