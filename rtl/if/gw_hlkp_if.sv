// Lookup groups of a logUp pass, from gw_decomp to gw_logup's helper builder
interface gw_hlkp_if;
  import gw_pkg::*;

  // One lookup group a transfer, rows in order and the groups of a row in
  // slot order. slot is the helper slot of the group's position and row_last
  // marks the row's last lookup group. batch_end comes with the last group of
  // the batch's last real row, or alone (row_last clear, lanes ignored) in a
  // batch without real rows. A row without lookups is sent as one group with
  // every lane idle.
  logic valid;
  logic ready;
  logic [LkpLanes-1:0] lane_valid;
  lkp_idx_t [LkpLanes-1:0] idx;
  logic [LogupSlotW-1:0] slot;
  logic row_last;
  logic batch_end;

  modport src(output valid, lane_valid, idx, slot, row_last, batch_end, input ready);
  modport dst(input valid, lane_valid, idx, slot, row_last, batch_end, output ready);
endinterface
