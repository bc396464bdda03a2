// gw_wdma testbench: four write sources against an AXI4 write slave model.
// +test=bursts, errors, stop, stop_error or rate selects the scenario.
module tb_gw_wdma;
  import gw_pkg::*;

  localparam int unsigned Seed = 11;
  localparam int unsigned Sources = 4;
  localparam int unsigned SrcTrace = 0;
  localparam int unsigned SrcResult = 1;
  localparam int unsigned SrcTable = 2;
  localparam int unsigned SrcCpl = 3;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned Watchdog = 3_000_000;

  typedef struct {
    int unsigned source;
    addr_t       addr;
    int unsigned beats;
    addr_t       next_burst;
    int unsigned acked;
    bit          err;
    bit          accepted;
    bit          done;
    int unsigned last_b_cycle;
    int unsigned first_beat;
  } command_t;

  typedef struct {
    data_t data;
    strb_t strb;
  } beat_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned command;
    int unsigned aw_cycle;
    int unsigned ready_cycle;
    logic [1:0]  resp;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n;

  gw_cfg_if cfg ();
  gw_wsrc_if src_if[Sources] ();

  logic        m_axi_awvalid;
  logic        m_axi_awready;
  addr_t       m_axi_awaddr;
  logic  [7:0] m_axi_awlen;
  logic  [2:0] m_axi_awsize;
  logic  [1:0] m_axi_awburst;
  logic  [3:0] m_axi_awcache;
  logic  [2:0] m_axi_awprot;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  data_t       m_axi_wdata;
  strb_t       m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic  [1:0] m_axi_bresp;
  logic        idle;
  logic        wr_err;
  logic  [1:0] wr_err_resp;
  addr_t       wr_err_addr;
  logic        beat_sent;
  logic        empty;

  gw_wdma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .trace        (src_if[SrcTrace]),
      .res          (src_if[SrcResult]),
      .table_src    (src_if[SrcTable]),
      .cpl          (src_if[SrcCpl]),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .idle         (idle),
      .wr_err       (wr_err),
      .wr_err_resp  (wr_err_resp),
      .wr_err_addr  (wr_err_addr),
      .beat_sent    (beat_sent),
      .empty        (empty)
  );

  always #5 clk = ~clk;

  string             test_name;
  int unsigned       cycle;
  int unsigned       errors;

  // Commands and data, by source
  command_t          commands              [      $];
  int unsigned       command_todo          [Sources] [$];
  int unsigned       command_open          [Sources] [$];
  beat_t             beat_todo             [Sources] [$];
  beat_t             beat_log              [Sources] [$];
  int unsigned       beats_released        [Sources];
  int unsigned       release_at            [Sources] [$];
  int unsigned       release_beats         [Sources] [$];
  bit                cmd_taken             [Sources];
  bit                data_taken            [Sources];
  int unsigned       beats_taken           [Sources];
  int unsigned       beats_offered         [Sources];
  int unsigned       cmd_percent;
  int unsigned       data_percent;
  int unsigned       data_delay;

  // Memory model
  logic        [7:0] memory                [ addr_t];
  logic        [7:0] expected              [ addr_t];
  logic        [7:0] offered               [ addr_t];
  addr_t             next_free;

  // AXI slave model
  burst_t            w_wait                [      $];
  burst_t            b_wait                [      $];
  int unsigned       outstanding;
  int unsigned       max_outstanding;
  int unsigned       aw_percent;
  int unsigned       w_percent;
  int unsigned       b_percent;
  int unsigned       b_latency;
  int unsigned       b_jitter;
  int unsigned       err_percent;
  bit                err_cpl_only;
  bit                err_next_trace;
  bit                b_hold;
  bit                w_hold;
  bit                b_taken;
  bit                saw_error;
  logic        [1:0] first_err_resp;
  addr_t             first_err_addr;
  int unsigned       w_beats;
  int unsigned       beat_pulses;
  int unsigned       trace_first_w;
  int unsigned       trace_last_w;
  int unsigned       trace_w_beats;
  int unsigned       stop_cycle;
  int unsigned       data_beats_after_stop;
  bit                reset_before;

  // Stimulus helpers
  function automatic bit rand_percent(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < DataW / 32; i++) begin
      value[32*i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic strb_t random_strb(input int unsigned source);
    int unsigned pick = $urandom_range(9);
    if (pick < 6) begin
      return '1;
    end else if (pick < 8) begin
      return strb_t'({$urandom(), $urandom()});
    end else if (source == SrcTrace) begin
      return {16'd0, 16'hffff};
    end
    return '0;
  endfunction

  // Free space, sometimes placed so the command crosses a page
  function automatic addr_t allocate(input int unsigned beats);
    addr_t base = next_free;
    int unsigned shape = $urandom_range(3);
    if (shape == 0) begin
      base = ((base + addr_t'(2 * PageBytes)) & ~(addr_t'(PageBytes) - addr_t'(1)))
           - addr_t'(BeatBytes * $urandom_range(1, 20));
    end else if (shape == 1) begin
      base = base + addr_t'(BeatBytes * $urandom_range(0, 200));
    end
    next_free = base + addr_t'(BeatBytes * beats) + addr_t'(BeatBytes * $urandom_range(0, 4));
    return base;
  endfunction

  function automatic void add_command(input int unsigned source, input int unsigned beats);
    command_t command;
    command.source       = source;
    command.addr         = allocate(beats);
    command.beats        = beats;
    command.next_burst   = command.addr;
    command.acked        = 0;
    command.err          = 0;
    command.accepted     = 0;
    command.done         = 0;
    command.last_b_cycle = 0;
    command.first_beat   = beat_log[source].size();
    for (int unsigned b = 0; b < beats; b++) begin
      beat_t beat;
      beat.data = random_data();
      beat.strb = random_strb(source);
      beat_todo[source].push_back(beat);
      beat_log[source].push_back(beat);
      for (int k = 0; k < StrbW; k++) begin
        addr_t byte_addr = command.addr + addr_t'(BeatBytes * b) + addr_t'(k);
        offered[byte_addr] = beat.data[8*k+:8];
      end
    end
    command_todo[source].push_back(commands.size());
    commands.push_back(command);
    if (source == SrcTrace) begin
      beats_released[source] += beats;
    end
  endfunction

  function automatic int find_command(input addr_t addr);
    foreach (commands[i]) begin
      if (commands[i].accepted && addr >= commands[i].addr &&
          addr < commands[i].addr + addr_t'(BeatBytes * commands[i].beats)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Everything seen at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: outstanding %0d, idle %0b", outstanding, idle);
    end
    b_taken <= m_axi_bvalid && m_axi_bready;
    reset_before <= !rst_n;

    // The outputs are flops, so they fall at the first edge in reset
    if (!rst_n) begin
      if (cycle != 0 && reset_before && (m_axi_awvalid || m_axi_wvalid || m_axi_bready)) begin
        $error("valid or ready high after the first edge in reset");
        errors++;
      end
    end else begin
      // AW
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        int     index;
        burst.addr     = m_axi_awaddr;
        burst.beats    = int'(m_axi_awlen) + 1;
        burst.sent     = 0;
        burst.aw_cycle = cycle;
        index          = find_command(m_axi_awaddr);
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awcache != 4'b0011 ||
            m_axi_awprot != 3'd0 || m_axi_awlen > 8'd15 || m_axi_awaddr[4:0] != '0) begin
          $error("AW fields: addr %h len %0d size %0d burst %0d", m_axi_awaddr, m_axi_awlen,
                 m_axi_awsize, m_axi_awburst);
          errors++;
        end
        if (int'(m_axi_awaddr[11:0]) + BeatBytes * burst.beats > PageBytes) begin
          $error("AW %h len %0d crosses 4 KiB", m_axi_awaddr, m_axi_awlen);
          errors++;
        end
        if (index < 0) begin
          $error("AW %h belongs to no accepted command", m_axi_awaddr);
          errors++;
        end else begin
          if (commands[index].next_burst != m_axi_awaddr ||
              m_axi_awaddr + addr_t'(BeatBytes * burst.beats) >
              commands[index].addr + addr_t'(BeatBytes * commands[index].beats)) begin
            $error("AW %h len %0d out of order or past command %0d", m_axi_awaddr, m_axi_awlen,
                   index);
            errors++;
          end
          commands[index].next_burst = m_axi_awaddr + addr_t'(BeatBytes * burst.beats);
          // Only trace bursts may go out before their source offers data
          if (commands[index].source != SrcTrace && m_axi_awaddr == commands[index].addr &&
              beats_offered[commands[index].source] <= commands[index].first_beat) begin
            $error("AW %h of source %0d before its data was offered", m_axi_awaddr,
                   commands[index].source);
            errors++;
          end
          if (cfg.stop && cycle > stop_cycle + 1 && commands[index].source != SrcCpl) begin
            $error("AW %h issued for source %0d during batch stop", m_axi_awaddr,
                   commands[index].source);
            errors++;
          end
        end
        burst.command = (index < 0) ? 0 : index;
        w_wait.push_back(burst);
        outstanding++;
        if (outstanding > MaxWriteOutstanding) begin
          $error("%0d bursts outstanding", outstanding);
          errors++;
        end
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
      end

      // W
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        if (w_wait.size() == 0) begin
          $error("W beat without an accepted AW");
          errors++;
        end else begin
          burst_t burst;
          addr_t  beat_addr;
          burst     = w_wait[0];
          beat_addr = burst.addr + addr_t'(BeatBytes * burst.sent);
          for (int k = 0; k < StrbW; k++) begin
            if (m_axi_wstrb[k]) begin
              memory[beat_addr+addr_t'(k)] = m_axi_wdata[8*k+:8];
            end
          end
          if (cfg.stop && commands[burst.command].source != SrcCpl && m_axi_wstrb != '0) begin
            data_beats_after_stop++;
          end
          if (commands[burst.command].source == SrcTrace) begin
            if (trace_w_beats == 0) begin
              trace_first_w = cycle;
            end
            trace_last_w = cycle;
            trace_w_beats++;
          end
          burst.sent++;
          if (m_axi_wlast != (burst.sent == burst.beats)) begin
            $error("WLAST %0b on beat %0d of %0d at %h", m_axi_wlast, burst.sent, burst.beats,
                   burst.addr);
            errors++;
          end
          if (burst.sent == burst.beats) begin
            void'(w_wait.pop_front());
            burst.ready_cycle = (cycle + 1 > burst.aw_cycle + b_latency) ? cycle + 1
                                                                       : burst.aw_cycle + b_latency;
            burst.ready_cycle += $urandom_range(b_jitter);
            burst.resp = RespOkay;
            if ($urandom_range(
                    99
                ) < err_percent &&
                    (!err_cpl_only || commands[burst.command].source == SrcCpl)) begin
              burst.resp = ($urandom_range(1) == 0) ? RespSlverr : RespDecerr;
            end
            if (err_next_trace && commands[burst.command].source == SrcTrace) begin
              burst.resp     = RespSlverr;
              err_next_trace = 1'b0;
            end
            b_wait.push_back(burst);
          end else begin
            w_wait[0] = burst;
          end
        end
      end

      // B
      if (m_axi_bvalid && m_axi_bready) begin
        burst_t burst;
        int unsigned index;
        burst = b_wait.pop_front();
        index = burst.command;
        outstanding--;
        commands[index].acked += burst.beats;
        commands[index].last_b_cycle = cycle;
        if (burst.resp[1]) begin
          commands[index].err = 1'b1;
          if (!saw_error && commands[index].source != SrcCpl) begin
            saw_error      = 1'b1;
            first_err_resp = burst.resp;
            first_err_addr = burst.addr;
          end
        end
      end

      if (beat_sent) begin
        beat_pulses++;
      end
      if (wr_err && !saw_error && !cfg.start) begin
        $error("wr_err without an error response");
        errors++;
      end
    end
  end

  // AXI slave drivers
  always @(negedge clk) begin
    m_axi_awready <= $urandom_range(99) < aw_percent;
    m_axi_wready  <= !w_hold && $urandom_range(99) < w_percent;
    if (b_taken || !rst_n) begin
      m_axi_bvalid <= 1'b0;
    end
    if ((!m_axi_bvalid || b_taken) && rst_n && !b_hold && b_wait.size() != 0) begin
      burst_t burst;
      burst = b_wait[0];
      if (burst.ready_cycle <= cycle && $urandom_range(99) < b_percent) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= burst.resp;
      end
    end
  end

  // Sources
  for (genvar s = 0; s < Sources; s++) begin : g_source
    initial begin
      src_if[s].cmd_valid = 1'b0;
      src_if[s].cmd_addr  = '0;
      src_if[s].cmd_beats = '0;
      src_if[s].valid     = 1'b0;
      src_if[s].data      = '0;
      src_if[s].strb      = '0;
    end

    always @(posedge clk) begin
      cmd_taken[s]  <= src_if[s].cmd_valid && src_if[s].cmd_ready;
      data_taken[s] <= src_if[s].valid && src_if[s].ready;

      if (rst_n && src_if[s].cmd_valid && src_if[s].cmd_ready) begin
        int unsigned index;
        index = command_todo[s].pop_front();
        if (!cfg.stop || s == SrcCpl) begin
          commands[index].accepted = 1'b1;
          // A command of zero beats writes nothing and gets no done
          if (commands[index].beats == 0) begin
            commands[index].done = 1'b1;
          end else begin
            command_open[s].push_back(index);
          end
        end
        if (s != SrcTrace) begin
          release_at[s].push_back(cycle + $urandom_range(data_delay));
          release_beats[s].push_back(commands[index].beats);
        end
      end

      if (rst_n && src_if[s].valid && beats_taken[s] + 1 > beats_offered[s]) begin
        beats_offered[s] = beats_taken[s] + 1;
      end
      if (rst_n && src_if[s].valid && src_if[s].ready) begin
        void'(beat_todo[s].pop_front());
        beats_released[s]--;
        beats_taken[s]++;
      end

      if (release_at[s].size() != 0 && release_at[s][0] <= cycle) begin
        void'(release_at[s].pop_front());
        beats_released[s] += release_beats[s].pop_front();
      end

      if (rst_n && src_if[s].done) begin
        if (command_open[s].size() == 0) begin
          $error("source %0d: done with no command open", s);
          errors++;
        end else begin
          int unsigned index;
          command_t command;
          index   = command_open[s].pop_front();
          command = commands[index];
          if (command.acked != command.beats || command.last_b_cycle >= cycle ||
              cycle > command.last_b_cycle + 2 || src_if[s].err != command.err) begin
            $error("source %0d command %0d: done err %0b after %0d of %0d beats, B at %0d, %s", s,
                   index, src_if[s].err, command.acked, command.beats, command.last_b_cycle,
                   $sformatf("now %0d, expected err %0b", cycle, command.err));
            errors++;
          end
          commands[index].done = 1'b1;
        end
      end
    end

    // Sources are reset with the unit
    always @(negedge clk) begin
      bit cmd_free;
      bit data_free;
      cmd_free  = !src_if[s].cmd_valid || cmd_taken[s] || !rst_n;
      data_free = !src_if[s].valid || data_taken[s] || !rst_n;
      if (cmd_free) begin
        src_if[s].cmd_valid <= 1'b0;
      end
      if (cmd_free && rst_n && command_todo[s].size() != 0 && rand_percent(cmd_percent)) begin
        src_if[s].cmd_valid <= 1'b1;
        src_if[s].cmd_addr  <= commands[command_todo[s][0]].addr;
        src_if[s].cmd_beats <= commands[command_todo[s][0]].beats;
      end

      if (data_free) begin
        src_if[s].valid <= 1'b0;
      end
      if (data_free && rst_n && beats_released[s] != 0 && beat_todo[s].size() != 0 && rand_percent(
              data_percent
          )) begin
        src_if[s].valid <= 1'b1;
        src_if[s].data  <= beat_todo[s][0].data;
        src_if[s].strb  <= beat_todo[s][0].strb;
      end
    end
  end

  // Sequencing
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic start_batch();
    @(negedge clk);
    cfg.start  = 1'b1;
    cfg.active = 1'b1;
    saw_error  = 1'b0;
    @(negedge clk);
    cfg.start = 1'b0;
  endtask

  task automatic wait_idle();
    bit busy = 1'b1;
    while (busy) begin
      @(negedge clk);
      busy = !idle || !empty || outstanding != 0;
      for (int s = 0; s < Sources; s++) begin
        if (command_todo[s].size() != 0 || command_open[s].size() != 0) begin
          busy = 1'b1;
        end
      end
    end
  endtask

  // Expected image: the data of every accepted command, in source order
  task automatic build_expected();
    int unsigned first_beat[Sources];
    expected.delete();
    foreach (first_beat[s]) begin
      first_beat[s] = 0;
    end
    foreach (commands[i]) begin
      command_t command = commands[i];
      for (int unsigned b = 0; b < command.beats && command.accepted; b++) begin
        beat_t beat = beat_log[command.source][first_beat[command.source]+b];
        for (int k = 0; k < StrbW; k++) begin
          if (beat.strb[k]) begin
            expected[command.addr+addr_t'(BeatBytes*b)+addr_t'(k)] = beat.data[8*k+:8];
          end
        end
      end
      first_beat[command.source] += command.beats;
    end
  endtask

  task automatic compare_memory(input string label);
    int unsigned bad = 0;
    foreach (expected[a]) begin
      if (!memory.exists(a) || memory[a] != expected[a]) begin
        if (bad < 5) begin
          $error("%s: byte %h is %h, expected %h", label, a, memory.exists(a) ? memory[a] : 8'hxx,
                 expected[a]);
        end
        bad++;
      end
    end
    foreach (memory[a]) begin
      if (!expected.exists(a)) begin
        if (bad < 5) begin
          $error("%s: byte %h written, not expected", label, a);
        end
        bad++;
      end
    end
    if (bad != 0) begin
      errors++;
    end
    $display("%s: %0d bytes compared, %0d wrong", label, expected.size(), bad);
  endtask

  task automatic check_done();
    foreach (commands[i]) begin
      if (commands[i].accepted && !commands[i].done) begin
        $error("command %0d of source %0d never done", i, commands[i].source);
        errors++;
      end
    end
  endtask

  task automatic check_wr_err();
    if (wr_err != saw_error ||
        (saw_error && (wr_err_resp != first_err_resp || wr_err_addr != first_err_addr))) begin
      $error("wr_err %0b resp %0d addr %h, expected %0b resp %0d addr %h", wr_err, wr_err_resp,
             wr_err_addr, saw_error, first_err_resp, first_err_addr);
      errors++;
    end
  endtask

  task automatic reset_batch_state();
    commands.delete();
    memory.delete();
    expected.delete();
    offered.delete();
    for (int s = 0; s < Sources; s++) begin
      beat_log[s].delete();
      beats_taken[s]   = 0;
      beats_offered[s] = 0;
    end
    next_free = addr_t'(48'h1234_5000_0000) + addr_t'(PageBytes * $urandom_range(16));
  endtask

  // Source queues dropped at a reset or a batch stop. Batch stop spares the
  // completion's commands, and the commands not yet offered stay unless asked.
  task automatic drop_source_state(input bit keep_completion, input bit drop_todo);
    for (int s = 0; s < Sources; s++) begin
      beat_todo[s].delete();
      release_at[s].delete();
      release_beats[s].delete();
      beats_released[s] = 0;
      if (!keep_completion || s != SrcCpl) begin
        command_open[s].delete();
        if (drop_todo) begin
          command_todo[s].delete();
        end
      end
    end
  endtask

  // Random commands from all four sources
  task automatic random_batch(input int unsigned trace_cmds, input int unsigned max_trace,
                              input string label);
    reset_batch_state();
    start_batch();
    for (int i = 0; i < trace_cmds; i++) begin
      add_command(SrcTrace, $urandom_range(1, max_trace));
      add_command(SrcResult, 1);
      add_command(SrcResult, 1);
      if (i % 8 == 0) begin
        add_command(SrcTable, $urandom_range(1, 206));
      end
      if (i % 10 == 0) begin
        add_command(SrcCpl, 1);
      end
    end
    wait_idle();
    wait_cycles(4);
    build_expected();
    compare_memory(label);
    check_done();
    $display("%s: %0d commands, %0d W beats, most outstanding %0d", label, commands.size(),
             w_beats, max_outstanding);
  endtask

  // Reset in mid-traffic, with the memory side reset alongside, then a clean
  // batch
  task automatic run_reset();
    reset_batch_state();
    start_batch();
    for (int i = 0; i < 10; i++) begin
      add_command(SrcTrace, $urandom_range(1, 300));
      add_command(SrcResult, 1);
      add_command(SrcTable, $urandom_range(1, 50));
    end
    while (outstanding < 8) begin
      @(negedge clk);
    end
    wait_cycles($urandom_range(20));
    rst_n = 1'b0;
    w_wait.delete();
    b_wait.delete();
    outstanding = 0;
    drop_source_state(1'b0, 1'b1);
    wait_cycles(5);
    rst_n       = 1'b1;
    w_beats     = 0;
    beat_pulses = 0;
    random_batch(10, 300, "batch after reset");
  endtask

  task automatic run_errors();
    int unsigned error_bs;
    err_percent = 8;
    random_batch(20, 300, "errors in every source");
    check_wr_err();
    error_bs = 0;
    foreach (commands[i]) begin
      error_bs += commands[i].err;
    end
    if (error_bs == 0 || !saw_error) begin
      $error("no error response was injected");
      errors++;
    end

    // The next start clears the error, and a failed completion leaves it alone
    err_percent  = 50;
    err_cpl_only = 1'b1;
    random_batch(10, 200, "errors in the completion only");
    check_wr_err();
    if (wr_err) begin
      $error("completion error raised wr_err");
      errors++;
    end

    err_percent  = 8;
    err_cpl_only = 1'b0;
    random_batch(20, 300, "errors again");
    check_wr_err();
  endtask

  // Batch stop with 32 bursts outstanding and their data still to come
  task automatic run_stop();
    int unsigned bad = 0;
    int unsigned cpl_index;
    reset_batch_state();
    start_batch();
    aw_percent   = 100;
    w_percent    = 100;
    cmd_percent  = 100;
    data_percent = 30;
    b_hold       = 1'b1;
    add_command(SrcTrace, 2000);
    add_command(SrcResult, 1);
    add_command(SrcTable, 103);
    add_command(SrcResult, 1);
    while (outstanding < MaxWriteOutstanding) begin
      @(negedge clk);
    end
    wait_cycles(10);
    cfg.stop   = 1'b1;
    stop_cycle = cycle;
    $display("batch stop with %0d bursts outstanding", outstanding);

    // New work during stop is dropped
    add_command(SrcTrace, 50);
    add_command(SrcResult, 1);
    add_command(SrcTable, 20);
    wait_cycles(50);
    b_hold = 1'b0;
    while (outstanding != 0 || !idle || !empty) begin
      @(negedge clk);
    end

    // Sources empty themselves during stop
    data_percent = 0;
    wait_cycles(4);
    drop_source_state(1'b1, 1'b0);

    if (data_beats_after_stop > 2) begin
      $error("%0d beats with data sent after batch stop", data_beats_after_stop);
      errors++;
    end
    foreach (memory[a]) begin
      if (!offered.exists(a) || memory[a] != offered[a] || find_command(a) < 0) begin
        if (bad < 5) begin
          $error("stop: byte %h written with %h", a, memory[a]);
        end
        bad++;
      end
    end
    if (bad != 0) begin
      errors++;
    end
    $display("stop: %0d bytes written before the stop, %0d wrong", memory.size(), bad);

    // The completion still goes through
    data_percent = 100;
    cpl_index    = commands.size();
    add_command(SrcCpl, 1);
    wait_idle();
    if (!commands[cpl_index].done) begin
      $error("completion not written during batch stop");
      errors++;
    end
    for (int k = 0; k < StrbW; k++) begin
      addr_t byte_addr = commands[cpl_index].addr + addr_t'(k);
      if (beat_log[SrcCpl][beat_log[SrcCpl].size()-1].strb[k] && (!memory.exists(
              byte_addr
          ) || memory[byte_addr] != offered[byte_addr])) begin
        $error("completion byte %0d not written", k);
        errors++;
        break;
      end
    end
    cfg.stop = 1'b0;
    wait_cycles(4);

    // Nothing of the stopped batch leaks into the next one
    cmd_percent  = 70;
    data_percent = 80;
    aw_percent   = 70;
    w_percent    = 75;
    random_batch(10, 300, "batch after stop");
  endtask

  // A write error on a trace burst, then batch stop cutting that command
  // short while WREADY is held low under a W beat. The error belongs to the
  // stopped batch only, so in the clean batch that follows every done, the
  // completion's included, comes with err clear. Commands of zero beats in
  // the clean batch write nothing.
  task automatic run_stop_error();
    int unsigned cut;
    int unsigned cpl_index;
    reset_batch_state();
    start_batch();
    aw_percent     = 100;
    w_percent      = 100;
    b_percent      = 100;
    b_jitter       = 0;
    cmd_percent    = 100;
    data_percent   = 100;
    b_hold         = 1'b1;
    err_next_trace = 1'b1;
    cut            = commands.size();
    add_command(SrcTrace, 1000);
    add_command(SrcTrace, 40);
    while (outstanding < MaxWriteOutstanding) begin
      @(negedge clk);
    end
    b_hold = 1'b0;
    while (!commands[cut].err) begin
      @(negedge clk);
    end
    w_hold = 1'b1;
    wait_cycles(2);
    cfg.stop   = 1'b1;
    stop_cycle = cycle;
    $display("stop_error: batch stop %0d cycles after its latest B, %0d of %0d beats acknowledged",
             cycle - commands[cut].last_b_cycle, commands[cut].acked, commands[cut].beats);
    if (!m_axi_wvalid) begin
      $error("stop_error: no W beat on the pins when batch stop rose");
      errors++;
    end
    wait_cycles(20);
    w_hold = 1'b0;
    while (outstanding != 0 || !idle || !empty) begin
      @(negedge clk);
    end
    if (commands[cut].acked >= commands[cut].beats) begin
      $error("stop_error: the trace command was not cut short");
      errors++;
    end

    // Sources empty themselves during stop, and the completion goes through
    data_percent = 0;
    wait_cycles(4);
    drop_source_state(1'b1, 1'b1);
    data_percent = 100;
    cpl_index    = commands.size();
    add_command(SrcCpl, 1);
    wait_idle();
    if (!commands[cpl_index].done) begin
      $error("stop_error: completion not written during batch stop");
      errors++;
    end
    cfg.stop = 1'b0;
    wait_cycles(4);

    // Clean batch
    reset_batch_state();
    start_batch();
    cmd_percent  = 70;
    data_percent = 80;
    aw_percent   = 70;
    w_percent    = 75;
    add_command(SrcTrace, 40);
    add_command(SrcTrace, 0);
    add_command(SrcResult, 1);
    add_command(SrcTable, 0);
    add_command(SrcTrace, 20);
    add_command(SrcTable, 30);
    add_command(SrcCpl, 1);
    wait_idle();
    wait_cycles(4);
    build_expected();
    compare_memory("clean batch after stop_error");
    check_done();
    foreach (commands[i]) begin
      if (commands[i].err) begin
        $error("stop_error: command %0d of source %0d got an error response", i,
               commands[i].source);
        errors++;
      end
    end
    check_wr_err();
  endtask

  task automatic measure(input string label, input int unsigned percent);
    int unsigned span = trace_last_w - trace_first_w + 1;
    int unsigned occupancy = (trace_w_beats * 1000) / span;
    $display("%s: %0d trace beats in %0d cycles, W occupancy %0d.%0d%% (target %0d%%)", label,
             trace_w_beats, span, occupancy / 10, occupancy % 10, percent);
    if (occupancy < percent * 10) begin
      $error("%s: W occupancy below target", label);
      errors++;
    end
  endtask

  // Fixed 64-cycle AW-to-B memory, no stalls, data always ready
  task automatic run_rate();
    aw_percent   = 100;
    w_percent    = 100;
    b_percent    = 100;
    b_latency    = 64;
    b_jitter     = 0;
    cmd_percent  = 100;
    data_percent = 100;

    reset_batch_state();
    start_batch();
    trace_w_beats = 0;
    add_command(SrcTrace, 2048);
    wait_idle();
    build_expected();
    compare_memory("row-major 64 KiB");
    measure("row-major 64 KiB", 90);

    reset_batch_state();
    start_batch();
    trace_w_beats = 0;
    for (int c = 0; c < 1024; c++) begin
      add_command(SrcTrace, 2);
    end
    wait_idle();
    build_expected();
    compare_memory("column bursts of 2 beats");
    measure("column bursts of 2 beats", 80);

    reset_batch_state();
    start_batch();
    trace_w_beats = 0;
    for (int c = 0; c < 512; c++) begin
      add_command(SrcTrace, 4);
    end
    wait_idle();
    build_expected();
    compare_memory("column bursts of 4 beats");
    measure("column bursts of 4 beats", 80);
    check_done();
  endtask

  initial begin
    automatic int unsigned seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "bursts";
    end
    $display("test %s seed %0d", test_name, seed);
    void'($urandom(seed));

    cycle                 = 0;
    errors                = 0;
    outstanding           = 0;
    max_outstanding       = 0;
    cmd_percent           = 70;
    data_percent          = 80;
    data_delay            = 20;
    aw_percent            = 70;
    w_percent             = 75;
    b_percent             = 70;
    b_latency             = 64;
    b_jitter              = 40;
    err_percent           = 0;
    err_cpl_only          = 1'b0;
    err_next_trace        = 1'b0;
    b_hold                = 1'b0;
    w_hold                = 1'b0;
    stop_cycle            = 0;
    w_beats               = 0;
    beat_pulses           = 0;
    trace_w_beats         = 0;
    data_beats_after_stop = 0;
    cfg.start             = 1'b0;
    cfg.active            = 1'b0;
    cfg.stop              = 1'b0;
    cfg.layout            = LayoutRowMajor;
    cfg.field             = FieldBabyBear;
    cfg.encoding          = EncCanonical;
    cfg.height            = '0;
    cfg.real_rows         = '0;
    cfg.col_stride        = '0;
    cfg.trace_base        = '0;
    cfg.result_base       = '0;
    cfg.mult_base         = '0;
    m_axi_awready         = 1'b0;
    m_axi_wready          = 1'b0;
    m_axi_bvalid          = 1'b0;
    m_axi_bresp           = '0;
    for (int s = 0; s < Sources; s++) begin
      beats_released[s] = 0;
    end
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;

    if (test_name == "bursts") begin
      random_batch(40, 700, "bursts");
      if (max_outstanding != MaxWriteOutstanding) begin
        $error("outstanding limit not reached (%0d)", max_outstanding);
        errors++;
      end
      aw_percent = 100;
      w_percent  = 100;
      b_jitter   = 0;
      random_batch(20, 300, "bursts, no stalls");
      b_latency = 0;
      random_batch(20, 300, "bursts, B right after the last beat");
      b_latency = 64;
      aw_percent = 70;
      w_percent  = 75;
      b_jitter   = 40;
      run_reset();
    end else if (test_name == "errors") begin
      run_errors();
    end else if (test_name == "stop") begin
      run_stop();
    end else if (test_name == "stop_error") begin
      run_stop_error();
    end else if (test_name == "rate") begin
      run_rate();
    end else begin
      $fatal(1, "unknown test %s", test_name);
    end

    if (beat_pulses != w_beats) begin
      $error("beat_sent pulsed %0d times for %0d W beats", beat_pulses, w_beats);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
