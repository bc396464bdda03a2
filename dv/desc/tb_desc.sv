// gw_regs and gw_desc against the ring model, with behavioural readers, back end and host
module tb_desc #(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP  = 1'b0
);
  import gw_pkg::*;
  import desc_tb_pkg::*;

  localparam int unsigned InstanceId = 5;
  localparam int unsigned NumUnits = 4;
  localparam int unsigned WatchdogCycles = 3_000_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Host register port
  logic        awvalid = 1'b0;
  logic        awready;
  logic [11:0] awaddr = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [31:0] wdata = '0;
  logic [ 3:0] wstrb = '0;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [ 1:0] bresp;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [11:0] araddr = '0;
  logic        rvalid;
  logic        rready = 1'b0;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  gw_ctl_if ctl ();
  gw_cfg_if cfg ();
  gw_rdreq_if desc_req ();
  gw_rddata_if desc_data ();
  gw_rdreq_if msg_req ();
  gw_job_if job ();
  gw_wsrc_if cpl ();
  gw_wsrc_if res ();

  logic                     dring_head_write;
  ring_ptr_t                dring_head_value;
  logic                     cring_reset;
  logic      [NumUnits-1:0] unit_empty;
  logic                     trace_done;
  logic                     table_done;
  logic                     wr_idle;
  logic                     wr_err;
  logic      [         1:0] wr_err_resp;
  addr_t                    wr_err_addr;
  logic                     rd_err;
  logic      [         1:0] rd_err_resp;
  addr_t                    rd_err_addr;
  logic                     desc_arrived;
  logic                     desc_rd_err;
  logic      [         1:0] msg_err_resp;
  logic      [         1:0] desc_err_resp;

  // One response port for both kinds of read error, as gw_rdma has
  assign rd_err_resp = rd_err ? msg_err_resp : desc_err_resp;

  gw_regs #(
      .INSTANCE_ID(InstanceId),
      .KECCAK     (KECCAK),
      .RIPEMD     (RIPEMD),
      .LOGUP      (LOGUP)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_awaddr   (awaddr),
      .s_axil_awprot   (3'd0),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_bresp    (bresp),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_araddr   (araddr),
      .s_axil_arprot   (3'd0),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .ctl             (ctl),
      .dring_head_write(dring_head_write),
      .dring_head_value(dring_head_value),
      .cring_reset     (cring_reset),
      .cnt_block       (1'b0),
      .cnt_beat        (1'b0),
      .clearing        (1'b0),
      .irq             (irq)
  );

  gw_desc #(
      .INSTANCE_ID(InstanceId),
      .KECCAK     (KECCAK),
      .RIPEMD     (RIPEMD),
      .LOGUP      (LOGUP),
      .NumUnits   (NumUnits)
  ) u_desc (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl             (ctl),
      .cfg             (cfg),
      .desc_req        (desc_req),
      .desc_data       (desc_data),
      .desc_resp       (dd_resp),
      .msg_req         (msg_req),
      .job             (job),
      .cpl             (cpl),
      .res_mon         (res),
      .unit_empty      (unit_empty),
      .trace_done      (trace_done),
      .table_done      (table_done),
      .wr_idle         (wr_idle),
      .wr_err          (wr_err),
      .wr_err_resp     (wr_err_resp),
      .wr_err_addr     (wr_err_addr),
      .rd_err          (rd_err),
      .rd_err_resp     (rd_err_resp),
      .rd_err_addr     (rd_err_addr),
      .desc_arrived    (desc_arrived),
      .desc_rd_err     (desc_rd_err),
      .dring_head_write(dring_head_write),
      .dring_head_value(dring_head_value),
      .cring_reset     (cring_reset)
  );

  // Environment knobs
  int unsigned desc_ready_pct = 70;
  int unsigned desc_lat_min = 2;
  int unsigned desc_lat_max = 40;
  int unsigned beat_gap_pct = 20;
  int unsigned msg_ready_pct = 60;
  int unsigned job_ready_pct = 50;
  int unsigned result_delay_max = 60;
  int unsigned finish_delay_max = 80;
  int unsigned drain_delay_max = 120;
  int unsigned cpl_ready_pct = 60;
  int unsigned cpl_b_delay_max = 40;

  DescMemory   mem = new();
  RingModel    model = new(mem);
  Scoreboard   sb = new();
  Host         host = new(mem, model);
  bit          verbose = 1'b0;

  always @(posedge clk) begin
    sb.cycle = cycle;
  end

  // Batches seen by the environment
  int unsigned starts = 0;
  int unsigned jobs_in_batch = 0;
  int unsigned reads_in_batch = 0;

  // Injection into one started batch (its ordinal, counting from 1)
  Injection    inj = new();
  int unsigned inj_batch = 0;
  bit          inj_pending = 1'b0;

  // Descriptor reader: lines become one beat per descriptor after a latency.
  // Each beat is reported as it arrives, with its read error, and is offered
  // from the cycle after the report on. Like gw_rdma when another access
  // takes its read-buffer port, the reader drops valid on a beat that has not
  // been taken and shows garbage until it offers the same beat again.
  typedef struct {
    addr48_t     addr;
    int unsigned due;
    bit          last;
  } dbeat_t;

  typedef struct {
    line_t      data;
    bit         err;
    logic [1:0] resp;
    bit         last;
  } dstored_t;

  dbeat_t            dbeats            [$];
  dstored_t          dstored           [$];
  int unsigned       dbeats_left;
  int unsigned       dstored_left;
  logic              dreq_ready;
  logic              dd_valid;
  line_t             dd_data;
  logic              dd_err;
  logic        [1:0] dd_resp;
  logic              dd_last;
  logic              rdma_empty;

  // Beat held for the consumer
  bit                held;
  line_t             held_data;
  bit                held_err;
  logic        [1:0] held_resp;
  bit                held_last;
  int unsigned       withdraw_pct = 25;
  int unsigned       withdrawals = 0;

  function automatic line_t garbage();
    line_t value;
    for (int i = 0; i < 8; i++) begin
      value[32*i+:32] = $urandom();
    end
    return value;
  endfunction

  assign desc_req.ready = dreq_ready;
  assign desc_data.valid = dd_valid;
  assign desc_data.data = dd_data;
  assign desc_data.err = dd_err;
  assign desc_data.last = dd_last;
  assign desc_data.bytes = 6'd32;
  assign rdma_empty = dbeats_left == 0 && !held && dstored_left == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dbeats.delete();
      dstored.delete();
      dbeats_left <= 0;
      dstored_left <= 0;
      dreq_ready <= 1'b0;
      dd_valid <= 1'b0;
      desc_arrived <= 1'b0;
      desc_rd_err <= 1'b0;
      held = 1'b0;
    end else begin
      dreq_ready <= $urandom_range(99) < desc_ready_pct;
      if (desc_req.valid && desc_req.ready && !cfg.stop) begin
        automatic int unsigned latency = $urandom_range(desc_lat_max, desc_lat_min);
        automatic int unsigned beats = int'(desc_req.len / 32);
        if (desc_req.len[4:0] != 0 || beats == 0 || beats > 8) begin
          sb.fail($sformatf("descriptor line of %0d bytes", desc_req.len));
        end
        for (int unsigned i = 0; i < beats; i++) begin
          dbeats.push_back('{desc_req.addr + 48'(32 * i), cycle + latency + i, i + 1 == beats});
        end
      end
      if (cfg.stop) begin
        dbeats.delete();
        dstored.delete();
      end
      // A descriptor read is a fetch in progress, which STATUS.BUSY shows
      if (desc_req.valid && !ctl.busy) begin
        sb.fail("descriptor line requested while the block is not busy");
      end
      if (dd_valid && desc_data.ready) begin
        held = 1'b0;
      end
      if (!held && dstored.size() != 0) begin
        automatic dstored_t beat = dstored.pop_front();
        held = 1'b1;
        held_data = beat.data;
        held_err = beat.err;
        held_resp = beat.resp;
        held_last = beat.last;
      end
      desc_arrived <= 1'b0;
      desc_rd_err  <= 1'b0;
      if (dbeats.size() != 0 && dbeats[0].due <= cycle && $urandom_range(99) >= beat_gap_pct) begin
        automatic dbeat_t beat = dbeats.pop_front();
        automatic bit failed = mem.env_read(beat.addr);
        automatic logic [1:0] resp = failed ? mem.resp_of(beat.addr) : 2'b00;
        dstored.push_back('{mem.peek(beat.addr), failed, resp, beat.last});
        desc_arrived  <= 1'b1;
        desc_rd_err   <= failed;
        desc_err_resp <= resp;
      end
      if (held && $urandom_range(99) >= withdraw_pct) begin
        dd_valid <= 1'b1;
        dd_data  <= held_data;
        dd_err   <= held_err;
        dd_resp  <= held_resp;
        dd_last  <= held_last;
      end else begin
        if (held && dd_valid) begin
          withdrawals++;
        end
        dd_valid <= 1'b0;
        dd_data  <= garbage();
        dd_err   <= 1'($urandom());
        dd_resp  <= 2'($urandom());
        dd_last  <= 1'($urandom());
      end
      dbeats_left  <= dbeats.size();
      dstored_left <= dstored.size();
    end
  end

  // Message reads, with a read error injected after the chosen read
  logic        mreq_ready;
  bit          rd_err_armed;
  int unsigned rd_err_due;

  assign msg_req.ready = mreq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      mreq_ready <= 1'b0;
      rd_err <= 1'b0;
      rd_err_armed = 1'b0;
    end else begin
      mreq_ready <= $urandom_range(99) < msg_ready_pct;
      rd_err <= 1'b0;
      if (msg_req.valid && msg_req.ready && !cfg.stop) begin
        sb.read_log.push_back('{msg_req.addr, msg_req.len});
        sb.read_batch.push_back(starts);
        reads_in_batch++;
        if (inj_pending && inj.kind == InjReadErr && starts == inj_batch
            && reads_in_batch == inj.at) begin
          rd_err_armed = 1'b1;
          rd_err_due   = cycle + $urandom_range(20, 1);
        end
      end
      if (rd_err_armed && cycle >= rd_err_due) begin
        rd_err <= 1'b1;
        msg_err_resp <= inj.resp;
        rd_err_addr <= inj.addr;
        rd_err_armed = 1'b0;
        inj_pending  = 1'b0;
      end
    end
  end

  // Jobs, each answered by one result command some time after the reads it
  // needs (none, one, or the chaining state and the blocks) have been taken
  logic        job_ready_q;
  int unsigned reads_needed  [$];
  int unsigned reads_wanted;
  int unsigned result_due    [$];
  int unsigned results_left;
  logic        result_fire;
  bit          last_job_seen;

  assign job.ready = job_ready_q;
  assign res.cmd_valid = result_fire;
  assign res.cmd_ready = result_fire;
  assign res.cmd_addr = '0;
  assign res.cmd_beats = 32'd1;
  assign res.valid = 1'b0;
  assign res.ready = 1'b0;
  assign res.data = '0;
  assign res.strb = '0;
  assign res.done = 1'b0;
  assign res.err = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready_q <= 1'b0;
      reads_needed.delete();
      result_due.delete();
      results_left <= 0;
      result_fire  <= 1'b0;
    end else begin
      job_ready_q <= $urandom_range(99) < job_ready_pct;
      result_fire <= 1'b0;
      if (cfg.start) begin
        reads_wanted = 0;
      end
      if (job.valid && job.ready) begin
        sb.job_log.push_back('{job.kind == JobContinue, job.len, job.blocks, job.slot,
                             job.batch_last});
        sb.job_batch.push_back(starts);
        jobs_in_batch++;
        if (!cfg.stop) begin
          reads_wanted += job.kind == JobContinue ? 2 : (job.len != 0 ? 1 : 0);
          reads_needed.push_back(reads_wanted);
          if (job.batch_last) begin
            last_job_seen = 1'b1;
          end
        end
      end
      if (reads_needed.size() != 0 && reads_in_batch >= reads_needed[0]) begin
        automatic int unsigned due = cycle + $urandom_range(result_delay_max, 1);
        if (result_due.size() != 0 && result_due[$] > due) begin
          due = result_due[$];
        end
        void'(reads_needed.pop_front());
        result_due.push_back(due);
      end
      if (cfg.stop) begin
        reads_needed.delete();
        result_due.delete();
      end else if (result_due.size() != 0 && result_due[0] <= cycle) begin
        void'(result_due.pop_front());
        result_fire <= 1'b1;
      end
      results_left <= result_due.size() + reads_needed.size();
    end
  end

  // Back end. Trace and table writes end some time after the last result, and
  // after batch stop every unit drains within a random delay.
  logic        backend_busy;
  bit          finishing;
  bit          draining;
  int unsigned trace_due;
  int unsigned table_due;
  int unsigned idle_due;
  int unsigned drain_due;
  bit          wr_err_armed;
  int unsigned wr_err_due;

  // One unit, like gw_mult in its clearing pass, empties some time after the writes
  logic        slow_busy;
  int unsigned slow_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      slow_busy <= 1'b0;
    end else if (cfg.start) begin
      slow_busy <= 1'b1;
      slow_due = 0;
    end else if (slow_busy && !backend_busy) begin
      if (slow_due == 0) begin
        slow_due = cycle + $urandom_range(60);
      end else if (cycle >= slow_due) begin
        slow_busy <= 1'b0;
      end
    end
  end

  assign wr_idle = !backend_busy;
  assign unit_empty = {
    !slow_busy, !backend_busy || draining, results_left == 0 && !result_fire, rdma_empty
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      backend_busy <= 1'b0;
      trace_done <= 1'b0;
      table_done <= 1'b0;
      wr_err <= 1'b0;
      finishing = 1'b0;
      draining = 1'b0;
      wr_err_armed = 1'b0;
    end else if (cfg.start) begin
      starts++;
      jobs_in_batch  = 0;
      reads_in_batch = 0;
      last_job_seen  = cfg.real_rows == 0;
      sb.cfg_log.push_back('{int'(cfg.hash), cfg.layout == LayoutColMajor, int'(cfg.field),
                           cfg.encoding == EncMontgomery, int'(cfg.height), int'(cfg.real_rows),
                           cfg.col_stride, cfg.trace_base, cfg.result_base, cfg.mult_base,
                           cfg.logup, cfg.alpha});
      if (backend_busy || cfg.active == 1'b0) begin
        sb.fail("cfg.start while the back end is busy or without active");
      end
      backend_busy <= 1'b1;
      trace_done <= 1'b0;
      table_done <= 1'b0;
      wr_err <= 1'b0;
      finishing = 1'b0;
      draining = 1'b0;
      wr_err_armed = 1'b0;
    end else if (backend_busy) begin
      if (cfg.stop) begin
        if (!draining) begin
          draining  = 1'b1;
          drain_due = cycle + $urandom_range(drain_delay_max, 1);
        end else if (cycle >= drain_due) begin
          backend_busy <= 1'b0;
        end
      end else begin
        if (inj_pending && inj.kind == InjWriteErr && starts == inj_batch && jobs_in_batch != 0
            && !wr_err_armed) begin
          wr_err_armed = 1'b1;
          wr_err_due   = cycle + $urandom_range(30, 1);
        end
        if (wr_err_armed && inj_pending && cycle >= wr_err_due) begin
          wr_err <= 1'b1;
          wr_err_resp <= inj.resp;
          wr_err_addr <= inj.addr;
          inj_pending = 1'b0;
        end
        if (!finishing && !(inj_pending && starts == inj_batch) && last_job_seen
            && results_left == 0 && !result_fire) begin
          finishing = 1'b1;
          trace_due = cycle + $urandom_range(finish_delay_max, 1);
          table_due = cycle + $urandom_range(finish_delay_max, 1);
          idle_due  = (trace_due > table_due ? trace_due : table_due) + $urandom_range(20, 0);
        end
        if (finishing && cycle >= trace_due) begin
          trace_done <= 1'b1;
        end
        if (finishing && cycle >= table_due) begin
          table_done <= 1'b1;
        end
        if (finishing && cycle >= idle_due) begin
          backend_busy <= 1'b0;
        end
      end
    end
  end

  // Completion source: command, then the record beat, then done after a delay
  logic        ccmd_ready;
  logic        cdata_ready;
  logic        cdone;
  logic        cerr;
  bit          cmd_seen;
  bit          data_seen;
  bit          b_armed;
  int unsigned b_due;
  addr48_t     cmd_addr_seen;
  line_t       data_seen_value;
  int unsigned cpl_fail_next = 0;

  assign cpl.cmd_ready = ccmd_ready;
  assign cpl.ready = cdata_ready;
  assign cpl.done = cdone;
  assign cpl.err = cerr;

  always @(posedge clk) begin
    if (!rst_n) begin
      ccmd_ready <= 1'b0;
      cdata_ready <= 1'b0;
      cdone <= 1'b0;
      cerr <= 1'b0;
      cmd_seen  = 1'b0;
      data_seen = 1'b0;
      b_armed   = 1'b0;
    end else begin
      cdone <= 1'b0;
      cerr  <= 1'b0;
      if (cpl.cmd_valid && cpl.cmd_ready) begin
        cmd_seen = 1'b1;
        cmd_addr_seen = cpl.cmd_addr;
        if (cpl.cmd_beats != 32'd1) begin
          sb.fail($sformatf("completion command of %0d beats", cpl.cmd_beats));
        end
        if (!wr_idle || unit_empty != '1) begin
          sb.fail("completion requested before every unit is empty");
        end
      end
      if (cpl.valid && cpl.ready) begin
        data_seen = 1'b1;
        data_seen_value = cpl.data;
        if (cpl.strb != '1) begin
          sb.fail("completion beat without every byte enabled");
        end
      end
      if (cmd_seen && data_seen && !b_armed) begin
        b_armed = 1'b1;
        b_due   = cycle + $urandom_range(cpl_b_delay_max, 1);
      end
      if (b_armed && cycle >= b_due) begin
        cdone <= 1'b1;
        cerr  <= cpl_fail_next != 0;
        sb.cpl_log.push_back('{cmd_addr_seen, data_seen_value, cpl_fail_next != 0});
        if (cpl_fail_next != 0) begin
          cpl_fail_next--;
        end
        cmd_seen  = 1'b0;
        data_seen = 1'b0;
        b_armed   = 1'b0;
      end
      ccmd_ready  <= !cmd_seen && $urandom_range(99) < cpl_ready_pct;
      cdata_ready <= cmd_seen && !data_seen && $urandom_range(99) < cpl_ready_pct;
    end
  end

  // Host register access. One process owns the port and serves requests in
  // order, so callers stay small.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          check;
    string       what;
  } bus_op_t;

  bus_op_t            bus_queue      [$];
  int unsigned        bus_issued = 0;
  int unsigned        bus_served = 0;
  logic        [31:0] bus_result;

  initial begin
    forever begin
      bus_op_t op;
      wait (bus_queue.size() != 0);
      op = bus_queue.pop_front();
      if (op.write) begin
        awvalid <= 1'b1;
        awaddr  <= op.addr;
        wvalid  <= 1'b1;
        wdata   <= op.data;
        wstrb   <= op.strb;
        do @(posedge clk); while (!(awvalid && awready));
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b1;
        do @(posedge clk); while (!(bvalid && bready));
        bready <= 1'b0;
      end else begin
        arvalid <= 1'b1;
        araddr  <= op.addr;
        do @(posedge clk); while (!(arvalid && arready));
        arvalid <= 1'b0;
        rready  <= 1'b1;
        do @(posedge clk); while (!(rvalid && rready));
        bus_result = rdata;
        rready <= 1'b0;
        if (op.check) begin
          sb.checks++;
          if (rdata !== op.data) begin
            sb.fail($sformatf(
                    "%s: register 0x%03h reads 0x%08h, expected 0x%08h",
                    op.what,
                    op.addr,
                    rdata,
                    op.data
                    ));
          end
        end
      end
      bus_served++;
    end
  end

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hf);
    int unsigned ticket = bus_issued++;
    bus_queue.push_back('{1'b1, addr, data, strb, 1'b0, ""});
    wait (bus_served > ticket);
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    int unsigned ticket = bus_issued++;
    bus_queue.push_back('{1'b0, addr, 32'd0, 4'd0, 1'b0, ""});
    wait (bus_served > ticket);
    data = bus_result;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    int unsigned ticket = bus_issued++;
    bus_queue.push_back('{1'b0, addr, value, 4'd0, 1'b1, what});
    wait (bus_served > ticket);
  endtask

  // Ring set-up
  addr48_t     dring_base;
  addr48_t     cring_base;
  int unsigned dring_log2;
  int unsigned cring_log2;

  task automatic reset_all();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    mem.lines.delete();
    mem.clear_rules();
    model.model_reads.delete();
    sb.clear();
    starts = 0;
    cpl_fail_next = 0;
    inj = new();
    inj_pending = 1'b0;
    host.tail = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic setup_rings(input addr48_t dbase, input int unsigned dlog2, input addr48_t cbase,
                             input int unsigned clog2);
    dring_base = dbase;
    cring_base = cbase;
    dring_log2 = dlog2;
    cring_log2 = clog2;
    model.base = dbase;
    model.log2 = dlog2;
    model.keccak_build = KECCAK;
    model.ripemd_build = RIPEMD;
    model.logup_build = LOGUP;
    sb.instance_id = InstanceId;
    sb.cring_base = cbase;
    sb.cring_log2 = clog2;
    sb.dring_log2 = dlog2;
    axil_write(RegDringBaseLo, dbase[31:0]);
    axil_write(RegDringBaseHi, 32'(dbase[47:32]));
    axil_write(RegDringSize, dlog2);
    axil_write(RegCringBaseLo, cbase[31:0]);
    axil_write(RegCringBaseHi, 32'(cbase[47:32]));
    axil_write(RegCringSize, clog2);
    axil_write(RegIrqEnable, 32'h7);
    axil_write(RegCtrl, 32'h1);
  endtask

  task automatic doorbell();
    axil_write(RegDringTail, host.tail);
  endtask

  task automatic wait_quiet(input int unsigned completions);
    int unsigned start_cycle = cycle;
    while (!(sb.cpl_log.size() >= completions && !ctl.busy && dbeats.size() == 0
             && dstored.size() == 0 && !held)) begin
      @(posedge clk);
      if (cycle - start_cycle > WatchdogCycles) begin
        sb.fail($sformatf("watchdog: %0d of %0d completions", sb.cpl_log.size(), completions));
        $fatal(1, "tb_desc: watchdog");
      end
    end
    repeat (50) @(posedge clk);
    if (sb.cpl_log.size() != completions) begin
      sb.fail($sformatf("%0d completions, expected %0d", sb.cpl_log.size(), completions));
    end
  endtask

  // Post a list, ring once, and check every completion and the final pointers.
  // One process runs every ring so the code exists once.
  typedef struct {
    string       what;
    Injection    inj;
    int unsigned inj_index;
  } run_req_t;

  run_req_t    run_queue      [$];
  int unsigned run_issued = 0;
  int unsigned run_served = 0;
  Outcome      run_result     [$];

  initial begin
    forever begin
      run_req_t    req;
      int unsigned head;
      logic [31:0] value;
      wait (run_queue.size() != 0);
      req = run_queue.pop_front();
      axil_read(RegDringHead, value);
      head = value;
      run_result.delete();
      model.expect_ring(run_result, head, host.tail, req.inj, req.inj_index);
      doorbell();
      wait_quiet(sb.cpl_checked + run_result.size());
      if (verbose) begin
        foreach (run_result[i]) begin
          $display("  %s: batch at %0d status %0d reason %0d offset %0d next %0d%s", req.what,
                   run_result[i].start, run_result[i].status, run_result[i].reason,
                   run_result[i].offset, run_result[i].next_head,
                   run_result[i].halt ? " halt" : "");
        end
      end
      sb.check_outcomes(run_result, req.what);
      expect_reg(RegDringHead, run_result.size() != 0 ? run_result[$].next_head : head, {
                 req.what, " head"});
      expect_reg(RegCringTail, sb.cpl_tail, {req.what, " completion tail"});
      expect_reg(RegStatus, {30'd0, run_result.size() != 0 && run_result[$].halt, 1'b0}, {
                 req.what, " status"});
      expect_reg(RegCntBatches, sb.batches_ok + sb.batches_bad, {req.what, " batch count"});
      expect_reg(RegCntErrors, sb.batches_bad, {req.what, " error count"});
      run_served++;
    end
  end

  task automatic run_ring_list(ref Outcome list[$], input string what,
                               input Injection batch_inj = null, input int unsigned inj_index = 0);
    int unsigned ticket = run_issued++;
    run_queue.push_back('{what, batch_inj, inj_index});
    wait (run_served > ticket);
    list = run_result;
  endtask

  task automatic run_ring(input string what, input Injection batch_inj = null,
                          input int unsigned inj_index = 0);
    Outcome list[$];
    run_ring_list(list, what, batch_inj, inj_index);
  endtask

  // Consume every record so the completion ring never fills
  task automatic host_consume();
    axil_write(RegCringHead, sb.cpl_tail);
  endtask

  // Scenarios
  task automatic check_irq(input logic [2:0] value, input string what);
    expect_reg(RegIrqStatus, {29'd0, value}, what);
    sb.checks++;
    if (irq !== (value != 0)) begin
      sb.fail($sformatf("%s: irq pin %0d", what, irq));
    end
    axil_write(RegIrqStatus, 32'h7);
  endtask

  // Good batches: edge lengths, continuations, empty, exact fill, ring wrap
  task automatic scenario_good();
    setup_rings(48'h1_2000_0000, 4, 48'h0_8000_0000, 3);

    host.post(host.good_start(9));
    host.post(make_msg(0, 48'h5000_0000_0001));
    host.post(make_msg(55, 48'h5000_0000_1003));
    host.post(make_msg(56, 48'h5000_0000_2000));
    host.post(make_msg(63, 48'h5000_0000_3fff));
    host.post(make_msg(64, 48'h5000_0000_4020));
    host.post(make_cont(3, 48'h5000_0001_0007, ChainBase + 48'h40));
    host.post(make_msg(4096, 48'h5000_0000_5001));
    host.post(make_end(1'b1));
    run_ring("edge lengths");
    check_irq(3'b001, "done interrupt");
    host_consume();

    host.post_good(0);
    run_ring("empty batch");
    check_irq(3'b000, "no interrupt without the batch-end bit");
    host_consume();

    host.post(host.good_start(3, 65));
    host.post(make_msg(55, 48'h5000_0000_0100));
    host.post(make_end(1'b0));
    host.post(host.good_start(4, 130));
    host.post(make_msg(0, 48'h5000_0000_0200));
    host.post(make_cont(1, 48'h5000_0000_0300, ChainBase));
    host.post(make_end(1'b0));
    host.post(host.good_start(2, 64));
    host.post(make_end(1'b0));
    run_ring("exact fill");
    host_consume();

    for (int round = 0; round < 6; round++) begin
      host.post_good($urandom_range(4), BigHeight, 1'b1);
      host.post_good($urandom_range(3));
      run_ring($sformatf("wrap round %0d", round));
      host_consume();
    end
  endtask

  // One malformed batch and a good one behind it in the same doorbell
  task automatic bad_then_good(input string what, input line_t bad[$]);
    Outcome list[$];
    Outcome first_bad = null;
    foreach (bad[i]) host.post(bad[i]);
    host.post_good(1);
    run_ring_list(list, what);
    foreach (list[i]) begin
      if (first_bad == null && list[i].status != StOk) first_bad = list[i];
    end
    if (first_bad == null) begin
      expect_reg(RegErrLog, 32'h0, {what, " nothing logged"});
    end else begin
      expect_reg(RegErrLog, {15'd0, 1'b1, first_bad.reason, 8'(first_bad.status)}, {
                 what, " first error logged"});
      expect_reg(RegErrAddrLo, first_bad.err_addr[31:0], {what, " error address"});
      expect_reg(RegErrAddrHi, 32'(first_bad.err_addr[47:32]), {what, " error address high"});
      axil_write(RegErrLog, 32'h1);
    end
    axil_write(RegIrqStatus, 32'h7);
    host_consume();
  endtask

  task automatic scenario_malformed();
    setup_rings(48'h0_4400_0000, 6, 48'h0_8800_0000, 4);
    host.malformed_cases();
    foreach (host.case_names[i]) begin
      line_t b[$];
      host.case_batch(i, b);
      bad_then_good(host.case_names[i], b);
    end
  endtask


  // Read errors in the check pass
  task automatic scenario_check_reads();
    Outcome list[$];
    setup_rings(48'h0_4400_0000, 5, 48'h0_8800_0000, 4);

    // An unreadable entry: the search meets it again and the ring halts
    host.post_good(0);
    host.post(host.good_start(4));
    host.post(make_msg(7, 48'h77));
    host.post(make_msg(8, 48'h88));
    host.post(make_end(0));
    host.set_fail_rule(host.wrap(host.tail - 2), 32'hffff_ffff, Decerr);
    host.post_good(1);
    run_ring("unreadable entry");
    check_irq(3'b111, "read error and halt interrupts");
    expect_reg(RegErrLog, 32'h0001_0001, "read error logged");
    axil_write(RegErrLog, 0);
    mem.clear_rules();
    model.model_reads.delete();
    begin
      logic [31:0] head;
      axil_read(RegDringHead, head);
      model.expect_ring(list, head, host.tail, null, 0);
    end
    axil_write(RegCtrl, 32'h5);
    wait_quiet(sb.cpl_checked + list.size());
    sb.check_outcomes(list, "after restart");
    expect_reg(RegStatus, 0, "running again");
    host_consume();

    // The batch-start fails once: it is read again and the search skips the batch
    host.post(host.good_start(3));
    host.set_fail_rule(host.wrap(host.tail - 1), 32'h1);
    host.post(make_msg(1, 48'h1));
    host.post(make_end(1));
    host.post_good(2);
    run_ring("batch-start fails once");
    host_consume();

    // Twice: the ring halts at the batch-start, and a restart runs it
    mem.clear_rules();
    model.model_reads.delete();
    host.post(host.good_start(3));
    host.set_fail_rule(host.wrap(host.tail - 1), 32'h3, Decerr);
    host.post(make_msg(1, 48'h1));
    host.post(make_end(1));
    host.post_good(1);
    run_ring("batch-start fails twice");
    check_irq(3'b111, "halt after the second failure");
    list.delete();
    begin
      logic [31:0] head;
      axil_read(RegDringHead, head);
      model.expect_ring(list, head, host.tail, null, 0);
    end
    axil_write(RegCtrl, 32'h5);
    wait_quiet(sb.cpl_checked + list.size());
    sb.check_outcomes(list, "batch-start readable again");
    host_consume();

    // An error on a descriptor past the batch-end is dropped with it: the
    // first line of the batch reads it once, and the next batch reads it again
    mem.clear_rules();
    model.model_reads.delete();
    host.post_good(1);
    host.set_fail_rule(host.tail, 32'h1);
    model.model_reads[model.daddr(host.tail)] = 1;
    host.post_good(1);
    run_ring("error past the batch-end");
    host_consume();
  endtask

  // Errors and abort while a batch runs
  task automatic scenario_run_errors();
    Injection        one;
    Outcome          list  [$];
    logic     [31:0] value;
    setup_rings(48'h0_6600_0000, 5, 48'h0_9900_0000, 3);

    // Abort before the commit point
    host.post_good(5);
    host.post_good(2);
    one = new();
    one.kind = InjAbort;
    inj = one;
    inj_batch = starts + 1;
    inj_pending = 1'b1;
    fork
      run_ring("abort in the run pass", one, 0);
      begin
        wait (starts == inj_batch && jobs_in_batch != 0);
        axil_write(RegCtrl, 32'h3);
        inj_pending = 1'b0;
      end
    join
    check_irq(3'b011, "abort interrupts");
    expect_reg(RegErrLog, 32'h0001_0005, "abort logged");
    expect_reg(RegErrAddrLo, 0, "abort has no address");
    axil_write(RegErrLog, 0);
    host_consume();

    // Abort after the commit point has no effect
    host.post_good(3);
    fork
      run_ring("abort after the commit point");
      begin
        wait (cpl.cmd_valid);
        axil_write(RegCtrl, 32'h3);
      end
    join
    check_irq(3'b000, "late abort sets nothing");
    host_consume();

    // Abort with no batch running
    axil_write(RegCtrl, 32'h3);
    repeat (20) @(posedge clk);
    expect_reg(RegErrLog, 0, "idle abort");
    expect_reg(RegStatus, 0, "idle abort status");
    check_irq(3'b000, "idle abort interrupts");

    // Read error on a message beat
    host.post(host.good_start(6));
    host.post(make_msg(100, 48'h5000_0000_0100));
    host.post(make_msg(200, 48'h5000_0000_0200));
    host.post(make_cont(2, 48'h5000_0000_0300, ChainBase));
    host.post(make_msg(0, 48'h5000_0000_0400));
    host.post(make_end(0));
    one = new();
    one.kind = InjReadErr;
    one.at = 2;
    one.resp = Decerr;
    one.addr = 48'h5abc_dead_bee0;
    inj = one;
    inj_batch = starts + 1;
    inj_pending = 1'b1;
    host.post_good(1);
    run_ring("message read error", one, 0);
    check_irq(3'b011, "read error interrupts");
    expect_reg(RegErrLog, 32'h0001_0001, "read error logged");
    expect_reg(RegErrAddrLo, 32'hdead_bee0, "read error address");
    expect_reg(RegErrAddrHi, 32'h5abc, "read error address high");
    axil_write(RegErrLog, 0);
    host_consume();

    // Write error
    host.post_good(4);
    one = new();
    one.kind = InjWriteErr;
    one.resp = Slverr;
    one.addr = 48'h3_0000_4000;
    inj = one;
    inj_batch = starts + 1;
    inj_pending = 1'b1;
    host.post_good(0);
    run_ring("write error", one, 0);
    check_irq(3'b011, "write error interrupts");
    axil_write(RegErrLog, 0);
    host_consume();

    // A descriptor that reads in the check pass and fails from then on. The
    // count finds the next batch, where a search would halt on that descriptor.
    host.post(host.good_start(5));
    host.post(make_msg(9, 48'h99));
    host.post(make_cont(2, 48'h98, ChainBase));
    host.set_fail_rule(host.wrap(host.tail - 1), 32'hffff_fffe);
    host.post(make_msg(10, 48'h97));
    host.post(make_end(0));
    host.post_good(1);
    run_ring("descriptor read error in the run pass");
    check_irq(3'b011, "run pass read error");
    axil_write(RegErrLog, 0);
    host_consume();
    mem.clear_rules();
    model.model_reads.delete();

    desc_error_on_arrival("descriptor read error on arrival", 1'b0);
    desc_error_on_arrival("descriptor read error before an abort", 1'b1);

    // Error B on the record: halt, nothing moves, and a restart runs the batch again
    host.post_good(2, BigHeight, 1'b1);
    axil_read(RegDringHead, value);
    list.delete();
    model.expect_ring(list, value, host.tail, null, 0);
    cpl_fail_next = 1;
    doorbell();
    wait_quiet(sb.cpl_checked + 1);
    begin
      int unsigned failed_slot = sb.cpl_tail;
      sb.check_record(list[0], "record with error B");
      expect_reg(RegCringTail, failed_slot, "tail stays");
      expect_reg(RegDringHead, value, "head stays");
      expect_reg(RegStatus, 32'h2, "halted");
      expect_reg(RegErrLog, 32'h0001_0006, "completion write error logged");
      expect_reg(RegErrAddrLo, 32'(cring_base + 48'(sb.slot_bytes(failed_slot))), "record address");
      check_irq(3'b110, "error and halt");
      axil_write(RegErrLog, 0);
      axil_write(RegCtrl, 32'h5);
      wait_quiet(sb.cpl_checked + 1);
      sb.check_record(list[0], "record again");
      sb.check_started(list[0], "batch again");
      sb.check_started(list[0], "second run");
    end
    sb.batches_ok++;
    expect_reg(RegCntBatches, sb.batches_ok + sb.batches_bad, "one record counted");
    expect_reg(RegDringHead, list[0].next_head, "head after the retry");
    check_irq(3'b001, "done after the retry");
    host_consume();
  endtask

  // A run-pass read error on the last entry's descriptor while the first
  // entry's job is held: batch stop must rise in the cycle after the beat's
  // report, not once the entries ahead of it have gone, and an abort written
  // after that report changes nothing.
  int unsigned desc_err_cycle;
  int unsigned stop_cycle;
  bit          stop_seen;

  always @(posedge clk) begin
    if (desc_rd_err) begin
      desc_err_cycle = cycle;
    end
    if (cfg.stop && !stop_seen) begin
      stop_cycle = cycle;
    end
    stop_seen = cfg.stop;
  end

  task automatic desc_error_on_arrival(input string what, input bit abort);
    int unsigned job_pct = job_ready_pct;
    int unsigned start_cycle;
    host.post(host.good_start(7, BigHeight));
    host.post(make_msg(1500, 48'h5000_0000_0100));
    repeat (3) host.post(make_msg(400, 48'h5000_0000_1000));
    host.set_fail_rule(host.tail, 32'hffff_fffe, Slverr);
    host.post(make_msg(400, 48'h5000_0000_2000));
    host.post(make_end(0));
    desc_err_cycle = 0;
    stop_cycle = 0;
    fork
      run_ring(what);
      begin
        wait (cfg.start);
        job_ready_pct = 0;
        start_cycle   = cycle;
        wait (desc_rd_err || cycle - start_cycle > 3000);
        if (abort) begin
          axil_write(RegCtrl, 32'h3);
        end
        wait (cfg.stop || cycle - start_cycle > 3000);
        repeat (2) @(posedge clk);
        sb.checks++;
        if (!cfg.stop || stop_cycle != desc_err_cycle + 1) begin
          sb.fail($sformatf(
                  "%s: read error reported in cycle %0d, batch stop in cycle %0d",
                  what,
                  desc_err_cycle,
                  stop_cycle
                  ));
        end
        job_ready_pct = job_pct;
      end
    join
    expect_reg(RegErrLog, 32'h0001_0001, {what, " read error logged"});
    expect_reg(RegErrAddrLo, 32'(model.daddr(host.tail - 2)), {what, " descriptor address"});
    check_irq(3'b011, {what, " interrupts"});
    axil_write(RegErrLog, 0);
    host_consume();
    mem.clear_rules();
    model.model_reads.delete();
  endtask

  // Completion ring of two records and a host that reads slowly
  task automatic scenario_cring_full();
    Outcome        list  [$];
    logic   [31:0] value;
    // Five batches of up to four descriptors need more than 16 slots
    setup_rings(48'h0_6600_0000, 5, 48'h0_9900_0000, 1);
    repeat (5) host.post_good($urandom_range(2));
    axil_read(RegDringHead, value);
    model.expect_ring(list, value, host.tail, null, 0);
    doorbell();
    wait_quiet(sb.cpl_checked + 2);
    repeat (300) @(posedge clk);
    sb.checks++;
    if (sb.cpl_log.size() != 2) begin
      sb.fail($sformatf("%0d records in a ring of two", sb.cpl_log.size()));
    end
    expect_reg(RegCringTail, 32'h2, "full: same index, other wrap bit");
    expect_reg(RegStatus, 0, "waiting for a free slot is not busy");
    sb.check_record(list[0], "first record");
    sb.check_record(list[1], "second record");
    for (int i = 2; i < 5; i++) begin
      axil_write(RegCringHead, (i - 1) & 3);
      wait_quiet(i + 1);
      sb.check_record(list[i], $sformatf("record %0d after the host read one", i));
      axil_read(RegCringTail, value);
      sb.checks++;
      if (value != ((i + 1) & 3)) begin
        sb.fail($sformatf("completion tail %0d", value));
      end
    end
    foreach (list[i]) begin
      sb.check_started(list[i], $sformatf("batch %0d", i));
    end
    sb.batches_ok += 5;
    expect_reg(RegDringHead, list[4].next_head, "every batch ran");
    host_consume();
  endtask

  // Abort while the check pass waits for descriptors that were never posted
  task automatic scenario_abort_wait();
    Outcome      o;
    int unsigned s;
    setup_rings(48'h0_6600_0000, 4, 48'h0_9900_0000, 3);
    host.post_good(1);
    run_ring("before the wait");
    host_consume();
    s = host.tail;
    host.post(host.good_start(5));
    host.post(make_msg(3, 48'h1));
    host.post(make_msg(4, 48'h2));
    doorbell();
    repeat (400) @(posedge clk);
    expect_reg(RegStatus, 32'h1, "busy while waiting");
    axil_write(RegCtrl, 32'h3);
    wait_quiet(sb.cpl_checked + 1);
    o = new();
    o.start = s;
    o.status = StAborted;
    o.tag = 16'(host.tag_next);
    o.entries = 3;
    o.offset = 0;
    o.reason = 0;
    o.resp = 0;
    o.err_addr = 0;
    o.real_rows = 0;
    sb.check_record(o, "aborted while waiting");
    sb.batches_bad++;
    expect_reg(RegStatus, 32'h2, "the search reached the tail");
    expect_reg(RegDringHead, host.tail, "head at the tail");
    check_irq(3'b111, "abort and halt");
    axil_write(RegErrLog, 0);
    axil_write(RegCtrl, 32'h5);
    host.post_good(2);
    run_ring("after the restart");
    host_consume();
  endtask

  // ENABLE, and DRING_HEAD written while busy and while idle
  task automatic scenario_control();
    logic [31:0] value;
    setup_rings(48'h0_6600_0000, 4, 48'h0_9900_0000, 3);
    axil_write(RegCtrl, 32'h0);
    host.post_good(2);
    doorbell();
    repeat (300) @(posedge clk);
    sb.checks++;
    if (sb.cpl_log.size() != 0 || starts != 0) begin
      sb.fail("a batch ran while ENABLE was 0");
    end
    expect_reg(RegStatus, 0, "disabled is idle");
    axil_write(RegCtrl, 32'h1);
    axil_write(RegDringTail, host.tail);
    wait_quiet(1);
    begin
      Outcome list[$];
      model.expect_ring(list, 0, host.tail, null, 0);
      sb.check_outcomes(list, "enabled");
    end
    host_consume();

    // Head written while a batch runs: ignored
    host.post_good(3);
    inj = new();
    inj.kind = InjLateAbort;
    inj_batch = starts + 1;
    inj_pending = 1'b1;
    fork
      run_ring("head written while busy");
      begin
        wait (starts == inj_batch && jobs_in_batch != 0);
        axil_write(RegDringHead, 32'h3);
        inj_pending = 1'b0;
      end
    join
    host_consume();

    // Head written while idle: the descriptors in between are skipped
    host.post_good(1);
    host.post_good(1);
    axil_read(RegDringHead, value);
    axil_write(RegDringHead, host.wrap(value + 3));
    expect_reg(RegDringHead, host.wrap(value + 3), "head written while idle");
    run_ring("skipped by the host");
    host_consume();

    // A batch posted in two parts: the check pass waits for the second doorbell
    begin
      Outcome list[$];
      logic [31:0] head;
      axil_read(RegDringHead, head);
      host.post(host.good_start(6));
      host.post(make_msg(10, 48'h5000_0000_0010));
      host.post(make_msg(20, 48'h5000_0000_0020));
      doorbell();
      repeat (300) @(posedge clk);
      expect_reg(RegStatus, 32'h1, "waiting for the rest of the batch");
      sb.checks++;
      if (sb.cpl_log.size() != sb.cpl_checked) begin
        sb.fail("a completion before the batch was posted");
      end
      host.post(make_msg(30, 48'h5000_0000_0030));
      host.post(make_cont(2, 48'h5000_0000_0040, ChainBase));
      host.post(make_end(1'b0));
      run_ring("posted in two parts");
      host_consume();
    end

    // ENABLE cleared while a batch runs: that batch ends, the next one waits
    begin
      Outcome             list        [$];
      logic        [31:0] head;
      int unsigned        first_start;
      axil_read(RegDringHead, head);
      host.post_good(4);
      host.post_good(1);
      model.expect_ring(list, head, host.tail, null, 0);
      first_start = starts;
      doorbell();
      wait (starts == first_start + 1);
      axil_write(RegCtrl, 32'h0);
      wait_quiet(sb.cpl_checked + 1);
      repeat (200) @(posedge clk);
      sb.checks++;
      if (starts != first_start + 1) begin
        sb.fail("a batch started with ENABLE cleared");
      end
      sb.check_record(list[0], "batch that saw ENABLE cleared");
      sb.check_started(list[0], "batch that saw ENABLE cleared");
      axil_write(RegCtrl, 32'h4);
      repeat (100) @(posedge clk);
      expect_reg(RegStatus, 0, "RESTART while not halted does nothing");
      sb.checks++;
      if (starts != first_start + 1) begin
        sb.fail("RESTART started a batch while not halted and not enabled");
      end
      axil_write(RegCtrl, 32'h1);
      wait_quiet(sb.cpl_checked + 1);
      sb.check_record(list[1], "batch after ENABLE set again");
      sb.check_started(list[1], "batch after ENABLE set again");
      sb.batches_ok += 2;
      host_consume();
    end

    // A doorbell equal to the tail changes nothing
    doorbell();
    repeat (100) @(posedge clk);
    expect_reg(RegCntBatches, sb.batches_ok + sb.batches_bad, "same tail again");
  endtask

  // Keccak batches: the ID bits, the hash field, reasons 10 to 12 and their
  // rank, and rows at block edges, at exact fill and one row over
  task automatic scenario_keccak();
    logic [31:0] id;
    setup_rings(48'h0_4400_0000, 6, 48'h0_8800_0000, 4);
    id = {IdMagic, IdVersion, 8'(InstanceId)};
    id[IdHashSha256] = 1'b1;
    id[IdHashKeccak] = KECCAK;
    id[IdHashRipemd] = RIPEMD;
    id[6] = LOGUP;
    expect_reg(RegId, id, "ID with the build's hashes");

    host.keccak_cases();
    foreach (host.case_names[i]) begin
      line_t b[$];
      host.case_batch(i, b);
      bad_then_good(host.case_names[i], b);
    end

    // An overflow found on the tail of the last message. The check pass never
    // reaches the batch-end, so the next batch is searched for, and the
    // search halts on the first message, which reads only once.
    if (KECCAK) begin
      host.post(host.good_start(4, 339, Keccak256Code));
      host.post(make_msg(0, 48'h90));
      host.set_fail_rule(host.wrap(host.tail - 1), 32'hffff_fffe);
      host.post(make_msg(7, 48'h91));
      host.post(make_end(1'b0));
      host.post_good(1);
      run_ring("overflow on the last tail, then a search");
      check_irq(3'b111, "overflow and halt");
      axil_write(RegErrLog, 0);
      mem.clear_rules();
      model.model_reads.delete();
      axil_write(RegCtrl, 32'h5);
      run_ring("after the restart");
      host_consume();
    end

    // Random message lengths, each in a batch of its own and then together
    for (int round = 0; round < 8; round++) begin
      host.post_good($urandom_range(6, 1), 1 << 22, 1'b0, $urandom_range(2, 1));
      host.post_good($urandom_range(2), BigHeight, 1'b0, Sha256Code);
      run_ring($sformatf("Keccak round %0d", round));
      host_consume();
    end
  endtask

  // RIPEMD-160 batches: the ID bit, reason 11 without the path, 41 rows a
  // block at the edges, exact fills and overflows, and continuations
  task automatic scenario_ripemd();
    logic [31:0] id;
    setup_rings(48'h0_4600_0000, 6, 48'h0_8a00_0000, 4);
    id = {IdMagic, IdVersion, 8'(InstanceId)};
    id[IdHashSha256] = 1'b1;
    id[IdHashKeccak] = KECCAK;
    id[IdHashRipemd] = RIPEMD;
    id[6] = LOGUP;
    expect_reg(RegId, id, "ID with the build's hashes");

    host.ripemd_cases();
    foreach (host.case_names[i]) begin
      line_t b[$];
      host.case_batch(i, b);
      bad_then_good(host.case_names[i], b);
    end

    for (int round = 0; round < 8; round++) begin
      host.post_good($urandom_range(6, 1), $urandom_range(1) != 0 ? BigHeight : 41 * 30, 1'b0,
                     Ripemd160Code);
      host.post_good($urandom_range(2), BigHeight, 1'b0, Sha256Code);
      run_ring($sformatf("RIPEMD-160 round %0d", round));
      host_consume();
    end
  endtask

  // logUp batches: the ID bit, the challenge and its place, reasons 13 to 18
  // and their rank, and result slots numbered behind the challenge
  task automatic scenario_logup();
    logic [31:0] id;
    setup_rings(48'h0_4800_0000, 6, 48'h0_8c00_0000, 4);
    id = {IdMagic, IdVersion, 8'(InstanceId)};
    id[3] = 1'b1;
    id[4] = KECCAK;
    id[5] = RIPEMD;
    id[6] = LOGUP;
    expect_reg(RegId, id, "ID with the build's paths");

    host.logup_cases();
    foreach (host.case_names[i]) begin
      line_t b[$];
      host.case_batch(i, b);
      bad_then_good(host.case_names[i], b);
    end

    // The run pass takes the entries only, so a challenge that fails after
    // the check pass goes unnoticed, and the first entry's read error is
    // reported at offset 2
    if (LOGUP) begin
      host.post(host.logup_start(4));
      host.set_fail_rule(host.tail, 32'hffff_fffe);
      host.post(host.good_chal());
      host.post(make_msg(9, 48'h99));
      host.post(make_end(0));
      host.post_good(1);
      run_ring("challenge unreadable in the run pass");
      host_consume();
      mem.clear_rules();
      model.model_reads.delete();

      host.post(host.logup_start(5));
      host.post(host.good_chal());
      host.set_fail_rule(host.tail, 32'hffff_fffe);
      host.post(make_msg(9, 48'h99));
      host.post(make_cont(2, 48'h98, ChainBase));
      host.post(make_end(0));
      host.post_good_logup(1);
      run_ring("first logUp entry unreadable in the run pass");
      check_irq(3'b011, "run pass read error");
      axil_write(RegErrLog, 0);
      host_consume();
      mem.clear_rules();
      model.model_reads.delete();
    end

    // logUp batches of random entries between ordinary ones
    for (int round = 0; round < 8; round++) begin
      host.post_good_logup($urandom_range(5), $urandom_range(1) != 0 ? BigHeight : 65 * 6,
                           1'b1);
      host.post_good($urandom_range(3));
      host.post_good_logup($urandom_range(2));
      run_ring($sformatf("logUp round %0d", round));
      host_consume();
    end
  endtask

  // Ring once, with one run-pass error in a started batch one time in three
  task automatic run_random(input string what);
    Outcome             probe              [$];
    int unsigned        candidates         [$];
    logic        [31:0] head;
    Injection           one;
    int unsigned        index;
    int unsigned        started_before = 0;
    axil_read(RegDringHead, head);
    model.expect_ring(probe, head, host.tail, null, 0);
    foreach (probe[i]) begin
      if (probe[i].started && probe[i].reads.size() != 0) candidates.push_back(i);
    end
    if (candidates.size() == 0 || $urandom_range(2) != 0) begin
      run_ring(what);
      return;
    end
    index = candidates[$urandom_range(candidates.size()-1)];
    for (int unsigned i = 0; i <= index; i++) begin
      if (probe[i].started) started_before++;
    end
    one = new();
    case ($urandom_range(
        2
    ))
      0: one.kind = InjAbort;
      1: one.kind = InjReadErr;
      default: one.kind = InjWriteErr;
    endcase
    one.at = 1;
    one.resp = $urandom_range(1) != 0 ? Slverr : Decerr;
    one.addr = {16'h5000, $urandom()} & 48'hffff_ffff_ffe0;
    inj = one;
    inj_batch = starts + started_before;
    inj_pending = 1'b1;
    if (verbose) begin
      $display("  %s: injection %s into list entry %0d, start %0d", what, one.kind.name(), index,
               inj_batch);
    end
    if (one.kind == InjAbort) begin
      fork
        run_ring({what, " with an abort"}, one, index);
        begin
          wait (starts == inj_batch && jobs_in_batch != 0);
          axil_write(RegCtrl, 32'h3);
          inj_pending = 1'b0;
        end
      join
    end else begin
      run_ring({what, one.kind == InjReadErr ? " with a read error" : " with a write error"}, one,
               index);
    end
  endtask

  task automatic scenario_random();
    int unsigned rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned dlog2 = $urandom_range(6, 3);
      reset_all();
      desc_ready_pct = $urandom_range(100, 20);
      desc_lat_max = $urandom_range(80, 2);
      beat_gap_pct = $urandom_range(50);
      withdraw_pct = $urandom_range(60);
      msg_ready_pct = $urandom_range(100, 10);
      job_ready_pct = $urandom_range(100, 10);
      result_delay_max = $urandom_range(200, 1);
      cpl_ready_pct = $urandom_range(100, 10);
      setup_rings({16'h0001, $urandom() & 32'hffff_f000}, dlog2, {
                  16'h0002, $urandom() & 32'hffff_ffe0}, dlog2);
      for (int bell = 0; bell < 4; bell++) begin
        host.post_random((1 << dlog2) - 2);
        run_random($sformatf("round %0d doorbell %0d", r, bell));
        if (ctl.halted) begin
          axil_write(RegCtrl, 32'h5);
        end
        axil_write(RegIrqStatus, 32'h7);
        axil_write(RegErrLog, 0);
        host_consume();
      end
    end
  endtask

  task automatic run_test(input string name);
    reset_all();
    case (name)
      "batches": begin
        scenario_good();
        reset_all();
        scenario_malformed();
        reset_all();
        scenario_check_reads();
      end
      "errors": begin
        scenario_run_errors();
        reset_all();
        scenario_cring_full();
        reset_all();
        scenario_abort_wait();
        reset_all();
        scenario_control();
      end
      "random": scenario_random();
      "keccak": scenario_keccak();
      "keccak_random": begin
        host.hash_mix = 1'b1;
        scenario_random();
      end
      "ripemd": scenario_ripemd();
      "ripemd_random": begin
        host.ripemd_mix = 1'b1;
        scenario_random();
      end
      "logup": scenario_logup();
      "logup_random": begin
        host.logup_mix = 1'b1;
        scenario_random();
      end
      default:  sb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    automatic string test_name;
    automatic int unsigned seed_value = 1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "batches";
    end
    void'($value$plusargs("seed=%d", seed_value));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed_value));
    $display("tb_desc: test %s, seed %0d, KECCAK %0d, RIPEMD %0d, LOGUP %0d", test_name, seed_value,
             KECCAK, RIPEMD, LOGUP);
    run_test(test_name);
    repeat (20) @(posedge clk);
    if (withdrawals == 0) begin
      sb.fail("the descriptor reader never withdrew a beat");
    end
    if (sb.failures == 0 && sb.checks != 0) begin
      $display("PASS tb_desc %s: %0d checks, %0d batches OK, %0d ended with an error as expected",
               test_name, sb.checks, sb.total_ok + sb.batches_ok, sb.total_bad + sb.batches_bad);
      $display("  %0d descriptor beats withdrawn before their handshake", withdrawals);
    end else begin
      $display("FAIL tb_desc %s: %0d failures in %0d checks", test_name, sb.failures, sb.checks);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(64'(WatchdogCycles) * 40);
    $display("FAIL tb_desc: global watchdog");
    $fatal(1);
  end

endmodule
