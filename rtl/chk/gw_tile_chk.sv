// Assertions on gw_tile: handshakes, batch stop, tile buffer ownership, the
// group and command counts of the column-major path, and the row command
// order and lookahead of the row-major path
module gw_tile_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic col_layout,
    input logic wide,
    input rows_t height,
    input rows_t real_rows,
    input logic [31:0] col_stride,
    input addr_t trace_base,

    input logic                    in_valid,
    input logic                    in_ready,
    input logic                    in_row_end,
    input logic                    out_valid,
    input logic                    out_ready,
    input group_t                  out_cells,
    input logic   [GroupCells-1:0] out_mask,
    input logic                    out_row_end,
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input addr_t                   cmd_addr,
    input logic   [          31:0] cmd_beats,
    input logic                    trace_done,
    input logic                    empty,

    // Row-major internals, and a row's last group waiting in the hold
    // register
    input logic [3:0] rows_ahead,
    input logic       held_row_end,
    input logic       drop,
    input logic       stage_full,

    // Column-major internals
    input logic [          1:0] full,
    input logic                 fill_take,
    input logic                 fill_write,
    input logic                 fill_buffer,
    input logic [GroupIdxW-1:0] fill_group,
    input logic                 read_on,
    input logic                 read_buffer,
    input logic [          1:0] tiles_ready,
    input logic [          1:0] tiles_commanded,
    input logic [          1:0] queue_pad,
    input logic                 queue_head
);

  localparam int unsigned Columns = RowCells;
  localparam longint unsigned TileRows = 16;
  localparam int unsigned TileRowLog = 4;
  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);

  logic                   cmd_take;
  logic                   out_take;
  logic                   done_prev;
  logic                   row_batch;
  int unsigned            cmd_column;
  addr_t                  prev_addr;
  logic            [31:0] phase_beats;
  longint unsigned        cmd_count;
  longint unsigned        cmd_total;
  longint unsigned        out_total;
  longint unsigned        phases;
  longint unsigned        tiles;
  longint unsigned        all_tiles;
  logic            [ 2:0] real_commanded;
  longint unsigned        out_rows;
  longint unsigned        head_rows;
  longint unsigned        tail_rows;
  longint unsigned        row_position;
  addr_t                  row_addr;

  assign cmd_take = cmd_valid && cmd_ready;
  assign out_take = out_valid && out_ready;

  // Model of the phase count: one phase a real tile, and one for every two
  // padding-only tiles
  always_comb begin
    tiles     = (longint'(real_rows) + TileRows - 1) >> TileRowLog;
    all_tiles = (longint'(height) + TileRows - 1) >> TileRowLog;
    phases    = tiles + (all_tiles - tiles + 1) / 2;
  end

  // Beats and commands since start
  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      cmd_column <= 0;
      cmd_count  <= 0;
      cmd_total  <= 0;
      out_total  <= 0;
      out_rows   <= 0;
      done_prev  <= 1'b0;
    end else begin
      done_prev <= trace_done;
      if (cmd_take) begin
        cmd_count  <= cmd_count + 1;
        cmd_total  <= cmd_total + longint'(cmd_beats);
        cmd_column <= cmd_column == Columns - 1 ? 0 : cmd_column + 1;
      end
      if (out_take) begin
        out_total <= out_total + (wide ? 2 : 1);
        out_rows  <= out_rows + longint'(out_row_end);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      prev_addr <= cmd_addr;
      if (cmd_column == 0) begin
        phase_beats <= cmd_beats;
      end
    end
  end

  // Model of the row-major command order: head padding rows at the top of
  // the trace, then the real rows from the base, then the tail padding rows
  always_comb begin
    tail_rows = longint'(height) - longint'(real_rows);
    if (tail_rows > longint'(TailPadRows)) begin
      tail_rows = longint'(TailPadRows);
    end
    head_rows = longint'(height) - longint'(real_rows) - tail_rows;
    row_position = cmd_count < head_rows ? longint'(real_rows) + tail_rows + cmd_count
                                         : cmd_count - head_rows;
    row_addr = trace_base + addr_t'(row_position * longint'(RowGroups) * (wide ? 64 : 32));
  end

  // Handshakes
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_addr
  ) && $stable(
      cmd_beats
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    out_valid && !out_ready |=> out_valid && $stable(
      out_cells
  ) && $stable(
      out_mask
  ) && $stable(
      out_row_end
  ));

  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd_addr[4:0] == '0 && cmd_beats != '0);

  a_out_mask :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_mask != '0);

  // Batch stop and empty
  a_stop_drops :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> in_ready);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stop && $past(
      stop
  ) |-> !out_valid && !cmd_valid && !fill_write && !read_on);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid && !cmd_valid);

  // Every command is taken before trace_done, and every beat it announces
  // has gone out once the unit is empty
  a_done_last :
  assert property (@(posedge clk) disable iff (!rst_n || stop) trace_done |-> !cmd_take);

  a_beats_balance :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    col_layout && trace_done && empty |-> out_total == cmd_total);

  // One command per column and phase, columns a stride apart
  a_cmd_stride :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    col_layout && cmd_take && cmd_column != 0
      |-> cmd_addr == prev_addr + addr_t'(col_stride) && cmd_beats == phase_beats);

  a_cmd_count :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    col_layout && trace_done && !done_prev |-> cmd_count == phases * Columns && cmd_column == 0);

  // One command per row in row-major layout
  a_row_cmd_count :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !col_layout && trace_done && !done_prev |-> cmd_count == longint'(height));

  a_row_cmd_addr :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !col_layout && cmd_take |-> cmd_addr == row_addr
                                && cmd_beats == (wide ? 2 : 1) * RowGroups);

  // The next batch's layout is in the configuration before its start, while
  // the counts still belong to the batch before, so the count check follows
  // the layout of the batch that started last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_batch <= 1'b0;
    end else if (start) begin
      row_batch <= !col_layout;
    end
  end

  // Rows raised ahead are exactly the commands raised less the rows sent or
  // waiting in the hold register, and a row goes out only once its command
  // is raised
  a_rows_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || stop || start)
    row_batch |-> longint'(rows_ahead)
                    == cmd_count + longint'(cmd_valid) - out_rows - longint'(held_row_end));

  a_row_commanded :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !col_layout && out_valid |-> rows_ahead != '0 || held_row_end);

  // No bank read starts while a group could still be dropped
  a_read_stage :
  assert property (@(posedge clk) disable iff (!rst_n) read_on |-> !stage_full);

  // Only a column group read behind a held group is ever dropped
  a_drop_col :
  assert property (@(posedge clk) disable iff (!rst_n || stop) drop |-> col_layout);

  // Buffer ownership: the fill writes only a free buffer and the drain reads
  // only a full one, so the one-port banks never see both in a cycle
  a_fill_owns :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !full[fill_buffer]);

  a_drain_owns :
  assert property (@(posedge clk) disable iff (!rst_n) read_on |-> full[read_buffer]);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fill_write && read_on && fill_buffer == read_buffer));

  // Filled tiles wait for their commands, and commanded real tiles for the
  // drain, in the two buffers between them. Padding-only tiles hold no
  // buffer.
  assign real_commanded = 3'(tiles_commanded != '0 && !queue_pad[queue_head])
                        + 3'(tiles_commanded == 2'd2 && !queue_pad[!queue_head]);

  a_tiles_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    3'(tiles_ready) + real_commanded <= 3'(full[0]) + 3'(full[1]));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tiles_commanded <= 2'd2);

  // Row groups
  a_row_groups :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    fill_take |-> in_row_end == (fill_group == LastGroup));

  a_fill_layout :
  assert property (@(posedge clk) disable iff (!rst_n || stop) fill_take |-> col_layout);

  a_in_take :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    col_layout && in_valid && in_ready |-> fill_take);

