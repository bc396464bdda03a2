// Lookup counts of a logUp pass, from gw_mult to gw_logup's table side
interface gw_cnt_if;
  import gw_pkg::*;

  // Entries come in index order, 0 to 823, each exactly once, and last marks
  // entry 823. value is the entry's count c as c R mod p (R = 2^32, p the
  // BabyBear prime), below p, in either encoding of the batch. Batch stop
  // drops the stream: valid falls in the cycle after stop rises, whether or
  // not the count on offer was taken.
  logic valid;
  logic ready;
  lkp_idx_t idx;
  base_t value;
  logic last;

  modport src(output valid, idx, value, last, input ready);
  modport dst(input valid, idx, value, last, output ready);
endinterface
