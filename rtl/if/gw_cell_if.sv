// Cell groups: gw_decomp to gw_tile, and gw_tile to gw_fenc
interface gw_cell_if;
  import gw_pkg::*;

  // mask marks the cells that exist; only a short column-major tile clears
  // lanes. row_end marks the last group of a row.
  logic valid;
  logic ready;
  group_t cells;
  logic [GroupCells-1:0] mask;
  logic row_end;

  modport src(output valid, cells, mask, row_end, input ready);
  modport dst(input valid, cells, mask, row_end, output ready);
endinterface
