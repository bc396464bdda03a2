// Schedule records and chaining words from gw_sched to gw_round
interface gw_sched_if;
  import gw_pkg::*;

  // One record per round. The schedule inputs and cw are zero in rounds 0
  // to 15, and the flags describe the block the round belongs to.
  logic valid;
  logic ready;
  logic [5:0] round;
  logic [31:0] w;
  logic [31:0] w2;
  logic [31:0] w7;
  logic [31:0] w15;
  logic [31:0] w16;
  logic [CarryW-1:0] cw_lo;
  logic [CarryW-1:0] cw_hi;
  logic first;
  logic last;
  logic cont;
  logic batch_last;
  slot_t slot;

  // Eight chaining words ahead of an entry's first block, H0 first
  logic chain_valid;
  logic chain_ready;
  logic [31:0] chain_word;

  modport src(
      output valid, round, w, w2, w7, w15, w16, cw_lo, cw_hi, first, last, cont, batch_last, slot,
      output chain_valid, chain_word,
      input ready, chain_ready
  );
  modport dst(
      input valid, round, w, w2, w7, w15, w16, cw_lo, cw_hi, first, last, cont, batch_last, slot,
      input chain_valid, chain_word,
      output ready, chain_ready
  );
endinterface
