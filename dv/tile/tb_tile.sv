// gw_tile testbench: random rows in both layouts, with the memory image rebuilt
// from the write commands and the cells and checked against the layout model
module tb_tile;
  import gw_pkg::*;

  // Cycles a batch may take per row, past a fixed allowance
  localparam longint unsigned WatchdogPerRow = 16 * RowGroups;
  localparam longint unsigned WatchdogBase = 20_000;
  localparam longint unsigned Columns = 64'(RowCells);
  localparam int unsigned StopSettle = 64;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
  } command_t;

  typedef struct packed {
    cell_t [GroupCells-1:0] cells;
    logic [GroupCells-1:0]  mask;
  } beat_t;

  typedef struct {
    layout_e     layout;
    field_e      field;
    int unsigned height;
    int unsigned real_rows;
    int unsigned valid_percent;
    int unsigned ready_percent;
    int unsigned cmd_percent;
    bit          coupled;
    int unsigned stop_after;
    real         min_rate;
  } batch_t;

  logic clk = 1'b0;
  logic rst_n;
  logic trace_done;
  logic empty;

  gw_cfg_if cfg ();
  gw_cell_if rows_in ();
  gw_cell_if cells_out ();
  gw_wsrc_if cmd ();

  gw_tile u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rows_in   (rows_in),
      .cells_out (cells_out),
      .cmd       (cmd),
      .trace_done(trace_done),
      .empty     (empty)
  );

  always #5 clk = ~clk;

  // Unused parts of the write source
  assign cmd.valid = 1'b0;
  assign cmd.data  = '0;
  assign cmd.strb  = '0;
  assign cmd.done  = 1'b0;
  assign cmd.err   = 1'b0;

  int unsigned     seed;
  longint unsigned cycle;
  longint unsigned batch_deadline;
  int unsigned     errors;

  // Batch under test
  batch_t          batch;
  longint unsigned cell_bytes;
  addr_t           base;
  longint unsigned stride;
  cell_t           real_cells        [];
  bit              written           [];
  longint unsigned written_count;

  // Row driver
  bit              feeding;
  int unsigned     row_index;
  int unsigned     group_index;
  bit              row_taken;

  // Output side
  command_t        commands          [$ ];
  beat_t           beats             [$ ];
  int unsigned     command_beat;
  longint unsigned beats_commanded;
  longint unsigned beats_taken;
  bit              done_seen;
  longint unsigned first_group_cycle;
  longint unsigned last_group_cycle;
  longint unsigned groups_seen;

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Layout model: the cell at a byte address, or -1 outside the trace region
  function automatic longint cell_index(input addr_t addr);
    longint unsigned offset;
    longint unsigned row;
    longint unsigned column;
    if (addr < base) begin
      return -1;
    end
    offset = 64'(addr - base);
    if (batch.layout == LayoutColMajor) begin
      column = offset / stride;
      if ((offset % stride) % cell_bytes != 0) begin
        return -1;
      end
      row = (offset % stride) / cell_bytes;
    end else begin
      if (offset % cell_bytes != 0) begin
        return -1;
      end
      row    = (offset / cell_bytes) / Columns;
      column = (offset / cell_bytes) % Columns;
    end
    if (row >= 64'(batch.height) || column >= Columns) begin
      return -1;
    end
    return longint'(row * Columns + column);
  endfunction

  function automatic void write_cell(input addr_t addr, input cell_t value);
    longint unsigned index;
    cell_t           want;
    if (cell_index(addr) < 0) begin
      fail($sformatf("cell written at %h, outside the trace region", addr));
      return;
    end
    index = unsigned'(cell_index(addr));
    if (written[index]) begin
      fail($sformatf("row %0d column %0d written twice", index / Columns, index % Columns));
      return;
    end
    written[index] = 1'b1;
    written_count++;
    want = (index / Columns < 64'(batch.real_rows)) ? real_cells[index] : '0;
    if (value != want) begin
      fail($sformatf(
           "row %0d column %0d: cell %h, expected %h", index / Columns, index % Columns, value, want
           ));
    end
  endfunction

  // Beats in command order: each beat's cells land at the command address plus
  // 32 bytes per beat, and only a command's last beat may be partial
  function automatic void match_beats();
    int unsigned lanes;
    lanes = 32'(64'(BeatBytes) / cell_bytes);
    while (commands.size() != 0 && beats.size() != 0) begin
      beat_t b;
      addr_t addr;
      bit    last;
      b    = beats.pop_front();
      addr = commands[0].addr + addr_t'(command_beat * BeatBytes);
      last = command_beat + 1 == commands[0].beats;
      if (b.mask == '0) begin
        fail($sformatf("beat at %h carries no cell", addr));
      end
      for (int j = 0; j < int'(lanes); j++) begin
        if (j > 0 && b.mask[j] && !b.mask[j-1]) begin
          fail($sformatf("beat at %h: mask %b is not a prefix", addr, b.mask));
        end
        if (!last && !b.mask[j]) begin
          fail($sformatf("beat at %h: partial mask %b before the last beat", addr, b.mask));
        end
        if (b.mask[j]) begin
          write_cell(addr + addr_t'(j * cell_bytes), b.cells[j]);
        end
      end
      command_beat++;
      if (last) begin
        void'(commands.pop_front());
        command_beat = 0;
      end
    end
  endfunction

  // Handshakes at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > batch_deadline) begin
      $fatal(1, "watchdog: %0d rows sent, %0d commands and %0d beats unmatched", row_index,
             commands.size(), beats.size());
    end
    row_taken <= rows_in.valid && rows_in.ready;

    if (rst_n && !cfg.stop && cmd.cmd_valid && cmd.cmd_ready) begin
      if (done_seen) begin
        fail("command after trace_done");
      end
      if (cmd.cmd_addr[4:0] != '0 || cmd.cmd_beats == '0) begin
        fail($sformatf("command at %h of %0d beats", cmd.cmd_addr, cmd.cmd_beats));
      end
      commands.push_back('{addr: cmd.cmd_addr, beats: cmd.cmd_beats});
      beats_commanded += 64'(cmd.cmd_beats);
    end

    if (rst_n && !cfg.stop && cells_out.valid && cells_out.ready) begin
      beat_t b;
      if (groups_seen == 0) begin
        first_group_cycle = cycle;
      end
      last_group_cycle = cycle;
      groups_seen++;
      if (batch.field == FieldGoldilocks) begin
        for (int half = 0; half < 2; half++) begin
          b = '0;
          for (int j = 0; j < GroupCells / 2; j++) begin
            b.cells[j] = cells_out.cells[4*half+j];
            b.mask[j]  = cells_out.mask[4*half+j];
          end
          beats.push_back(b);
        end
        beats_taken += 2;
      end else begin
        b.cells = cells_out.cells;
        b.mask  = cells_out.mask;
        beats.push_back(b);
        beats_taken++;
      end
    end
    match_beats();

    if (cfg.start) begin
      done_seen <= 1'b0;
    end else if (rst_n && trace_done) begin
      done_seen <= 1'b1;
    end
  end

  // Row driver. Goldilocks rows come at most every other cycle, as from
  // gw_decomp.
  always @(negedge clk) begin
    if (row_taken) begin
      rows_in.valid <= 1'b0;
      if (group_index == RowGroups - 1) begin
        group_index = 0;
        row_index++;
      end else begin
        group_index++;
      end
    end
    if (feeding && row_index < batch.real_rows && (!rows_in.valid || row_taken)
        && !(row_taken && batch.field == FieldGoldilocks)
        && $urandom_range(
            99
        ) < batch.valid_percent) begin
      rows_in.valid <= 1'b1;
      for (int j = 0; j < GroupCells; j++) begin
        rows_in.cells[j] <= real_cells[row_index*RowCells+group_index*GroupCells+j];
      end
      rows_in.mask    <= '1;
      rows_in.row_end <= group_index == RowGroups - 1;
    end
    if (!feeding) begin
      rows_in.valid <= 1'b0;
    end
  end

  // Sinks. Coupled sinks take beats only for commands already taken, as
  // gw_wdma does.
  always @(negedge clk) begin
    longint unsigned group_beats;
    group_beats = batch.field == FieldGoldilocks ? 2 : 1;
    cells_out.ready <= $urandom_range(
        99
    ) < batch.ready_percent && (!batch.coupled || beats_taken + group_beats <= beats_commanded);
    cmd.cmd_ready <= $urandom_range(99) < batch.cmd_percent;
  end

  task automatic run_batch(input batch_t setup);
    longint unsigned start_cycle;
    int unsigned     delay;
    string           notes;
    batch      = setup;
    cell_bytes = batch.field == FieldGoldilocks ? 8 : 4;
    base       = addr_t'({$urandom(), $urandom()}) & 48'h0fff_ffff_ffc0;
    stride     = ((64'(batch.height) * cell_bytes + 63) / 64 + 64'($urandom_range(3))) * 64;
    real_cells = new[batch.real_rows * RowCells];
    foreach (real_cells[i]) begin
      real_cells[i] = cell_t'($urandom());
    end
    written         = new[batch.height * RowCells];
    written_count   = 0;
    row_index       = 0;
    group_index     = 0;
    command_beat    = 0;
    beats_commanded = 0;
    beats_taken     = 0;
    groups_seen     = 0;
    commands.delete();
    beats.delete();

    notes = "";
    if (batch.coupled) begin
      notes = {notes, " coupled"};
    end
    if (batch.stop_after != 0) begin
      notes = {notes, " stopped"};
    end
    $display("batch: %s field %0d height %0d real rows %0d, valid %0d%% ready %0d%%%s",
             batch.layout == LayoutColMajor ? "column-major" : "row-major", batch.field,
             batch.height, batch.real_rows, batch.valid_percent, batch.ready_percent, notes);

    @(negedge clk);
    cfg.start      <= 1'b1;
    cfg.active     <= 1'b1;
    cfg.layout     <= batch.layout;
    cfg.field      <= batch.field;
    cfg.encoding   <= EncCanonical;
    cfg.height     <= rows_t'(batch.height);
    cfg.real_rows  <= rows_t'(batch.real_rows);
    cfg.col_stride <= 32'(stride);
    cfg.trace_base <= base;
    start_cycle    = cycle;
    batch_deadline = cycle + WatchdogBase + WatchdogPerRow * 64'(batch.height);
    @(negedge clk);
    cfg.start <= 1'b0;
    if (trace_done) begin
      fail("trace_done not cleared by start");
    end

    // Rows begin a little later, as the first block is read and hashed
    delay = $urandom_range(300);
    repeat (delay) @(negedge clk);
    feeding = 1'b1;

    if (batch.stop_after != 0) begin
      // Stop while a row waits, if one does soon, so the rows must be
      // dropped from the first cycle of the stop
      repeat (batch.stop_after) @(negedge clk);
      for (int i = 0; i < 1000 && !(rows_in.valid && !rows_in.ready); i++) begin
        @(negedge clk);
      end
      cfg.stop <= 1'b1;
      feeding = 1'b0;
      repeat ($urandom_range(StopSettle, 2)) @(negedge clk);
      if (!empty) begin
        fail("not empty during batch stop");
      end
      if (!rows_in.ready) begin
        fail("rows not dropped during batch stop");
      end
      cfg.stop   <= 1'b0;
      cfg.active <= 1'b0;
      @(negedge clk);
      repeat (20) begin
        @(negedge clk);
        if (cells_out.valid || cmd.cmd_valid || !empty) begin
          fail("output after batch stop");
        end
      end
      return;
    end

    while (!(trace_done && empty && commands.size() == 0 && beats.size() == 0)) begin
      @(negedge clk);
    end
    feeding = 1'b0;
    cfg.active <= 1'b0;

    if (written_count != longint'(batch.height) * RowCells) begin
      fail($sformatf(
           "%0d of %0d trace cells written", written_count, longint'(batch.height) * RowCells));
    end
    if (beats_taken != beats_commanded) begin
      fail($sformatf("%0d beats for %0d commanded", beats_taken, beats_commanded));
    end
    if (row_index != batch.real_rows) begin
      fail($sformatf("%0d of %0d rows taken", row_index, batch.real_rows));
    end
    if (batch.min_rate > 0.0 && groups_seen > 1) begin
      real rate;
      rate = real'(groups_seen) / real'(last_group_cycle - first_group_cycle + 1);
      $display("  %0d groups in %0d cycles, %.4f a cycle", groups_seen,
               last_group_cycle - first_group_cycle + 1, rate);
      if (rate < batch.min_rate) begin
        fail($sformatf("group rate %.4f below %.4f", rate, batch.min_rate));
      end
    end
    $display("  done in %0d cycles", cycle - start_cycle);
  endtask

  function automatic batch_t make(input layout_e layout, input field_e field,
                                  input int unsigned height, input int unsigned real_rows);
    batch_t b;
    b.layout        = layout;
    b.field         = field;
    b.height        = height;
    b.real_rows     = real_rows;
    b.valid_percent = $urandom_range(100, 40);
    b.ready_percent = $urandom_range(100, 40);
    b.cmd_percent   = $urandom_range(100, 20);
    b.coupled       = $urandom_range(1) == 1;
    b.stop_after    = 0;
    b.min_rate      = 0.0;
    return b;
  endfunction

  function automatic batch_t full_rate(input batch_t b, input real min_rate);
    batch_t fast;
    fast               = b;
    fast.valid_percent = 100;
    fast.ready_percent = 100;
    fast.cmd_percent   = 100;
    fast.coupled       = 1'b0;
    fast.min_rate      = min_rate;
    return fast;
  endfunction

  function automatic batch_t stopped(input batch_t b, input int unsigned after);
    batch_t s;
    s            = b;
    s.stop_after = after;
    return s;
  endfunction

  initial begin
    batch_t plan[$];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tile_transpose seed %0d", seed);
    void'($urandom(seed));

    cycle           = 0;
    batch_deadline  = WatchdogBase;
    errors          = 0;
    feeding         = 1'b0;
    rows_in.valid   = 1'b0;
    cfg.start       = 1'b0;
    cfg.active      = 1'b0;
    cfg.stop        = 1'b0;
    cfg.layout      = LayoutRowMajor;
    cfg.field       = FieldBabyBear;
    cfg.encoding    = EncCanonical;
    cfg.height      = '0;
    cfg.real_rows   = '0;
    cfg.col_stride  = '0;
    cfg.trace_base  = '0;
    cfg.result_base = '0;
    cfg.mult_base   = '0;
    cfg.logup       = 1'b0;
    batch.field     = FieldBabyBear;
    rst_n           = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Column-major: padding only, mixed and short last tiles, exact fills,
    // odd Goldilocks beat counts in padding and in a short tile
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 64, 0));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 128, 65));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 128, 65));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 130, 130));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 130, 130));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 67, 65));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 67, 65));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 70, 65));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 100, 65));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 100, 65));
    plan.push_back(make(LayoutColMajor, FieldKoalaBear, 777, 0));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 777, 0));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 195, 195));
    // Goldilocks short last tiles with 1 or 3 beats a column, so groups
    // straddle columns, with all, most or few of their rows real
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 75, 75));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 75, 66));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 73, 72));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 68, 68));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 1301, 1300));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 1024, 975));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 1105, 1040));
    plan.push_back(stopped(make(LayoutColMajor, FieldBabyBear, 500, 390), 3000));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 1040, 1040));
    plan.push_back(stopped(make(LayoutColMajor, FieldGoldilocks, 300, 195), 200));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 2000, 1950));
    plan.push_back(make(LayoutColMajor, FieldGoldilocks, 2000, 1950));
    plan.push_back(full_rate(make(LayoutColMajor, FieldBabyBear, 1040, 1040), 0.99));
    plan.push_back(full_rate(make(LayoutColMajor, FieldBabyBear, 1000, 585), 0.99));
    plan.push_back(full_rate(make(LayoutColMajor, FieldGoldilocks, 1000, 585), 0.495));

    // Row-major
    plan.push_back(make(LayoutRowMajor, FieldBabyBear, 64, 0));
    plan.push_back(make(LayoutRowMajor, FieldBabyBear, 128, 65));
    plan.push_back(make(LayoutRowMajor, FieldGoldilocks, 150, 130));
    plan.push_back(make(LayoutRowMajor, FieldBabyBear, 140, 130));
    plan.push_back(make(LayoutRowMajor, FieldKoalaBear, 1040, 1040));
    plan.push_back(stopped(make(LayoutRowMajor, FieldBabyBear, 300, 130), 1500));
    plan.push_back(make(LayoutRowMajor, FieldBabyBear, 1999, 1950));
    plan.push_back(stopped(make(LayoutRowMajor, FieldBabyBear, 200, 195), 4000));
    plan.push_back(make(LayoutColMajor, FieldBabyBear, 333, 260));

    foreach (plan[i]) begin
      run_batch(plan[i]);
    end

    if (errors != 0) begin
      $fatal(1, "tile_transpose: %0d errors", errors);
    end
    $display("tile_transpose passed, %0d batches in %0d cycles", plan.size(), cycle);
    $finish;
  end

endmodule
