// Trace row sequencer in front of the encoder. In row-major layout the real
// rows pass straight through from the gw_decomp output register, and the
// padding rows are generated here: most of them go out first while the first
// message is still being read and hashed, and up to TailPadRows are held back
// until after the last real row so the end-of-batch count encoding runs behind
// them. Every row gets its own write command, raised up to RowsAhead rows
// ahead of its groups by a second row counter, and one adder steps the
// address. Column-major batches go through the tile transposer in
// gw_tile_col, which shares the adder. Both layouts end in a one-group hold
// register, so gw_fenc's ready goes no further than that register.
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

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - BeatShift;
  localparam int unsigned StepW = HeightW + 6;
  localparam int unsigned TailRowW = $clog2(TailPadRows + 1);
  localparam int unsigned SetupSteps = 6;
  localparam int unsigned SetupW = $clog2(SetupSteps);
  localparam int unsigned RowsAhead = 15;
  localparam int unsigned AheadW = $clog2(RowsAhead + 1);

  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam logic [31:0] RowBeats = RowGroups;
  localparam logic [31:0] RowBeatsWide = 2 * RowGroups;
  localparam logic [TailRowW-1:0] TailRows = TailRowW'(TailPadRows);

  typedef logic [BeatAddrW-1:0] beat_addr_t;
  typedef logic [StepW-1:0] step_t;

  typedef enum logic [2:0] {
    RowIdle,
    RowSetup,
    RowHead,
    RowReal,
    RowTail,
    RowDone
  } row_state_e;

  row_state_e                  state;
  logic                        col_layout;
  logic                        wide;

  // Batch geometry
  rows_t                       pad_rows;
  logic       [  TailRowW-1:0] tail_rows;
  logic                        has_head;
  logic                        has_real;

  // Row counter, shared with the column-major fill
  rows_t                       rows_left;
  rows_t                       rows_next;
  logic                        phase_end;
  logic       [ GroupIdxW-1:0] group_count;
  logic                        last_group;
  logic       [    SetupW-1:0] setup_step;
  rows_t                       setup_rows;

  // Row-major commands
  row_state_e                  cmd_state;
  rows_t                       cmd_rows_left;
  rows_t                       cmd_rows_next;
  logic                        cmd_phase_end;
  logic       [    AheadW-1:0] rows_ahead;
  logic                        row_raise;
  logic                        row_to_base;
  logic                        row_first;

  // Row-major emission
  logic                        row_valid;
  logic                        row_emit;
  logic                        row_end;
  logic                        row_cmd_valid;
  logic                        row_trace_done;

  // Command address, shared by both layouts
  beat_addr_t                  cmd_addr;
  beat_addr_t                  addr_base;
  step_t                       addr_add;
  step_t                       row_step;
  logic                        addr_load;
  logic                        addr_chain;
  logic                        row_addr_load;
  logic                        row_addr_chain;

  // Column-major path
  logic                        col_in_ready;
  logic                        col_row_filled;
  logic                        col_valid;
  group_t                      col_cells;
  logic       [GroupCells-1:0] col_mask;
  logic                        col_row_end;
  logic                        col_cmd_valid;
  logic       [          31:0] col_cmd_beats;
  logic                        col_addr_load;
  logic                        col_addr_chain;
  step_t                       col_addr_step;
  logic                        col_trace_done;
  logic                        col_empty;
  logic                        col_tile_end;

  // Output stage
  logic                        live_valid;
  group_t                      live_cells;
  logic       [GroupCells-1:0] live_mask;
  logic                        live_row_end;
  logic                        live_tile_end;
  logic                        hold_valid;
  group_t                      hold_cells;
  logic       [GroupCells-1:0] hold_mask;
  logic                        hold_row_end;
  logic                        hold_tile_end;
  logic                        sent;
  logic                        hold_load;
  logic                        drop;

  assign col_layout = cfg.layout == LayoutColMajor;
  assign pad_rows   = cfg.height - cfg.real_rows;

  // The batch fields hold still from start on, so registers that depend
  // only on them load every cycle
  always_ff @(posedge clk) begin
    wide      <= cfg.field == FieldGoldilocks;
    has_head  <= pad_rows > rows_t'(TailPadRows);
    has_real  <= cfg.real_rows != '0;
    tail_rows <= pad_rows > rows_t'(TailPadRows) ? TailRows : pad_rows[TailRowW-1:0];
  end

  // Rows of the current range. The head range ends where the tail rows
  // are left, and the real and tail ranges end at zero.
  assign rows_next = rows_left - 1'b1;
  assign phase_end = rows_next == (state == RowHead ? rows_t'(tail_rows) : '0);
  assign last_group = group_count == LastGroup;

  // Commands walk the same ranges as the rows, on their own counter, and
  // run up to RowsAhead rows ahead of the groups. That is more rows than
  // 32 bursts cover, so the writer's outstanding limit is what holds the
  // trace AWs back. Only an issued AW takes a place in the W order, and
  // those stay within 32 bursts (under 11 rows) of the data, far short of
  // the 65 rows after which gw_round waits for a digest to leave its buffer.
  // A row goes out only once its command has been raised.
  assign cmd_rows_next = cmd_rows_left - 1'b1;
  assign cmd_phase_end = cmd_rows_next == (cmd_state == RowHead ? rows_t'(tail_rows) : '0);
  assign row_raise = (cmd_state == RowHead || cmd_state == RowReal || cmd_state == RowTail)
                  && !row_cmd_valid && rows_ahead != AheadW'(RowsAhead);
  assign row_valid = rows_ahead != '0 && (state == RowHead || state == RowTail
                                       || state == RowReal && rows_in.valid);
  assign row_emit = row_valid && !hold_valid;
  assign row_end = row_emit && last_group;

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      state          <= RowIdle;
      group_count    <= '0;
      setup_step     <= '0;
      row_cmd_valid  <= 1'b0;
      rows_ahead     <= '0;
      row_first      <= 1'b0;
      row_trace_done <= 1'b0;
    end else begin
      if (cfg.start) begin
        row_trace_done <= 1'b0;
      end

      case (state)
        RowIdle: begin
          setup_step <= '0;
          // A logUp pass writes helper rows and padding through gw_logup
          if (cfg.start && !col_layout && !cfg.logup) begin
            state <= RowSetup;
          end
        end

        RowSetup: begin
          setup_step <= setup_step + 1'b1;
          row_first  <= 1'b1;
          if (!has_head) begin
            state <= has_real ? RowReal : RowTail;
          end else if (setup_step == SetupW'(SetupSteps - 1)) begin
            state <= RowHead;
          end
        end

        RowHead, RowReal, RowTail: begin
          if (row_emit) begin
            group_count <= last_group ? '0 : group_count + 1'b1;
          end
          rows_ahead <= rows_ahead + AheadW'(row_raise) - AheadW'(row_end);
          if (row_raise) begin
            row_cmd_valid <= 1'b1;
            row_first     <= 1'b0;
          end
          if (row_end && phase_end) begin
            case (state)
              RowHead: state <= has_real ? RowReal : RowTail;
              RowReal: state <= tail_rows != '0 ? RowTail : RowDone;
              default: state <= RowDone;
            endcase
          end
        end

        RowDone: begin
          if (!row_cmd_valid) begin
            row_trace_done <= 1'b1;
            state          <= RowIdle;
          end
        end

        default: state <= RowIdle;
      endcase

      if (row_cmd_valid && cmd.cmd_ready) begin
        row_cmd_valid <= 1'b0;
      end
    end
  end

  // Command ranges. They start with the row ranges and stop after the last
  // tail row. The first command after the head goes to the trace base,
  // which is also the tail start when there are no real rows.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      cmd_state   <= RowIdle;
      row_to_base <= 1'b0;
    end else if (state == RowSetup) begin
      row_to_base <= 1'b0;
      if (!has_head) begin
        cmd_state <= has_real ? RowReal : RowTail;
      end else if (setup_step == SetupW'(SetupSteps - 1)) begin
        cmd_state <= RowHead;
      end
    end else if (row_raise) begin
      row_to_base <= cmd_state == RowHead && cmd_phase_end;
      if (cmd_phase_end) begin
        case (cmd_state)
          RowHead: cmd_state <= has_real ? RowReal : RowTail;
          RowReal: cmd_state <= tail_rows != '0 ? RowTail : RowIdle;
          default: cmd_state <= RowIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == RowIdle && cfg.start) begin
      cmd_rows_left <= pad_rows;
    end else if (state == RowSetup && !has_head && has_real) begin
      cmd_rows_left <= cfg.real_rows;
    end else if (row_raise) begin
      if (!cmd_phase_end || cmd_state == RowHead && !has_real) begin
        cmd_rows_left <= cmd_rows_next;
      end else if (cmd_state == RowHead) begin
        cmd_rows_left <= cfg.real_rows;
      end else begin
        cmd_rows_left <= rows_t'(tail_rows);
      end
    end
  end

  // Row counter. In column-major layout it counts the real rows still to
  // be filled.
  always_ff @(posedge clk) begin
    if (state == RowIdle && cfg.start) begin
      rows_left <= col_layout ? cfg.real_rows : pad_rows;
    end else if (col_layout) begin
      if (col_row_filled) begin
        rows_left <= rows_next;
      end
    end else if (state == RowSetup && !has_head && has_real) begin
      rows_left <= cfg.real_rows;
    end else if (row_end) begin
      if (!phase_end || state == RowHead && !has_real) begin
        rows_left <= rows_next;
      end else if (state == RowHead) begin
        rows_left <= cfg.real_rows;
      end else begin
        rows_left <= rows_t'(tail_rows);
      end
    end
  end

  // Command address, in beats. The head rows start at the trace base plus
  // the real and tail rows, which takes six adds of the row counts shifted
  // (49 = 32 + 16 + 1, doubled for Goldilocks). After that each command
  // raised is a row on from the one before, except the first real row.
  always_comb begin
    setup_rows = setup_step < SetupW'(3) ? cfg.real_rows : rows_t'(tail_rows);
    case (setup_step)
      SetupW'(0), SetupW'(3): row_step = step_t'(setup_rows) << (5 + 32'(wide));
      SetupW'(1), SetupW'(4): row_step = step_t'(setup_rows) << (4 + 32'(wide));
      default:                row_step = step_t'(setup_rows) << wide;
    endcase
    row_addr_load  = state == RowSetup;
    row_addr_chain = state == RowSetup && setup_step != '0;
    if (state == RowSetup && !has_head) begin
      row_step = '0;
    end
    if (row_raise && !row_first) begin
      row_addr_load  = 1'b1;
      row_addr_chain = !row_to_base;
      row_step       = row_to_base ? '0 : step_t'(wide ? 2 * RowGroups : RowGroups);
    end
  end

  // Only one layout's sequencer runs, so the two requests are ORed. The
  // register adds zero to itself when it holds, which is cheaper than a
  // hold multiplexer.
  assign addr_load  = row_addr_load || col_addr_load;
  assign addr_chain = row_addr_load && row_addr_chain || col_addr_load && col_addr_chain;
  assign addr_base  = addr_chain || !addr_load ? cmd_addr : cfg.trace_base[AddrW-1:BeatShift];
  assign addr_add   = (row_addr_load ? row_step : '0) | (col_addr_load ? col_addr_step : '0);

  always_ff @(posedge clk) begin
    cmd_addr <= addr_base + beat_addr_t'(addr_add);
  end

  assign cmd.cmd_valid = row_cmd_valid || col_cmd_valid;
  assign cmd.cmd_addr = {cmd_addr, BeatShift'(0)};
  assign cmd.cmd_beats = col_layout ? col_cmd_beats : (wide ? RowBeatsWide : RowBeats);

  // Rows enter only while the hold register is empty, so neither gw_decomp
  // nor the tile banks see gw_fenc's ready
  assign rows_in.ready = cfg.stop || (col_layout ? col_in_ready
                                                 : state == RowReal
                                                   && rows_ahead != '0
                                                   && !hold_valid);

  // Group on offer. Zero rows come out of the AND-OR select with no source
  // enabled.
  assign live_valid = row_emit || col_valid;
  assign live_cells = (rows_in.cells & {$bits(group_t) {state == RowReal}}) | col_cells;
  assign live_tile_end = col_layout && col_tile_end;

  always_comb begin
    live_mask    = '1;
    live_row_end = last_group;
    if (state == RowReal) begin
      live_mask = rows_in.mask;
    end
    if (col_layout) begin
      live_mask    = col_mask;
      live_row_end = col_row_end;
    end
  end

  // Hold register. A group that gw_fenc does not take waits here, and while
  // it waits a column group read behind it is dropped for gw_tile_col to
  // read again.
  assign sent      = cells_out.valid && cells_out.ready;
  assign hold_load = live_valid && (hold_valid ? sent : !sent);
  assign drop      = hold_valid && col_valid && !sent;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      hold_valid <= 1'b0;
    end else if (hold_valid ? sent : live_valid && !sent) begin
      hold_valid <= !hold_valid || live_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_cells    <= live_cells;
      hold_mask     <= live_mask;
      hold_row_end  <= live_row_end;
      hold_tile_end <= live_tile_end;
    end
  end

  assign cells_out.valid   = !cfg.stop && (hold_valid || live_valid);
  assign cells_out.cells   = hold_valid ? hold_cells : live_cells;
  assign cells_out.mask    = hold_valid ? hold_mask : live_mask;
  assign cells_out.row_end = hold_valid ? hold_row_end : live_row_end;

  gw_tile_col #(
      .StepW(StepW)
  ) u_col (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .in_valid   (rows_in.valid),
      .in_cells   (rows_in.cells),
      .in_ready   (col_in_ready),
      .row_filled (col_row_filled),
      .last_row   (rows_left == rows_t'(1)),
      .few_rows   (rows_left <= rows_t'(4)),
      .out_valid  (col_valid),
      .out_cells  (col_cells),
      .out_mask   (col_mask),
      .out_row_end(col_row_end),
      .out_tile_end(col_tile_end),
      .hold_full  (hold_valid),
      .drop       (drop),
      .tile_sent  (sent && (hold_valid ? hold_tile_end : live_tile_end)),
      .cmd_valid  (col_cmd_valid),
      .cmd_ready  (cmd.cmd_ready),
      .cmd_beats  (col_cmd_beats),
      .addr_load  (col_addr_load),
      .addr_chain (col_addr_chain),
      .addr_step  (col_addr_step),
      .trace_done (col_trace_done),
      .empty      (col_empty)
  );

  assign trace_done = row_trace_done || col_trace_done;
  assign empty = state == RowIdle && !row_cmd_valid && col_empty && !hold_valid;

endmodule
