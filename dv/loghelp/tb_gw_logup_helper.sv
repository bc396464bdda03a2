// Testbench of gw_logup_helper against a model of the helper rows built from
// the lookup groups it is sent and a random inverse table

module tb_gw_logup_helper #(
    parameter int unsigned DEPTH = 5
);
  import gw_pkg::*;

  localparam int unsigned Period = 10;
  localparam int unsigned CellBits = 32;
  localparam int unsigned BeatLanes = LkpLanes / 2;
  localparam int unsigned Sha256Slots = 24;
  localparam int unsigned FinalSlotA = 12;
  localparam int unsigned FinalSlotB = 13;
  localparam int unsigned RateRows = 400;
  localparam real MinRate = 0.98;
  localparam longint unsigned PassCycles = 2_000_000;
  localparam longint unsigned P = 64'(BabyBearP);

  typedef logic [$clog2(MultBanks)-1:0] bank_t;

  typedef struct packed {
    logic [LkpLanes-1:0]     lanes;
    lkp_idx_t [LkpLanes-1:0] idx;
    logic [LogupSlotW-1:0]   slot;
    logic                    row_last;
    logic                    batch_end;
    logic [7:0]              gap;
  } group_t;

  typedef struct packed {
    data_t data;
    logic  row_last;
    logic  pass_last;
  } beat_t;

  typedef enum int {
    KeysRandom,
    KeysOneBank,
    KeysSame,
    KeysPairs
  } keys_e;

  logic                   clk;
  logic                   rst_n;
  logic                   stop;
  logic  [LogupSlotW-1:0] slots;
  rows_t                  height;
  logic                   beat_valid;
  logic                   beat_ready;
  data_t                  beat_data;
  logic                   beat_row_last;
  logic                   beat_pass_last;

  gw_hlkp_if hlkp ();
  gw_inv_if inv ();

  gw_logup_helper #(
      .DEPTH(DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stop          (stop),
      .slots         (slots),
      .height        (height),
      .hlkp          (hlkp),
      .inv           (inv),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (beat_data),
      .beat_row_last (beat_row_last),
      .beat_pass_last(beat_pass_last)
  );

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Random numbers: one xorshift generator per process
  localparam int unsigned MainSource = 0;
  localparam int unsigned DriveSource = 1;
  localparam int unsigned SinkSource = 2;
  localparam int unsigned BankSource = 3;

  longint unsigned random_state[4];

  function automatic longint unsigned next_random(int unsigned source);
    longint unsigned state = random_state[source];
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    random_state[source] = state;
    return state;
  endfunction

  function automatic int unsigned below(int unsigned source, int unsigned limit);
    return 32'(next_random(source) >> 16) % limit;
  endfunction

  // Bank of an entry, as the inverse table places it
  function automatic int unsigned bank_of(int unsigned index);
    int unsigned line = index >> 3;
    return (index & 7) ^ (line & 7) ^ ((line >> 3) & 7) ^ ((line >> 6) & 1);
  endfunction

  // Inverse table: random field elements, with the extremes mixed in so that
  // the sums wrap often
  ext_t inverse[LkpEntries];
  int unsigned bank_entries[MultBanks][$];

  function automatic base_t random_element();
    case (below(
        MainSource, 4
    ))
      0: return base_t'(P - 1 - 64'(below(MainSource, 4)));
      1: return base_t'(below(MainSource, 4));
      default: return base_t'(next_random(MainSource) % P);
    endcase
  endfunction

  task automatic fill_table();
    for (int index = 0; index < LkpEntries; index++) begin
      for (int coeff = 0; coeff < ExtDegree; coeff++) begin
        inverse[index][coeff] = random_element();
      end
    end
  endtask

  // Banks: a read returns the line's entry in the next cycle, and otherwise
  // the port shows noise
  logic bank_error;

  always @(posedge clk) begin
    for (int bank = 0; bank < MultBanks; bank++) begin
      int unsigned line;
      int unsigned index;
      line  = 32'(inv.line[bank]);
      index = line * 8 + (bank ^ ((line & 7) ^ ((line >> 3) & 7) ^ ((line >> 6) & 1)));
      if (inv.re[bank] && index < LkpEntries) begin
        inv.data[bank] <= inverse[index];
      end else begin
        inv.data[bank] <= ext_t'({next_random(BankSource), next_random(BankSource)});
      end
      if (rst_n && inv.re[bank] && index >= LkpEntries) begin
        bank_error = 1'b1;
      end
    end
  end

  // Model: helper rows from the definition, h = s0 inv(v0) + s1 inv(v1) for
  // each lane pair, Z the sum of every h so far
  beat_t expected[$];

  function automatic ext_t ext_sum(ext_t a, ext_t b);
    ext_t sum;
    for (int coeff = 0; coeff < ExtDegree; coeff++) begin
      sum[coeff] = base_t'((64'(a[coeff]) + 64'(b[coeff])) % P);
    end
    return sum;
  endfunction

  function automatic beat_t zero_beat();
    beat_t beat;
    beat.data      = '0;
    beat.row_last  = 1'b0;
    beat.pass_last = 1'b0;
    return beat;
  endfunction

  task automatic expect_pass(input group_t groups[$], input int unsigned slot_count,
                             input int unsigned rows_in_all);
    ext_t z = '0;
    int unsigned rows = 0;
    int unsigned next_slot = 0;
    foreach (groups[g]) begin
      group_t group = groups[g];
      if (group.batch_end && !group.row_last) begin
        continue;
      end
      for (int unsigned skipped = next_slot; skipped < 32'(group.slot); skipped++) begin
        expected.push_back(zero_beat());
        expected.push_back(zero_beat());
      end
      for (int half = 0; half < 2; half++) begin
        beat_t beat = zero_beat();
        for (int pair = 0; pair < 2; pair++) begin
          ext_t h = '0;
          for (int member = 0; member < 2; member++) begin
            int lane = half * BeatLanes + pair * 2 + member;
            if (group.lanes[lane]) begin
              h = ext_sum(h, inverse[group.idx[lane]]);
            end
          end
          z = ext_sum(z, h);
          for (int coeff = 0; coeff < ExtDegree; coeff++) begin
            beat.data[(pair*ExtDegree+coeff)*CellBits+:CellBits] = CellBits'(h[coeff]);
          end
        end
        expected.push_back(beat);
      end
      next_slot = 32'(group.slot) + 1;
      if (group.row_last) begin
        beat_t z_beat = zero_beat();
        for (int unsigned tail = next_slot; tail < slot_count; tail++) begin
          expected.push_back(zero_beat());
          expected.push_back(zero_beat());
        end
        for (int coeff = 0; coeff < ExtDegree; coeff++) begin
          z_beat.data[coeff*CellBits+:CellBits] = CellBits'(z[coeff]);
        end
        z_beat.row_last  = 1'b1;
        z_beat.pass_last = group.batch_end && rows + 1 >= rows_in_all;
        expected.push_back(z_beat);
        rows++;
        next_slot = 0;
      end
    end
    while (rows < rows_in_all) begin
      beat_t z_beat = zero_beat();
      for (int unsigned slot = 0; slot < 2 * slot_count; slot++) begin
        expected.push_back(zero_beat());
      end
      for (int coeff = 0; coeff < ExtDegree; coeff++) begin
        z_beat.data[coeff*CellBits+:CellBits] = CellBits'(z[coeff]);
      end
      z_beat.row_last  = 1'b1;
      z_beat.pass_last = rows + 1 == rows_in_all;
      expected.push_back(z_beat);
      rows++;
    end
  endtask

  // Stimulus
  group_t stimulus[$];

  function automatic lkp_idx_t random_key(keys_e keys, int unsigned bank, lkp_idx_t same);
    case (keys)
      KeysOneBank: begin
        return lkp_idx_t'(bank_entries[bank][below(MainSource, bank_entries[bank].size())]);
      end
      KeysSame: return same;
      default:  return lkp_idx_t'(below(MainSource, LkpEntries));
    endcase
  endfunction

  function automatic group_t make_group(keys_e keys, int unsigned slot, logic row_last,
                                        logic [LkpLanes-1:0] lanes, int unsigned gap);
    group_t group;
    int unsigned bank = below(MainSource, MultBanks);
    lkp_idx_t same = lkp_idx_t'(below(MainSource, LkpEntries));
    group.lanes     = lanes;
    group.slot      = LogupSlotW'(slot);
    group.row_last  = row_last;
    group.batch_end = 1'b0;
    group.gap       = 8'(gap);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      group.idx[lane] = random_key(keys, bank, same);
    end
    if (keys == KeysPairs) begin
      // Equal keys inside a beat, across its pairs and within a pair
      group.idx[2] = group.idx[0];
      group.idx[1] = group.idx[0];
      group.idx[7] = group.idx[5];
      group.idx[6] = group.idx[4];
    end
    return group;
  endfunction

  function automatic logic [LkpLanes-1:0] random_lanes();
    case (below(
        MainSource, 6
    ))
      0: return '0;
      1: return LkpLanes'(below(MainSource, 256));
      2: return 8'h3f;
      default: return '1;
    endcase
  endfunction

  // A row with its lookup groups in a random subset of the slots
  task automatic add_random_row(input keys_e keys, input int unsigned slot_count,
                                input int unsigned max_gap);
    int unsigned chosen[$];
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (below(MainSource, 100) < 60) begin
        chosen.push_back(slot);
      end
    end
    if (chosen.size() == 0) begin
      chosen.push_back(below(MainSource, slot_count));
    end
    foreach (chosen[pick]) begin
      stimulus.push_back(make_group(
                         keys,
                         chosen[pick],
                         pick == chosen.size() - 1,
                         random_lanes(),
                         below(
                             MainSource, max_gap + 1)
                         ));
    end
  endtask

  // SHA-256 rows: a group in every slot, all lanes, a group every second
  // cycle. A block's finalization row has groups in slots 12 and 13 only.
  task automatic add_sha256_row(input keys_e keys, input logic final_row);
    if (final_row) begin
      stimulus.push_back(make_group(keys, FinalSlotA, 1'b0, '1, 1));
      stimulus.push_back(make_group(keys, FinalSlotB, 1'b1, 8'h0f, 1));
    end else begin
      for (int unsigned slot = 0; slot < Sha256Slots; slot++) begin
        stimulus.push_back(make_group(keys, slot, slot == Sha256Slots - 1, '1, 1));
      end
    end
  endtask

  task automatic end_batch();
    if (stimulus.size() == 0) begin
      group_t marker;
      marker           = '0;
      marker.batch_end = 1'b1;
      stimulus.push_back(marker);
    end else begin
      stimulus[stimulus.size()-1].batch_end = 1'b1;
    end
  endtask

  // Driver: each group waits its gap after the one before it is taken
  int unsigned offer_gap;
  int unsigned wait_cycles;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      hlkp.valid  <= 1'b0;
      wait_cycles <= 0;
    end else if (!hlkp.valid || hlkp.ready) begin
      int unsigned waiting;
      waiting = hlkp.valid ? offer_gap : wait_cycles;
      if (waiting > 0) begin
        hlkp.valid  <= 1'b0;
        wait_cycles <= waiting - 1;
      end else if (stimulus.size() != 0) begin
        group_t group;
        group = stimulus.pop_front();
        hlkp.valid      <= 1'b1;
        hlkp.lane_valid <= group.lanes;
        hlkp.idx        <= group.idx;
        hlkp.slot       <= group.slot;
        hlkp.row_last   <= group.row_last;
        hlkp.batch_end  <= group.batch_end;
        offer_gap       <= 32'(group.gap);
        wait_cycles     <= 0;
      end else begin
        hlkp.valid <= 1'b0;
      end
    end
  end

  // Sink: random ready, every beat checked in order
  int unsigned ready_percent;
  int unsigned errors;
  longint unsigned beats_seen;
  longint unsigned cycle;
  longint unsigned first_cycle;
  longint unsigned last_cycle;

  always @(posedge clk) begin
    cycle++;
    beat_ready <= below(SinkSource, 100) < ready_percent;
    if (rst_n && beat_valid && beat_ready) begin
      if (expected.size() == 0) begin
        $display("ERROR: beat with nothing expected");
        errors++;
      end else begin
        beat_t want;
        want = expected.pop_front();
        if (beat_data != want.data || beat_row_last != want.row_last
            || beat_pass_last != want.pass_last) begin
          if (errors < 10) begin
            $display("ERROR: beat %0d got %h %b%b expected %h %b%b", beats_seen, beat_data,
                     beat_row_last, beat_pass_last, want.data, want.row_last, want.pass_last);
          end
          errors++;
        end
      end
      if (beats_seen == 0) begin
        first_cycle = cycle;
      end
      last_cycle = cycle;
      beats_seen++;
    end
  end

  // Pass control
  task automatic reset_pulse();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic start_pass(input int unsigned slot_count, input int unsigned rows_in_all,
                            input int unsigned ready);
    group_t copy[$];
    copy = stimulus;
    slots = LogupSlotW'(slot_count);
    height = rows_t'(rows_in_all);
    ready_percent = ready;
    beats_seen = 0;
    expect_pass(copy, slot_count, rows_in_all);
  endtask

  task automatic finish_pass(input string name);
    longint unsigned waited = 0;
    while ((expected.size() != 0 || stimulus.size() != 0) && waited < PassCycles) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (expected.size() != 0) begin
      $display("ERROR: %s: %0d beats missing", name, expected.size());
      errors++;
    end
    if (beat_valid) begin
      $display("ERROR: %s: beat after the pass", name);
      errors++;
    end
    $display("%s: %0d beats", name, beats_seen);
  endtask

  task automatic run_pass(input string name, input int unsigned slot_count,
                          input int unsigned rows_in_all, input int unsigned ready);
    start_pass(slot_count, rows_in_all, ready);
    finish_pass(name);
  endtask

  // Stop or reset once some beats are out, then drop what is left
  task automatic break_pass(input string name, input int unsigned slot_count,
                            input int unsigned rows_in_all, input longint unsigned after,
                            input logic by_reset);
    start_pass(slot_count, rows_in_all, 70);
    while (beats_seen < after) begin
      @(posedge clk);
    end
    repeat (below(MainSource, 5)) @(posedge clk);
    #1;
    if (by_reset) begin
      rst_n = 1'b0;
    end else begin
      stop = 1'b1;
    end
    @(posedge clk);
    #1;
    stop  = 1'b0;
    rst_n = 1'b1;
    expected.delete();
    stimulus.delete();
    repeat (2) @(posedge clk);
    if (beat_valid) begin
      $display("ERROR: %s: beat after the stop", name);
      errors++;
    end
    $display("%s: stopped after %0d beats", name, beats_seen);
  endtask

  int unsigned seed;
  real rate;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    for (int source = 0; source < 4; source++) begin
      random_state[source] = 64'h9e37_79b9_7f4a_7c15 * (64'(seed) + 64'(source) + 1);
    end
    for (int index = 0; index < LkpEntries; index++) begin
      bank_entries[bank_of(index)].push_back(index);
    end
    fill_table();
    errors        = 0;
    bank_error    = 1'b0;
    cycle         = 0;
    beats_seen    = 0;
    ready_percent = 100;
    stop          = 1'b0;
    slots         = LogupSlotW'(Sha256Slots);
    height        = rows_t'(MinHeight);
    reset_pulse();

    // Random rows with skipped slots under backpressure
    for (int row = 0; row < 40; row++) begin
      add_random_row(KeysRandom, Sha256Slots, 3);
    end
    end_batch();
    run_pass("random rows", Sha256Slots, 64, 60);

    // Bank conflicts: every lane in one bank, every lane on one key, and
    // equal keys within pairs and across them
    for (int row = 0; row < 20; row++) begin
      add_random_row(KeysOneBank, 9, 1);
    end
    end_batch();
    run_pass("one bank", 9, 20, 80);

    for (int row = 0; row < 20; row++) begin
      add_random_row(KeysSame, 9, 1);
    end
    end_batch();
    run_pass("one key", 9, 30, 100);

    for (int row = 0; row < 20; row++) begin
      add_random_row(KeysPairs, 9, 0);
    end
    end_batch();
    run_pass("equal keys", 9, 25, 50);

    // SHA-256 blocks with their finalization rows, and padding rows after
    for (int block = 0; block < 2; block++) begin
      for (int row = 0; row < BlockRows; row++) begin
        add_sha256_row(KeysRandom, row == BlockRows - 1);
      end
    end
    end_batch();
    fill_table();
    run_pass("sha256 blocks", Sha256Slots, 2 * BlockRows + 20, 75);

    // A batch that fills its height exactly, one without rows, and one of
    // a few rows and many padding rows
    for (int row = 0; row < MinHeight; row++) begin
      add_random_row(KeysRandom, 5, 2);
    end
    end_batch();
    run_pass("exact fill", 5, MinHeight, 90);

    end_batch();
    run_pass("no rows", Sha256Slots, MinHeight, 85);

    for (int row = 0; row < 3; row++) begin
      add_sha256_row(KeysRandom, row == 2);
    end
    end_batch();
    run_pass("padding", Sha256Slots, 2 * MinHeight, 100);

    // Batch stop in mid-row, a new pass, a reset in mid-row, a new pass
    for (int row = 0; row < 30; row++) begin
      add_random_row(KeysRandom, Sha256Slots, 1);
    end
    end_batch();
    break_pass("stop", Sha256Slots, 64, 64'(300 + below(MainSource, 200)), 1'b0);

    for (int row = 0; row < 10; row++) begin
      add_random_row(KeysOneBank, Sha256Slots, 1);
    end
    end_batch();
    run_pass("after stop", Sha256Slots, MinHeight, 70);

    for (int row = 0; row < 30; row++) begin
      add_sha256_row(KeysRandom, 1'b0);
    end
    end_batch();
    break_pass("reset", Sha256Slots, 64, 64'(500 + below(MainSource, 200)), 1'b1);

    for (int row = 0; row < 10; row++) begin
      add_random_row(KeysRandom, Sha256Slots, 1);
    end
    end_batch();
    run_pass("after reset", Sha256Slots, MinHeight, 70);

    // Rate: SHA-256 rows, a group every second cycle, no backpressure
    for (int row = 0; row < RateRows; row++) begin
      add_sha256_row(KeysRandom, 1'b0);
    end
    end_batch();
    run_pass("sha256 rows for the rate", Sha256Slots, RateRows, 100);
    rate = real'(beats_seen) / real'(last_cycle - first_cycle + 1);
    $display("rate: %0d beats in %0d cycles, %0.4f beats a cycle", beats_seen,
             last_cycle - first_cycle + 1, rate);
    if (rate < MinRate) begin
      $display("ERROR: rate below %0.2f", MinRate);
      errors++;
    end

    if (bank_error) begin
      $display("ERROR: a bank read past the table");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: seed %0d, %0d errors", seed, errors);
    end
    $display("PASS: seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

endmodule
