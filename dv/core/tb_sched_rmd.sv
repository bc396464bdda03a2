// gw_sched alone in RIPEMD-160 batches, with the testbench reading blocks by index
module tb_sched_rmd;
  import gw_pkg::*;

  // The next block must be readable well inside the 49 cycles the decomposer
  // spends on a feed-forward row, so we allow 24 cycles after a release.
  localparam int unsigned ReleaseGapLimit = 24;

  typedef struct {
    logic [15:0][31:0] word;
    logic [4:0][31:0]  chain;
    logic              first;
    logic              last;
    logic              cont;
    logic              batch_last;
    slot_t             slot;
  } block_t;

  typedef struct {
    blk_kind_e   kind;
    logic [31:0] word;
    logic        first;
    logic        last;
    logic        cont;
    logic        batch_last;
    slot_t       slot;
  } feed_t;

  logic        clk = 1'b0;
  logic        rst_n;
  string       test;
  int unsigned seed;
  longint      cycle;
  int unsigned errors;
  logic        empty;

  gw_cfg_if cfg ();
  gw_blk_if blk ();
  gw_sched_if sched ();

  gw_sched #(
    .RIPEMD(1'b1)
  ) u_sched (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .blk  (blk),
    .sched(sched),
    .empty(empty)
  );

  always #5 clk = ~clk;

  assign cfg.active = 1'b1;
  assign cfg.layout = LayoutRowMajor;
  assign cfg.field = FieldBabyBear;
  assign cfg.encoding = EncCanonical;
  assign cfg.height = '0;
  assign cfg.real_rows = '0;
  assign cfg.col_stride = '0;
  assign cfg.trace_base = '0;
  assign cfg.result_base = '0;
  assign cfg.mult_base = '0;
  assign sched.ready = 1'b0;

  block_t      blocks    [$];
  logic [31:0] chains    [$];
  feed_t       feed      [$];
  int unsigned blk_pct;
  int unsigned chain_pct;
  int unsigned read_pct;
  bit          stopping;
  longint      words_checked;
  longint      blocks_done;
  int unsigned worst_gap;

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
    if (cycle > 2_000_000) begin
      $display("FAIL %s seed %0d: watchdog at cycle %0d", test, seed, cycle);
      $fatal(1);
    end
  end

  // Batch of entries
  function automatic void add_batch(int unsigned entries, bit cont_only);
    for (int unsigned n = 0; n < entries; n++) begin
      int unsigned count = 1 + $urandom_range(2);
      bit          cont = cont_only || chance(40);
      logic [4:0][31:0] chain;
      for (int i = 0; i < 5; i++) begin
        chain[i] = cont ? $urandom : RmdIv[i];
      end
      for (int unsigned k = 0; k < count; k++) begin
        block_t b;
        for (int i = 0; i < 16; i++) begin
          b.word[i] = $urandom;
        end
        b.chain = chain;
        b.first = k == 0;
        b.last = k + 1 == count;
        b.cont = cont;
        b.batch_last = n + 1 == entries && k + 1 == count;
        b.slot = slot_t'(n);
        blocks.push_back(b);
        if (k == 0) begin
          for (int i = 0; i < 5; i++) begin
            feed.push_back('{BlkChainWord, chain[i], b.first, b.last, b.cont, b.batch_last, b.slot});
            chains.push_back(chain[i]);
          end
        end
        for (int i = 0; i < 16; i++) begin
          feed.push_back('{BlkMsgWord, b.word[i], b.first, b.last, b.cont, b.batch_last, b.slot});
        end
      end
    end
  endfunction

  // Block words in
  always @(posedge clk) begin
    if (!rst_n || stopping) begin
      blk.valid <= 1'b0;
    end else if (!blk.valid || blk.ready) begin
      if (blk.valid) begin
        void'(feed.pop_front());
      end
      if (feed.size() != 0 && chance(blk_pct)) begin
        blk.valid <= 1'b1;
        blk.kind <= feed[0].kind;
        blk.word <= feed[0].word;
        blk.first <= feed[0].first;
        blk.last <= feed[0].last;
        blk.cont <= feed[0].cont;
        blk.batch_last <= feed[0].batch_last;
        blk.slot <= feed[0].slot;
      end else begin
        blk.valid <= 1'b0;
      end
    end
  end

  // Chaining words out, in order. As gw_round does, the ready rises only
  // between entries, with no block held, and is held until the fifth word.
  int unsigned chain_taken;
  bit          entry_chained;

  always @(posedge clk) begin
    if (!rst_n || stopping) begin
      sched.chain_ready <= 1'b0;
      chain_taken <= 0;
      entry_chained <= 1'b0;
    end else if (sched.chain_ready) begin
      if (sched.chain_valid) begin
        if (chains.size() == 0) begin
          fail($sformatf("chaining word %08x with none expected", sched.chain_word));
        end else begin
          if (sched.chain_word !== chains[0]) begin
            fail($sformatf("chaining word %08x, want %08x", sched.chain_word, chains[0]));
          end
          void'(chains.pop_front());
        end
        chain_taken <= chain_taken == RmdChainWords - 1 ? 0 : chain_taken + 1;
        sched.chain_ready <= chain_taken != RmdChainWords - 1;
        entry_chained <= chain_taken == RmdChainWords - 1;
      end
    end else begin
      if (released && !sched.release_block && blocks.size() != 0 && blocks[0].first) begin
        sched.chain_ready <= !entry_chained && chance(chain_pct);
      end else begin
        entry_chained <= entry_chained && released;
      end
    end
  end

  // Indexed reads: every word in a random order, some words twice, then a
  // release either in the cycle the last word comes back or a few cycles later
  block_t      current;
  logic [3:0]  order       [$];
  bit          issued;
  logic [3:0]  issued_index;
  bit          check;
  logic [3:0]  check_index;
  int unsigned hold;
  bit          released;
  int unsigned gap;
  bit          gap_open;

  function automatic void plan_reads();
    logic [3:0] perm[16];
    order.delete();
    for (int i = 0; i < 16; i++) begin
      perm[i] = 4'(i);
    end
    perm.shuffle();
    for (int i = 0; i < 16; i++) begin
      order.push_back(perm[i]);
      if (chance(15)) begin
        order.push_back(4'($urandom_range(15)));
      end
    end
  endfunction

  function automatic bit same_flags(block_t b);
    return sched.first === b.first && sched.last === b.last && sched.cont === b.cont &&
        sched.batch_last === b.batch_last && sched.slot === b.slot;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || stopping) begin
      sched.index <= '0;
      sched.release_block <= 1'b0;
      issued <= 1'b0;
      check <= 1'b0;
      released <= 1'b1;
      hold <= 0;
      gap_open <= 1'b0;
      gap <= 0;
    end else begin
      sched.release_block <= 1'b0;
      issued <= 1'b0;
      check <= issued;
      check_index <= issued_index;

      if (sched.valid) begin
        fail("schedule record in a RIPEMD-160 batch");
      end

      if (check) begin
        words_checked++;
        if (sched.word !== current.word[check_index]) begin
          fail($sformatf("block %0d word %0d is %08x, want %08x", blocks_done, check_index,
                         sched.word, current.word[check_index]));
        end
      end

      if (gap_open) begin
        gap <= gap + 1;
      end

      if (released) begin
        if (sched.block_valid && !sched.release_block) begin
          if (blocks.size() == 0) begin
            fail("block with none expected");
          end else begin
            current = blocks.pop_front();
            if (!same_flags(current)) begin
              fail($sformatf({"block flags first %b last %b cont %b batch_last %b slot %0d,",
                              " want %b %b %b %b %0d"}, sched.first, sched.last, sched.cont,
                             sched.batch_last, sched.slot, current.first, current.last,
                             current.cont, current.batch_last, current.slot));
            end
            plan_reads();
            released <= 1'b0;
            if (gap_open && gap + 1 > worst_gap) begin
              worst_gap <= gap + 1;
            end
            gap_open <= 1'b0;
          end
        end
      end else begin
        if (!sched.block_valid) begin
          fail("block_valid fell before the release");
        end else if (!same_flags(current)) begin
          fail("block flags moved while the block was read");
        end

        if (order.size() != 0) begin
          if (chance(read_pct)) begin
            issued_index = order.pop_front();
            sched.index <= issued_index;
            issued <= 1'b1;
            hold <= chance(50) ? 0 : $urandom_range(1, 4);
          end
        end else if (hold == 0) begin
          sched.release_block <= 1'b1;
          released <= 1'b1;
          blocks_done++;
          gap_open <= blocks.size() != 0 && !blocks[0].first && blk_pct == 100;
          gap <= 0;
        end else begin
          hold <= hold - 1;
        end
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_batch();
    @(posedge clk);
    cfg.hash <= HashRipemd160;
    cfg.start <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
  endtask

  task automatic wait_drained(longint limit);
    longint deadline = cycle + limit;
    while ((blocks.size() != 0 || chains.size() != 0 || feed.size() != 0 || !released || !empty) &&
           cycle < deadline) begin
      @(posedge clk);
    end
    if (cycle >= deadline) begin
      fail($sformatf("not drained: %0d blocks, %0d chaining words, %0d words to feed",
                     blocks.size(), chains.size(), feed.size()));
    end
  endtask

  task automatic run_reads();
    int unsigned pcts[4][3] = '{'{100, 100, 100}, '{100, 100, 60}, '{50, 70, 30}, '{20, 30, 90}};
    foreach (pcts[p]) begin
      blk_pct = pcts[p][0];
      chain_pct = pcts[p][1];
      read_pct = pcts[p][2];
      start_batch();
      add_batch(8, p == 3);
      wait_drained(200_000);
      $display("phase %0d: %0d blocks, longest release to next block %0d cycles", p, blocks_done,
               worst_gap);
    end
    if (worst_gap > ReleaseGapLimit) begin
      fail($sformatf("next block readable %0d cycles after the release, limit %0d", worst_gap,
                     ReleaseGapLimit));
    end
  endtask

  // Batch stop in the middle of a block, then a clean batch
  task automatic run_stop();
    blk_pct = 80;
    chain_pct = 80;
    read_pct = 60;
    for (int trial = 0; trial < 12; trial++) begin
      start_batch();
      add_batch(4, 1'b0);
      wait_cycles($urandom_range(400));
      stopping = 1'b1;
      cfg.stop <= 1'b1;
      wait_cycles(3 + $urandom_range(20));
      if (!empty || sched.block_valid || sched.chain_valid) begin
        fail("gw_sched holds a block or a chaining word after batch stop");
      end
      cfg.stop <= 1'b0;
      blocks.delete();
      chains.delete();
      feed.delete();
      @(posedge clk);
      stopping = 1'b0;
      start_batch();
      add_batch(3, 1'b0);
      wait_drained(100_000);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "reads";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_sched_rmd test %s seed %0d", test, seed);

    errors = 0;
    cycle = 0;
    words_checked = 0;
    blocks_done = 0;
    worst_gap = 0;
    stopping = 1'b0;
    blk_pct = 100;
    chain_pct = 100;
    read_pct = 100;
    rst_n = 1'b0;
    cfg.start = 1'b0;
    cfg.stop = 1'b0;
    cfg.hash = HashRipemd160;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "reads": run_reads();
      "stop": run_stop();
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (10) @(posedge clk);
    if (errors != 0) begin
      $display("FAIL %s seed %0d: %0d errors", test, seed, errors);
      $fatal(1);
    end
    $display("PASS %s seed %0d: %0d cycles, %0d blocks, %0d words checked", test, seed, cycle,
             blocks_done, words_checked);
    $finish;
  end

endmodule
