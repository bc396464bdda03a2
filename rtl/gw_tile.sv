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

  localparam int unsigned RowBytesLog = 5;
  localparam int unsigned CellGroupW = $bits(group_t) + GroupCells + 1;

  typedef enum logic [2:0] {
    StIdle,
    StSize,
    StAddr,
    StHead,
    StReal,
    StTail,
    StDone
  } state_e;

  state_e                  state;

  // Batch geometry
  rows_t                   pad_rows;
  rows_t                   tail_rows;
  rows_t                   head_rows;
  logic   [          31:0] head_beats;
  logic   [          31:0] real_beats;
  logic   [          31:0] tail_beats;
  addr_t                   head_addr;
  addr_t                   tail_addr;
  logic                    wide_cells;

  // Emission counters
  rows_t                   row_count;
  logic   [ GroupIdxW-1:0] group_count;
  logic                    last_group;
  logic                    last_row;

  // Command queue position: head, real, tail
  logic   [           1:0] cmd_index;
  logic                    cmd_pending;

  // Row-major commands
  logic                    row_cmd_valid;
  addr_t                   row_cmd_addr;
  logic   [          31:0] row_cmd_beats;

  // Column-major path
  logic                    col_in_ready;
  logic                    col_out_valid;
  group_t                  col_out_cells;
  logic   [GroupCells-1:0] col_out_mask;
  logic                    col_out_row_end;
  logic                    col_cmd_valid;
  addr_t                   col_cmd_addr;
  logic   [          31:0] col_cmd_beats;
  logic                    col_trace_done;
  logic                    col_empty;
  logic                    row_trace_done;

  // Output skid
  logic                    skid_in_valid;
  logic                    skid_in_ready;
  group_t                  skid_in_cells;
  logic   [GroupCells-1:0] skid_in_mask;
  logic                    skid_in_row_end;

  function automatic logic [31:0] row_beats(input rows_t rows, input logic wide);
    logic [31:0] beats;
    // 49 beats per row: 32 + 16 + 1
    beats = ({9'd0, rows} << 5) + ({9'd0, rows} << 4) + {9'd0, rows};
    return wide ? (beats << 1) : beats;
  endfunction

  function automatic addr_t row_offset(input rows_t rows, input logic wide);
    addr_t offset;
    // 1568 bytes per row of 32-bit cells: 1024 + 512 + 32
    offset = ({25'd0, rows} << 10) + ({25'd0, rows} << 9) + ({25'd0, rows} << RowBytesLog);
    return wide ? (offset << 1) : offset;
  endfunction

  assign last_group = group_count == GroupIdxW'(RowGroups - 1);

  always_comb begin
    case (state)
      StHead:  last_row = row_count == head_rows - 1'b1;
      StReal:  last_row = row_count == cfg.real_rows - 1'b1;
      StTail:  last_row = row_count == tail_rows - 1'b1;
      default: last_row = 1'b0;
    endcase
  end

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
          state       <= StHead;
          cmd_pending <= 1'b1;
          cmd_index   <= '0;
        end

        StHead, StReal, StTail: begin
          if (state == StHead && head_rows == '0) begin
            state <= StReal;
          end else if (state == StReal && cfg.real_rows == '0) begin
            state <= StTail;
          end else if (state == StTail && tail_rows == '0) begin
            state <= StDone;
          end else if (skid_in_valid && skid_in_ready) begin
            group_count <= last_group ? '0 : group_count + 1'b1;
            if (last_group) begin
              row_count <= last_row ? '0 : row_count + 1'b1;
              if (last_row) begin
                state <= state == StHead ? StReal : (state == StReal ? StTail : StDone);
              end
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
      if (cmd_pending && (cmd.cmd_ready || !row_cmd_valid)) begin
        if (cmd_index == 2'd2) begin
          cmd_pending <= 1'b0;
        end
        cmd_index <= cmd_index + 1'b1;
      end
    end
  end

  // Geometry, two stages after start, each one subtract or one shift-add sum
  always_ff @(posedge clk) begin
    if (state == StIdle && cfg.start) begin
      pad_rows   <= cfg.height - cfg.real_rows;
      wide_cells <= cfg.field == FieldGoldilocks;
    end
    if (state == StSize) begin
      tail_rows  <= pad_rows > rows_t'(TailPadRows) ? rows_t'(TailPadRows) : pad_rows;
      head_rows  <= pad_rows > rows_t'(TailPadRows) ? pad_rows - rows_t'(TailPadRows) : '0;
      real_beats <= row_beats(cfg.real_rows, wide_cells);
      tail_addr  <= row_offset(cfg.real_rows, wide_cells);
    end
    if (state == StAddr) begin
      head_beats <= row_beats(head_rows, wide_cells);
      tail_beats <= row_beats(tail_rows, wide_cells);
      head_addr  <= cfg.trace_base + tail_addr + row_offset(tail_rows, wide_cells);
      tail_addr  <= cfg.trace_base + tail_addr;
    end
  end

  // Commands
  always_comb begin
    row_cmd_valid = 1'b0;
    row_cmd_addr  = cfg.trace_base;
    row_cmd_beats = real_beats;
    if (cmd_pending) begin
      case (cmd_index)
        2'd0: begin
          row_cmd_valid = head_beats != '0;
          row_cmd_addr  = head_addr;
          row_cmd_beats = head_beats;
        end
        2'd1: begin
          row_cmd_valid = real_beats != '0;
        end
        default: begin
          row_cmd_valid = tail_beats != '0;
          row_cmd_addr  = tail_addr;
          row_cmd_beats = tail_beats;
        end
      endcase
    end
  end

  assign cmd.cmd_valid = row_cmd_valid || col_cmd_valid;
  assign cmd.cmd_addr  = cfg.layout == LayoutColMajor ? col_cmd_addr : row_cmd_addr;
  assign cmd.cmd_beats = cfg.layout == LayoutColMajor ? col_cmd_beats : row_cmd_beats;

  // Groups: real rows from gw_decomp, zero rows generated here, or the tile
  // transposer in column-major layout
  always_comb begin
    skid_in_valid   = 1'b0;
    skid_in_cells   = '0;
    skid_in_mask    = '1;
    skid_in_row_end = last_group;
    rows_in.ready   = cfg.stop || col_in_ready;
    if (cfg.layout == LayoutColMajor) begin
      skid_in_valid   = col_out_valid;
      skid_in_cells   = col_out_cells;
      skid_in_mask    = col_out_mask;
      skid_in_row_end = col_out_row_end;
    end
    case (state)
      StHead:  skid_in_valid = head_rows != '0;
      StTail:  skid_in_valid = tail_rows != '0;
      StReal: begin
        skid_in_valid   = rows_in.valid && cfg.real_rows != '0;
        skid_in_cells   = rows_in.cells;
        skid_in_mask    = rows_in.mask;
        skid_in_row_end = rows_in.row_end;
        rows_in.ready   = cfg.stop || (skid_in_ready && cfg.real_rows != '0);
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
      .cmd_addr   (col_cmd_addr),
      .cmd_beats  (col_cmd_beats),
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
