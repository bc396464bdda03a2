// Testbench of gw_rdma: requests on both destinations against the hashed
// memory image, scenario chosen by +test=<name>, seed by +seed=<n>
module tb_gw_rdma;
  import gw_pkg::*;
  import tb_rdma_pkg::*;

  typedef struct {
    addr_t       addr;
    logic [32:0] len;
    int unsigned next;
  } req_t;

  logic        clk = 1'b0;
  logic        rst_req;
  logic        rst_n;
  string       test;
  int unsigned seed;
  longint      cycle;
  longint      max_cycles;
  int unsigned errors;

  gw_cfg_if cfg ();
  gw_rdreq_if desc_req ();
  gw_rddata_if desc_data ();
  gw_rdreq_if msg_req ();
  gw_msg_if msg ();

  logic        arvalid;
  logic        arready;
  addr_t       araddr;
  logic  [7:0] arlen;
  logic  [2:0] arsize;
  logic  [1:0] arburst;
  logic  [3:0] arcache;
  logic  [2:0] arprot;
  logic        rvalid;
  logic        rready;
  data_t       rdata;
  logic  [1:0] rresp;
  logic        rlast;
  logic  [1:0] desc_resp;
  logic        rd_err;
  logic  [1:0] rd_err_resp;
  addr_t       rd_err_addr;
  logic        desc_arrived;
  logic        desc_rd_err;
  logic        empty;

  gw_rdma dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc_req     (desc_req),
      .desc_data    (desc_data),
      .desc_resp    (desc_resp),
      .msg_req      (msg_req),
      .msg          (msg),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .rd_err       (rd_err),
      .rd_err_resp  (rd_err_resp),
      .rd_err_addr  (rd_err_addr),
      .desc_arrived (desc_arrived),
      .desc_rd_err  (desc_rd_err),
      .empty        (empty)
  );

  tb_axi_rd_slave slave (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  always #5 clk = ~clk;

  // Unused configuration fields
  assign cfg.start       = 1'b0;
  assign cfg.active      = 1'b1;
  assign cfg.layout      = LayoutRowMajor;
  assign cfg.field       = FieldBabyBear;
  assign cfg.encoding    = EncCanonical;
  assign cfg.height      = '0;
  assign cfg.real_rows   = '0;
  assign cfg.col_stride  = '0;
  assign cfg.trace_base  = '0;
  assign cfg.result_base = '0;
  assign cfg.mult_base   = '0;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] FAIL %s: %s", cycle, test, what);
    end
  endfunction

  // Reset is a flop of rst_req, so drivers can see a release one cycle early
  always @(posedge clk) begin
    rst_n <= rst_req;
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL %s seed %0d: watchdog at cycle %0d", test, seed, cycle);
      $fatal(1);
    end
  end

  // Stimulus queues and knobs
  req_t        desc_todo           [$];
  req_t        desc_exp            [$];
  req_t        msg_todo            [$];
  req_t        msg_exp             [$];
  req_t        desc_cur;
  req_t        msg_cur;
  int unsigned req_pct = 70;
  int unsigned desc_ready_pct = 80;
  int unsigned pad_ready_pct = 80;
  bit          desc_stall;
  bit          pad_stall;
  bit          stop_probe;
  longint      rd_err_seen;
  longint      rd_err_expected;
  longint      msg_words;
  longint      first_msg_cycle;
  longint      last_msg_cycle;
  longint      first_r_cycle;
  longint      first_free_cycle;

  // Descriptor requests
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req.valid <= 1'b0;
      desc_exp.delete();
      if (rst_req && msg_todo.size() == 0 && desc_todo.size() != 0) begin
        desc_cur = desc_todo.pop_front();
        desc_req.valid <= 1'b1;
        desc_req.addr  <= desc_cur.addr;
        desc_req.len   <= desc_cur.len;
      end
    end else if (cfg.stop) begin
      desc_todo.delete();
      desc_exp.delete();
      desc_req.valid <= stop_probe && chance(50);
      desc_req.addr  <= {16'($urandom), $urandom} & ~addr_t'('h1f);
      desc_req.len   <= 33'(32 * $urandom_range(8, 1));
      // A request still shown on AR is dropped once AR has taken it
      if (desc_req.valid && !desc_req.ready && !dut.desc_ar_wait) begin
        fail("descriptor request not taken during stop");
      end
    end else begin
      if (desc_req.valid && desc_req.ready) begin
        desc_exp.push_back(desc_cur);
      end
      if (!desc_req.valid || desc_req.ready) begin
        if (desc_todo.size() != 0 && chance(req_pct)) begin
          desc_cur = desc_todo.pop_front();
          desc_req.valid <= 1'b1;
          desc_req.addr  <= desc_cur.addr;
          desc_req.len   <= desc_cur.len;
        end else begin
          desc_req.valid <= 1'b0;
        end
      end
    end
  end

  // Message requests
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_req.valid <= 1'b0;
      msg_exp.delete();
      if (rst_req && msg_todo.size() != 0) begin
        msg_cur = msg_todo.pop_front();
        msg_req.valid <= 1'b1;
        msg_req.addr  <= msg_cur.addr;
        msg_req.len   <= msg_cur.len;
      end
    end else if (cfg.stop) begin
      msg_todo.delete();
      msg_exp.delete();
      msg_req.valid <= stop_probe && chance(50);
      msg_req.addr  <= {16'($urandom), $urandom};
      msg_req.len   <= 33'($urandom_range(5000, 1));
      if (msg_req.valid && !msg_req.ready) begin
        fail("message request not taken during stop");
      end
    end else begin
      if (msg_req.valid && msg_req.ready) begin
        msg_exp.push_back(msg_cur);
        rd_err_expected += longint'(range_err_beats(msg_cur.addr, msg_cur.len));
      end
      if (!msg_req.valid || msg_req.ready) begin
        if (msg_todo.size() != 0 && chance(req_pct)) begin
          msg_cur = msg_todo.pop_front();
          msg_req.valid <= 1'b1;
          msg_req.addr  <= msg_cur.addr;
          msg_req.len   <= msg_cur.len;
        end else begin
          msg_req.valid <= 1'b0;
        end
      end
    end
  end

  // Descriptor arrivals, each reported with its response before its beat is
  // taken. Batch stop drops the stored beats with their reports.
  logic   [1:0] desc_arrivals   [$];
  longint       desc_errs_early;

  always @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      desc_arrivals.delete();
    end else if (desc_arrived) begin
      desc_arrivals.push_back(desc_rd_err ? rd_err_resp : RespOkay);
      if (desc_rd_err != rd_err_resp[1]) begin
        fail($sformatf("descriptor read error %b with response %0d", desc_rd_err, rd_err_resp));
      end
    end
    if (rst_n && desc_rd_err && !desc_arrived) begin
      fail("descriptor read error without an arrival");
    end
  end

  // Descriptor beats: whole beats, last on the request's final one
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_data.ready <= 1'b0;
    end else begin
      if (desc_data.valid && desc_data.ready && !cfg.stop) begin
        if (desc_arrivals.size() == 0) begin
          fail("descriptor beat taken before its arrival was reported");
        end else begin
          automatic logic [1:0] reported = desc_arrivals.pop_front();
          if (reported != desc_resp) begin
            fail($sformatf("descriptor beat arrived with %0d, taken with %0d", reported, desc_resp
                 ));
          end
          if (reported[1]) begin
            desc_errs_early++;
          end
        end
      end
      if (desc_data.valid && desc_data.ready && !cfg.stop) begin
        if (desc_exp.size() == 0) begin
          fail("descriptor beat with no request");
        end else begin
          automatic req_t        head = desc_exp[0];
          automatic addr_t       beat_addr = head.addr + addr_t'(32 * head.next);
          automatic int unsigned beats = int'(head.len >> 5);
          automatic bit          last = (head.next + 1 == beats);
          if (desc_data.data !== mem_beat(
                  beat_addr
              ) || desc_data.bytes != 6'd32 || desc_data.last !== last ||
                  desc_data.err !== (beat_resp(
                  beat_addr
              ) != RespOkay) || desc_resp !== beat_resp(
                  beat_addr
              )) begin
            fail($sformatf(
                 "descriptor beat %0d of %h+%0d: last %b err %b bytes %0d",
                 head.next,
                 head.addr,
                 head.len,
                 desc_data.last,
                 desc_data.err,
                 desc_data.bytes
                 ));
          end
          desc_exp[0].next++;
          if (last) begin
            void'(desc_exp.pop_front());
          end
        end
      end
      desc_data.ready <= !desc_stall && chance(desc_ready_pct);
    end
  end

  // Message words: bytes in stream order from bits 7:0, full except the last
  always @(posedge clk) begin
    if (!rst_n) begin
      msg.ready <= 1'b0;
    end else begin
      if (msg.valid && msg.ready && !cfg.stop) begin
        if (msg_exp.size() == 0) begin
          fail("message word with no request");
        end else begin
          automatic req_t               head = msg_exp[0];
          automatic addr_t              start = head.addr + addr_t'(4 * head.next);
          automatic logic        [32:0] left = head.len - 33'(4 * head.next);
          automatic int unsigned        bytes = (left > 33'd4) ? 4 : int'(left);
          automatic bit                 last = (left <= 33'd4);
          automatic bit                 bad = 1'b0;
          for (int i = 0; i < bytes; i++) begin
            if (msg.data[8*i+:8] !== mem_byte(start + addr_t'(i))) begin
              bad = 1'b1;
            end
          end
          if (bad || int'(msg.bytes) != bytes || msg.last !== last || msg.err !== range_err(
                  start, bytes
              )) begin
            fail($sformatf(
                 "message word %0d of %h+%0d: data %s bytes %0d last %b err %b",
                 head.next,
                 head.addr,
                 head.len,
                 bad ? "wrong" : "ok",
                 msg.bytes,
                 msg.last,
                 msg.err
                 ));
          end
          msg_exp[0].next++;
          if (last) begin
            void'(msg_exp.pop_front());
          end
        end
        msg_words++;
        if (first_msg_cycle < 0) begin
          first_msg_cycle = cycle;
        end
        last_msg_cycle = cycle;
      end
      msg.ready <= !pad_stall && chance(pad_ready_pct);
    end
  end

  // Read errors reported for message beats
  always @(posedge clk) begin
    if (rst_n && rd_err) begin
      rd_err_seen++;
      if (beat_resp(rd_err_addr) == RespOkay || rd_err_resp != beat_resp(rd_err_addr)) begin
        fail($sformatf("read error %0d reported at %h", rd_err_resp, rd_err_addr));
      end
    end
    if (rst_n && rvalid && rready && first_r_cycle < 0) begin
      first_r_cycle = cycle;
    end
    if (rst_n && !(rvalid && rready) && first_r_cycle >= 0 && first_free_cycle < 0) begin
      first_free_cycle = cycle;
    end
  end

  // Scenario helpers
  function automatic addr_t random_base();
    // Leave room below 2^48 for the longest range
    return {1'b0, 15'($urandom), $urandom} & ~addr_t'('h3f_ffff);
  endfunction

  function automatic void add_msg(addr_t addr, logic [32:0] len);
    req_t r;
    r.addr = addr;
    r.len  = len;
    r.next = 0;
    msg_todo.push_back(r);
  endfunction

  function automatic void add_desc(addr_t addr, int unsigned beats);
    req_t r;
    r.addr = {addr[AddrW-1:5], 5'd0};
    r.len  = 33'(32 * beats);
    r.next = 0;
    desc_todo.push_back(r);
  endfunction

  function automatic void add_random(int unsigned count, int unsigned max_len,
                                     int unsigned desc_pct);
    repeat (count) begin
      if (chance(desc_pct)) begin
        add_desc(random_base() + addr_t'($urandom_range(200000)), $urandom_range(8, 1));
      end else begin
        add_msg(random_base() + addr_t'($urandom_range(200000)), 33'($urandom_range(max_len, 1)));
      end
    end
  endfunction

  function automatic bit drained();
    return desc_todo.size() == 0 && desc_exp.size() == 0 && msg_todo.size() == 0
           && msg_exp.size() == 0 && !desc_req.valid && !msg_req.valid && empty
           && slave.outstanding == 0;
  endfunction

  task automatic wait_drained(longint limit);
    longint start = cycle;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "not drained after %0d cycles (desc %0d+%0d, msg %0d+%0d, empty %b)",
             limit,
             desc_todo.size(),
             desc_exp.size(),
             msg_todo.size(),
             msg_exp.size(),
             empty
             ));
        return;
      end
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic stop_batch(int unsigned hold);
    longint start;
    cfg.stop <= 1'b1;
    stop_probe = 1'b1;
    @(posedge clk);
    start = cycle;
    while (!empty || $urandom_range(
        hold
    ) != 0) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail("not empty 5000 cycles into a stop");
        break;
      end
    end
    stop_probe = 1'b0;
    wait_cycles(2);
    if (!empty) begin
      fail("empty fell during stop");
    end
    cfg.stop <= 1'b0;
    @(posedge clk);
  endtask

  // Scenarios
  int unsigned page_backs[11] = '{1, 3, 5, 31, 33, 63, 95, 127, 255, 511, 4095};

  task automatic run_sweep();
    ar_ready_pct = 70;
    r_valid_pct  = 80;
    latency_min  = 2;
    latency_max  = 30;
    for (int offset = 0; offset < 32; offset++) begin
      for (int len = 1; len <= 200; len++) begin
        add_msg(random_base() + addr_t'(32 * $urandom_range(1000)) + addr_t'(offset), 33'(len));
        if ($urandom_range(15) == 0) begin
          add_desc(random_base() + addr_t'($urandom_range(100000)), $urandom_range(8, 1));
        end
      end
    end

    // Long ranges at odd addresses
    add_msg(random_base() + 48'd1001, 33'd1000);
    add_msg(random_base() + 48'd4093, 33'd4096);
    add_msg(random_base() + 48'd77, 33'd4097);
    add_msg(random_base() + 48'd31, 33'd10001);
    add_msg(random_base() + 48'd4095, 33'd70001);

    // 4 KiB crossings at odd addresses, and a carry into address bit 32
    foreach (page_backs[i]) begin
      add_msg(random_base() + 48'h1000 - addr_t'(page_backs[i]), 33'(page_backs[i] + $urandom_range(
              300, 1)));
    end
    add_msg(48'h0000_ffff_ffe3, 33'd100);
    add_msg(48'h7fff_ffff_f001, 33'd8191);
    wait_drained(2_000_000);
  endtask

  task automatic run_errors();
    err_period   = 23;
    ar_ready_pct = 60;
    r_valid_pct  = 70;
    latency_min  = 1;
    latency_max  = 40;
    add_random(1500, 400, 15);
    add_msg(random_base() + 48'd4091, 33'd9000);
    wait_drained(1_000_000);
    if (rd_err_seen != rd_err_expected || rd_err_expected == 0) begin
      fail($sformatf("%0d read errors reported, %0d expected", rd_err_seen, rd_err_expected));
    end
    if (desc_errs_early == 0) begin
      fail("no descriptor read error reported on arrival");
    end
  endtask

  task automatic run_outstanding();
    ar_ready_pct   = 100;
    r_valid_pct    = 100;
    latency_min    = 150;
    latency_max    = 150;
    desc_ready_pct = 100;
    pad_ready_pct  = 100;
    req_pct        = 100;
    for (int i = 0; i < 4; i++) begin
      add_msg(random_base() + addr_t'(32 * i + 7), 33'd3000);
    end
    for (int i = 0; i < 12; i++) begin
      add_desc(random_base(), 8);
    end
    wait_drained(100_000);
    check_outstanding("whole bursts");

    // A message whose first burst is one beat before a page end has more
    // bursts than reads allowed in its 56 reserved beats, and one-beat
    // descriptor reads add more, so only the read limit stops the ninth
    slave.max_outstanding = 0;
    for (int i = 0; i < 4; i++) begin
      add_msg(random_base() + 48'hfe0 + addr_t'(i), 33'd3000);
    end
    for (int i = 0; i < 16; i++) begin
      add_desc(random_base(), 1);
    end
    wait_drained(100_000);
    check_outstanding("short bursts");
  endtask

  function automatic void check_outstanding(string phase);
    if (slave.max_outstanding != MaxReadOutstanding) begin
      fail($sformatf(
           "%s: at most %0d reads outstanding, %0d expected",
           phase,
           slave.max_outstanding,
           MaxReadOutstanding
           ));
    end
    $display("%s: outstanding reads reached %0d", phase, slave.max_outstanding);
  endfunction

  task automatic run_shared();
    longint start;
    ar_ready_pct = 80;
    r_valid_pct = 90;
    latency_min = 10;
    latency_max = 60;

    // Stalled message consumer, descriptors still flow
    pad_stall = 1'b1;
    add_msg(random_base() + 48'd5, 33'd6000);
    add_msg(random_base() + 48'd17, 33'd300);
    wait_cycles(2000);
    for (int i = 0; i < 20; i++) begin
      add_desc(random_base() + addr_t'($urandom_range(100000)), $urandom_range(8, 1));
    end
    start = cycle;
    while (desc_todo.size() != 0 || desc_exp.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("descriptor reads blocked by a stalled message consumer");
        break;
      end
    end
    if (msg_exp.size() == 0) begin
      fail("message finished with its consumer stalled");
    end
    pad_stall = 1'b0;
    wait_drained(100_000);

    // Stalled descriptor consumer, messages still flow
    desc_stall = 1'b1;
    for (int i = 0; i < 6; i++) begin
      add_desc(random_base() + addr_t'($urandom_range(100000)), 8);
    end
    wait_cycles(1000);
    add_msg(random_base() + 48'd3, 33'd20000);
    add_msg(random_base() + 48'd60, 33'd333);
    start = cycle;
    while (msg_todo.size() != 0 || msg_exp.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail("message reads blocked by a stalled descriptor consumer");
        break;
      end
    end
    if (desc_exp.size() == 0) begin
      fail("descriptors finished with their consumer stalled");
    end
    desc_stall = 1'b0;
    wait_drained(100_000);

    // A steady stream of messages with a fast consumer still leaves turns
    // for descriptor reads
    ar_ready_pct   = 100;
    r_valid_pct    = 100;
    latency_min    = 60;
    latency_max    = 100;
    pad_ready_pct  = 100;
    desc_ready_pct = 100;
    req_pct        = 100;
    for (int i = 0; i < 300; i++) begin
      add_msg(random_base(), 33'd257);
    end
    wait_cycles(500);
    for (int i = 0; i < 10; i++) begin
      add_desc(random_base() + addr_t'($urandom_range(100000)), $urandom_range(8, 1));
    end
    start = cycle;
    while (desc_todo.size() != 0 || desc_exp.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("descriptor reads starved by messages");
        break;
      end
    end
    if (msg_todo.size() == 0) begin
      fail("descriptor reads waited for the messages");
    end
    wait_drained(100_000);
  endtask

  task automatic run_stop();
    err_period = 29;
    for (int round = 0; round < 30; round++) begin
      ar_ready_pct = $urandom_range(100, 30);
      r_valid_pct  = $urandom_range(100, 30);
      latency_min  = $urandom_range(20, 1);
      latency_max  = latency_min + $urandom_range(150);

      // The longest message, cut short by the stop
      if (round == 2) begin
        add_msg(random_base() + 48'd4093, MaxMessageBytes);
      end
      add_random(40, 3000, 20);
      wait_cycles($urandom_range(2000, 10));
      stop_batch($urandom_range(20));
    end

    // Clean traffic after the last stop
    add_random(200, 600, 20);
    wait_drained(500_000);
  endtask

  // Every R beat goes into the buffer first, and reads only get the cycles
  // without one, so the first word is timed from the first such cycle.
  task automatic run_rate(int unsigned offset, logic [32:0] len);
    longint latency;
    longint span;
    ar_ready_pct     = 100;
    r_valid_pct      = 100;
    latency_min      = 1;
    latency_max      = 1;
    pad_ready_pct    = 100;
    req_pct          = 100;
    msg_words        = 0;
    first_msg_cycle  = -1;
    first_r_cycle    = -1;
    first_free_cycle = -1;
    add_msg(random_base() + addr_t'(offset), len);
    wait_drained(200_000);
    latency = first_msg_cycle - first_free_cycle;
    span    = last_msg_cycle - first_msg_cycle;
    $display(
        "offset %0d, %0d bytes: first word %0d cycles after the first free cycle, %0d words in %0d cycles",
        offset, len, latency, msg_words, span + 1);
    if (latency > 6) begin
      fail($sformatf("first word %0d cycles after the first free cycle, bound 6", latency));
    end
    if (2 * (msg_words - 1) < span) begin
      fail($sformatf("%0d words in %0d cycles, below one every two cycles", msg_words, span + 1));
    end
  endtask

  // The message consumer stops for long random stretches while descriptor
  // reads and R beats keep the buffer port busy, so a word waiting on the
  // output sees its beat go away and come back many times
  bit     stall_mode;
  longint stall_timer;
  longint desc_in_stall;
  longint r_in_stall;

  always @(posedge clk) begin
    if (rst_n && stall_mode) begin
      if (stall_timer == 0) begin
        pad_stall = !pad_stall;
        stall_timer = pad_stall ? longint'($urandom_range(3000, 50)) :
            longint'($urandom_range(200, 1));
      end else begin
        stall_timer--;
      end
      if (msg.valid && !msg.ready) begin
        desc_in_stall += longint'(desc_data.valid && desc_data.ready);
        r_in_stall += longint'(rvalid && rready);
      end
    end
  end

  task automatic run_stall();
    ar_ready_pct   = 80;
    r_valid_pct    = 70;
    latency_min    = 5;
    latency_max    = 80;
    desc_ready_pct = 60;
    stall_timer    = 0;
    stall_mode     = 1'b1;
    for (int round = 0; round < 12; round++) begin
      // A long message at an odd offset followed by a short one
      add_msg(random_base() + addr_t'(32 * $urandom_range(200)) + 48'd4093, 33'd4096);
      add_msg(random_base() + addr_t'($urandom_range(31)), 33'd55);
      repeat (6) begin
        add_msg(random_base() + addr_t'($urandom_range(4000)), 33'($urandom_range(700, 1)));
      end
      repeat (40) begin
        add_desc(random_base() + addr_t'($urandom_range(100000)), $urandom_range(8, 1));
      end
    end
    wait_drained(3_000_000);
    stall_mode = 1'b0;
    pad_stall  = 1'b0;
    $display("%0d descriptor beats and %0d R beats while a message word waited", desc_in_stall,
             r_in_stall);
    if (desc_in_stall < 100 || r_in_stall < 100) begin
      fail("too few descriptor beats or R beats while a message word waited");
    end
  endtask

  task automatic run_reset();
    for (int round = 0; round < 8; round++) begin
      ar_ready_pct = $urandom_range(100, 50);
      r_valid_pct  = $urandom_range(100, 50);
      latency_min  = $urandom_range(10, 1);
      latency_max  = latency_min + $urandom_range(80);
      add_random(30, 2000, 20);
      wait_cycles($urandom_range(1500, 20));

      // Reset in mid-traffic, memory port alongside
      rst_req <= 1'b0;
      wait_cycles(2);
      msg_todo.delete();
      desc_todo.delete();
      wait_cycles($urandom_range(5, 1));

      // A request in the first cycle after reset
      if (round % 2 == 0) begin
        add_msg(random_base() + addr_t'($urandom_range(31)), 33'($urandom_range(700, 1)));
      end else begin
        add_desc(random_base(), $urandom_range(8, 1));
      end
      rst_req <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      if (!msg_req.valid && !desc_req.valid) begin
        fail("no request in the first cycle after reset");
      end else if (!(msg_req.valid ? msg_req.ready : dut.desc_take)) begin
        // A descriptor request stays with its source until AR takes its
        // last burst, so for it the grant of its first burst counts
        fail("request not taken in the first cycle after reset");
      end
      wait_drained(100_000);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "sweep";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    mem_seed = {$urandom, $urandom};
    $display("tb_gw_rdma test %s seed %0d", test, seed);

    errors          = 0;
    cycle           = 0;
    max_cycles      = 6_000_000;
    rst_req         = 1'b0;
    rst_n           = 1'b0;
    cfg.stop        = 1'b0;
    stop_probe      = 1'b0;
    desc_stall      = 1'b0;
    pad_stall       = 1'b0;
    stall_mode      = 1'b0;
    desc_in_stall   = 0;
    r_in_stall      = 0;
    rd_err_seen     = 0;
    rd_err_expected = 0;
    desc_errs_early = 0;
    first_msg_cycle = -1;
    first_r_cycle   = -1;
    wait_cycles(5);
    rst_req <= 1'b1;
    wait_cycles(2);

    case (test)
      "sweep":       run_sweep();
      "errors":      run_errors();
      "outstanding": run_outstanding();
      "shared":      run_shared();
      "stop":        run_stop();
      "rate": begin
        run_rate(0, 33'd65536);
        run_rate(13, 33'd65543);
      end
      "reset":       run_reset();
      "stall":       run_stall();
      default:       fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(10);
    errors += slave.errors;
    if (errors != 0) begin
      $display("FAIL %s seed %0d: %0d errors", test, seed, errors);
      $fatal(1);
    end
    $display("PASS %s seed %0d: %0d cycles, %0d AR, %0d R beats, %0d read errors", test, seed,
             cycle, slave.ar_count, slave.r_count, rd_err_seen);
    $finish;
  end

endmodule
