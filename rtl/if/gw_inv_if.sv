// Read ports of the inverse table, one per bank, from gw_logup's helper
// builder and table side into the banks
interface gw_inv_if;
  import gw_pkg::*;

  // Entry i is at line i[9:3] of bank i[2:0] ^ fold(i[9:3]), as in gw_mult.
  // data is the entry of the line read in the cycle before, in the batch's
  // encoding, and holds for one cycle only.
  logic [MultBanks-1:0] re;
  logic [MultBanks-1:0][MultBankAddrW-1:0] line;
  ext_t [MultBanks-1:0] data;

  modport rd(output re, line, input data);
  modport bank(input re, line, output data);
endinterface
