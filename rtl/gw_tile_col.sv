// Column-major path of gw_tile. One 16-row tile buffer fills from gw_decomp
// while the other drains column by column, and each column of a tile goes out
// as one write command. We keep cell (r, c) in bank (c + r) mod 8 of its
// buffer, so a row group and an 8-row column segment each touch every bank
// once. The rows past the last real tile are all padding and go out first, one
// command per column, while the first tiles fill.
module gw_tile_col
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst cfg,

    // Rows from gw_decomp
    input  logic   in_valid,
    input  group_t in_cells,
    output logic   in_ready,

    // Groups to the output skid, whose ready is a register
    output logic                    out_valid,
    output group_t                  out_cells,
    output logic   [GroupCells-1:0] out_mask,
    output logic                    out_row_end,
    input  logic                    out_ready,

    // Write commands
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output logic  [31:0] cmd_beats,

    // Command address steps for the adder in gw_tile
    output logic         addr_load,
    output logic         addr_chain,
    output logic  [31:0] addr_step,

    output logic trace_done,
    output logic empty
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned Banks = GroupCells;
  localparam int unsigned BankSelW = $clog2(Banks);
  localparam int unsigned TileRows = 16;
  localparam int unsigned TileRowW = $clog2(TileRows);
  localparam int unsigned TileCountW = HeightW - TileRowW;
  localparam int unsigned ColumnW = $clog2(RowCells);
  localparam int unsigned PairW = ColumnW - BankSelW - 1;
  localparam int unsigned BankAddrW = PairW + TileRowW;
  localparam int unsigned WordW = 2 * CellW;
  localparam int unsigned NarrowRows = 8;
  localparam int unsigned WideRows = 4;
  localparam int unsigned PadBeatsW = HeightW - 2;
  localparam int unsigned NarrowTileLog = 6;
  localparam int unsigned WideTileLog = 7;
  localparam int unsigned GroupW = $bits(group_t);
  localparam int unsigned CellSources = 8;
  localparam int unsigned SourceW = $clog2(CellSources);

  localparam logic [ColumnW-1:0] LastColumn = ColumnW'(RowCells - 1);
  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam logic [PairW-1:0] LastPair = PairW'((RowGroups - 1) / 2);
  localparam logic [TileRowW-1:0] LastTileRow = TileRowW'(TileRows - 1);
  localparam logic [TileRowW:0] FullTile = (TileRowW + 1)'(TileRows);

  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [WordW-1:0] word_t;

  typedef enum logic [2:0] {
    ColIdle,
    ColSize,
    ColSpan,
    ColLaunch,
    ColRun
  } col_state_e;

  col_state_e                  state;

  // Batch geometry
  logic                        wide;
  logic                        has_tiles;
  logic       [     HeightW:0] pad_span;
  logic                        has_pad;
  logic       [ PadBeatsW-1:0] pad_beats;
  logic       [    TileRowW:0] last_rows;
  logic       [    TileRowW:0] last_real;
  logic       [           2:0] last_beats;
  logic       [           2:0] full_beats;
  logic       [    TileRowW:0] beat_rows;
  logic                        launch;

  // Buffer ownership
  logic       [   Buffers-1:0] full;
  logic       [   Buffers-1:0] holds_last;

  // Fill
  logic                        fill_busy;
  logic                        fill_buffer;
  logic       [  TileRowW-1:0] fill_row;
  logic       [ GroupIdxW-1:0] fill_group;
  logic       [TileCountW-1:0] fill_tiles;
  logic                        fill_take;
  logic                        fill_write;
  logic                        fill_row_last;
  logic                        fill_tile_last;
  bank_addr_t                  fill_addr;
  group_t                      rotated;
  group_t                      even_group;
  word_t                       fill_word       [  Banks];

  // Commands
  logic                        cmd_busy;
  logic                        cmd_pad;
  logic                        cmd_buffer;
  logic                        cmd_last;
  logic       [   ColumnW-1:0] cmd_column;
  logic       [           1:0] tiles_ready;
  logic       [           1:0] tiles_commanded;
  logic                        tile_taken;
  logic       [TileCountW-1:0] cmd_tile;
  logic       [TileCountW-1:0] tile_index;

  // Drain sequencer
  logic                        drain_busy;
  logic                        drain_on;
  logic                        drain_pad;
  logic                        drain_buffer;
  logic                        drain_last;
  logic                        drain_second;
  logic       [   ColumnW-1:0] drain_column;
  logic       [  TileRowW-1:0] drain_row;
  rows_t                       drain_left;
  rows_t                       drain_reload;
  logic       [    TileRowW:0] drain_real;
  logic                        drain_start;
  logic                        unit_last;
  logic       [GroupCells-1:0] unit_mask;
  logic       [GroupCells-1:0] unit_real;
  logic                        issue;
  logic                        blocked;
  logic                        release_buffer;

  // Unit in flight: its bank words arrive in the next cycle
  logic                        unit_valid;
  logic                        unit_final;
  logic                        unit_read;
  logic                        unit_buffer;
  logic                        unit_row_end;
  logic                        unit_tile_end;
  logic       [     PairW-1:0] unit_pair;
  logic       [  BankSelW-1:0] unit_lane;
  logic       [  TileRowW-1:0] unit_row;
  logic       [GroupCells-1:0] unit_lanes_mask;
  logic       [GroupCells-1:0] unit_lanes_real;

  // Bank reads
  logic                        read_on;
  logic                        read_buffer;
  logic       [     PairW-1:0] read_pair;
  logic       [  BankSelW-1:0] read_lane;
  logic       [  TileRowW-1:0] read_row;
  logic       [     Banks-1:0] read_ce;
  bank_addr_t                  read_addr       [  Banks];
  logic       [ 2*WordW-1:0]   bank_rdata      [Buffers] [Banks];
  logic       [CellSources-1:0] cell_pick;
  group_t                      bank_cell;
  group_t                      rotated_cells;
  logic       [  BankSelW-1:0] unit_rotation;
  group_t                      lanes;
  cell_t      [  WideRows-1:0] half_group;
  logic       [  WideRows-1:0] half_mask;

  assign beat_rows  = wide ? (TileRowW + 1)'(WideRows) : (TileRowW + 1)'(NarrowRows);
  assign full_beats = wide ? 3'd4 : 3'd2;
  assign last_beats = wide ? 3'((last_rows + 5'd3) >> 2) : 3'((last_rows + 5'd7) >> 3);
  assign launch     = state == ColLaunch;

  // Batch sequencing
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      state <= ColIdle;
    end else begin
      case (state)
        ColIdle: begin
          if (cfg.start && cfg.layout == LayoutColMajor) begin
            state <= ColSize;
          end
        end
        ColSize:   state <= ColSpan;
        ColSpan:   state <= ColLaunch;
        ColLaunch: state <= ColRun;
        ColRun: begin
          if (!fill_busy && !drain_busy && !cmd_busy && !unit_valid) begin
            state <= ColIdle;
          end
        end
        default:   state <= ColIdle;
      endcase
    end
  end

  // Geometry, one add or subtract per stage. The padding-only rows start at
  // the first tile boundary at or past the last real row. The batch fields
  // hold still from start on, so registers that depend only on them and on
  // pad_span load every cycle and need no enable.
  always_ff @(posedge clk) begin
    wide <= cfg.field == FieldGoldilocks;
    last_real <= cfg.real_rows[TileRowW-1:0] == '0 ? FullTile
                                                    : {1'b0, cfg.real_rows[TileRowW-1:0]};
    if (state == ColSize) begin
      pad_span  <= {1'b0, cfg.height} - {1'b0, fill_tiles, TileRowW'(0)};
      has_tiles <= fill_tiles != '0;
    end
    has_pad <= !pad_span[HeightW] && pad_span != '0;
    pad_beats <= wide ? PadBeatsW'((pad_span[HeightW-1:0] + rows_t'(WideRows - 1)) >> 2)
                      : PadBeatsW'((pad_span[HeightW-1:0] + rows_t'(NarrowRows - 1)) >> 3);
    // A short last tile holds H mod 16 rows, which is pad_span mod 16
    last_rows <= pad_span[HeightW] ? {1'b0, pad_span[TileRowW-1:0]} : FullTile;
  end

  // Lane rotations, one stage per select bit
  function automatic group_t rotate_up(input group_t group, input logic [BankSelW-1:0] amount);
    group_t result;
    result = group;
    for (int s = 0; s < BankSelW; s++) begin
      if (amount[s]) begin
        result = GroupW'({result, result} >> ((Banks - (1 << s)) * CellW));
      end
    end
    return result;
  endfunction

  function automatic group_t rotate_down(input group_t group, input logic [BankSelW-1:0] amount);
    group_t result;
    result = group;
    for (int s = 0; s < BankSelW; s++) begin
      if (amount[s]) begin
        result = GroupW'({result, result} >> ((1 << s) * CellW));
      end
    end
    return result;
  endfunction

  // Fill: lane l of a row group goes to bank (l + r) mod 8, and the even
  // group of each pair waits for the odd one because a bank word is written
  // whole. The 49th group has no partner. It is written alone into the upper
  // half, which saves a select on the write data, and the lower half of that
  // word is never read.
  assign rotated = rotate_up(in_cells, fill_row[BankSelW-1:0]);

  assign in_ready = fill_busy && !full[fill_buffer];
  assign fill_take = in_valid && in_ready;
  assign fill_write = fill_take && (fill_group[0] || fill_group == LastGroup);
  assign fill_addr = {fill_group[GroupIdxW-1:1], fill_row};
  assign fill_row_last = fill_group == LastGroup;
  assign fill_tile_last = fill_row_last && (fill_row == LastTileRow
                       || (fill_tiles == TileCountW'(1) && {1'b0, fill_row} == last_real - 1'b1));

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      fill_word[b] = {rotated[b], even_group[b]};
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take && !fill_group[0]) begin
      even_group <= rotated;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      fill_busy   <= 1'b0;
      fill_buffer <= 1'b0;
      fill_row    <= '0;
      fill_group  <= '0;
      fill_tiles  <= '0;
      full        <= '0;
      holds_last  <= '0;
    end else begin
      if (state == ColIdle && cfg.start) begin
        fill_tiles <= TileCountW'((cfg.real_rows + rows_t'(TileRows - 1)) >> TileRowW);
      end
      if (launch) begin
        fill_busy <= has_tiles;
      end

      if (fill_take) begin
        fill_group <= fill_row_last ? '0 : fill_group + 1'b1;
        if (fill_row_last) begin
          fill_row <= fill_tile_last ? '0 : fill_row + 1'b1;
        end
        if (fill_tile_last) begin
          full[fill_buffer]       <= 1'b1;
          holds_last[fill_buffer] <= fill_tiles == TileCountW'(1);
          fill_buffer             <= !fill_buffer;
          fill_tiles              <= fill_tiles - 1'b1;
          if (fill_tiles == TileCountW'(1)) begin
            fill_busy <= 1'b0;
          end
        end
      end

      if (release_buffer) begin
        full[unit_buffer] <= 1'b0;
      end
    end
  end

  // Commands: the padding-only rows of each column first, then each tile
  // once it is filled, column by column. A tile drains only after its
  // commands have started, so the buffer a command reads its tile flags from
  // still holds that tile and the beats never run ahead of their commands.
  assign tile_taken = cmd_busy && !cmd_valid && !cmd_pad && tiles_ready != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      cmd_busy        <= 1'b0;
      cmd_valid       <= 1'b0;
      cmd_pad         <= 1'b0;
      cmd_buffer      <= 1'b0;
      cmd_column      <= '0;
      tiles_ready     <= '0;
      tiles_commanded <= '0;
      trace_done      <= 1'b0;
    end else begin
      if (cfg.start) begin
        trace_done <= 1'b0;
      end

      tiles_ready <= tiles_ready + 2'(fill_take && fill_tile_last) - 2'(tile_taken);
      tiles_commanded <= tiles_commanded + 2'(tile_taken) - 2'(drain_start);

      if (launch) begin
        cmd_busy  <= has_pad || has_tiles;
        cmd_valid <= has_pad;
        cmd_pad   <= has_pad;
        if (!has_pad && !has_tiles) begin
          trace_done <= 1'b1;
        end
      end

      if (tile_taken) begin
        cmd_valid <= 1'b1;
      end

      if (cmd_valid && cmd_ready) begin
        cmd_column <= cmd_column == LastColumn ? '0 : cmd_column + 1'b1;
        if (cmd_column == LastColumn) begin
          cmd_valid <= 1'b0;
          cmd_pad   <= 1'b0;
          if (!cmd_pad) begin
            cmd_buffer <= !cmd_buffer;
          end
          if (cmd_pad ? !has_tiles : cmd_last) begin
            cmd_busy   <= 1'b0;
            trace_done <= 1'b1;
          end
        end
      end
    end
  end

  // Command address: the next column is a stride on, and a tile starts at
  // the trace base plus its offset. The padding-only rows start past the
  // last real tile.
  assign tile_index = state == ColSize ? fill_tiles : cmd_tile;
  assign addr_load  = state == ColSize || tile_taken || (cmd_valid && cmd_ready);
  assign addr_chain = cmd_valid;
  assign addr_step  = cmd_valid ? cfg.col_stride
                                : (wide ? 32'(tile_index) << WideTileLog
                                        : 32'(tile_index) << NarrowTileLog);

  always_ff @(posedge clk) begin
    if (state == ColSize) begin
      cmd_tile <= '0;
    end else if (tile_taken) begin
      cmd_tile <= cmd_tile + 1'b1;
      cmd_last <= holds_last[cmd_buffer];
    end
  end

  assign cmd_beats = cmd_pad ? 32'(pad_beats) : (cmd_last ? 32'(last_beats) : 32'(full_beats));

  // Drain sequencer. A unit is the rows of one column that make one beat:
  // 8 rows of 32-bit cells, or 4 rows of Goldilocks cells, two of which make
  // a group. Goldilocks units pair across a column boundary when a column has
  // an odd beat count, which keeps every beat in command order.
  assign blocked = unit_valid && unit_final && !out_ready;
  assign issue = drain_on && !blocked;
  assign release_buffer = unit_valid && !blocked && unit_tile_end;
  assign drain_start = drain_busy && !drain_on && !drain_pad && full[drain_buffer]
                    && tiles_commanded != '0;
  assign unit_last = drain_left <= rows_t'(beat_rows);
  assign drain_reload   = drain_pad ? pad_span[HeightW-1:0]
                                    : (drain_last ? rows_t'(last_rows) : rows_t'(TileRows));

  always_comb begin
    for (int j = 0; j < GroupCells; j++) begin
      unit_mask[j] = j < int'(beat_rows) && drain_left > rows_t'(j);
      unit_real[j] = j < int'(beat_rows) && ({1'b0, drain_row} + (TileRowW + 1)'(j)) < drain_real;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      drain_busy   <= 1'b0;
      drain_on     <= 1'b0;
      drain_pad    <= 1'b0;
      drain_buffer <= 1'b0;
      drain_second <= 1'b0;
      drain_column <= '0;
      drain_row    <= '0;
    end else begin
      if (launch) begin
        drain_busy <= has_pad || has_tiles;
        drain_on   <= has_pad;
        drain_pad  <= has_pad;
      end

      if (drain_start) begin
        drain_on <= 1'b1;
      end

      if (issue) begin
        drain_second <= wide && !drain_second;
        if (unit_last) begin
          drain_row    <= '0;
          drain_column <= drain_column == LastColumn ? '0 : drain_column + 1'b1;
          if (drain_column == LastColumn) begin
            drain_on  <= 1'b0;
            drain_pad <= 1'b0;
            if (!drain_pad) begin
              drain_buffer <= !drain_buffer;
            end
            if (drain_pad ? !has_tiles : drain_last) begin
              drain_busy <= 1'b0;
            end
          end
        end else begin
          drain_row <= drain_row + beat_rows[TileRowW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      drain_left <= pad_span[HeightW-1:0];
      drain_real <= '0;
    end else if (drain_start) begin
      drain_last <= holds_last[drain_buffer];
      drain_left <= holds_last[drain_buffer] ? rows_t'(last_rows) : rows_t'(TileRows);
      drain_real <= holds_last[drain_buffer] ? last_real : FullTile;
    end else if (issue) begin
      drain_left <= unit_last ? drain_reload : drain_left - rows_t'(beat_rows);
    end
  end

  // Unit in flight. A final unit that the skid cannot take is read again.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      unit_valid <= 1'b0;
    end else if (!blocked) begin
      unit_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      unit_final      <= !wide || drain_second;
      unit_read       <= !drain_pad;
      unit_buffer     <= drain_buffer;
      unit_row_end    <= unit_last;
      unit_tile_end   <= unit_last && drain_column == LastColumn && !drain_pad;
      unit_pair       <= drain_column[ColumnW-1:BankSelW+1];
      unit_lane       <= drain_column[BankSelW-1:0];
      for (int k = 0; k < CellSources; k++) begin
        cell_pick[k] <= SourceW'(k) == {drain_buffer, drain_column[ColumnW-1],
                                        drain_column[BankSelW]
                                        || drain_column[ColumnW-1:BankSelW+1] == LastPair};
      end
      unit_row        <= drain_row;
      // The second Goldilocks unit of a group is turned four lanes further,
      // so its rows land in the upper half where the group needs them.
      unit_rotation <= drain_column[BankSelW-1:0] + drain_row[BankSelW-1:0]
                     + {wide && drain_second, 2'b00};
      unit_lanes_mask <= wide && drain_second ? unit_mask << WideRows : unit_mask;
      unit_lanes_real <= drain_pad ? '0 : (wide && drain_second ? unit_real << WideRows : unit_real);
    end
  end

  // Bank addresses: row r0 + ((b - c - r0) mod 8) of the unit is in bank b
  assign read_on = blocked ? unit_read : issue && !drain_pad;
  assign read_buffer = blocked ? unit_buffer : drain_buffer;
  assign read_pair   = blocked ? unit_pair : drain_column[ColumnW-1:BankSelW+1];
  assign read_lane   = blocked ? unit_lane : drain_column[BankSelW-1:0];
  assign read_row = blocked ? unit_row : drain_row;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [BankSelW-1:0] offset;
      offset = BankSelW'(b) - read_lane - read_row[BankSelW-1:0];
      read_ce[b] = read_on && (!wide || !offset[BankSelW-1]);
      read_addr[b] = {read_pair, read_row + TileRowW'(offset)};
    end
  end

  // Banks
  for (genvar x = 0; x < Buffers; x++) begin : g_buffer
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic write;
      assign write = fill_write && fill_buffer == 1'(x);

      gw_tile_bank #(
          .BankAddrW(BankAddrW),
          .WordW    (WordW)
      ) u_bank (
          .clk  (clk),
          .ce   (write || (read_ce[b] && read_buffer == 1'(x))),
          .we   (write),
          .addr (write ? fill_addr : read_addr[b]),
          .wdata(fill_word[b]),
          .rdata(bank_rdata[x][b])
      );
    end
  end

  // Each bank cell is one of eight: buffer, macro (top pair bit) and half
  // of the word (column bit 3, or the upper half in the last pair). The
  // select is decoded at issue, and a flat AND-OR is smaller than a tree of
  // 2:1 multiplexers.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_cell[b] = '0;
      for (int k = 0; k < CellSources; k++) begin
        bank_cell[b] |= bank_rdata[k/4][b][(k%4)*CellW+:CellW] & {CellW{cell_pick[k]}};
      end
    end
  end

  // Unit lanes: lane j is row r0 + j, found in bank (c + r0 + j) mod 8
  assign rotated_cells = rotate_down(bank_cell, unit_rotation);

  always_comb begin
    for (int j = 0; j < GroupCells; j++) begin
      lanes[j] = rotated_cells[j] & {CellW{unit_lanes_real[j]}};
    end
  end

  // Goldilocks: the first unit of a group waits in the lower half
  always_ff @(posedge clk) begin
    if (unit_valid && !unit_final) begin
      half_group <= lanes[WideRows-1:0];
      half_mask  <= unit_lanes_mask[WideRows-1:0];
    end
  end

  assign out_valid   = unit_valid && unit_final;
  assign out_row_end = unit_row_end;

  assign out_cells = {lanes[GroupCells-1:WideRows], wide ? half_group : lanes[WideRows-1:0]};
  assign out_mask  = {unit_lanes_mask[GroupCells-1:WideRows],
                      wide ? half_mask : unit_lanes_mask[WideRows-1:0]};

  assign empty = state == ColIdle && !unit_valid;

endmodule
