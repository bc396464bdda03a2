// Trace row sequencer in front of the encoder. In row-major layout the real
// rows pass straight through, and the padding rows are generated here: most of
// them go out first while the first message is still being read and hashed,
// and up to TailPadRows are held back until after the last real row so the
// end-of-batch count encoding runs behind them. Each range gets one write
// command, which gw_wdma cuts into bursts. Column-major batches go through the
// tile transposer in gw_tile_col, which shares the output skid.
module gw_tile
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst      cfg,
    gw_cell_if.dst     rows_in,
    gw_cell_if.src     cells_out,
    gw_wsrc_if.cmd_src cmd,

    output logic trace_done,
    output logic empty
);

  localparam int unsigned BeatBytesLog = $clog2(BeatBytes);
  localparam int unsigned TailRowW = $clog2(TailPadRows + 1);
  localparam int unsigned TailBeatsW = $clog2(2 * RowGroups * TailPadRows + 1);
  localparam int unsigned CellGroupW = $bits(group_t) + GroupCells + 1;

  typedef enum logic [2:0] {
    StIdle,
    StSize,
    StAddr,
    StLink,
    StHead,
    StReal,
    StTail,
    StDone
  } state_e;

  state_e                  state;

  // Batch geometry
  rows_t                   pad_rows;
  logic   [  TailRowW-1:0] tail_rows;
  rows_t                   head_rows;
  rows_t                   beat_rows;
  logic   [          31:0] row_beats_step;
  logic   [          31:0] head_beats;
  logic   [          31:0] real_beats;
  logic   [TailBeatsW-1:0] tail_beats;
  logic                    wide_cells;

  // Emission counters
  rows_t                   row_count;
  rows_t                   row_next;
  rows_t                   range_rows;
  logic                    range_empty;
  logic   [ GroupIdxW-1:0] group_count;
  logic                    last_group;
  logic                    last_row;

  // Command queue position: head, real, tail
  logic   [           1:0] cmd_index;
  logic                    cmd_pending;
  logic                    cmd_advance;

  // Row-major commands
  logic                    row_cmd_valid;
  logic   [          31:0] row_cmd_beats;

  // Column-major path
  logic                    col_in_ready;
  logic                    col_out_valid;
  group_t                  col_out_cells;
  logic   [GroupCells-1:0] col_out_mask;
  logic                    col_out_row_end;
  logic                    col_cmd_valid;
  logic                    col_addr_load;
  logic                    col_addr_chain;
  logic   [          31:0] col_addr_step;
  logic   [          31:0] col_cmd_beats;
  logic                    col_trace_done;
  logic                    col_empty;
  logic                    row_trace_done;

  // Command address, shared by both layouts
  addr_t                   cmd_addr;
  addr_t                   addr_base;
  addr_t                   addr_step;
  logic                    addr_load;
  logic                    addr_chain;

  // Output skid
  logic                    skid_in_valid;
  logic                    skid_in_ready;
  group_t                  skid_in_cells;
  logic   [GroupCells-1:0] skid_in_mask;
  logic                    skid_in_row_end;
  logic                    take_real;
  logic                    take_col;

  function automatic logic [31:0] row_beats(input rows_t rows, input logic wide);
    logic [31:0] beats;
    // 49 beats per row: 32 + 16 + 1
    beats = ({9'd0, rows} << 5) + ({9'd0, rows} << 4) + {9'd0, rows};
    return wide ? (beats << 1) : beats;
  endfunction

  assign last_group = group_count == GroupIdxW'(RowGroups - 1);

  // Row count of the range being sent
  always_comb begin
    case (state)
      StHead:  range_rows = head_rows;
      StTail:  range_rows = rows_t'(tail_rows);
      default: range_rows = cfg.real_rows;
    endcase
  end

  assign range_empty = range_rows == '0;
  assign row_next    = row_count + 1'b1;
  assign last_row    = row_next == range_rows;

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      state          <= StIdle;
      row_count      <= '0;
      group_count    <= '0;
      row_trace_done <= 1'b0;
      cmd_pending    <= 1'b0;
      cmd_index      <= '0;
    end else begin
      if (cfg.start) begin
        row_trace_done <= 1'b0;
      end

      case (state)
        StIdle: begin
          if (cfg.start && cfg.layout == LayoutRowMajor) begin
            state <= StSize;
          end
        end

        StSize: begin
          state <= StAddr;
        end

        StAddr: begin
          state <= StLink;
        end

        StLink: begin
          state       <= StHead;
          cmd_pending <= 1'b1;
          cmd_index   <= '0;
        end

        StHead, StReal, StTail: begin
          if (range_empty || (skid_in_valid && skid_in_ready && last_group && last_row)) begin
            state <= state == StHead ? StReal : (state == StReal ? StTail : StDone);
          end
          if (skid_in_valid && skid_in_ready) begin
            group_count <= last_group ? '0 : group_count + 1'b1;
            if (last_group) begin
              row_count <= last_row ? '0 : row_next;
            end
          end
        end

        StDone: begin
          if (!cmd_pending) begin
            row_trace_done <= 1'b1;
            state          <= StIdle;
          end
        end

        default: state <= StIdle;
      endcase

      // Three commands in order; an empty range is skipped
      if (cmd_advance) begin
        if (cmd_index == 2'd2) begin
          cmd_pending <= 1'b0;
        end
        cmd_index <= cmd_index + 1'b1;
      end
    end
  end

  // Geometry, one subtract or one shift-add sum per stage. A row is a whole
  // number of beats, so the byte offsets are the beat counts shifted, and
  // one beat product serves the real and the head rows in turn.
  assign beat_rows = state == StSize ? cfg.real_rows : head_rows;

  // The batch fields hold still from start on, so the registers that depend
  // only on them load every cycle and need no enable.
  always_ff @(posedge clk) begin
    pad_rows   <= cfg.height - cfg.real_rows;
    wide_cells <= cfg.field == FieldGoldilocks;
    tail_rows  <= pad_rows > rows_t'(TailPadRows) ? TailRowW'(TailPadRows)
                                                  : pad_rows[TailRowW-1:0];
    head_rows  <= pad_rows > rows_t'(TailPadRows) ? pad_rows - rows_t'(TailPadRows) : '0;
    if (state == StSize) begin
      real_beats <= row_beats(beat_rows, wide_cells);
    end
    if (state == StAddr) begin
      head_beats <= row_beats(beat_rows, wide_cells);
      tail_beats <= TailBeatsW'(row_beats(rows_t'(tail_rows), wide_cells));
    end
  end

  // Command address. One register holds the address of the pending command
  // in either layout, and one adder makes every address. In row-major layout
  // these are the tail start (trace base plus the real rows), the head start
  // (tail start plus the tail rows), then the trace base and the tail start
  // again. Column-major steps come from gw_tile_col.
  assign cmd_advance    = cmd_pending && (cmd.cmd_ready || !row_cmd_valid);
  assign row_beats_step = state == StLink ? 32'(tail_beats) : real_beats;

  always_comb begin
    if (cfg.layout == LayoutColMajor) begin
      addr_load  = col_addr_load;
      addr_chain = col_addr_chain;
      addr_step  = addr_t'(col_addr_step);
    end else begin
      addr_load  = state == StAddr || state == StLink || cmd_advance;
      addr_chain = state == StLink;
      addr_step  = addr_t'(row_beats_step) << BeatBytesLog;
    end
  end

  assign addr_base = addr_chain ? cmd_addr : cfg.trace_base;

  always_ff @(posedge clk) begin
    if (addr_load) begin
      cmd_addr <= cmd_advance && cmd_index == 2'd0 ? cfg.trace_base : addr_base + addr_step;
    end
  end

  // Commands
  always_comb begin
    row_cmd_valid = 1'b0;
    row_cmd_beats = real_beats;
    if (cmd_pending) begin
      case (cmd_index)
        2'd0: begin
          row_cmd_valid = head_beats != '0;
          row_cmd_beats = head_beats;
        end
        2'd1: begin
          row_cmd_valid = real_beats != '0;
        end
        default: begin
          row_cmd_valid = tail_beats != '0;
          row_cmd_beats = 32'(tail_beats);
        end
      endcase
    end
  end

  assign cmd.cmd_valid = row_cmd_valid || col_cmd_valid;
  assign cmd.cmd_addr  = cmd_addr;
  assign cmd.cmd_beats = cfg.layout == LayoutColMajor ? col_cmd_beats : row_cmd_beats;

  // Groups: real rows from gw_decomp, zero rows generated here, or the tile
  // transposer in column-major layout. The zero rows come out of the AND-OR
  // select with neither source enabled.
  assign take_real = state == StReal;
  assign take_col  = cfg.layout == LayoutColMajor && !take_real;

  assign skid_in_cells = (col_out_cells & {$bits(group_t){take_col}})
                       | (rows_in.cells & {$bits(group_t){take_real}});

  always_comb begin
    skid_in_valid   = 1'b0;
    skid_in_mask    = '1;
    skid_in_row_end = last_group;
    rows_in.ready   = cfg.stop || col_in_ready;
    if (take_col) begin
      skid_in_valid   = col_out_valid;
      skid_in_mask    = col_out_mask;
      skid_in_row_end = col_out_row_end;
    end
    case (state)
      StHead, StTail: skid_in_valid = !range_empty;
      StReal: begin
        skid_in_valid   = rows_in.valid && !range_empty;
        skid_in_mask    = rows_in.mask;
        skid_in_row_end = rows_in.row_end;
        rows_in.ready   = cfg.stop || (skid_in_ready && !range_empty);
      end
      default: ;
    endcase
  end

  gw_tile_col u_col (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .in_valid   (rows_in.valid),
      .in_cells   (rows_in.cells),
      .in_ready   (col_in_ready),
      .out_valid  (col_out_valid),
      .out_cells  (col_out_cells),
      .out_mask   (col_out_mask),
      .out_row_end(col_out_row_end),
      .out_ready  (skid_in_ready),
      .cmd_valid  (col_cmd_valid),
      .cmd_ready  (cmd.cmd_ready),
      .cmd_beats  (col_cmd_beats),
      .addr_load  (col_addr_load),
      .addr_chain (col_addr_chain),
      .addr_step  (col_addr_step),
      .trace_done (col_trace_done),
      .empty      (col_empty)
  );

  gw_skid #(
      .Width(CellGroupW)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cfg.stop),
      .in_valid (skid_in_valid && !cfg.stop),
      .in_ready (skid_in_ready),
      .in_data  ({skid_in_cells, skid_in_mask, skid_in_row_end}),
      .out_valid(cells_out.valid),
      .out_ready(cells_out.ready),
      .out_data ({cells_out.cells, cells_out.mask, cells_out.row_end})
  );

  assign trace_done = row_trace_done || col_trace_done;
  assign empty = state == StIdle && !cells_out.valid && !cmd_pending && col_empty;

endmodule
