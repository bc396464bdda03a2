// Finished digests from a hash core into gw_result
interface gw_digest_if;
  import gw_pkg::*;

  // data is the result slot's 32 bytes as memory holds them, byte 0 in bits
  // 7:0, in the byte order the hash defines. It holds while valid waits.
  logic valid;
  logic ready;
  data_t data;

  modport src(output valid, data, input ready);
  modport dst(input valid, data, output ready);
endinterface
