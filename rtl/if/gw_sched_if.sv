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

  // Chaining words ahead of an entry's first block, H0 first: eight in a
  // SHA-256 batch, five (h0 to h4) in a RIPEMD-160 batch. The destination
  // raises chain_ready only between entries, once the previous digest has
  // gone, and holds it until the last word.
  logic chain_valid;
  logic chain_ready;
  logic [31:0] chain_word;

  // RIPEMD-160 blocks, held whole and read by index. While block_valid is
  // set the block's 16 words can be read and the flags above describe it.
  // word is the word that index named in the cycle before. release pulses
  // once the block's last read has been made, and the next block may then
  // load.
  logic block_valid;
  logic [3:0] index;
  logic [31:0] word;
  logic release_block;

  modport src(
      output valid, round, w, w2, w7, w15, w16, cw_lo, cw_hi, first, last, cont, batch_last, slot,
      output chain_valid, chain_word,
      output block_valid, word,
      input ready, chain_ready,
      input index, release_block
  );
  modport dst(
      input valid, round, w, w2, w7, w15, w16, cw_lo, cw_hi, first, last, cont, batch_last, slot,
      input chain_valid, chain_word,
      input block_valid, word,
      output ready, chain_ready,
      output index, release_block
  );
endinterface
