// gw_regs alone: register map, byte strobes, same-cycle outcomes and reset
module tb_regs;
  import gw_pkg::*;

  localparam int unsigned InstanceId = 6;
  localparam int unsigned WatchdogCycles = 200_000;

  // A build without the Keccak path has SHA-256 only
  localparam logic [31:0] IdValue = {IdMagic, IdVersion, 5'b0_0001, 3'(InstanceId)};

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned failures = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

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

  // The gw_desc side of the control interface, driven here
  gw_ctl_if ctl ();
  logic            dring_head_write;
  ring_ptr_t       dring_head_value;
  logic            cring_reset;

  ring_ptr_t       head = '0;
  ring_ptr_t       cring_tail = '0;
  logic            busy = 1'b0;
  logic            halted = 1'b0;
  logic            ev_done = 1'b0;
  logic            ev_error = 1'b0;
  logic            ev_halt = 1'b0;
  logic            err_valid = 1'b0;
  logic      [7:0] err_code = '0;
  logic      [7:0] err_reason = '0;
  addr_t           err_addr = '0;
  logic            cnt_batch = 1'b0;
  logic            cnt_error = 1'b0;
  logic            cnt_block = 1'b0;
  logic            cnt_beat = 1'b0;
  logic            clearing = 1'b0;

  assign ctl.dring_head = head;
  assign ctl.cring_tail = cring_tail;
  assign ctl.busy = busy;
  assign ctl.halted = halted;
  assign ctl.ev_done = ev_done;
  assign ctl.ev_error = ev_error;
  assign ctl.ev_halt = ev_halt;
  assign ctl.err_valid = err_valid;
  assign ctl.err_code = status_e'(err_code);
  assign ctl.err_reason = malformed_e'(err_reason);
  assign ctl.err_index = '0;
  assign ctl.err_addr = err_addr;
  assign ctl.cnt_batch = cnt_batch;
  assign ctl.cnt_error = cnt_error;

  gw_regs #(
      .INSTANCE_ID(InstanceId)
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
      .cnt_block       (cnt_block),
      .cnt_beat        (cnt_beat),
      .clearing        (clearing),
      .irq             (irq)
  );

  // The head register as gw_desc keeps it, and the pulses seen
  int unsigned head_writes = 0;
  int unsigned cring_resets = 0;
  int unsigned aborts = 0;
  int unsigned restarts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
    end else if (dring_head_write) begin
      head <= dring_head_value;
      head_writes++;
    end
    if (cring_reset) begin
      cring_resets++;
    end
    if (ctl.abort) aborts++;
    if (ctl.restart) restarts++;
  end

  function automatic void fail(input string what);
    failures++;
    if (failures <= 30) begin
      $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  function automatic void expect_value(input logic [31:0] seen, input logic [31:0] value,
                                       input string what);
    checks++;
    if (seen !== value) begin
      fail($sformatf("%s: 0x%08h, expected 0x%08h", what, seen, value));
    end
  endfunction

  // Host accesses. Each returns the cycle of its address handshake.
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output int unsigned accepted);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    do @(posedge clk); while (!(awvalid && awready));
    accepted = cycle;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!(bvalid && bready));
    if (bresp !== RespOkay) fail("write response not OKAY");
    bready <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hf);
    int unsigned accepted;
    write_reg(addr, data, strb, accepted);
    // The pulses to gw_desc leave with the response, so they are counted one edge later
    @(posedge clk);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    if (rresp !== RespOkay) fail("read response not OKAY");
    data = rdata;
    rready <= 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] seen;
    rd(addr, seen);
    expect_value(seen, value, $sformatf("%s (0x%03h)", what, addr));
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // First cycles after reset: the access waits through reset, is picked in the
  // first cycle and taken in the second, since the readies are flops
  task automatic test_first_cycle();
    rst_n   <= 1'b0;
    awvalid <= 1'b1;
    awaddr  <= RegIrqEnable;
    wvalid  <= 1'b1;
    wdata   <= 32'h5;
    wstrb   <= 4'hf;
    // The outputs are flops with a random power-up value, so they are low
    // only from the first edge in reset on
    @(posedge clk);
    repeat (5) begin
      @(posedge clk);
      checks++;
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail("a handshake signal or irq is high in reset");
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
    checks++;
    if (awready || wready) begin
      fail("write taken in the first cycle after reset");
    end
    @(posedge clk);
    checks++;
    if (!(awvalid && awready)) begin
      fail("write not taken in the second cycle after reset");
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!(bvalid && bready));
    bready <= 1'b0;
    expect_reg(RegIrqEnable, 32'h5, "written in the first cycle");

    // A read in the first cycle after the next reset
    rst_n   <= 1'b0;
    arvalid <= 1'b1;
    araddr  <= RegId;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    checks++;
    if (arready) begin
      fail("read taken in the first cycle after reset");
    end
    @(posedge clk);
    checks++;
    if (!(arvalid && arready)) begin
      fail("read not taken in the second cycle after reset");
    end
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    rready <= 1'b0;
    expect_value(rdata, IdValue, "ID read first");
    expect_reg(RegIrqEnable, 32'h0, "reset clears the enables");
  endtask

  task automatic test_reset_values();
    logic [11:0] offsets[$] = '{
        RegCtrl,
        RegStatus,
        RegDringBaseLo,
        RegDringBaseHi,
        RegDringSize,
        RegDringHead,
        RegDringTail,
        RegCringBaseLo,
        RegCringBaseHi,
        RegCringSize,
        RegCringHead,
        RegCringTail,
        RegIrqStatus,
        RegIrqEnable,
        RegErrLog,
        RegErrAddrLo,
        RegErrAddrHi,
        RegCntBatches,
        RegCntErrors,
        RegCntBlocks,
        RegCntBeats,
        12'h00c,
        12'h024,
        12'h044,
        12'h080,
        12'h7fc,
        12'hffc
    };
    expect_reg(RegId, IdValue, "ID");
    foreach (offsets[i]) begin
      expect_reg(offsets[i], 32'h0, "reset value");
    end
    expect_reg(12'h003, IdValue, "low address bits ignored");
    wr(12'h0f0, 32'hffff_ffff);
    wr(RegId, 32'h0);
    expect_reg(RegId, IdValue, "ID is read-only");
    expect_reg(12'h0f0, 32'h0, "unmapped write ignored");
  endtask

  task automatic test_rings();
    wr(RegDringBaseLo, 32'hffff_ffff);
    wr(RegDringBaseHi, 32'hffff_ffff);
    expect_reg(RegDringBaseLo, 32'hffff_ffe0, "ring base low");
    expect_reg(RegDringBaseHi, 32'h0000_ffff, "ring base high");
    checks++;
    if (ctl.dring_base !== 48'hffff_ffff_ffe0) fail("ring base to gw_desc");

    // Disabled ring: pointers hold 0 and ignore writes
    head_writes = 0;
    wr(RegDringTail, 32'h5);
    wr(RegDringHead, 32'h5);
    expect_reg(RegDringTail, 0, "tail of a disabled ring");
    expect_value(head_writes, 0, "head write to a disabled ring");

    wr(RegDringSize, 32'h25);
    expect_reg(RegDringSize, 32'h5, "ring size field");
    expect_value(head_writes, 1, "size write clears the head");
    wr(RegDringTail, 32'h1_ffff);
    expect_reg(RegDringTail, 32'h3f, "tail keeps index and wrap bit");
    checks++;
    if (ctl.dring_tail !== 17'h3f) fail("tail to gw_desc");
    wr(RegDringHead, 32'h1234);
    expect_reg(RegDringHead, 32'h34, "head write reaches gw_desc, masked");
    wr(RegDringSize, 32'h3);
    expect_reg(RegDringTail, 32'h0, "size write clears the tail");
    expect_reg(RegDringHead, 32'h0, "size write clears the head");
    wr(RegDringSize, 32'h11);
    wr(RegDringTail, 32'h7);
    expect_reg(RegDringTail, 32'h0, "size 17 disables the ring");
    wr(RegDringSize, 32'h10);
    wr(RegDringTail, 32'h1_ffff);
    expect_reg(RegDringTail, 32'h1_ffff, "size 16 keeps 17 bits");

    // Completion ring
    cring_resets = 0;
    wr(RegCringBaseLo, 32'h1234_5678);
    wr(RegCringBaseHi, 32'h8765_4321);
    expect_reg(RegCringBaseLo, 32'h1234_5660, "completion base low");
    expect_reg(RegCringBaseHi, 32'h0000_4321, "completion base high");
    wr(RegCringHead, 32'h3);
    expect_reg(RegCringHead, 32'h0, "head of a disabled completion ring");
    wr(RegCringSize, 32'h2);
    expect_value(cring_resets, 1, "completion size write clears its tail");
    wr(RegCringHead, 32'hff);
    expect_reg(RegCringHead, 32'h7, "completion head masked");
    cring_tail <= 17'h5;
    wr(RegCringTail, 32'h0);
    expect_reg(RegCringTail, 32'h5, "completion tail is read-only");
    wr(RegCringSize, 32'h2);
    expect_reg(RegCringHead, 32'h0, "completion size write clears the head");
    expect_value(cring_resets, 2, "and asks gw_desc to clear the tail");

    // Geometry and head are fixed while busy, the doorbell and host head are not
    busy <= 1'b1;
    head_writes  = 0;
    cring_resets = 0;
    wr(RegDringBaseLo, 32'h0);
    wr(RegDringBaseHi, 32'h0);
    wr(RegDringSize, 32'h4);
    wr(RegDringHead, 32'h9);
    wr(RegCringBaseLo, 32'h0);
    wr(RegCringBaseHi, 32'h0);
    wr(RegCringSize, 32'h3);
    wr(RegDringTail, 32'h9);
    wr(RegCringHead, 32'h6);
    expect_reg(RegStatus, 32'h1, "busy");
    expect_reg(RegDringBaseLo, 32'hffff_ffe0, "base kept while busy");
    expect_reg(RegDringBaseHi, 32'h0000_ffff, "base high kept while busy");
    expect_reg(RegDringSize, 32'h10, "size kept while busy");
    expect_reg(RegCringBaseLo, 32'h1234_5660, "completion base kept while busy");
    expect_reg(RegCringBaseHi, 32'h0000_4321, "completion base high kept while busy");
    expect_reg(RegCringSize, 32'h2, "completion size kept while busy");
    expect_value(head_writes, 0, "head write while busy");
    expect_value(cring_resets, 0, "completion size write while busy");
    expect_reg(RegDringTail, 32'h9, "doorbell while busy");
    expect_reg(RegCringHead, 32'h6, "completion head while busy");
    busy <= 1'b0;
    halted <= 1'b1;
    clearing <= 1'b1;
    expect_reg(RegStatus, 32'h6, "halted and clearing");
    halted   <= 1'b0;
    clearing <= 1'b0;
  endtask

  task automatic test_strobes();
    wr(RegDringBaseLo, 32'h0);
    wr(RegDringBaseLo, 32'h1234_5678, 4'b0101);
    expect_reg(RegDringBaseLo, 32'h0034_0060, "bytes 0 and 2");
    wr(RegDringBaseLo, 32'hffff_ffff, 4'b1000);
    expect_reg(RegDringBaseLo, 32'hff34_0060, "byte 3");
    wr(RegDringTail, 32'h0000_0000);
    wr(RegDringTail, 32'h0001_ab00, 4'b0100);
    expect_reg(RegDringTail, 32'h0001_0000, "wrap bit alone");
    wr(RegDringTail, 32'h0000_ab00, 4'b0010);
    expect_reg(RegDringTail, 32'h0001_ab00, "index high byte");
    wr(RegIrqEnable, 32'h7, 4'b1110);
    expect_reg(RegIrqEnable, 32'h0, "enable byte not strobed");
    head_writes = 0;
    wr(RegDringSize, 32'h4, 4'b0000);
    expect_reg(RegDringSize, 32'h10, "no strobe, no write");
    expect_value(head_writes, 0, "no strobe, no pointer reset");
    wr(RegDringSize, 32'h4, 4'b0010);
    expect_reg(RegDringSize, 32'h10, "size byte not strobed");
    expect_value(head_writes, 1, "any strobe resets the pointers");
    expect_reg(RegDringTail, 32'h0, "tail reset by a size write");
  endtask

  // CTRL: ENABLE holds, ABORT and RESTART are one-cycle pulses
  task automatic test_ctrl();
    aborts   = 0;
    restarts = 0;
    wr(RegCtrl, 32'h7);
    expect_reg(RegCtrl, 32'h1, "enable reads back, pulses read 0");
    expect_value(aborts, 1, "one abort pulse");
    expect_value(restarts, 1, "one restart pulse");
    checks++;
    if (!ctl.enable) fail("enable to gw_desc");
    wr(RegCtrl, 32'h2);
    expect_reg(RegCtrl, 32'h0, "abort written with enable 0");
    expect_value(aborts, 2, "second abort pulse");
    wr(RegCtrl, 32'h7, 4'b1110);
    expect_reg(RegCtrl, 32'h0, "control byte not strobed");
    expect_value(aborts, 2, "no abort without the strobe");
  endtask

  // Same cycle: the write goes first, and the read is taken in the cycle after
  // the write response and sees it
  task automatic test_same_cycle();
    int unsigned write_cycle = 0;
    int unsigned read_cycle = 0;
    wr(RegDringSize, 32'h8);
    for (int hold = 0; hold < 3; hold++) begin
      logic [31:0] value = 32'h40 + 32'(hold);
      awvalid <= 1'b1;
      awaddr  <= RegDringTail;
      wvalid  <= 1'b1;
      wdata   <= value;
      wstrb   <= 4'hf;
      arvalid <= 1'b1;
      araddr  <= RegDringTail;
      bready  <= 1'b0;
      fork
        begin
          do @(posedge clk); while (!(awvalid && awready));
          write_cycle = cycle;
          awvalid <= 1'b0;
          wvalid  <= 1'b0;
          repeat (hold) @(posedge clk);
          bready <= 1'b1;
          do @(posedge clk); while (!(bvalid && bready));
          bready <= 1'b0;
        end
        begin
          do @(posedge clk); while (!(arvalid && arready));
          read_cycle = cycle;
          arvalid <= 1'b0;
          rready  <= 1'b1;
          do @(posedge clk); while (!(rvalid && rready));
          rready <= 1'b0;
          expect_value(rdata, value, "read beside a write returns the written value");
        end
      join
      expect_value(read_cycle, write_cycle + 2 + hold, "read taken after the write response");
    end
  endtask

  // Interrupt status: W1C, a set beating a clear, and the masked level
  task automatic test_irq();
    int unsigned accepted;
    int unsigned event_cycle;
    wr(RegIrqEnable, 32'h7);
    ev_done <= 1'b1;
    ev_halt <= 1'b1;
    @(posedge clk);
    ev_done <= 1'b0;
    ev_halt <= 1'b0;
    expect_reg(RegIrqStatus, 32'h5, "events set their bits");
    checks++;
    if (!irq) fail("irq low with enabled bits set");
    wr(RegIrqEnable, 32'h2);
    @(posedge clk);
    checks++;
    if (irq) fail("irq high with every set bit masked");
    wr(RegIrqStatus, 32'h1);
    expect_reg(RegIrqStatus, 32'h4, "write 1 clears");
    wr(RegIrqStatus, 32'h4, 4'b0000);
    expect_reg(RegIrqStatus, 32'h4, "no strobe, no clear");

    // The clear is performed in the one cycle the event is high, the cycle
    // after the write is taken
    fork
      write_reg(RegIrqStatus, 32'h6, 4'hf, accepted);
      begin
        do @(posedge clk); while (!(awvalid && awready));
        ev_error <= 1'b1;
        event_cycle = cycle;
        @(posedge clk);
        ev_error <= 1'b0;
      end
    join
    expect_value(accepted, event_cycle, "clear performed in the event cycle");
    expect_reg(RegIrqStatus, 32'h2, "set wins over a same-cycle clear");
    checks++;
    if (!irq) fail("irq follows the enabled error bit");
    wr(RegIrqStatus, 32'h7);
    expect_reg(RegIrqStatus, 32'h0, "all cleared");
    @(posedge clk);
    checks++;
    if (irq) fail("irq after clearing");
  endtask

  // Error log: the first error, and a new error beating a clear
  task automatic test_err_log();
    int unsigned accepted;
    int unsigned event_cycle;
    err_valid  <= 1'b1;
    err_code   <= 8'd3;
    err_reason <= 8'd5;
    err_addr   <= 48'h1234_5678_9abc;
    @(posedge clk);
    err_valid <= 1'b0;
    expect_reg(RegErrLog, 32'h0001_0503, "first error");
    expect_reg(RegErrAddrLo, 32'h5678_9abc, "error address low");
    expect_reg(RegErrAddrHi, 32'h0000_1234, "error address high");
    err_valid  <= 1'b1;
    err_code   <= 8'd1;
    err_reason <= 8'd0;
    err_addr   <= 48'h1;
    @(posedge clk);
    err_valid <= 1'b0;
    expect_reg(RegErrLog, 32'h0001_0503, "later errors leave the log");
    wr(RegErrLog, 32'h0, 4'b0000);
    expect_reg(RegErrLog, 32'h0001_0503, "no strobe, no clear");
    wr(RegErrAddrLo, 32'h0);
    expect_reg(RegErrAddrLo, 32'h5678_9abc, "error address is read-only");

    // A clear and a new error in one cycle: the new error stays
    fork
      write_reg(RegErrLog, 32'h0, 4'hf, accepted);
      begin
        do @(posedge clk); while (!(awvalid && awready));
        err_valid <= 1'b1;
        err_code  <= 8'd6;
        err_addr  <= 48'h0000_0800_0040;
        event_cycle = cycle;
        @(posedge clk);
        err_valid <= 1'b0;
      end
    join
    expect_value(accepted, event_cycle, "clear performed in the error cycle");
    expect_reg(RegErrLog, 32'h0001_0006, "new error beats the clear");
    expect_reg(RegErrAddrLo, 32'h0800_0040, "address of the new error");
    wr(RegErrLog, 32'h1);
    expect_reg(RegErrLog, 32'h0, "cleared");
    expect_reg(RegErrAddrLo, 32'h0, "address cleared");
    expect_reg(RegErrAddrHi, 32'h0, "address high cleared");
  endtask

  // Counters, and a read in the cycle of an increment returning the old value
  task automatic test_counters();
    logic [31:0] value;
    repeat (5) begin
      cnt_block <= 1'b1;
      cnt_batch <= 1'b1;
      @(posedge clk);
    end
    cnt_block <= 1'b0;
    cnt_batch <= 1'b0;
    cnt_error <= 1'b1;
    cnt_beat  <= 1'b1;
    repeat (3) @(posedge clk);
    cnt_error <= 1'b0;
    cnt_beat  <= 1'b0;
    expect_reg(RegCntBlocks, 32'd5, "blocks");
    expect_reg(RegCntBatches, 32'd5, "batches");
    expect_reg(RegCntErrors, 32'd3, "errors");
    expect_reg(RegCntBeats, 32'd3, "beats");
    wr(RegCntBeats, 32'h0);
    expect_reg(RegCntBeats, 32'd3, "counters are read-only");

    // An idle port picks the read in the first cycle and takes it in the second
    arvalid <= 1'b1;
    araddr  <= RegCntBeats;
    @(posedge clk);
    cnt_beat <= 1'b1;
    @(posedge clk);
    checks++;
    if (!(arvalid && arready)) fail("counter read not taken in the second cycle");
    cnt_beat <= 1'b0;
    arvalid  <= 1'b0;
    rready   <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    rready <= 1'b0;
    expect_value(rdata, 32'd3, "read in the increment cycle returns the old value");
    expect_reg(RegCntBeats, 32'd4, "then the new one");
  endtask

  // One access at a time, and reset with a response pending
  task automatic test_one_at_a_time();
    awvalid <= 1'b1;
    awaddr  <= RegIrqEnable;
    wvalid  <= 1'b1;
    wdata   <= 32'h3;
    wstrb   <= 4'hf;
    do @(posedge clk); while (!(awvalid && awready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b1;
    araddr  <= RegIrqEnable;
    repeat (4) begin
      @(posedge clk);
      checks++;
      if (arready || !bvalid) fail("read taken while a write response waits");
    end
    bready <= 1'b1;
    @(posedge clk);
    checks++;
    if (!(bvalid && bready) || arready) fail("read taken with the write response");
    bready <= 1'b0;
    @(posedge clk);
    checks++;
    if (!(arvalid && arready)) fail("read taken the cycle after the response");
    arvalid <= 1'b0;
    @(posedge clk);
    checks++;
    if (!rvalid || rdata !== 32'h3) fail("read after the write");
    // Reset with the read response pending: it is dropped. RVALID is a flop,
    // so it falls at the first edge in reset.
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    checks++;
    if (rvalid || bvalid) fail("response still valid after the first edge in reset");
    rready <= 1'b1;
    rst_n  <= 1'b1;
    repeat (5) begin
      @(posedge clk);
      checks++;
      if (rvalid) fail("response after reset");
    end
    rready <= 1'b0;
    expect_reg(RegIrqEnable, 32'h0, "reset in mid-access clears the register");

    // And with a write response pending
    awvalid <= 1'b1;
    awaddr  <= RegIrqEnable;
    wvalid  <= 1'b1;
    wdata   <= 32'h6;
    do @(posedge clk); while (!(awvalid && awready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    checks++;
    if (bvalid) fail("write response still valid after the first edge in reset");
    bready <= 1'b1;
    rst_n  <= 1'b1;
    repeat (5) begin
      @(posedge clk);
      checks++;
      if (bvalid) fail("write response after reset");
    end
    bready <= 1'b0;
  endtask

  // A write whose address and data arrive apart, with a read of the same
  // register presented in the cycle the first half arrives. The write is not
  // offered until both halves are there, so the read goes first and sees the
  // old value.
  task automatic test_split_same_cycle();
    logic [31:0] old_value;
    logic [31:0] seen;
    int unsigned accepted;
    wr(RegDringSize, 32'h8);
    for (int lead = 0; lead < 2; lead++) begin
      logic [31:0] value = 32'h50 + 32'(lead);
      string what = lead == 0 ? "read beside a write whose address came first"
          : "read beside a write whose data came first";
      rd(RegDringTail, old_value);
      fork
        begin
          if (lead == 0) begin
            awvalid <= 1'b1;
            awaddr  <= RegDringTail;
          end else begin
            wvalid <= 1'b1;
            wdata  <= value;
            wstrb  <= 4'hf;
          end
          repeat (2) @(posedge clk);
          write_reg(RegDringTail, value, 4'hf, accepted);
        end
        begin
          rd(RegDringTail, seen);
          expect_value(seen, old_value, what);
        end
      join
      expect_reg(RegDringTail, value, {what, ", then read back"});
    end
  endtask

  // A host that holds write data back until its read returns. The port must
  // not wait for the data before it takes the read.
  task automatic test_write_data_after_read();
    int unsigned accepted;
    int unsigned waited = 0;
    awvalid <= 1'b1;
    awaddr  <= RegDringTail;
    arvalid <= 1'b1;
    araddr  <= RegDringTail;
    do begin
      @(posedge clk);
      waited++;
    end while (!(arvalid && arready) && waited < 100);
    checks++;
    if (!(arvalid && arready)) fail("read held back by a write address without data");
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    rready <= 1'b0;
    write_reg(RegDringTail, 32'h5c, 4'hf, accepted);
    expect_reg(RegDringTail, 32'h5c, "write whose data followed a read");
  endtask

  initial begin
    automatic int unsigned seed_value = 0;
    void'($value$plusargs("seed=%d", seed_value));
    $display("tb_regs: fixed stimulus, seed %0d for the initial state only", seed_value);
    if ($test$plusargs("split")) begin
      apply_reset(3);
      test_split_same_cycle();
      test_write_data_after_read();
    end else begin
      test_first_cycle();
      apply_reset(3);
      test_reset_values();
      test_rings();
      test_strobes();
      test_ctrl();
      test_same_cycle();
      test_irq();
      test_err_log();
      test_counters();
      test_one_at_a_time();
    end
    repeat (10) @(posedge clk);
    if (failures == 0 && checks != 0) begin
      $display("PASS tb_regs: %0d checks", checks);
    end else begin
      $display("FAIL tb_regs: %0d failures in %0d checks", failures, checks);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(64'(WatchdogCycles) * 10);
    $display("FAIL tb_regs: watchdog");
    $fatal(1);
  end

endmodule
