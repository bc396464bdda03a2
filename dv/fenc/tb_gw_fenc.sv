// gw_fenc testbench: trace cells (+test=cells), count encoding (+test=redc) or
// the counts of logUp passes in both encodings (+test=logup)
module tb_gw_fenc;
  import gw_pkg::*;

  localparam int unsigned Seed = 7;
  localparam int unsigned RedcLatency = 5;
  localparam int unsigned CellValues = 1 << CellW;
  localparam int unsigned Watchdog = 2_000_000;

  typedef struct {
    data_t data;
    strb_t strb;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n;
  logic empty;

  gw_cfg_if cfg ();
  gw_cell_if cells ();
  gw_wsrc_if beat ();
  gw_redc_if redc ();

  gw_fenc u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .cells(cells),
      .beat (beat),
      .redc (redc),
      .empty(empty)
  );

  always #5 clk = ~clk;

  // Unused source fields
  assign beat.cmd_valid = 1'b0;
  assign beat.cmd_ready = 1'b0;
  assign beat.cmd_addr  = '0;
  assign beat.cmd_beats = '0;
  assign beat.done      = 1'b0;
  assign beat.err       = 1'b0;

  int unsigned                  cycle;
  int unsigned                  errors;
  string                        test_name;

  // Stimulus state, driven on the falling edge
  group_t                       group_queue     [$];
  logic        [GroupCells-1:0] mask_queue      [$];
  beat_t                        expected        [$];
  int unsigned                  valid_percent;
  int unsigned                  ready_percent;
  bit                           cell_taken;
  bit                           beat_taken;
  int unsigned                  beats_seen;
  int unsigned                  mark_beats;
  int unsigned                  mark_cycle;
  int unsigned                  last_beat_cycle;

  // Count requests
  logic        [          31:0] redc_values     [$];
  logic        [          31:0] redc_expected   [$];
  lkp_idx_t                     redc_tags       [$];
  int unsigned                  redc_cycles     [$];
  int unsigned                  redc_checked;
  bit                           redc_taken;
  lkp_idx_t                     next_tag;

  function automatic logic [31:0] prime(input field_e field);
    return (field == FieldKoalaBear) ? KoalaBearP : BabyBearP;
  endfunction

  // Model: x * 2^32 mod p in 64-bit arithmetic
  function automatic logic [31:0] montgomery(input longint unsigned x, input field_e field);
    return 32'((x << 32) % longint'(prime(field)));
  endfunction

  function automatic void expect_group(input group_t group, input logic [GroupCells-1:0] mask);
    beat_t b;
    if (cfg.field == FieldGoldilocks) begin
      for (int half = 0; half < 2; half++) begin
        b.data = '0;
        b.strb = '0;
        for (int j = 0; j < GroupCells / 2; j++) begin
          b.data[64*j+:64] = 64'(group[4*half+j]);
          b.strb[8*j+:8]   = {8{mask[4*half+j]}};
        end
        expected.push_back(b);
      end
    end else begin
      b.data = '0;
      b.strb = '0;
      for (int i = 0; i < GroupCells; i++) begin
        if (cfg.encoding == EncMontgomery) begin
          b.data[32*i+:32] = montgomery(longint'(group[i]), cfg.field);
        end else begin
          b.data[32*i+:32] = 32'(group[i]);
        end
        b.strb[4*i+:4] = {4{mask[i]}};
      end
      expected.push_back(b);
    end
  endfunction

  // Handshakes seen at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: %0d groups and %0d beats left", group_queue.size(), expected.size());
    end
    cell_taken <= cells.valid && cells.ready;
    beat_taken <= beat.valid && beat.ready;
    redc_taken <= redc.req_valid && redc.req_ready;

    if (rst_n && !cfg.stop && cells.valid && cells.ready) begin
      expect_group(cells.cells, cells.mask);
    end

    if (rst_n && !cfg.stop && beat.valid && beat.ready) begin
      if (expected.size() == 0) begin
        $error("unexpected beat %h strb %h", beat.data, beat.strb);
        errors++;
      end else begin
        beat_t want;
        want = expected.pop_front();
        if (beat.strb != want.strb) begin
          $error("beat %0d: strb %h, expected %h", beats_seen, beat.strb, want.strb);
          errors++;
        end
        for (int k = 0; k < StrbW; k++) begin
          if (want.strb[k] && beat.data[8*k+:8] != want.data[8*k+:8]) begin
            $error("beat %0d byte %0d: data %h, expected %h (field %0d encoding %0d)", beats_seen,
                   k, beat.data, want.data, cfg.field, cfg.encoding);
            errors++;
            break;
          end
        end
      end
      if (beats_seen == mark_beats) begin
        mark_cycle = cycle;
      end
      last_beat_cycle = cycle;
      beats_seen++;
    end

    if (rst_n && redc.req_valid && redc.req_ready) begin
      redc_expected.push_back(montgomery(longint'(redc.req_value), cfg.field));
      redc_tags.push_back(redc.req_tag);
      redc_cycles.push_back(cycle);
    end

    if (rst_n && redc.rsp_valid) begin
      if (redc_expected.size() == 0) begin
        $error("unexpected count response");
        errors++;
      end else begin
        logic [31:0] want_value;
        lkp_idx_t want_tag;
        int unsigned sent;
        want_value = redc_expected.pop_front();
        want_tag   = redc_tags.pop_front();
        sent       = redc_cycles.pop_front();
        if (redc.rsp_value != want_value || redc.rsp_tag != want_tag ||
            cycle != sent + RedcLatency) begin
          $error("count %0d: value %h tag %0d after %0d cycles, expected %h tag %0d after %0d",
                 redc_checked, redc.rsp_value, redc.rsp_tag, cycle - sent, want_value, want_tag,
                 RedcLatency);
          errors++;
        end
        redc_checked++;
      end
    end
  end

  // Cell and beat drivers
  always @(negedge clk) begin
    if (cell_taken) begin
      void'(group_queue.pop_front());
      void'(mask_queue.pop_front());
      cells.valid <= 1'b0;
    end
    if ((!cells.valid || cell_taken) && group_queue.size() != 0 && $urandom_range(
            99
        ) < valid_percent) begin
      cells.valid   <= 1'b1;
      cells.cells   <= group_queue[0];
      cells.mask    <= mask_queue[0];
      cells.row_end <= 1'b0;
    end
    beat.ready <= $urandom_range(99) < ready_percent;
  end

  always @(negedge clk) begin
    if (redc_taken) begin
      void'(redc_values.pop_front());
      redc.req_valid <= 1'b0;
    end
    if ((!redc.req_valid || redc_taken) && redc_values.size() != 0 && $urandom_range(
            99
        ) < valid_percent) begin
      redc.req_valid <= 1'b1;
      redc.req_value <= redc_values[0];
      redc.req_tag   <= next_tag;
      next_tag       <= next_tag + 1;
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic start_batch(input field_e field, input encoding_e encoding);
    @(negedge clk);
    cfg.field    = field;
    cfg.encoding = encoding;
    cfg.start    = 1'b1;
    cfg.active   = 1'b1;
    @(negedge clk);
    cfg.start = 1'b0;
  endtask

  task automatic drain();
    while (group_queue.size() != 0 || expected.size() != 0 || !empty) begin
      @(negedge clk);
    end
  endtask

  // Every cell value, with a random mask on some groups
  task automatic run_all_cells(input field_e field, input encoding_e encoding);
    group_t group;
    start_batch(field, encoding);
    for (int unsigned value = 0; value < CellValues; value += GroupCells) begin
      for (int i = 0; i < GroupCells; i++) begin
        group[i] = cell_t'(value + i);
      end
      group_queue.push_back(group);
      mask_queue.push_back(($urandom_range(7) == 0) ? GroupCells'($urandom()) : '1);
    end
    drain();
    $display("field %0d encoding %0d: %0d groups checked", field, encoding,
             CellValues / GroupCells);
  endtask

  // Full-rate input and output: one beat a cycle in every field
  task automatic run_rate(input field_e field, input encoding_e encoding, input int groups);
    int unsigned beats_before;
    int unsigned span;
    group_t group;
    start_batch(field, encoding);
    valid_percent = 100;
    ready_percent = 100;
    beats_before  = beats_seen;
    mark_beats    = beats_seen;
    for (int g = 0; g < groups; g++) begin
      for (int i = 0; i < GroupCells; i++) begin
        group[i] = cell_t'($urandom());
      end
      group_queue.push_back(group);
      mask_queue.push_back('1);
    end
    drain();
    span = last_beat_cycle - mark_cycle + 1;
    $display("field %0d: %0d beats in %0d cycles", field, beats_seen - beats_before, span);
    if (span != beats_seen - beats_before) begin
      $error("encoder does not sustain one beat a cycle");
      errors++;
    end
  endtask

  // Batch stop with a full pipeline, then a clean batch in another field
  task automatic run_stop();
    group_t group;
    start_batch(FieldBabyBear, EncMontgomery);
    valid_percent = 100;
    ready_percent = 0;
    for (int g = 0; g < 16; g++) begin
      for (int i = 0; i < GroupCells; i++) begin
        group[i] = cell_t'($urandom());
      end
      group_queue.push_back(group);
      mask_queue.push_back('1);
    end
    wait_cycles(10);
    valid_percent = 0;
    cfg.stop = 1'b1;
    wait_cycles(3);
    if (!empty || beat.valid || cells.valid) begin
      $error("encoder not empty during batch stop");
      errors++;
    end
    group_queue.delete();
    mask_queue.delete();
    expected.delete();
    cfg.stop = 1'b0;
    start_batch(FieldGoldilocks, EncCanonical);
    for (int g = 0; g < 200; g++) begin
      for (int i = 0; i < GroupCells; i++) begin
        group[i] = cell_t'($urandom());
      end
      group_queue.push_back(group);
      mask_queue.push_back(GroupCells'($urandom()));
    end
    ready_percent = 70;
    valid_percent = 80;
    drain();
    $display("batch stop: pipeline emptied, next batch clean");
  endtask

  task automatic run_redc(input field_e field, input encoding_e encoding = EncMontgomery);
    logic [31:0] edges[$];
    int unsigned checked_before = redc_checked;
    start_batch(field, encoding);
    edges = '{
        32'd0,
        32'd1,
        32'd2,
        32'd3,
        32'h7fff_ffff,
        32'h7fff_fffe,
        32'd480 << 22,
        (32'd480 << 22) - 32'd1,
        BabyBearP - 32'd1,
        BabyBearP,
        BabyBearP + 32'd1,
        KoalaBearP - 32'd1,
        KoalaBearP,
        KoalaBearP + 32'd1,
        32'h4000_0000,
        32'h0000_ffff,
        32'h0001_0000,
        32'h00ff_ffff,
        32'h0800_0000
    };
    foreach (edges[i]) begin
      redc_values.push_back(edges[i]);
    end
    for (int i = 0; i < 50000; i++) begin
      redc_values.push_back({1'b0, 31'($urandom())});
    end
    while (redc_values.size() != 0 || redc_expected.size() != 0) begin
      @(negedge clk);
    end
    $display("field %0d encoding %0d: %0d counts checked", field, encoding,
             redc_checked - checked_before);
  endtask

  initial begin
    automatic int unsigned seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "cells";
    end
    $display("test %s seed %0d", test_name, seed);
    void'($urandom(seed));

    cycle           = 0;
    errors          = 0;
    beats_seen      = 0;
    redc_checked    = 0;
    next_tag        = '0;
    valid_percent   = 80;
    ready_percent   = 70;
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
    cells.valid     = 1'b0;
    cells.cells     = '0;
    cells.mask      = '0;
    cells.row_end   = 1'b0;
    beat.ready      = 1'b0;
    redc.req_valid  = 1'b0;
    redc.req_value  = '0;
    redc.req_tag    = '0;
    rst_n           = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    if (test_name == "cells") begin
      run_all_cells(FieldBabyBear, EncCanonical);
      run_all_cells(FieldBabyBear, EncMontgomery);
      run_all_cells(FieldKoalaBear, EncCanonical);
      run_all_cells(FieldKoalaBear, EncMontgomery);
      run_all_cells(FieldGoldilocks, EncCanonical);
      run_rate(FieldBabyBear, EncMontgomery, 500);
      run_rate(FieldGoldilocks, EncCanonical, 250);
      valid_percent = 80;
      ready_percent = 70;
      run_stop();
    end else if (test_name == "logup") begin
      // A logUp pass sends its counts through in either encoding and expects
      // c R mod p from both
      run_redc(FieldBabyBear, EncCanonical);
      run_redc(FieldBabyBear, EncMontgomery);
      valid_percent = 100;
      run_redc(FieldBabyBear, EncCanonical);
    end else if (test_name == "redc") begin
      run_redc(FieldBabyBear);
      run_redc(FieldKoalaBear);
      valid_percent = 100;
      run_redc(FieldBabyBear);
    end else begin
      $fatal(1, "unknown test %s", test_name);
    end

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
