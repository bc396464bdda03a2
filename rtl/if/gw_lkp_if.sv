// Lookup events, up to one per lane of a group, from gw_decomp to gw_mult
interface gw_lkp_if;
  import gw_pkg::*;

  // last is set on the final group of the batch's last real row; its lanes
  // may all be idle.
  logic valid;
  logic ready;
  logic [LkpLanes-1:0] lane_valid;
  lkp_idx_t [LkpLanes-1:0] idx;
  logic last;

  modport src(output valid, lane_valid, idx, last, input ready);
  modport dst(input valid, lane_valid, idx, last, output ready);
endinterface