endmodule

bind gw_tile gw_tile_chk u_gw_tile_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (cfg.start),
    .stop           (cfg.stop),
    .col_layout     (cfg.layout == LayoutColMajor),
    .wide           (cfg.field == FieldGoldilocks),
    .height         (cfg.height),
    .real_rows      (cfg.real_rows),
    .col_stride     (cfg.col_stride),
    .trace_base     (cfg.trace_base),
    .in_valid       (rows_in.valid),
    .in_ready       (rows_in.ready),
    .in_row_end     (rows_in.row_end),
    .out_valid      (cells_out.valid),
    .out_ready      (cells_out.ready),
    .out_cells      (cells_out.cells),
    .out_mask       (cells_out.mask),
    .out_row_end    (cells_out.row_end),
    .cmd_valid      (cmd.cmd_valid),
    .cmd_ready      (cmd.cmd_ready),
    .cmd_addr       (cmd.cmd_addr),
    .cmd_beats      (cmd.cmd_beats),
    .trace_done     (trace_done),
    .empty          (empty),
    .rows_ahead     (rows_ahead),
    .held_row_end   (hold_valid && hold_row_end),
    .drop           (drop),
    .stage_full     (u_col.stage_full),
    .full           (u_col.full),
    .fill_take      (u_col.fill_take),
    .fill_write     (u_col.fill_write),
    .fill_buffer    (u_col.fill_buffer),
    .fill_group     (u_col.fill_group),
    .read_on        (u_col.read_on),
    .read_buffer    (u_col.read_buffer),
    .tiles_ready    (u_col.tiles_ready),
    .tiles_commanded(u_col.tiles_commanded),
    .queue_pad      (u_col.queue_pad),
    .queue_head     (u_col.queue_head)
);
