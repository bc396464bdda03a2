// Message and continuation jobs, from gw_desc to gw_pad
interface gw_job_if;
  import gw_pkg::*;

  // A message job streams len bytes; a continuation job streams the 32-byte
  // chaining state followed by blocks * 64 bytes, both on gw_pad's read data.
  // A RIPEMD-160 batch uses the first 20 bytes of the chaining state.
  logic valid;
  logic ready;
  job_kind_e kind;
  logic [32:0] len;
  logic [31:0] blocks;
  slot_t slot;
  logic batch_last;

  modport src(output valid, kind, len, blocks, slot, batch_last, input ready);
  modport dst(input valid, kind, len, blocks, slot, batch_last, output ready);
endinterface
