// Column-major path of gw_tile. One 16-row tile buffer fills from gw_decomp
// while the other drains column by column, and each column of a tile goes out
// as one write command. A bank word is a whole row group and row r goes to
// bank r mod 8, so a group is one write and a column segment of up to 8 rows
// reads every bank at one address, lane j from bank j. The group leaves
// straight from the bank words into gw_tile's output stage, and the bank
// pins follow our own flops only. When that stage is full and cannot pass
// the group on, the group is dropped and the drain steps back to read it
// again. The tiles past the last real tile hold only padding rows and go out
// first, two at a time and without buffer reads, while the first real tiles
// fill.
module gw_tile_col
  import gw_pkg::*;
#(
    parameter int unsigned StepW = 29
) (
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst cfg,

    // Rows from gw_decomp, counted down in gw_tile: the last, and one of the
    // last four
    input  logic   in_valid,
    input  group_t in_cells,
    output logic   in_ready,
    output logic   row_filled,
    input  logic   last_row,
    input  logic   few_rows,

    // Groups to the output stage in gw_tile, which tells us when it is
    // full, when it drops the group on offer and when a tile's last group
    // has left
    output logic                    out_valid,
    output group_t                  out_cells,
    output logic   [GroupCells-1:0] out_mask,
    output logic                    out_row_end,
    output logic                    out_tile_end,
    input  logic                    hold_full,
    input  logic                    drop,
    input  logic                    tile_sent,

    // Write commands, and address steps for the adder in gw_tile
    output logic             cmd_valid,
    input  logic             cmd_ready,
    output logic [     31:0] cmd_beats,
    output logic             addr_load,
    output logic             addr_chain,
    output logic [StepW-1:0] addr_step,

    output logic trace_done,
    output logic empty
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned Buffers = 2;
  localparam int unsigned Banks = GroupCells;
  localparam int unsigned BankSelW = $clog2(Banks);
  localparam int unsigned HalfCells = GroupCells / 2;
  localparam int unsigned TileRows = 16;
  localparam int unsigned TileRowW = $clog2(TileRows);
  localparam int unsigned TileCountW = HeightW - TileRowW;
  localparam int unsigned ColumnW = $clog2(RowCells);
  localparam int unsigned BankAddrW = 1 + GroupIdxW;
  localparam int unsigned ChunkRowW = TileRowW + 2;
  localparam int unsigned UnitW = 4;
  localparam int unsigned Queue = 2;
  localparam int unsigned NarrowRows = 8;
  localparam int unsigned WideRows = 4;
  localparam int unsigned CellSources = Buffers * GroupCells;

  localparam logic [ColumnW-1:0] LastColumn = ColumnW'(RowCells - 1);
  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam logic [TileRowW-1:0] LastTileRow = TileRowW'(TileRows - 1);
  localparam logic [ChunkRowW-1:0] FullTile = ChunkRowW'(TileRows);
  localparam logic [ChunkRowW-1:0] FullChunk = ChunkRowW'(2 * TileRows);

  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [UnitW-1:0] units_t;
  typedef logic [ChunkRowW-1:0] chunk_rows_t;

  typedef enum logic [2:0] {
    ColIdle,
    ColSize,
    ColSpan,
    ColLaunch,
    ColRun
  } col_state_e;

  col_state_e                    state;
  logic                          launch;

  // Batch geometry
  logic                          wide;
  logic                          has_tiles;
  logic        [ TileCountW-1:0] real_tiles;
  logic        [ TileCountW-1:0] all_tiles;
  logic                          has_pad;
  logic        [     TileRowW:0] last_real;

  // Buffer ownership
  logic        [    Buffers-1:0] full;
  logic        [    Buffers-1:0] holds_last;
  logic                          release_next;

  // Fill
  logic                          fill_busy;
  logic                          fill_buffer;
  logic        [   TileRowW-1:0] fill_row;
  logic        [  GroupIdxW-1:0] fill_group;
  logic                          fill_take;
  logic                          fill_write;
  logic                          fill_tile_end;
  bank_addr_t                    write_addr;
  logic                          fill_copy;

  // Commands
  logic                          cmd_busy;
  logic                          cmd_pad;
  logic                          cmd_buffer;
  logic                          cmd_short;
  logic        [ TileCountW-1:0] next_tile;
  logic                          chunk_last;
  logic                          cmd_last;
  logic                          tile_ready;
  logic        [    ColumnW-1:0] cmd_column;
  logic        [ TileCountW-1:0] cmd_tile;
  logic        [            1:0] tiles_ready;
  logic        [            1:0] tiles_commanded;
  logic                          tile_taken;
  logic                          cmd_take;
  units_t                        column_beats;
  logic        [      StepW-1:0] stride_beats;
  logic        [      StepW-1:0] tile_offset;

  // Flags of the commanded tiles the drain has not started
  logic        [      Queue-1:0] queue_pad;
  logic        [      Queue-1:0] queue_short;
  logic                          queue_head;
  logic                          queue_tail;

  // Drain sequencer
  logic                          drain_busy;
  logic                          drain_on;
  logic                          drain_pad;
  logic                          drain_buffer;
  logic                          drain_short;
  chunk_rows_t                   drain_rows;
  chunk_rows_t                   cmd_rows;
  chunk_rows_t                   last_rows;
  chunk_rows_t                   last_chunk;
  logic                          drain_last;
  logic                          drain_second;
  logic        [    ColumnW-1:0] drain_column;
  units_t                        drain_unit;
  units_t                        unit_next;
  logic                          drain_start;
  logic                          unit_last;
  chunk_rows_t                   unit_row;
  logic        [     TileRowW:0] tile_real;
  logic        [ GroupCells-1:0] unit_mask;
  logic        [ GroupCells-1:0] unit_real;
  logic                          unit_source;
  logic        [ GroupCells-1:0] place_mask;
  logic        [ GroupCells-1:0] place_keep;
  logic        [ GroupCells-1:0] place_cross;
  logic        [            1:0] write_half;
  bank_addr_t                    drain_addr;
  logic                          issue;
  logic                          stage_full;

  // Drain state before the last group started, to step back to
  logic                          back_on;
  logic                          back_busy;
  logic                          back_buffer;
  logic        [    ColumnW-1:0] back_column;
  units_t                        back_unit;

  // Group in flight, with the read of each bank half
  logic                          unit_valid;
  logic                          unit_final;
  logic                          unit_row_end;
  logic                          unit_tile_end;
  bank_addr_t                    half_addr       [      2];
  logic        [            1:0] half_cell;
  logic        [CellSources-1:0] half_pick       [      2];
  logic        [ GroupCells-1:0] lane_mask;
  logic        [ GroupCells-1:0] lane_keep;
  logic        [ GroupCells-1:0] lane_cross;

  // Bank reads
  logic                          read_on;
  logic                          read_buffer;
  bank_addr_t                    read_addr       [      2];
  logic        [            1:0] read_cell;
  group_t                        bank_rdata      [Buffers] [Banks];
  group_t                        lanes;

  assign launch = state == ColLaunch;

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
          if (!fill_busy && !drain_busy && !cmd_busy && !unit_valid && !hold_full) begin
            state <= ColIdle;
          end
        end
        default:   state <= ColIdle;
      endcase
    end
  end

  // Geometry. The batch fields hold still from start on, so these registers
  // load every cycle, and they have settled by launch.
  always_ff @(posedge clk) begin
    wide <= cfg.field == FieldGoldilocks;
    has_tiles <= cfg.real_rows != '0;
    real_tiles <= TileCountW'(cfg.real_rows >> TileRowW)
                + TileCountW'(cfg.real_rows[TileRowW-1:0] != '0);
    all_tiles <= TileCountW'(cfg.height >> TileRowW) + TileCountW'(cfg.height[TileRowW-1:0] != '0);
    has_pad <= all_tiles != real_tiles;
    last_real  <= cfg.real_rows[TileRowW-1:0] == '0 ? (TileRowW + 1)'(TileRows)
                                                     : {1'b0, cfg.real_rows[TileRowW-1:0]};
    last_rows <= cfg.height[TileRowW-1:0] == '0 ? FullTile : ChunkRowW'(cfg.height[TileRowW-1:0]);
    last_chunk <= all_tiles[0] == real_tiles[0] ? last_rows + FullTile : last_rows;
  end

  // Rows of a chunk. The last chunk of the padding holds two tiles when the
  // padding has an even tile count.
  function automatic chunk_rows_t rows_of(input logic pad, input logic short,
                                          input chunk_rows_t last_pad,
                                          input chunk_rows_t last_tile);
    if (short) begin
      return pad ? last_pad : last_tile;
    end
    return pad ? FullChunk : FullTile;
  endfunction

  // Beats in one column of rows
  function automatic units_t column_units(input chunk_rows_t rows, input logic wide_cells);
    return wide_cells ? units_t'((rows + ChunkRowW'(WideRows - 1)) >> 2)
                      : units_t'((rows + ChunkRowW'(NarrowRows - 1)) >> 3);
  endfunction

  // Fill: row r goes to bank r mod 8 of the fill buffer, at the row half
  // and the group
  assign write_addr = {fill_row[TileRowW-1], fill_group};

  // In Goldilocks each of the last four real rows that sits in the lower
  // bank half is also written to the upper half, into the slot of row r + 4,
  // which is never a real row. A short last tile reads that copy when the
  // two units of a group would both need the lower banks.
  assign fill_copy = wide && few_rows && !fill_row[BankSelW-1];

  assign in_ready = fill_busy && !full[fill_buffer];
  assign fill_take = in_valid && in_ready;
  assign fill_write = fill_take;
  assign row_filled = fill_take && fill_group == LastGroup;
  assign fill_tile_end = row_filled && (fill_row == LastTileRow || last_row);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      fill_busy   <= 1'b0;
      fill_buffer <= 1'b0;
      fill_row    <= '0;
      fill_group  <= '0;
      full        <= '0;
      holds_last  <= '0;
      release_next <= 1'b0;
    end else begin
      if (launch) begin
        fill_busy <= has_tiles;
      end

      if (fill_take) begin
        fill_group <= row_filled ? '0 : fill_group + 1'b1;
        if (row_filled) begin
          fill_row <= fill_tile_end ? '0 : fill_row + 1'b1;
        end
        if (fill_tile_end) begin
          full[fill_buffer]       <= 1'b1;
          holds_last[fill_buffer] <= last_row;
          fill_buffer             <= !fill_buffer;
          if (last_row) begin
            fill_busy <= 1'b0;
          end
        end
      end

      // Real tiles leave in fill order, so the buffers free in turn
      if (tile_sent) begin
        full[release_next] <= 1'b0;
        release_next       <= !release_next;
      end
    end
  end

  // Commands: the padding-only tiles first, two at a time so their bursts
  // are long enough to keep W busy, then each real tile once it is filled,
  // column by column. A tile drains only after its commands have started,
  // so the buffer a command reads its tile flag from still holds that tile
  // and the beats never run ahead of their commands. A chunk of tiles holds
  // 32 or 16 rows, except the last, which holds the rows up to the height.
  assign tile_ready = cmd_pad || tiles_ready != '0;
  assign tile_taken = cmd_busy && !cmd_valid && tile_ready && tiles_commanded != 2'(Queue);
  assign cmd_take   = cmd_valid && cmd_ready;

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

      tiles_ready <= tiles_ready + 2'(fill_tile_end) - 2'(tile_taken && !cmd_pad);
      tiles_commanded <= tiles_commanded + 2'(tile_taken) - 2'(drain_start);

      if (launch) begin
        cmd_busy <= has_pad || has_tiles;
        cmd_pad  <= has_pad;
        if (!has_pad && !has_tiles) begin
          trace_done <= 1'b1;
        end
      end

      if (tile_taken) begin
        cmd_valid <= 1'b1;
      end

      if (cmd_take) begin
        cmd_column <= cmd_column == LastColumn ? '0 : cmd_column + 1'b1;
        if (cmd_column == LastColumn) begin
          cmd_valid <= 1'b0;
          if (cmd_pad) begin
            cmd_pad <= !cmd_short;
          end else begin
            cmd_buffer <= !cmd_buffer;
          end
          if (cmd_pad ? cmd_short && !has_tiles : cmd_last) begin
            cmd_busy   <= 1'b0;
            trace_done <= 1'b1;
          end
        end
      end
    end
  end

  // Tile offsets. The padding-only tiles follow the real ones and go two
  // at a time.
  assign next_tile  = cmd_tile + (cmd_pad ? TileCountW'(2) : TileCountW'(1));
  assign chunk_last = next_tile >= all_tiles;

  always_ff @(posedge clk) begin
    if (launch) begin
      cmd_tile <= has_pad ? real_tiles : '0;
    end else if (cmd_take && cmd_column == LastColumn && cmd_pad && cmd_short) begin
      cmd_tile <= '0;
    end else if (tile_taken) begin
      cmd_tile  <= next_tile;
      cmd_short <= chunk_last;
      cmd_last  <= holds_last[cmd_buffer];
    end
  end

  // Command address: the next column is a stride on, and a tile starts at
  // the trace base plus its offset
  assign cmd_rows = rows_of(cmd_pad, cmd_short, last_chunk, last_rows);
  assign column_beats = column_units(cmd_rows, wide);

  assign addr_load = tile_taken || cmd_take;
  assign addr_chain = cmd_take;
  assign stride_beats = StepW'(cfg.col_stride >> BeatShift);
  assign tile_offset = wide ? StepW'(cmd_tile) << 2 : StepW'(cmd_tile) << 1;
  assign addr_step = cmd_take ? stride_beats : tile_offset;

  assign cmd_beats = 32'(column_beats);

  // Tile flags, in command order
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      queue_head <= 1'b0;
      queue_tail <= 1'b0;
    end else begin
      if (tile_taken) begin
        queue_tail <= !queue_tail;
      end
      if (drain_start) begin
        queue_head <= !queue_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_taken) begin
      queue_pad[queue_tail]   <= cmd_pad;
      queue_short[queue_tail] <= chunk_last;
    end
  end

  // Drain sequencer. A unit is the rows of one column that make one beat:
  // 8 rows, or 4 in Goldilocks, where two units make a group. Goldilocks
  // units pair across a column boundary when a column has an odd beat
  // count, which keeps every beat in command order.
  assign drain_rows = rows_of(drain_pad, drain_short, last_chunk, last_rows);
  assign unit_next = drain_unit + 1'b1;
  assign unit_last = unit_next == column_units(drain_rows, wide);
  assign unit_row = wide ? ChunkRowW'(drain_unit) << 2 : ChunkRowW'(drain_unit) << 3;
  assign tile_real = drain_last ? last_real : (TileRowW + 1)'(TileRows);

  // A group may be dropped only while the output stage is full, so we issue
  // nothing then, and no new tile starts under a group we may step back to.
  assign stage_full = hold_full && unit_valid;
  assign issue = drain_on && !stage_full;
  assign drain_start = drain_busy && !drain_on && !stage_full && tiles_commanded != '0
                    && (queue_pad[queue_head] || full[drain_buffer]);

  always_comb begin
    for (int j = 0; j < GroupCells; j++) begin
      chunk_rows_t row;
      row          = unit_row + ChunkRowW'(j);
      unit_mask[j] = row < drain_rows;
      unit_real[j] = !drain_pad && row < ChunkRowW'(tile_real);
    end
  end

  // Where a unit is read and where it goes. A narrow unit fills the group.
  // A Goldilocks unit reads the bank half of its first row mod 8 and goes to
  // the lower half of the group, or to the upper half as the second unit,
  // crossing over when the two differ. The two units of a group are read
  // together. When both would read the lower banks, which happens only for
  // a unit that ends its column in a short last tile, the first unit reads
  // the copy of its rows that the fill left in the upper banks.
  always_comb begin
    unit_source = unit_row[BankSelW-1];
    if (!drain_second && !unit_row[BankSelW-1] && unit_last) begin
      unit_source = 1'b1;
    end
    place_mask  = unit_mask;
    place_keep  = unit_real;
    place_cross = '0;
    if (wide) begin
      place_mask = drain_second ? unit_mask << HalfCells : unit_mask;
      if (unit_source == drain_second) begin
        place_keep = drain_second ? unit_real << HalfCells : unit_real;
      end else begin
        place_keep  = '0;
        place_cross = drain_second ? unit_real << HalfCells : unit_real;
      end
    end
    for (int h = 0; h < 2; h++) begin
      write_half[h] = issue && (!wide || unit_source == 1'(h));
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
      drain_unit   <= '0;
    end else begin
      if (launch) begin
        drain_busy <= has_pad || has_tiles;
      end

      if (drain_start) begin
        drain_on  <= 1'b1;
        drain_pad <= queue_pad[queue_head];
      end

      if (drop) begin
        drain_on     <= back_on;
        drain_busy   <= back_busy;
        drain_buffer <= back_buffer;
        drain_second <= 1'b0;
        drain_column <= back_column;
        drain_unit   <= back_unit;
      end else if (issue) begin
        drain_second <= wide && !drain_second;
        drain_unit   <= unit_last ? '0 : unit_next;
        if (unit_last) begin
          drain_column <= drain_column == LastColumn ? '0 : drain_column + 1'b1;
          if (drain_column == LastColumn) begin
            drain_on <= 1'b0;
            if (!drain_pad) begin
              drain_buffer <= !drain_buffer;
            end
            if (drain_pad ? drain_short && !has_tiles : drain_last) begin
              drain_busy <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Step-back copy, taken as each group starts
  always_ff @(posedge clk) begin
    if (issue && !drain_second) begin
      back_on     <= drain_on;
      back_busy   <= drain_busy;
      back_buffer <= drain_buffer;
      back_column <= drain_column;
      back_unit   <= drain_unit;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_start) begin
      drain_short <= queue_short[queue_head];
      drain_last  <= !queue_pad[queue_head] && holds_last[drain_buffer];
    end
  end

  // Every bank holds a row of the unit at one address: row half and group
  assign drain_addr = {unit_row[TileRowW-1], drain_column[ColumnW-1:BankSelW]};

  // Group in flight. Its bank words arrive in the next cycle and are on
  // offer for that cycle only.
  assign unit_final = !wide || drain_second;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      unit_valid <= 1'b0;
    end else begin
      unit_valid <= issue && unit_final;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && unit_final) begin
      unit_row_end  <= unit_last;
      unit_tile_end <= unit_last && drain_column == LastColumn && !drain_pad;
    end
    for (int h = 0; h < 2; h++) begin
      if (write_half[h]) begin
        half_addr[h] <= drain_addr;
        half_cell[h] <= drain_column[BankSelW-1];
        for (int k = 0; k < CellSources; k++) begin
          half_pick[h][k] <= 4'(k) == {drain_buffer, drain_column[BankSelW-1:0]};
        end
      end
    end
    for (int j = 0; j < GroupCells; j++) begin
      if (issue && (!wide || (j >= HalfCells) == drain_second)) begin
        lane_mask[j] <= place_mask[j];
      end
    end
  end

  // The lane selects are clear while the path is idle, so its cells are
  // zero in row-major layout and gw_tile can OR them in
  always_ff @(posedge clk) begin
    for (int j = 0; j < GroupCells; j++) begin
      if (state == ColIdle) begin
        lane_keep[j]  <= 1'b0;
        lane_cross[j] <= 1'b0;
      end else if (issue && (!wide || (j >= HalfCells) == drain_second)) begin
        lane_keep[j]  <= place_keep[j];
        lane_cross[j] <= place_cross[j];
      end
    end
  end

  assign read_on = issue && unit_final && !drain_pad;
  assign read_buffer = drain_buffer;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      read_addr[h] = write_half[h] ? drain_addr : half_addr[h];
      read_cell[h] = write_half[h] ? drain_column[BankSelW-1] : half_cell[h];
    end
  end

  // Banks
  for (genvar x = 0; x < Buffers; x++) begin : g_buffer
    logic       fill_here;
    logic       read_here;
    bank_addr_t addr      [2];

    // A buffer that is filling is not read, so its banks all take the
    // write address
    assign fill_here = fill_take && fill_buffer == 1'(x);
    assign read_here = read_on && read_buffer == 1'(x);
    assign addr[0]   = fill_here ? write_addr : read_addr[0];
    assign addr[1]   = fill_here ? write_addr : read_addr[1];

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      localparam int unsigned Half = b / HalfCells;

      logic write;
      assign write = fill_here && (fill_row[BankSelW-1:0] == BankSelW'(b)
                                || fill_copy && fill_row[BankSelW-1:0] == BankSelW'(b - HalfCells));

      gw_tile_bank #(
          .BankAddrW(BankAddrW),
          .WordW    ($bits(group_t))
      ) u_bank (
          .clk    (clk),
          .ce_low (write || (read_here && !read_cell[Half])),
          .ce_high(write || (read_here && read_cell[Half])),
          .we     (write),
          .addr   (addr[Half]),
          .wdata  (in_cells),
          .rdata  (bank_rdata[x][b])
      );
    end
  end

  // Lane j is bank j's cell of the column, one of sixteen by buffer and
  // lane. The select is decoded at issue, and a flat AND-OR is smaller than
  // a tree of 2:1 multiplexers.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      lanes[b] = '0;
      for (int k = 0; k < CellSources; k++) begin
        lanes[b] |= bank_rdata[k/GroupCells][b][k%GroupCells] & {CellW{half_pick[b/HalfCells][k]}};
      end
    end
  end

  always_comb begin
    for (int j = 0; j < GroupCells; j++) begin
      out_cells[j] = (lanes[j] & {CellW{lane_keep[j]}})
                   | (lanes[j^HalfCells] & {CellW{lane_cross[j]}});
    end
  end

  assign out_valid    = unit_valid;
  assign out_mask     = lane_mask;
  assign out_row_end  = unit_row_end;
  assign out_tile_end = unit_tile_end;

  assign empty = state == ColIdle && !unit_valid;

endmodule
