// Keccak digest lanes, from gw_keccak into gw_result's buffer
interface gw_kdigest_if;
  // A digest is lanes 0 to 3 of the final state, each handed over once, in
  // any order. data is the lane with its byte 0 in bits 7:0, and last marks
  // the digest's final handover, after which gw_result writes the slot.
  // Once ready is high it stays high until the last lane is taken, so a lane
  // is always taken in the cycle it is offered.
  logic valid;
  logic ready;
  logic [1:0] lane;
  logic [63:0] data;
  logic last;

  modport src(output valid, lane, data, last, input ready);
  modport dst(input valid, lane, data, last, output ready);
endinterface
