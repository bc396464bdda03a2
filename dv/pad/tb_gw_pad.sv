// Testbench of gw_pad fed by gw_rdma: message and continuation jobs against
// padding models written from the SHA-256 and FIPS 202 definitions, scenario
// chosen by +test=<name>, seed by +seed=<n>
module tb_gw_pad #(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0
);
  import gw_pkg::*;
  import tb_rdma_pkg::*;

  typedef struct {
    job_kind_e   kind;
    logic [32:0] len;
    logic [31:0] blocks;
    addr_t       addr;
    addr_t       chain_addr;
    slot_t       slot;
    logic        batch_last;
    longint      reads_before;
  } job_t;

  typedef struct {
    addr_t       addr;
    logic [32:0] len;
  } req_t;

  typedef struct {
    blk_kind_e   kind;
    logic [31:0] word;
    logic        first;
    logic        last;
    logic        cont;
    logic        batch_last;
    slot_t       slot;
  } word_t;

  // SHA-256 initial hash value, H0 first
  localparam logic [31:0] Iv[8] = '{
      32'h6a09e667,
      32'hbb67ae85,
      32'h3c6ef372,
      32'ha54ff53a,
      32'h510e527f,
      32'h9b05688c,
      32'h1f83d9ab,
      32'h5be0cd19
  };

  logic        clk = 1'b0;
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
  gw_job_if job ();
  gw_blk_if blk ();
  gw_blk_if kec ();
  hash_e hash;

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
  logic        rd_err;
  logic  [1:0] rd_err_resp;
  addr_t       rd_err_addr;
  logic        rdma_empty;
  logic        pad_empty;

  gw_rdma u_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc_req     (desc_req),
      .desc_data    (desc_data),
      .desc_resp    (),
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
      .desc_arrived (),
      .desc_rd_err  (),
      .empty        (rdma_empty)
  );

  gw_pad #(
      .KECCAK(KECCAK),
      .RIPEMD(RIPEMD)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .job  (job),
      .msg  (msg),
      .blk  (blk),
      .kec  (kec),
      .empty(pad_empty)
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

  assign cfg.start       = 1'b0;
  assign cfg.active      = 1'b1;
  assign cfg.hash        = hash;
  assign cfg.layout      = LayoutRowMajor;
  assign cfg.field       = FieldBabyBear;
  assign cfg.encoding    = EncCanonical;
  assign cfg.height      = '0;
  assign cfg.real_rows   = '0;
  assign cfg.col_stride  = '0;
  assign cfg.trace_base  = '0;
  assign cfg.result_base = '0;
  assign cfg.mult_base   = '0;

  // No descriptor traffic here
  assign desc_req.valid  = 1'b0;
  assign desc_req.addr   = '0;
  assign desc_req.len    = '0;
  assign desc_data.ready = 1'b1;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] FAIL %s: %s", cycle, test, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL %s seed %0d: watchdog at cycle %0d", test, seed, cycle);
      $fatal(1);
    end
  end

  // Padding model: the message, 0x80, zeros up to 56 mod 64, then the bit
  // length as a 64-bit big-endian number. Words are worked out one at a
  // time, so jobs of any length can be checked.
  typedef struct {
    job_t   job;
    longint next;
  } pending_t;

  pending_t    pending            [$];
  job_t        job_todo           [$];
  req_t        req_todo           [$];
  job_t        job_cur;
  req_t        req_cur;
  int unsigned blk_ready_pct = 70;
  int unsigned req_pct = 70;
  int unsigned job_pct = 70;
  bit          stop_probe;
  longint      words_checked;

  function automatic logic [31:0] mem_word(addr_t addr);
    return {
      mem_byte(addr),
      mem_byte(addr + addr_t'(1)),
      mem_byte(addr + addr_t'(2)),
      mem_byte(addr + addr_t'(3))
    };
  endfunction

  function automatic bit keccak_batch();
    return hash == HashKeccak256 || hash == HashSha3_256;
  endfunction

  function automatic bit ripemd_batch();
    return hash == HashRipemd160;
  endfunction

  function automatic longint chain_words();
    return ripemd_batch() ? longint'(RmdChainWords) : 64'd8;
  endfunction

  function automatic longint job_blocks(job_t j);
    if (keccak_batch()) begin
      return longint'(j.len) / 136 + 1;
    end
    if (j.kind == JobMessage) begin
      return (longint'(j.len) + 9 + 63) / 64;
    end
    return longint'(j.blocks);
  endfunction

  function automatic longint job_words(job_t j);
    return keccak_batch() ? 34 * job_blocks(j) : chain_words() + 16 * job_blocks(j);
  endfunction

  // Keccak padding: the message, the domain byte, zeros, and bit 7 of the
  // last byte of the last block
  function automatic logic [7:0] keccak_byte(job_t j, longint at);
    longint     len = longint'(j.len);
    longint     total = 136 * job_blocks(j);
    logic [7:0] value = 8'h00;
    if (at < len) begin
      value = mem_byte(j.addr + addr_t'(at));
    end else if (at == len) begin
      value = (hash == HashSha3_256) ? 8'h06 : 8'h01;
    end
    if (at == total - 1) begin
      value |= 8'h80;
    end
    return value;
  endfunction

  function automatic word_t keccak_word(job_t j, longint index);
    word_t w;
    w.kind       = BlkMsgWord;
    w.first      = index < 34;
    w.last       = index / 34 == job_blocks(j) - 1;
    w.cont       = 1'b0;
    w.batch_last = j.batch_last && w.last;
    w.slot       = j.slot;
    for (int k = 0; k < 4; k++) begin
      w.word[8*k+:8] = keccak_byte(j, 4 * index + longint'(k));
    end
    return w;
  endfunction

  function automatic logic [7:0] padded_byte(job_t j, longint at);
    longint        len = longint'(j.len);
    longint        total = 64 * job_blocks(j);
    logic   [63:0] bits = 64'(len) * 64'd8;
    if (at < len) begin
      return mem_byte(j.addr + addr_t'(at));
    end else if (at == len) begin
      return 8'h80;
    end else if (at >= total - 8) begin
      return ripemd_batch() ? bits[6'(8*(at-total+8))+:8] : bits[6'(8*(total-1-at))+:8];
    end
    return 8'h00;
  endfunction

  // A RIPEMD-160 block's words and its chaining words from memory are little-endian
  function automatic logic [31:0] order_word(logic [31:0] big_endian);
    logic [31:0] swapped = {<<8{big_endian}};
    return ripemd_batch() ? swapped : big_endian;
  endfunction

  function automatic word_t expected_word(job_t j, longint index);
    word_t  w;
    longint chain = chain_words();
    longint blocks = job_blocks(j);
    longint block = (index < chain) ? 0 : (index - chain) / 16;
    longint pos = 4 * (index - chain);
    if (keccak_batch()) begin
      return keccak_word(j, index);
    end
    w.kind       = (index < chain) ? BlkChainWord : BlkMsgWord;
    w.first      = (block == 0);
    w.last       = (block == blocks - 1);
    w.cont       = (j.kind == JobContinue);
    w.batch_last = j.batch_last && w.last;
    w.slot       = j.slot;
    if (j.kind == JobMessage) begin
      if (index < chain) begin
        w.word = ripemd_batch() ? RmdIv[3'(index)] : Iv[3'(index)];
      end else begin
        for (int k = 0; k < 4; k++) begin
          w.word[8*(3-k)+:8] = padded_byte(j, pos + longint'(k));
        end
        w.word = order_word(w.word);
      end
    end else if (index < chain) begin
      w.word = order_word(mem_word(j.chain_addr + addr_t'(4 * index)));
    end else begin
      w.word = order_word(mem_word(j.addr + addr_t'(pos)));
    end
    return w;
  endfunction

  // Reads as the descriptor unit would issue them for a job. Like the
  // descriptor unit, the job only goes out once all its reads are taken.
  longint reads_pushed;
  longint reads_taken;

  function automatic void add_job(job_t j);
    req_t r;
    if (j.kind == JobMessage) begin
      if (j.len != 0) begin
        r.addr = j.addr;
        r.len  = j.len;
        req_todo.push_back(r);
      end
    end else begin
      r.addr = j.chain_addr;
      r.len  = 33'd32;
      req_todo.push_back(r);
      r.addr = j.addr;
      r.len  = 33'(64 * j.blocks);
      req_todo.push_back(r);
    end
    reads_pushed += (j.kind == JobContinue) ? 2 : longint'(j.len != 0);
    j.reads_before = reads_pushed;
    job_todo.push_back(j);
  endfunction

  function automatic addr_t random_base();
    return {1'b0, 15'($urandom), $urandom} & ~addr_t'('h3f_ffff);
  endfunction

  slot_t next_slot;

  function automatic void add_message(logic [32:0] len, int unsigned offset, bit batch_last);
    job_t j;
    j.kind       = JobMessage;
    j.len        = len;
    j.blocks     = '0;
    j.addr       = random_base() + addr_t'(32 * $urandom_range(2000)) + addr_t'(offset);
    j.chain_addr = '0;
    j.slot       = next_slot;
    j.batch_last = batch_last;
    next_slot    = batch_last ? '0 : next_slot + 1'b1;
    add_job(j);
  endfunction

  function automatic void add_continuation(int unsigned blocks, int unsigned offset,
                                           bit batch_last);
    job_t j;
    j.kind       = JobContinue;
    j.len        = '0;
    j.blocks     = blocks;
    j.addr       = random_base() + addr_t'(32 * $urandom_range(2000)) + addr_t'(offset);
    j.chain_addr = random_base() + addr_t'(32 * $urandom_range(50000));
    j.slot       = next_slot;
    j.batch_last = batch_last;
    next_slot    = batch_last ? '0 : next_slot + 1'b1;
    add_job(j);
  endfunction

  // Drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_req.valid <= 1'b0;
    end else if (cfg.stop) begin
      req_todo.delete();
      reads_pushed = 0;
      reads_taken  = 0;
      msg_req.valid <= stop_probe && chance(50);
      msg_req.addr  <= {16'($urandom), $urandom};
      msg_req.len   <= 33'($urandom_range(3000, 1));
      if (msg_req.valid && !msg_req.ready) begin
        fail("read request not taken during stop");
      end
    end else if (!msg_req.valid || msg_req.ready) begin
      if (msg_req.valid) begin
        reads_taken++;
      end
      if (req_todo.size() != 0 && chance(req_pct)) begin
        req_cur = req_todo.pop_front();
        msg_req.valid <= 1'b1;
        msg_req.addr  <= req_cur.addr;
        msg_req.len   <= req_cur.len;
      end else begin
        msg_req.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job.valid <= 1'b0;
    end else if (cfg.stop) begin
      job_todo.delete();
      pending.delete();
      job.valid      <= stop_probe && chance(50);
      job.kind       <= job_kind_e'($urandom_range(1));
      job.len        <= 33'($urandom_range(500));
      job.blocks     <= 32'($urandom_range(4, 1));
      job.slot       <= slot_t'($urandom);
      job.batch_last <= 1'($urandom);
      if (job.valid && !job.ready) begin
        fail("job not taken during stop");
      end
    end else begin
      if (job.valid && job.ready) begin
        pending.push_back('{job_cur, 0});
      end
      if (!job.valid || job.ready) begin
        if (job_todo.size() != 0 && reads_taken >= job_todo[0].reads_before && chance(
                job_pct
            )) begin
          job_cur = job_todo.pop_front();
          job.valid      <= 1'b1;
          job.kind       <= job_cur.kind;
          job.len        <= job_cur.len;
          job.blocks     <= job_cur.blocks;
          job.slot       <= job_cur.slot;
          job.batch_last <= job_cur.batch_last;
        end else begin
          job.valid <= 1'b0;
        end
      end
    end
  end

  // Hash core side: the SHA-256 core on blk, gw_keccak on kec
  task automatic check_word(string port, blk_kind_e kind, logic [31:0] word, logic first,
                            logic last, logic cont, logic batch_last, slot_t slot);
    word_t  w;
    longint index;
    if (pending.size() == 0) begin
      fail($sformatf("%s word %h with no job", port, word));
      return;
    end
    index = pending[0].next;
    w     = expected_word(pending[0].job, index);
    pending[0].next++;
    if (pending[0].next == job_words(pending[0].job)) begin
      void'(pending.pop_front());
    end
    if (kind != w.kind || word != w.word || first != w.first || last != w.last || cont != w.cont
        || batch_last != w.batch_last || slot != w.slot) begin
      fail($sformatf(
           {
             "%s slot %0d word %0d: %h kind %0d flags f%b l%b c%b b%b, ",
             "expected %h kind %0d flags f%b l%b c%b b%b"
           },
           port,
           w.slot,
           index,
           word,
           kind,
           first,
           last,
           cont,
           batch_last,
           w.word,
           w.kind,
           w.first,
           w.last,
           w.cont,
           w.batch_last
           ));
    end
    words_checked++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      blk.ready <= 1'b0;
      kec.ready <= 1'b0;
    end else begin
      if (blk.valid && keccak_batch()) begin
        fail("SHA-256 block word in a Keccak batch");
      end
      if (kec.valid && !keccak_batch()) begin
        fail("Keccak block word outside a Keccak batch");
      end
      if (blk.valid && blk.ready && !cfg.stop) begin
        check_word("blk", blk.kind, blk.word, blk.first, blk.last, blk.cont, blk.batch_last,
                   blk.slot);
      end
      if (kec.valid && kec.ready && !cfg.stop) begin
        check_word("kec", kec.kind, kec.word, kec.first, kec.last, kec.cont, kec.batch_last,
                   kec.slot);
      end
      blk.ready <= chance(blk_ready_pct);
      kec.ready <= chance(blk_ready_pct);
    end
  end

  function automatic bit drained();
    return job_todo.size() == 0 && req_todo.size() == 0 && pending.size() == 0
           && !job.valid && !msg_req.valid && pad_empty && rdma_empty;
  endfunction

  task automatic wait_drained(longint limit);
    longint start = cycle;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "not drained after %0d cycles (jobs %0d, reads %0d, words %0d)",
             limit,
             job_todo.size(),
             req_todo.size(),
             pending.size()
             ));
        return;
      end
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Scenarios
  task automatic run_blocks();
    ar_ready_pct = 70;
    r_valid_pct  = 80;
    latency_min  = 2;
    latency_max  = 40;
    for (int len = 0; len <= 300; len++) begin
      add_message(33'(len), $urandom_range(31), $urandom_range(9) == 0);
      if (len % 7 == 0) begin
        add_continuation($urandom_range(4, 1), $urandom_range(31), $urandom_range(9) == 0);
      end
    end
    add_message(33'd5000, 13, 1'b0);
    add_continuation(20, 7, 1'b0);
    add_message(33'd4096, 4093, 1'b1);
    wait_drained(2_000_000);
  endtask

  // Batch stop at random points, or a few cycles after a read error as the
  // descriptor unit would raise it, then clean jobs
  task automatic run_stop();
    err_period = 61;
    for (int round = 0; round < 25; round++) begin
      longint start;
      longint run;

      // The longest message and continuation, cut short by the stop
      if (round == 3 || (round == 7 && keccak_batch())) begin
        add_message(MaxMessageBytes, 27, 1'b0);
      end else if (round == 7) begin
        add_continuation(MaxContinueBlocks, 5, 1'b0);
      end
      ar_ready_pct  = $urandom_range(100, 40);
      r_valid_pct   = $urandom_range(100, 40);
      latency_min   = $urandom_range(20, 1);
      latency_max   = latency_min + $urandom_range(100);
      blk_ready_pct = $urandom_range(100, 20);
      for (int i = 0; i < 12; i++) begin
        if (chance(25) && !keccak_batch()) begin
          add_continuation($urandom_range(4, 1), $urandom_range(31), 1'b0);
        end else begin
          add_message(33'($urandom_range(400)), $urandom_range(31), 1'b0);
        end
      end
      start = cycle;
      run   = longint'($urandom_range(3000, 20));
      while (!rd_err && cycle - start < run) begin
        @(posedge clk);
      end
      wait_cycles($urandom_range(4));
      cfg.stop <= 1'b1;
      stop_probe = 1'b1;
      @(posedge clk);
      start = cycle;
      while (!(pad_empty && rdma_empty) || $urandom_range(
          10
      ) != 0) begin
        @(posedge clk);
        if (cycle - start > 5000) begin
          fail("not empty 5000 cycles into a stop");
          break;
        end
      end
      stop_probe = 1'b0;
      wait_cycles(2);
      next_slot = '0;
      if (keccak_batch()) begin
        hash = (hash == HashKeccak256) ? HashSha3_256 : HashKeccak256;
      end
      cfg.stop <= 1'b0;
      @(posedge clk);
    end

    err_period = 0;
    for (int i = 0; i < 40; i++) begin
      if (chance(25) && !keccak_batch()) begin
        add_continuation($urandom_range(3, 1), $urandom_range(31), i == 39);
      end else begin
        add_message(33'($urandom_range(200)), $urandom_range(31), i == 39);
      end
    end
    wait_drained(500_000);
  endtask

  // Keccak padding at the block edges and at random lengths, in both hashes,
  // with a SHA-256 batch in between
  task automatic run_keccak_blocks();
    int unsigned edges[] = '{0, 1, 55, 135, 136, 137, 271, 272, 407, 408};
    ar_ready_pct = 70;
    r_valid_pct  = 80;
    latency_min  = 2;
    latency_max  = 40;
    foreach (edges[i]) begin
      hash = HashKeccak256;
      add_message(33'(edges[i]), $urandom_range(31), 1'b0);
    end
    for (int i = 0; i < 60; i++) begin
      add_message(33'($urandom_range(600)), $urandom_range(31), $urandom_range(9) == 0);
    end
    add_message(33'd4096, 4093, 1'b1);
    wait_drained(2_000_000);

    hash = HashSha256;
    for (int i = 0; i < 20; i++) begin
      if (chance(25)) begin
        add_continuation($urandom_range(3, 1), $urandom_range(31), 1'b0);
      end else begin
        add_message(33'($urandom_range(200)), $urandom_range(31), i == 19);
      end
    end
    wait_drained(500_000);

    hash          = HashSha3_256;
    blk_ready_pct = 40;
    foreach (edges[i]) begin
      add_message(33'(edges[i]), $urandom_range(31), 1'b0);
    end
    for (int i = 0; i < 60; i++) begin
      add_message(33'($urandom_range(600)), $urandom_range(31), $urandom_range(9) == 0);
    end
    add_message(33'd1000, 4091, 1'b1);
    wait_drained(2_000_000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "blocks";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    mem_seed = {$urandom, $urandom};
    $display("tb_gw_pad test %s seed %0d", test, seed);

    errors        = 0;
    cycle         = 0;
    max_cycles    = 3_000_000;
    rst_n         = 1'b0;
    hash          = HashSha256;
    cfg.stop      = 1'b0;
    stop_probe    = 1'b0;
    next_slot     = '0;
    words_checked = 0;
    reads_pushed  = 0;
    reads_taken   = 0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    if (!KECCAK && test.substr(0, 6) == "keccak") begin
      fail($sformatf("test %s needs the build with the Keccak path", test));
    end
    if (!RIPEMD && test.substr(0, 3) == "rmd_") begin
      fail($sformatf("test %s needs the build with the RIPEMD-160 path", test));
    end
    case (test)
      "blocks": run_blocks();
      "stop":   run_stop();
      "keccak_blocks": run_keccak_blocks();
      "keccak_stop": begin
        hash = HashKeccak256;
        run_stop();
      end
      "rmd_blocks": begin
        hash = HashRipemd160;
        run_blocks();
      end
      "rmd_stop": begin
        hash = HashRipemd160;
        run_stop();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(10);
    errors += slave.errors;
    if (errors != 0) begin
      $display("FAIL %s seed %0d: %0d errors", test, seed, errors);
      $fatal(1);
    end
    $display("PASS %s seed %0d: %0d cycles, %0d words checked", test, seed, cycle, words_checked);
    $finish;
  end

endmodule
