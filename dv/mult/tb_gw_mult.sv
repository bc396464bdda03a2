// Testbench of gw_mult against a software count of the events it is sent

module tb_gw_mult #(
    parameter int unsigned LANE_DEPTH = 0,
    parameter bit          LOGUP      = 1'b0
);
  import gw_pkg::*;

  localparam int unsigned RedcLatency = 7;
  localparam int unsigned Period = 10;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned WaitCycles = 200_000;
  localparam int unsigned ClearCycles = MultTableLines;
  localparam longint unsigned EncodeTailCycles = 16;
  localparam int unsigned RowGroups = 49;
  localparam int unsigned KeccakRows = 170;
  localparam real MinKeccakRate = 0.99;

  typedef enum int {
    StreamRandom,
    StreamSame,
    StreamBank,
    StreamHot,
    StreamCarry,
    StreamLine,
    StreamOneBank,
    StreamMixed,
    StreamHalfBank
  } stream_e;

  // Lookup kinds of the groups of a Keccak row
  typedef enum int {
    KecNone,
    KecXor,
    KecAndNot,
    KecSplit
  } kec_op_e;

  typedef enum int {
    StopNone,
    StopEvents,
    StopEncode,
    StopFlush,
    StopCommand
  } stop_e;

  logic clk;
  logic rst_n;

  gw_cfg_if cfg ();
  gw_lkp_if lkp ();
  gw_redc_if redc ();
  gw_wsrc_if table_src ();
  gw_cnt_if cnt ();

  logic table_done;
  logic clearing;
  logic empty;

  gw_mult #(
      .LANE_DEPTH(LANE_DEPTH),
      .LOGUP     (LOGUP)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lkp       (lkp),
      .redc      (redc),
      .table_src (table_src),
      .cnt       (cnt),
      .table_done(table_done),
      .clearing  (clearing),
      .empty     (empty)
  );

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Random numbers: one xorshift generator per process
  localparam logic [1:0] MainSource = 2'd0;
  localparam logic [1:0] SinkSource = 2'd1;
  localparam logic [1:0] RedcSource = 2'd2;

  longint unsigned random_state[3];

  function automatic int unsigned below(logic [1:0] source, int unsigned limit);
    longint unsigned state = random_state[source];
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    random_state[source] = state;
    return 32'(state >> 16) % limit;
  endfunction

  // Idle cycles before a group: each one follows with the given chance
  function automatic int unsigned gap_cycles(int unsigned percent);
    int unsigned cycles = 0;
    int unsigned draw = below(MainSource, 100);
    while (draw < percent) begin
      cycles++;
      draw = below(MainSource, 100);
    end
    return cycles;
  endfunction

  // Reference arithmetic
  function automatic logic [31:0] montgomery_of(logic [31:0] count, field_e field);
    logic [63:0] modulus = field == FieldKoalaBear ? 64'(KoalaBearP) : 64'(BabyBearP);
    return 32'(({32'd0, count} << 32) % modulus);
  endfunction

  // Bank of an entry, as the design specifies it
  function automatic int unsigned bank_of(int unsigned index);
    int unsigned line = index >> 3;
    return (index & 7) ^ (line & 7) ^ ((line >> 3) & 7) ^ ((line >> 6) & 1);
  endfunction

  // Batch settings and software model
  field_e          batch_field;
  encoding_e       batch_encoding;
  addr_t           batch_base;
  int unsigned     expected           [LkpEntries];
  longint unsigned events_sent;
  int unsigned     errors;
  int unsigned     batches;
  longint unsigned cycle;

  // Sink and responder settings
  int unsigned     beat_ready_pct;
  int unsigned     cmd_ready_pct;
  int unsigned     req_ready_pct;

  // Captured table traffic
  data_t           beats              [         $];
  addr_t           cmd_addrs          [         $];
  int unsigned     cmd_lengths        [         $];
  int unsigned     req_count;
  int unsigned     req_base;
  int unsigned     new_offers_in_stop;
  int unsigned     offers_base;
  logic            beat_offered;
  logic            stop_prev;

  // Watchdog
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Table sink with random backpressure. While sink_hold is set it takes
  // beats only up to a total of sink_limit.
  logic        sink_hold;
  int unsigned sink_limit;

  always @(negedge clk) begin
    table_src.ready = sink_hold ? beats.size() < sink_limit :
        below(SinkSource, 100) < beat_ready_pct;
    table_src.cmd_ready = below(SinkSource, 100) < cmd_ready_pct;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (table_src.cmd_valid && table_src.cmd_ready) begin
        cmd_addrs.push_back(table_src.cmd_addr);
        cmd_lengths.push_back(table_src.cmd_beats);
      end
      if (table_src.valid && table_src.ready) begin
        beats.push_back(table_src.data);
      end
      if (cfg.stop && stop_prev && table_src.valid && !beat_offered) begin
        new_offers_in_stop <= new_offers_in_stop + 1;
      end
    end
    beat_offered <= table_src.valid && !table_src.ready;
    stop_prev    <= cfg.stop;
  end

  // Multiply-reduce model: fixed latency, responses cannot be held off
  logic     [RedcLatency-1:0]       pipe_valid;
  logic     [RedcLatency-1:0][31:0] pipe_value;
  lkp_idx_t [RedcLatency-1:0]       pipe_tag;

  always @(negedge clk) begin
    redc.req_ready = below(RedcSource, 100) < req_ready_pct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[RedcLatency-2:0], redc.req_valid && redc.req_ready};
      if (redc.req_valid && redc.req_ready) begin
        req_count <= req_count + 1;
      end
    end
    pipe_value <= {pipe_value[RedcLatency-2:0], montgomery_of(redc.req_value, batch_field)};
    pipe_tag   <= {pipe_tag[RedcLatency-2:0], redc.req_tag};
  end

  assign redc.rsp_valid = pipe_valid[RedcLatency-1];
  assign redc.rsp_value = pipe_value[RedcLatency-1];
  assign redc.rsp_tag   = pipe_tag[RedcLatency-1];

  // The encoding pass must end, and the table command rise, within a few
  // cycles of the last multiply-reduce response. A stall here would hold
  // back every Montgomery batch.
  longint unsigned last_rsp_cycle;
  logic            table_cmd_prev;

  always @(posedge clk) begin
    if (rst_n && redc.rsp_valid) begin
      last_rsp_cycle <= cycle;
    end
    if (rst_n && table_src.cmd_valid && !table_cmd_prev && !cfg.stop
        && batch_encoding == EncMontgomery && cycle > last_rsp_cycle + EncodeTailCycles) begin
      $error("table command %0d cycles after the last multiply-reduce response",
             cycle - last_rsp_cycle);
    end
    table_cmd_prev <= rst_n && table_src.cmd_valid;
  end

  // Stimulus helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic wait_for_empty(string what);
    int unsigned waited = 0;
    @(negedge clk);
    #1;
    while (!empty) begin
      if (++waited > WaitCycles) begin
        $fatal(1, "%s: empty never rose", what);
      end
      @(negedge clk);
      #1;
    end
  endtask

  task automatic wait_for_table(string what);
    int unsigned waited = 0;
    @(negedge clk);
    #1;
    while (!table_done) begin
      if (++waited > WaitCycles) begin
        $fatal(1, "%s: table_done never rose", what);
      end
      @(negedge clk);
      #1;
    end
  endtask

  // Offer one group and hold it until it is taken. Ready depends on the
  // offered group, so it is sampled a little after the falling edge, once the
  // new group is on the inputs. Valid stays up after the handshake so that
  // the next group can follow at once.
  task automatic send_group(logic [LkpLanes-1:0] lanes, lkp_idx_t [LkpLanes-1:0] indices,
                            logic last, logic count_it);
    int unsigned waited = 0;
    @(negedge clk);
    lkp.valid      = 1'b1;
    lkp.lane_valid = lanes;
    lkp.idx        = indices;
    lkp.last       = last;
    #1;
    while (!lkp.ready) begin
      if (++waited > WaitCycles) begin
        $fatal(1, "event input never ready");
      end
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    if (count_it) begin
      for (int lane = 0; lane < LkpLanes; lane++) begin
        if (lanes[lane]) begin
          expected[indices[lane]]++;
          events_sent++;
        end
      end
    end
  endtask

  task automatic idle_events(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      lkp.valid      = 1'b0;
      lkp.lane_valid = 'x;
      lkp.idx        = 'x;
      lkp.last       = 1'bx;
    end
  endtask

  task automatic make_group(stream_e stream, input lkp_idx_t hot[3],
                            output logic [LkpLanes-1:0] lanes,
                            output lkp_idx_t [LkpLanes-1:0] indices);
    stream_e kind = stream;
    int unsigned bank;
    lkp_idx_t    same;
    if (kind == StreamMixed) begin
      kind = stream_e'(below(MainSource, 7));
    end
    lanes = '0;
    bank  = below(MainSource, MultBanks);
    same  = below(MainSource, 4) == 0 ? '0 : lkp_idx_t'(below(MainSource, LkpEntries));
    for (int lane = 0; lane < LkpLanes; lane++) begin
      int unsigned line;
      case (kind)
        StreamSame: begin
          lanes[lane]   = 1'b1;
          indices[lane] = same;
        end
        StreamBank: begin
          line          = below(MainSource, MultTableLines);
          lanes[lane]   = 1'b1;
          indices[lane] = lkp_idx_t'(line * 8 + (bank ^ bank_of(line * 8)));
        end
        StreamHot: begin
          lanes[lane]   = below(MainSource, 8) != 0;
          indices[lane] = hot[below(MainSource, 3)];
        end
        StreamLine: begin
          lanes[lane]   = 1'b1;
          indices[lane] = lkp_idx_t'(same[LkpIdxW-1:3] * 8 + lane);
          if (indices[lane] >= lkp_idx_t'(LkpEntries)) begin
            indices[lane] = lkp_idx_t'(lane);
          end
        end
        StreamOneBank: begin
          line          = below(MainSource, MultTableLines);
          lanes[lane]   = 1'b1;
          indices[lane] = lkp_idx_t'(line * 8 + bank_of(line * 8));
        end
        StreamHalfBank: begin
          line          = below(MainSource, MultTableLines);
          lanes[lane]   = 1'b1;
          indices[lane] = lkp_idx_t'(line * 8 + bank_of(line * 8));
          if (lane >= LkpLanes / 2) begin
            indices[lane] = lkp_idx_t'(below(MainSource, LkpEntries));
          end
        end
        StreamCarry: begin
          lanes[lane]   = lane < 6;
          indices[lane] = lkp_idx_t'(LkpCarryBase + below(MainSource, 8));
        end
        default: begin
          lanes[lane]   = below(MainSource, 4) != 0;
          indices[lane] = lkp_idx_t'(below(MainSource, LkpEntries));
        end
      endcase
    end
  endtask

  task automatic start_batch(field_e field, encoding_e encoding, logic has_rows);
    @(negedge clk);
    batch_field    = field;
    batch_encoding = encoding;
    batch_base     = {16'h0000 + 16'(batches), 27'(below(MainSource, 1 << 27)), 5'd0};
    cfg.field      = field;
    cfg.encoding   = encoding;
    cfg.mult_base  = batch_base;
    cfg.real_rows  = has_rows ? rows_t'(65 * (1 + below(MainSource, 100))) : '0;
    cfg.active     = 1'b1;
    cfg.start      = 1'b1;
    beats.delete();
    cmd_addrs.delete();
    cmd_lengths.delete();
    req_base    = req_count;
    offers_base = new_offers_in_stop;
    for (int entry = 0; entry < LkpEntries; entry++) begin
      expected[entry] = 0;
    end
    events_sent = 0;
    @(negedge clk);
    cfg.start = 1'b0;
  endtask

  // Compare the captured table with the software count
  task automatic check_table(string name);
    logic wide = batch_field == FieldGoldilocks;
    int unsigned beat_count = wide ? 2 * MultTableLines : MultTableLines;
    int unsigned mismatches = 0;
    if (cmd_addrs.size() != 1) begin
      fail($sformatf("%s: %0d table commands", name, cmd_addrs.size()));
    end else if (cmd_addrs[0] != batch_base || cmd_lengths[0] != beat_count) begin
      fail($sformatf(
           "%s: command %h/%0d, expected %h/%0d",
           name,
           cmd_addrs[0],
           cmd_lengths[0],
           batch_base,
           beat_count
           ));
    end
    if (beats.size() != beat_count) begin
      fail($sformatf("%s: %0d table beats, expected %0d", name, beats.size(), beat_count));
      return;
    end
    for (int entry = 0; entry < LkpEntries; entry++) begin
      logic [63:0] want;
      logic [63:0] got;
      if (wide) begin
        got  = beats[entry/4][(entry%4)*64+:64];
        want = 64'(expected[entry]);
      end else begin
        got = 64'(beats[entry/8][(entry%8)*32+:32]);
        want = batch_encoding == EncMontgomery ? 64'(montgomery_of(expected[entry], batch_field)) :
            64'(expected[entry]);
      end
      if (got != want) begin
        mismatches++;
        if (mismatches <= 5) begin
          fail($sformatf("%s: entry %0d is %0d, expected %0d", name, entry, got, want));
        end
      end
    end
    if (mismatches > 5) begin
      fail($sformatf("%s: %0d entries wrong in all", name, mismatches));
    end
  endtask

  // One batch: events, the last group, stop where asked, then the checks
  task automatic run_batch(string name, field_e field, encoding_e encoding, stream_e stream,
                           int unsigned groups, int unsigned gap_pct, stop_e stop_at);
    lkp_idx_t                       hot         [3];
    logic            [LkpLanes-1:0] lanes;
    lkp_idx_t        [LkpLanes-1:0] indices;
    int unsigned                    stop_group;
    int unsigned                    stop_offers;
    longint unsigned                first_cycle;
    longint unsigned                last_cycle;

    for (int slot = 0; slot < 3; slot++) begin
      hot[slot] = lkp_idx_t'(below(MainSource, LkpEntries));
    end
    stop_group = stop_at == StopEvents ? below(MainSource, groups) : groups + 1;

    start_batch(field, encoding, groups != 0);
    first_cycle = cycle;
    for (int group = 0; group < groups; group++) begin
      if (group == stop_group) begin
        idle_events(1);
        cfg.stop = 1'b1;
      end
      idle_events(gap_cycles(gap_pct));
      make_group(stream, hot, lanes, indices);
      if (group == groups - 1 && below(MainSource, 3) == 0) begin
        lanes = '0;
      end
      send_group(lanes, indices, group == groups - 1, !cfg.stop);
    end
    idle_events(1);
    last_cycle = cycle;

    if (stop_at == StopCommand) begin
      // Hold the command off, stop while it is offered, then let it through
      int unsigned waited = 0;
      @(negedge clk);
      #1;
      while (!table_src.cmd_valid) begin
        if (++waited > WaitCycles) begin
          $fatal(1, "%s: no table command", name);
        end
        @(negedge clk);
        #1;
      end
      wait_cycles(1 + below(MainSource, 4));
      cfg.stop = 1'b1;
      wait_cycles(1 + below(MainSource, 8));
      cmd_ready_pct = 100;
    end

    if (stop_at == StopEncode || stop_at == StopFlush) begin
      int unsigned waited = 0;
      int unsigned requests = 50 + below(MainSource, 600);
      int unsigned delivered = 1 + below(MainSource, 80);
      @(negedge clk);
      #1;
      while (stop_at == StopEncode ? req_count - req_base < requests : beats.size() < delivered)
          begin
        if (++waited > WaitCycles) begin
          $fatal(1, "%s: the pass to stop in never came", name);
        end
        @(negedge clk);
        #1;
      end
      if (stop_at == StopEncode) begin
        // Stop while a request is held off
        int unsigned ready_pct = req_ready_pct;
        req_ready_pct = 0;
        wait_cycles(2);
        cfg.stop = 1'b1;
        wait_cycles(1 + below(MainSource, 4));
        req_ready_pct = ready_pct;
      end else begin
        // Stop while a beat is held off, the first of a line in Goldilocks,
        // and keep it waiting while the clearing pass runs
        sink_limit = beats.size();
        sink_hold  = 1'b1;
        wait_cycles(3);
        if (batch_field == FieldGoldilocks && beats.size() % 2 == 1) begin
          sink_limit = beats.size() + 1;
          wait_cycles(3);
        end
        cfg.stop = 1'b1;
        wait_cycles(ClearCycles + 20);
        sink_hold = 1'b0;
      end
    end

    if (cfg.stop) begin
      // Events keep coming during stop and must be taken and dropped
      for (int group = 0; group < 20; group++) begin
        make_group(StreamRandom, hot, lanes, indices);
        send_group(lanes, indices, 1'b0, 1'b0);
      end
      idle_events(1);
      wait_for_empty(name);
      stop_offers = new_offers_in_stop - offers_base;
      if (stop_offers != 0) begin
        fail($sformatf("%s: %0d beats offered during stop", name, stop_offers));
      end
      wait_cycles(5);
      if (!empty) begin
        fail($sformatf("%s: empty fell during stop", name));
      end
      @(negedge clk);
      cfg.stop   = 1'b0;
      cfg.active = 1'b0;
      wait_cycles(3);
      $display("%-28s stopped", name);
    end else begin
      wait_for_table(name);
      check_table(name);
      wait_for_empty(name);
      if (groups != 0) begin
        $display("%-28s %6d events, %5d groups in %6d cycles", name, events_sent, groups,
                 last_cycle - first_cycle);
      end else begin
        $display("%-28s empty batch", name);
      end
      @(negedge clk);
      cfg.active = 1'b0;
    end
    batches++;
  endtask

  // Keccak rows: every row has 42 operation groups, group k + k / 6 for
  // operation k, the first two rows of a block absorb and the other 168 are
  // seven rows for each of 24 rounds.
  function automatic kec_op_e keccak_absorb_op(int unsigned op);
    return op < 68 && op % 4 >= 2 ? KecXor : KecNone;
  endfunction

  // Round list: 40 parities, 30 for D, 50 theta XORs, then splits and chi
  // plane by plane, and 2 for iota
  function automatic kec_op_e keccak_round_op(int unsigned op);
    int unsigned splits[5] = '{3, 3, 4, 3, 5};
    int unsigned base = 120;
    if (op < 40 || op >= 70 && op < 120 || op >= 292) begin
      return KecXor;
    end
    if (op < 70) begin
      return (op - 40) % 6 < 2 ? KecSplit : (op - 40) % 6 < 4 ? KecNone : KecXor;
    end
    for (int plane = 0; plane < 5; plane++) begin
      int unsigned split_ops = 4 * splits[plane];
      if (op < base + split_ops) begin
        return (op - base) % 4 < 2 ? KecSplit : KecNone;
      end
      if (op < base + split_ops + 20) begin
        return (op - base - split_ops) % 4 < 2 ? KecAndNot : KecXor;
      end
      base += split_ops + 20;
    end
    return KecNone;
  endfunction

  function automatic kec_op_e keccak_group_op(int unsigned row, int unsigned group);
    int unsigned op;
    if (group == RowGroups - 1 || group % 7 == 6) begin
      return KecNone;
    end
    op = group - group / 7;
    if (row < 2) begin
      return keccak_absorb_op(42 * row + op);
    end
    return keccak_round_op(42 * ((row - 2) % 7) + op);
  endfunction

  // Random operands, as the rows of a random message give them
  task automatic make_keccak_group(kec_op_e kind, output lkp_idx_t [LkpLanes-1:0] indices);
    int unsigned shift = below(MainSource, 3);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      case (kind)
        KecXor: indices[lane] = lkp_idx_t'(LkpXorBase + below(MainSource, 256));
        KecAndNot: indices[lane] = lkp_idx_t'(LkpAndNotBase + below(MainSource, 256));
        default: indices[lane] = lkp_idx_t'(LkpSplitBase + 16 * shift + below(MainSource, 16));
      endcase
    end
  endtask

  // One batch of Keccak rows offered at one group a cycle. The rate counts
  // every group of the rows, those without lookups included.
  task automatic run_keccak_batch(string name, int unsigned blocks);
    lkp_idx_t        [LkpLanes-1:0] indices;
    kec_op_e                        kind;
    int unsigned                    rows;
    int unsigned                    lookup_groups;
    longint unsigned                first_cycle;
    longint unsigned                last_cycle;
    real                            rate;

    rows = blocks * KeccakRows;
    lookup_groups = 0;
    start_batch(FieldBabyBear, EncCanonical, 1'b1);
    first_cycle = cycle;
    for (int row = 0; row < rows; row++) begin
      for (int group = 0; group < RowGroups; group++) begin
        kind = keccak_group_op(row % KeccakRows, group);
        if (kind == KecNone) begin
          idle_events(1);
        end else begin
          make_keccak_group(kind, indices);
          send_group('1, indices, row == rows - 1 && group == RowGroups - 2, 1'b1);
          lookup_groups++;
        end
      end
    end
    idle_events(1);
    last_cycle = cycle;

    wait_for_table(name);
    check_table(name);
    wait_for_empty(name);
    rate = real'(rows * RowGroups) / real'(last_cycle - first_cycle);
    $display("%-28s %6d events, %5d groups in %6d cycles, %.4f groups a cycle, %0d with lookups",
             name, events_sent, rows * RowGroups, last_cycle - first_cycle, rate, lookup_groups);
    if (LANE_DEPTH != 0 && rate < MinKeccakRate) begin
      fail($sformatf("%s: %.4f groups a cycle, below %.2f", name, rate, MinKeccakRate));
    end
    @(negedge clk);
    cfg.active = 1'b0;
    batches++;
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    cfg.start = 1'b0;
    cfg.stop  = 1'b0;
    lkp.valid = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // Clearing runs for the whole pass after reset and holds the event input
  task automatic check_clearing(string name);
    int unsigned length = 0;
    @(negedge clk);
    #1;
    while (clearing) begin
      if (lkp.ready) begin
        fail($sformatf("%s: event input ready while clearing", name));
      end
      length++;
      @(negedge clk);
      #1;
    end
    if (length + 1 < ClearCycles || length > ClearCycles + 2) begin
      fail($sformatf("%s: clearing lasted %0d cycles", name, length));
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_gw_mult seed %0d", seed);
    random_state[MainSource] = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    random_state[SinkSource] = 64'hd1b5_4a32_d192_ed03 ^ 64'(seed);
    random_state[RedcSource] = 64'h8cb9_2ba7_2f3d_8dd7 ^ 64'(seed);
    errors                   = 0;
    batches                  = 0;
    req_count                = 0;
    new_offers_in_stop       = 0;
    beat_ready_pct           = 100;
    cmd_ready_pct            = 100;
    sink_hold                = 1'b0;
    sink_limit               = 0;
    req_ready_pct            = 100;

    cfg.start                = 1'b0;
    cfg.active               = 1'b0;
    cfg.stop                 = 1'b0;
    cfg.layout               = LayoutRowMajor;
    cfg.field                = FieldBabyBear;
    cfg.encoding             = EncCanonical;
    cfg.height               = rows_t'(MaxHeight);
    cfg.real_rows            = '0;
    cfg.col_stride           = '0;
    cfg.trace_base           = '0;
    cfg.result_base          = '0;
    cfg.mult_base            = '0;
    cfg.logup                = 1'b0;
    cnt.ready                = 1'b0;
    lkp.valid                = 1'b0;
    rst_n                    = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    check_clearing("reset");

    // Full rate, no backpressure
    run_batch("random babybear", FieldBabyBear, EncCanonical, StreamRandom, 3000, 0, StopNone);
    run_batch("same index", FieldBabyBear, EncCanonical, StreamSame, 1500, 0, StopNone);
    run_batch("bank conflict", FieldKoalaBear, EncCanonical, StreamBank, 1000, 0, StopNone);
    run_batch("hot set", FieldBabyBear, EncCanonical, StreamHot, 1500, 0, StopNone);
    run_batch("carry", FieldBabyBear, EncCanonical, StreamCarry, 800, 0, StopNone);
    run_batch("whole lines", FieldBabyBear, EncCanonical, StreamLine, 1000, 0, StopNone);
    run_batch("one bank", FieldKoalaBear, EncCanonical, StreamOneBank, 200, 0, StopNone);

    // Backpressure on the table and the multiply-reduce
    beat_ready_pct = 60;
    cmd_ready_pct  = 20;
    req_ready_pct  = 70;
    run_batch("montgomery babybear", FieldBabyBear, EncMontgomery, StreamRandom, 2000, 30,
              StopNone);
    run_batch("montgomery koalabear", FieldKoalaBear, EncMontgomery, StreamMixed, 2000, 10,
              StopNone);
    run_batch("montgomery bank conflict", FieldBabyBear, EncMontgomery, StreamBank, 800, 0,
              StopNone);
    run_batch("goldilocks", FieldGoldilocks, EncCanonical, StreamMixed, 2000, 20, StopNone);
    beat_ready_pct = 25;
    run_batch("goldilocks slow sink", FieldGoldilocks, EncCanonical, StreamHot, 600, 0, StopNone);
    run_batch("koalabear slow sink", FieldKoalaBear, EncCanonical, StreamSame, 600, 0, StopNone);

    // Empty batches
    beat_ready_pct = 70;
    run_batch("empty canonical", FieldBabyBear, EncCanonical, StreamRandom, 0, 0, StopNone);
    run_batch("empty montgomery", FieldKoalaBear, EncMontgomery, StreamRandom, 0, 0, StopNone);
    run_batch("empty goldilocks", FieldGoldilocks, EncCanonical, StreamRandom, 0, 0, StopNone);

    // Batch stop at every phase, each followed by a good batch
    run_batch("stop in events", FieldBabyBear, EncCanonical, StreamMixed, 1500, 10, StopEvents);
    run_batch("after stop in events", FieldBabyBear, EncCanonical, StreamMixed, 1000, 10, StopNone);
    run_batch("stop in encoding", FieldKoalaBear, EncMontgomery, StreamMixed, 1000, 0, StopEncode);
    run_batch("after stop in encoding", FieldKoalaBear, EncMontgomery, StreamRandom, 800, 0,
              StopNone);
    run_batch("stop in flush", FieldBabyBear, EncCanonical, StreamRandom, 1000, 0, StopFlush);
    run_batch("after stop in flush", FieldBabyBear, EncCanonical, StreamHot, 800, 0, StopNone);
    run_batch("stop in goldilocks flush", FieldGoldilocks, EncCanonical, StreamRandom, 800, 0,
              StopFlush);
    run_batch("after goldilocks stop", FieldGoldilocks, EncCanonical, StreamRandom, 500, 0,
              StopNone);
    cmd_ready_pct = 0;
    run_batch("stop with command held", FieldBabyBear, EncMontgomery, StreamRandom, 300, 0,
              StopCommand);
    if (cmd_addrs.size() != 1) begin
      fail("stop with command held: the held command was not kept");
    end
    run_batch("after stop with command held", FieldKoalaBear, EncCanonical, StreamRandom, 500, 0,
              StopNone);

    // Back-to-back batches with random sink settings
    for (int round = 0; round < 6; round++) begin
      field_e      field;
      encoding_e   encoding;
      int unsigned groups;
      int unsigned gap_pct;
      beat_ready_pct = 20 + below(MainSource, 81);
      req_ready_pct = 20 + below(MainSource, 81);
      cmd_ready_pct = 10 + below(MainSource, 91);
      field = field_e'(below(MainSource, 3));
      encoding = field != FieldGoldilocks && below(MainSource, 2) == 0 ? EncMontgomery :
          EncCanonical;
      groups = 200 + below(MainSource, 800);
      gap_pct = below(MainSource, 30);
      run_batch($sformatf("back to back %0d", round), field, encoding, StreamMixed, groups, gap_pct,
                StopNone);
    end

    // Reset in mid-batch, an empty batch started while clearing, then a good batch
    start_batch(FieldBabyBear, EncCanonical, 1'b1);
    for (int group = 0; group < 300; group++) begin
      logic [LkpLanes-1:0] lanes;
      lkp_idx_t [LkpLanes-1:0] indices;
      lkp_idx_t hot[3];
      for (int slot = 0; slot < 3; slot++) begin
        hot[slot] = '0;
      end
      make_group(StreamRandom, hot, lanes, indices);
      send_group(lanes, indices, 1'b0, 1'b0);
    end
    apply_reset(3);
    start_batch(FieldKoalaBear, EncMontgomery, 1'b0);
    wait_for_table("empty batch while clearing");
    check_table("empty batch while clearing");
    run_batch("after reset", FieldBabyBear, EncCanonical, StreamRandom, 1000, 0, StopNone);

    // Keccak rows, and lanes that pile up on one bank, full and stopped
    beat_ready_pct = 100;
    cmd_ready_pct  = 100;
    req_ready_pct  = 100;
    run_keccak_batch("keccak rows", 2);
    run_batch("half on one bank", FieldBabyBear, EncCanonical, StreamHalfBank, 800, 0, StopNone);
    run_batch("stop with lanes full", FieldBabyBear, EncCanonical, StreamHalfBank, 600, 0,
              StopEvents);
    run_batch("after stop with lanes full", FieldKoalaBear, EncMontgomery, StreamOneBank, 300, 0,
              StopNone);

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors over %0d batches", errors, batches);
    end
    $display("PASS: %0d batches in %0d cycles", batches, cycle);
    $finish;
  end

endmodule
