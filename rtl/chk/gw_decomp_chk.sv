// Assertions on the row decomposer, bound into every gw_decomp
module gw_decomp_chk
  import gw_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      stop,
    input field_e                    field,
    input logic                      row_valid,
    input logic                      row_ready,
    input row_rec_t                  row_rec,
    input logic                      cell_valid,
    input logic                      cell_ready,
    input group_t                    cell_cells,
    input logic     [GroupCells-1:0] cell_mask,
    input logic                      cell_row_end,
    input logic                      lkp_valid,
    input logic                      lkp_ready,
    input logic     [  LkpLanes-1:0] lkp_lane_valid,
    input lkp_idx_t [  LkpLanes-1:0] lkp_idx,
    input logic                      lkp_last,
    input logic                      empty,
    // Pipeline internals
    input logic                      taken,
    input logic     [ GroupIdxW-1:0] group_idx,
    input logic                      cur_final,
    input logic                      cur_batch_last,
    input logic                      load,
    input logic                      has_lkp
);

  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam logic [GroupIdxW-1:0] CarryGroup = GroupIdxW'(25);
  localparam logic [GroupIdxW-1:0] FinalCarryGroup = GroupIdxW'(27);

  // Lanes that make a lookup, per row kind
  function automatic logic [LkpLanes-1:0] lookup_lanes(logic [GroupIdxW-1:0] group,
                                                       logic final_row);
    if (final_row) begin
      return (group == CarryGroup || group == FinalCarryGroup) ? '1 : '0;
    end
    if (group == CarryGroup) begin
      return 8'h3f;
    end
    return (group[0] && group < LastGroup) ? '1 : '0;
  endfunction

  function automatic logic indices_in_range(lkp_idx_t [LkpLanes-1:0] indices);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (indices[lane] >= lkp_idx_t'(LkpEntries)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Group shadows of the output registers
  logic [GroupIdxW-1:0] cell_group;
  logic [GroupIdxW-1:0] lkp_group;
  logic                 lkp_final;
  logic                 lkp_batch_last;
  logic [GroupIdxW-1:0] row_groups;
  logic                 cell_fire_prev;

  always_ff @(posedge clk) begin
    if (load) begin
      cell_group <= group_idx;
    end
    if (load && has_lkp) begin
      lkp_group      <= group_idx;
      lkp_final      <= cur_final;
      lkp_batch_last <= cur_batch_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      row_groups     <= '0;
      cell_fire_prev <= 1'b0;
    end else begin
      cell_fire_prev <= cell_valid && cell_ready;
      if (cell_valid && cell_ready) begin
        row_groups <= cell_row_end ? '0 : row_groups + 1'b1;
      end
    end
  end

  // Handshakes
  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && !row_ready |=> row_valid && $stable(
      row_rec
  ));

  a_cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cell_valid && !cell_ready |=> cell_valid && $stable(
      cell_cells
  ) && $stable(
      cell_row_end
  ) && $stable(
      cell_mask
  ));

  a_lkp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && !lkp_ready |=> lkp_valid && $stable(
      lkp_lane_valid
  ) && $stable(
      lkp_idx
  ) && $stable(
      lkp_last
  ));

  // Groups 0 to 20 read the record in place
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !taken && group_idx != '0 |-> row_valid);

  a_take_group :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && row_ready |-> group_idx == GroupIdxW'(21));

  a_cell_mask :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid |-> cell_mask == '1);

  a_goldilocks_rate :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    field == FieldGoldilocks && cell_fire_prev |-> !(cell_valid && cell_ready));

  // Group order
  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) group_idx <= LastGroup);

  a_row_length :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cell_valid && cell_ready |-> (cell_row_end ? row_groups == LastGroup : row_groups < LastGroup));

  a_row_end :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cell_valid |-> cell_row_end == (cell_group == LastGroup));

  // Lookups
  a_lookup_sent :
  assert property (@(posedge clk) disable iff (!rst_n || stop) load && lookup_lanes(
      group_idx, cur_final
  ) != '0 |-> has_lkp);

  a_lookup_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid |-> lkp_lane_valid == lookup_lanes(
      lkp_group, lkp_final
  ));

  a_lookup_last :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid |-> lkp_last == (lkp_group == LastGroup && lkp_final && lkp_batch_last));

  a_lookup_index :
  assert property (@(posedge clk) disable iff (!rst_n || stop) lkp_valid |-> indices_in_range(
      lkp_idx
  ));

  // Batch stop and empty
  a_stop_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |=> !cell_valid && !lkp_valid && !taken && group_idx == '0);

  a_stop_takes :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> row_ready);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    empty |-> !cell_valid && !lkp_valid && !taken && group_idx == '0);

  // Rounds 0 to 15 carry no schedule words
  a_early_schedule :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && !row_rec.ctrl.final_row && row_rec.ctrl.round < 6'd16
      |-> row_rec.word[RecW2] == '0 && row_rec.word[RecW7] == '0 && row_rec.word[RecW15] == '0
        && row_rec.word[RecW16] == '0 && row_rec.carry[RecCwLo] == '0
        && row_rec.carry[RecCwHi] == '0);

endmodule

bind gw_decomp gw_decomp_chk u_gw_decomp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .stop          (cfg.stop),
    .field         (cfg.field),
    .row_valid     (row.valid),
    .row_ready     (row.ready),
    .row_rec       (row.rec),
    .cell_valid    (cells.valid),
    .cell_ready    (cells.ready),
    .cell_cells    (cells.cells),
    .cell_mask     (cells.mask),
    .cell_row_end  (cells.row_end),
    .lkp_valid     (lkp.valid),
    .lkp_ready     (lkp.ready),
    .lkp_lane_valid(lkp.lane_valid),
    .lkp_idx       (lkp.idx),
    .lkp_last      (lkp.last),
    .empty         (empty),
    .taken         (taken_q),
    .group_idx     (group_idx),
    .cur_final     (ctrl_q.final_row),
    .cur_batch_last(ctrl_q.batch_last),
    .load          (load),
    .has_lkp       (has_lkp)
);
