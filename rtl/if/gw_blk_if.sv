// Block words from gw_pad into the hash core
interface gw_blk_if;
  import gw_pkg::*;

  // The first block of an entry is preceded by its chaining words (H0
  // first), eight in a SHA-256 batch and five in a RIPEMD-160 batch. Every
  // block is 16 message words, W0 first, big-endian for SHA-256 and
  // little-endian for RIPEMD-160 (X0 first). The flags describe the block the word belongs to and are stable over it;
  // batch_last marks only the batch's last block.
  logic valid;
  logic ready;
  blk_kind_e kind;
  logic [31:0] word;
  logic first;
  logic last;
  logic cont;
  logic batch_last;
  slot_t slot;

  modport src(output valid, kind, word, first, last, cont, batch_last, slot, input ready);
  modport dst(input valid, kind, word, first, last, cont, batch_last, slot, output ready);
endinterface
