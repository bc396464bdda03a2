// Assertions on the logUp helper builder, bound into every gw_logup_helper
module gw_logup_helper_chk
  import gw_pkg::*;
#(
    parameter  int unsigned DEPTH     = 5,
    localparam int unsigned BeatLanes = LkpLanes / 2,
    localparam int unsigned EntryW    = $clog2(DEPTH),
    localparam int unsigned FillW     = $clog2(DEPTH + 1),
    localparam int unsigned BankW     = $clog2(MultBanks)
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            stop,
    input logic     [LogupSlotW-1:0]                                       slots,
    input rows_t                                                           height,
    input logic                                                            hlkp_valid,
    input logic                                                            hlkp_ready,
    input logic     [  LkpLanes-1:0]                                       hlkp_lane_valid,
    input lkp_idx_t [  LkpLanes-1:0]                                       hlkp_idx,
    input logic     [LogupSlotW-1:0]                                       hlkp_slot,
    input logic                                                            hlkp_row_last,
    input logic                                                            hlkp_batch_end,
    input logic     [ MultBanks-1:0]                                       inv_re,
    input logic     [ MultBanks-1:0][MultBankAddrW-1:0]                    inv_line,
    input logic                                                            beat_valid,
    input logic                                                            beat_ready,
    input data_t                                                           beat_data,
    input logic                                                            beat_row_last,
    input logic                                                            beat_pass_last,
    // Internals
    input logic                                                            group_valid,
    input logic                                                            token_valid,
    input logic                                                            token_load,
    input logic     [ BeatLanes-1:0]                                       token_reads,
    input logic     [ BeatLanes-1:0]                                       token_pick,
    input logic     [ BeatLanes-1:0][        BankW-1:0]                    token_bank,
    input logic     [    EntryW-1:0]                                       head,
    input logic     [    EntryW-1:0]                                       fill,
    input logic     [     FillW-1:0]                                       count,
    input logic                                                            drain,
    input logic     [     DEPTH-1:0]                                       entry_valid,
    input logic     [     DEPTH-1:0]                                       entry_z,
    input logic     [     DEPTH-1:0]                                       entry_half,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0]                    place_reads,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0]                    place_issued,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0]                    place_pick,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0]                    place_landing,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0]                    place_landed,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0][        BankW-1:0] place_bank,
    input logic     [     DEPTH-1:0][    BeatLanes-1:0][MultBankAddrW-1:0] place_line,
    input logic                                                            p1_valid,
    input logic                                                            p2_valid
);

  localparam int unsigned CellBits = 32;
  localparam int unsigned Cells = DataW / CellBits;
  localparam int unsigned SeqW = 16;
  localparam int unsigned BeatW = LogupSlotW + 2;

  typedef logic [SeqW-1:0] seq_t;

  logic                                         stop_prev;
  logic                                         hlkp_fire;
  logic                                         beat_fire;
  logic                                         marker;

  // Payloads held from the previous cycle
  logic                                         hlkp_pending;
  logic     [  LkpLanes-1:0]                    hlkp_lane_valid_prev;
  lkp_idx_t [  LkpLanes-1:0]                    hlkp_idx_prev;
  logic     [LogupSlotW-1:0]                    hlkp_slot_prev;
  logic                                         hlkp_row_last_prev;
  logic                                         hlkp_batch_end_prev;
  logic                                         beat_pending;
  data_t                                        beat_data_prev;
  logic                                         beat_row_last_prev;
  logic                                         beat_pass_last_prev;

  // Input rows
  logic                                         row_open;
  logic     [LogupSlotW-1:0]                    row_slot;
  logic                                         pass_started;

  // Bank reads of the previous cycle
  logic     [ MultBanks-1:0]                    re_prev;
  logic     [ MultBanks-1:0][MultBankAddrW-1:0] line_prev;

  // Window order
  seq_t     [     DEPTH-1:0]                    entry_seq;
  seq_t                                         load_seq;
  seq_t                                         drain_seq;

  // Output rows
  logic     [     BeatW-1:0]                    beat_in_row;
  rows_t                                        rows_out;

  assign hlkp_fire = hlkp_valid && hlkp_ready && !stop;
  assign beat_fire = beat_valid && beat_ready;
  assign marker    = hlkp_batch_end && !hlkp_row_last;

  function automatic int unsigned ones(logic [DEPTH-1:0] bits);
    int unsigned total = 0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      total += 32'(bits[entry]);
    end
    return total;
  endfunction

  function automatic logic cells_canonical(data_t data);
    for (int word = 0; word < Cells; word++) begin
      if (data[word*CellBits+:CellBits] >= BabyBearP) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Picks only of places that wait for a read, and one read a bank
  function automatic logic picks_waiting(
      logic [DEPTH-1:0] valid, logic [DEPTH-1:0][BeatLanes-1:0] reads,
      logic [DEPTH-1:0][BeatLanes-1:0] issued, logic [DEPTH-1:0][BeatLanes-1:0] picks);
    for (int entry = 0; entry < DEPTH; entry++) begin
      if ((picks[entry] & ~(valid[entry] ? reads[entry] & ~issued[entry] : '0)) != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic reads_match(
      logic [MultBanks-1:0] re, logic [DEPTH-1:0][BeatLanes-1:0] picks,
      logic [DEPTH-1:0][BeatLanes-1:0][BankW-1:0] banks, logic [BeatLanes-1:0] token_picks,
      logic [BeatLanes-1:0][BankW-1:0] token_banks);
    for (int bank = 0; bank < MultBanks; bank++) begin
      int unsigned total = 0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        for (int lane = 0; lane < BeatLanes; lane++) begin
          total += 32'(picks[entry][lane] && banks[entry][lane] == BankW'(bank));
        end
      end
      for (int lane = 0; lane < BeatLanes; lane++) begin
        total += 32'(token_picks[lane] && token_banks[lane] == BankW'(bank));
      end
      if (total != 32'(re[bank])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Every read of the previous cycle lands in exactly one place, a place of
  // its own bank and line, and nothing else lands
  function automatic logic landings_match(
      logic [MultBanks-1:0] re, logic [MultBanks-1:0][MultBankAddrW-1:0] lines,
      logic [DEPTH-1:0][BeatLanes-1:0] landing, logic [DEPTH-1:0][BeatLanes-1:0][BankW-1:0] banks,
      logic [DEPTH-1:0][BeatLanes-1:0][MultBankAddrW-1:0] place_lines);
    int unsigned total[MultBanks];
    for (int bank = 0; bank < MultBanks; bank++) begin
      total[bank] = 0;
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int lane = 0; lane < BeatLanes; lane++) begin
        if (landing[entry][lane]) begin
          total[banks[entry][lane]]++;
          if (place_lines[entry][lane] != lines[banks[entry][lane]]) begin
            return 1'b0;
          end
        end
      end
    end
    for (int bank = 0; bank < MultBanks; bank++) begin
      if (total[bank] != 32'(re[bank])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_prev    <= 1'b0;
      hlkp_pending <= 1'b0;
      beat_pending <= 1'b0;
      re_prev      <= '0;
    end else begin
      stop_prev    <= stop;
      hlkp_pending <= hlkp_valid && !hlkp_ready && !stop;
      beat_pending <= beat_valid && !beat_ready && !stop;
      re_prev      <= inv_re;
    end
  end

  always_ff @(posedge clk) begin
    hlkp_lane_valid_prev <= hlkp_lane_valid;
    hlkp_idx_prev        <= hlkp_idx;
    hlkp_slot_prev       <= hlkp_slot;
    hlkp_row_last_prev   <= hlkp_row_last;
    hlkp_batch_end_prev  <= hlkp_batch_end;
    beat_data_prev       <= beat_data;
    beat_row_last_prev   <= beat_row_last;
    beat_pass_last_prev  <= beat_pass_last;
    line_prev            <= inv_line;
  end

  // Handshakes: an offer stays, unchanged, until it is taken
  a_hlkp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hlkp_pending && !stop && !(hlkp_valid && hlkp_lane_valid == hlkp_lane_valid_prev
      && hlkp_idx == hlkp_idx_prev && hlkp_slot == hlkp_slot_prev
      && hlkp_row_last == hlkp_row_last_prev && hlkp_batch_end == hlkp_batch_end_prev)));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_pending && !stop && !(beat_valid && beat_data == beat_data_prev
      && beat_row_last == beat_row_last_prev && beat_pass_last == beat_pass_last_prev)));

  // Input rows: slots below the slot count and rising within a row, and a
  // batch end alone only in a pass without rows
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      row_open     <= 1'b0;
      row_slot     <= '0;
      pass_started <= 1'b0;
    end else if (hlkp_fire) begin
      row_open     <= !hlkp_row_last && !marker;
      row_slot     <= hlkp_slot;
      pass_started <= !hlkp_batch_end;
    end
  end

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hlkp_valid && !stop && !marker && hlkp_slot >= slots));

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hlkp_fire && !marker && row_open && hlkp_slot <= row_slot));

  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hlkp_fire && marker && (row_open || pass_started)));

  // Bank reads: each place of a beat reads once, each bank once a cycle, and
  // each read lands once, in its own place
  a_pick_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) picks_waiting(
      entry_valid, place_reads, place_issued, place_pick
  ) && (token_pick & ~(token_load ? token_reads : '0)) == '0);

  a_bank_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads_match(
      inv_re, place_pick, place_bank, token_pick, token_bank
  ));

  a_landings :
  assert property (@(posedge clk) disable iff (!rst_n || stop_prev) landings_match(
      re_prev, line_prev, place_landing, place_bank, place_line
  ));

  // Read data returns over one bus per group lane, one landing a bus
  function automatic logic buses_single(logic [DEPTH-1:0][BeatLanes-1:0] landing,
                                        logic [DEPTH-1:0] half);
    for (int bus = 0; bus < LkpLanes; bus++) begin
      int unsigned total = 0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        total += 32'(landing[entry][bus%BeatLanes] && 32'(half[entry]) == bus / BeatLanes);
      end
      if (total > 1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_bus_single :
  assert property (@(posedge clk) disable iff (!rst_n) buses_single(place_landing, entry_half));

  a_land_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (place_landing & place_landed) == '0 && (place_landing & ~place_issued) == '0);

  a_drain_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(drain && !(entry_valid[head] && (entry_z[head]
      || (place_reads[head] & ~(place_issued[head] & place_landed[head])) == '0))));

  // Window: beats leave in the order they entered
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      load_seq  <= '0;
      drain_seq <= '0;
    end else begin
      if (token_load) begin
        entry_seq[fill] <= load_seq;
        load_seq        <= load_seq + 1'b1;
      end
      if (drain) begin
        drain_seq <= drain_seq + 1'b1;
      end
    end
  end

  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(drain && entry_seq[head] != drain_seq));

  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == ones(
      entry_valid
  ) && 32'(count) <= DEPTH && !(token_load && count == FillW'(DEPTH) && !drain));

  // Output rows: 2 n beats and the Z beat, whose upper four cells are zero
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      beat_in_row <= '0;
      rows_out    <= '0;
    end else if (beat_fire && beat_pass_last) begin
      beat_in_row <= '0;
      rows_out    <= '0;
    end else if (beat_fire && beat_row_last) begin
      beat_in_row <= '0;
      rows_out    <= rows_out + 1'b1;
    end else if (beat_fire) begin
      beat_in_row <= beat_in_row + 1'b1;
    end
  end

  a_row_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_valid && beat_row_last != (beat_in_row == BeatW'(2 * slots))));

  a_z_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_valid && beat_row_last && beat_data[DataW-1:DataW/2] != '0));

  a_cells_canonical :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && !cells_canonical(
      beat_data
  )));

  a_pass_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_valid && beat_pass_last && !(beat_row_last && rows_out + 1'b1 >= height)));

  // Batch stop empties everything in one cycle
  a_stop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(stop_prev && (beat_valid || group_valid || token_valid || count != '0 || entry_valid != '0
      || p1_valid || p2_valid || place_landing != '0)));

endmodule

bind gw_logup_helper gw_logup_helper_chk #(
    .DEPTH(DEPTH)
) u_gw_logup_helper_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stop           (stop),
    .slots          (slots),
    .height         (height),
    .hlkp_valid     (hlkp.valid),
    .hlkp_ready     (hlkp.ready),
    .hlkp_lane_valid(hlkp.lane_valid),
    .hlkp_idx       (hlkp.idx),
    .hlkp_slot      (hlkp.slot),
    .hlkp_row_last  (hlkp.row_last),
    .hlkp_batch_end (hlkp.batch_end),
    .inv_re         (inv.re),
    .inv_line       (inv.line),
    .beat_valid     (beat_valid),
    .beat_ready     (beat_ready),
    .beat_data      (beat_data),
    .beat_row_last  (beat_row_last),
    .beat_pass_last (beat_pass_last),
    .group_valid    (group_valid),
    .token_valid    (token_valid),
    .token_load     (token_load),
    .token_reads    (token_reads),
    .token_pick     (token_pick),
    .token_bank     (token_bank),
    .head           (head),
    .fill           (fill),
    .count          (count),
    .drain          (drain),
    .entry_valid    (entry_valid),
    .entry_z        (entry_z),
    .entry_half     (entry_half),
    .place_reads    (place_reads),
    .place_issued   (place_issued),
    .place_pick     (place_pick),
    .place_landing  (place_landing),
    .place_landed   (place_landed),
    .place_bank     (place_bank),
    .place_line     (place_line),
    .p1_valid       (p1_valid),
    .p2_valid       (p2_valid)
);
