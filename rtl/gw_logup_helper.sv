// Helper builder of a logUp pass. The sequencer turns each lookup group into
// two beats of four lanes and fills in the zero slots, the Z beat of every
// row and the padding rows. Beats wait in a small in-order window while each
// lane's inverse is read, every bank taking the oldest waiting read of its
// own each cycle, so the conflicts of one beat overlap with the reads of the
// next. Read data comes back over one bus per group lane, so a lane's place
// needs no select of its own. Beats leave the window in order into the pair
// sums, the beat sum and the running sum Z, and a skid buffer holds them for
// the writer.
module gw_logup_helper
  import gw_pkg::*;
#(
    // Beats in the window. Five keep SHA-256 rows with random keys at about
    // 0.994 beats a cycle, four at about 0.975.
    parameter int unsigned DEPTH = 5
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           stop,
    input  logic          [LogupSlotW-1:0] slots,
    input  rows_t                          height,
           gw_hlkp_if.dst                  hlkp,
           gw_inv_if.rd                    inv,
    output logic                           beat_valid,
    input  logic                           beat_ready,
    output data_t                          beat_data,
    output logic                           beat_row_last,
    output logic                           beat_pass_last
);

  localparam int unsigned BeatLanes = LkpLanes / 2;
  localparam int unsigned BeatPairs = BeatLanes / 2;
  localparam int unsigned LaneW = $clog2(BeatLanes);
  localparam int unsigned BankW = $clog2(MultBanks);
  localparam int unsigned EntryW = $clog2(DEPTH);
  localparam int unsigned FillW = $clog2(DEPTH + 1);
  localparam int unsigned AgeW = EntryW + 1;
  localparam int unsigned CellBits = 32;
  localparam int unsigned SumW = BaseW + 2;
  localparam int unsigned SkidW = DataW + 2;

  localparam logic [SumW-1:0] NegP = SumW'(0) - SumW'(BabyBearP);
  localparam logic [EntryW-1:0] LastEntry = EntryW'(DEPTH - 1);

  typedef logic [MultBankAddrW-1:0] line_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [EntryW-1:0] entry_t;

  typedef enum logic {
    SeqRows,
    SeqPad
  } seq_e;

  // a + b mod p for canonical a and b: the sum and the sum less p are formed
  // side by side, the second through a carry-save step, so one carry-propagate
  // add sets the depth.
  function automatic base_t add_mod(base_t a, base_t b);
    logic  [SumW-1:0] wide_a;
    logic  [SumW-1:0] wide_b;
    logic  [SumW-1:0] save;
    logic  [SumW-1:0] carry;
    logic  [SumW-1:0] excess;
    base_t            sum;
    wide_a = SumW'(a);
    wide_b = SumW'(b);
    save   = wide_a ^ wide_b ^ NegP;
    carry  = ((wide_a & wide_b) | (wide_a & NegP) | (wide_b & NegP)) << 1;
    excess = save + carry;
    sum    = a + b;
    return excess[SumW-1] ? sum : excess[BaseW-1:0];
  endfunction

  function automatic ext_t ext_add(ext_t a, ext_t b);
    ext_t sum;
    for (int coeff = 0; coeff < ExtDegree; coeff++) begin
      sum[coeff] = add_mod(a[coeff], b[coeff]);
    end
    return sum;
  endfunction

  // Entry i sits at line i[9:3] of bank i[2:0] ^ fold(i[9:3])
  function automatic bank_t entry_bank_of(lkp_idx_t index);
    line_t line;
    line = index[LkpIdxW-1:BankW];
    return index[BankW-1:0] ^ line[2:0] ^ line[5:3] ^ {2'b00, line[6]};
  endfunction

  function automatic entry_t entry_next(entry_t entry);
    return entry == LastEntry ? '0 : entry + 1'b1;
  endfunction

  // Group register
  logic                                     group_valid;
  logic     [  LkpLanes-1:0]                group_lanes;
  lkp_idx_t [  LkpLanes-1:0]                group_idx;
  logic     [LogupSlotW-1:0]                group_slot;
  logic                                     group_row_last;
  logic                                     group_batch_end;
  logic                                     group_marker;
  logic                                     group_take;
  logic                                     group_done;

  // Sequencer
  seq_e                                     seq_state;
  logic     [LogupSlotW-1:0]                cursor;
  logic                                     half;
  logic                                     row_tail;
  rows_t                                    row_count;
  rows_t                                    row_next;
  logic                                     at_end;
  logic                                     seq_valid;
  logic                                     seq_body;
  logic                                     seq_z;
  logic                                     seq_pass_last;
  logic                                     seq_fire;
  logic     [ BeatLanes-1:0]                seq_active;
  lkp_idx_t [ BeatLanes-1:0]                seq_idx;
  lane_t    [ BeatLanes-1:0]                seq_alias;
  logic     [ BeatLanes-1:0]                seq_reads;

  // Token register, the beat about to enter the window
  logic                                     token_valid;
  logic                                     token_z;
  logic                                     token_pass_last;
  logic                                     token_half;
  logic     [ BeatLanes-1:0]                token_active;
  logic     [ BeatLanes-1:0]                token_reads;
  line_t    [ BeatLanes-1:0]                token_line;
  bank_t    [ BeatLanes-1:0]                token_bank;
  lane_t    [ BeatLanes-1:0]                token_alias;
  logic                                     token_take;
  logic                                     token_load;
  logic     [ BeatLanes-1:0]                token_req;
  logic     [ BeatLanes-1:0]                token_first;
  logic     [ BeatLanes-1:0]                token_pick;

  // Window
  entry_t                                   head;
  entry_t                                   fill;
  logic     [     FillW-1:0]                count;
  logic                                     room;
  logic     [     DEPTH-1:0]                entry_valid;
  logic     [     DEPTH-1:0]                entry_z;
  logic     [     DEPTH-1:0]                entry_pass_last;
  logic     [     DEPTH-1:0]                entry_half;
  logic     [     DEPTH-1:0]                entry_done;
  entry_t   [     DEPTH-1:0]                entry_age;
  logic     [     DEPTH-1:0]                load_here;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_active;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_reads;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_issued;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_landing;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_landed;
  line_t    [     DEPTH-1:0][BeatLanes-1:0] place_line;
  bank_t    [     DEPTH-1:0][BeatLanes-1:0] place_bank;
  lane_t    [     DEPTH-1:0][BeatLanes-1:0] place_alias;
  ext_t     [     DEPTH-1:0][BeatLanes-1:0] place_data;
  logic                                     drain;
  logic                                     head_valid;
  logic                                     head_done;
  logic                                     head_z;
  logic                                     head_pass_last;
  logic     [ BeatLanes-1:0]                head_active;
  lane_t    [ BeatLanes-1:0]                head_alias;
  ext_t     [ BeatLanes-1:0]                head_data;

  // Bank picks
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_req;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_first;
  logic     [     DEPTH-1:0][BeatLanes-1:0] place_pick;
  logic     [ MultBanks-1:0][    DEPTH-1:0] entry_req;
  logic     [ MultBanks-1:0][    DEPTH-1:0] entry_first;
  logic     [ MultBanks-1:0]                bank_waiting;

  // Landing buses, one per group lane
  bank_t    [  LkpLanes-1:0]                bus_next;
  bank_t    [  LkpLanes-1:0]                bus_bank;
  ext_t     [  LkpLanes-1:0]                bus_data;

  // Sums
  ext_t     [ BeatLanes-1:0]                head_value;
  logic                                     stall;
  logic                                     p1_valid;
  logic                                     p1_z;
  logic                                     p1_pass_last;
  ext_t     [ BeatPairs-1:0]                p1_h;
  logic                                     p2_valid;
  logic                                     p2_z;
  logic                                     p2_pass_last;
  ext_t     [ BeatPairs-1:0]                p2_h;
  ext_t                                     p2_sum;
  ext_t                                     z_sum;
  logic                                     skid_ready;
  logic                                     skid_fire;
  data_t                                    skid_data;
  logic     [     SkidW-1:0]                skid_out;

  // Group input. A group stays until its last beat is made, and a row's last
  // group until its Z beat. After the batch's end no group is taken until the
  // padding rows are out. While stop is high every group is taken and dropped.
  assign group_marker = group_batch_end && !group_row_last;
  assign group_done = seq_state == SeqRows && group_valid
      && (group_marker || seq_fire && (seq_z || seq_body && half && !group_row_last));
  assign hlkp.ready = stop
      || seq_state == SeqRows && (!group_valid || group_done && !group_batch_end);
  assign group_take = hlkp.valid && hlkp.ready && !stop;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      group_valid <= 1'b0;
    end else if (group_take) begin
      group_valid <= 1'b1;
    end else if (group_done) begin
      group_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (group_take) begin
      group_lanes     <= hlkp.lane_valid;
      group_idx       <= hlkp.idx;
      group_slot      <= hlkp.slot;
      group_row_last  <= hlkp.row_last;
      group_batch_end <= hlkp.batch_end;
    end
  end

  // Sequencer: zero beats up to the group's slot, its two beats, and after a
  // row's last group the zero slots up to the end and the Z beat
  assign at_end = cursor == slots;
  assign row_next = row_count + 1'b1;
  assign seq_body = seq_state == SeqRows && group_valid && !group_marker && !row_tail
      && cursor == group_slot;

  always_comb begin
    if (seq_state == SeqPad) begin
      seq_valid = 1'b1;
      seq_z     = at_end;
    end else begin
      seq_valid = group_valid && !group_marker;
      seq_z     = row_tail && at_end;
    end
  end

  assign seq_pass_last = seq_z && row_next >= height && (seq_state == SeqPad || group_batch_end);
  assign seq_fire = seq_valid && token_take;

  always_comb begin
    for (int lane = 0; lane < BeatLanes; lane++) begin
      seq_active[lane] = seq_body && group_lanes[half*BeatLanes+lane];
      seq_idx[lane]    = group_idx[half*BeatLanes+lane];
    end
  end

  // Lanes of a beat with the same index share the lowest one's read
  always_comb begin
    for (int lane = 0; lane < BeatLanes; lane++) begin
      seq_alias[lane] = lane_t'(lane);
      for (int other = lane - 1; other >= 0; other--) begin
        if (seq_active[other] && seq_idx[other] == seq_idx[lane]) begin
          seq_alias[lane] = lane_t'(other);
        end
      end
      seq_reads[lane] = seq_active[lane] && seq_alias[lane] == lane_t'(lane);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      seq_state <= SeqRows;
      cursor    <= '0;
      half      <= 1'b0;
      row_tail  <= 1'b0;
      row_count <= '0;
    end else if (seq_fire && seq_z) begin
      cursor   <= '0;
      half     <= 1'b0;
      row_tail <= 1'b0;
      if (seq_pass_last) begin
        seq_state <= SeqRows;
        row_count <= '0;
      end else begin
        row_count <= row_next;
        if (seq_state == SeqRows && group_batch_end) begin
          seq_state <= SeqPad;
        end
      end
    end else if (seq_fire) begin
      half <= !half;
      if (half) begin
        cursor <= cursor + 1'b1;
        if (seq_body && group_row_last) begin
          row_tail <= 1'b1;
        end
      end
    end else if (seq_state == SeqRows && group_valid && group_marker) begin
      seq_state <= SeqPad;
    end
  end

  // Token register
  assign token_take = !token_valid || token_load;
  assign token_load = token_valid && room;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      token_valid <= 1'b0;
    end else if (token_take) begin
      token_valid <= seq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_fire) begin
      token_z         <= seq_z;
      token_pass_last <= seq_pass_last;
      token_half      <= half;
      token_active    <= seq_active;
      token_reads     <= seq_reads;
      token_alias     <= seq_alias;
      for (int lane = 0; lane < BeatLanes; lane++) begin
        token_line[lane] <= seq_idx[lane][LkpIdxW-1:BankW];
        token_bank[lane] <= entry_bank_of(seq_idx[lane]);
      end
    end
  end

  // Window. A beat enters at fill and leaves at head once every read of its
  // own has landed. An entry that leaves can take the next beat in the same
  // cycle.
  assign room  = count < FillW'(DEPTH) || drain;
  assign drain = head_valid && head_done && !stall;

  // The head entry, picked by compare so that the codes of head past DEPTH
  // read zero rather than undefined
  always_comb begin
    head_valid     = 1'b0;
    head_done      = 1'b0;
    head_z         = 1'b0;
    head_pass_last = 1'b0;
    head_active    = '0;
    head_alias     = '0;
    head_data      = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (head == entry_t'(entry)) begin
        head_valid     = entry_valid[entry];
        head_done      = entry_done[entry];
        head_z         = entry_z[entry];
        head_pass_last = entry_pass_last[entry];
        head_active    = place_active[entry];
        head_alias     = place_alias[entry];
        head_data      = place_data[entry];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_done[entry] = entry_z[entry] || (place_reads[entry] & ~place_landed[entry]) == '0;
      load_here[entry] = token_load && fill == entry_t'(entry);
      entry_age[entry]  = entry_t'(AgeW'(entry) + (entry_t'(entry) >= head ? '0 : AgeW'(DEPTH))
          - AgeW'(head));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      head  <= '0;
      fill  <= '0;
      count <= '0;
    end else begin
      if (drain) begin
        head <= entry_next(head);
      end
      if (token_load) begin
        fill <= entry_next(fill);
      end
      count <= count + FillW'(token_load) - FillW'(drain);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (!rst_n || stop) begin
        entry_valid[entry]   <= 1'b0;
        place_issued[entry]  <= '0;
        place_landing[entry] <= '0;
        place_landed[entry]  <= '0;
      end else if (load_here[entry]) begin
        entry_valid[entry]   <= 1'b1;
        place_issued[entry]  <= token_pick;
        place_landing[entry] <= token_pick;
        place_landed[entry]  <= '0;
      end else begin
        if (drain && head == entry_t'(entry)) begin
          entry_valid[entry] <= 1'b0;
        end
        place_issued[entry]  <= place_issued[entry] | place_pick[entry];
        place_landing[entry] <= place_pick[entry];
        place_landed[entry]  <= place_landed[entry] | place_landing[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (load_here[entry]) begin
        entry_z[entry]         <= token_z;
        entry_pass_last[entry] <= token_pass_last;
        entry_half[entry]      <= token_half;
        place_active[entry]    <= token_active;
        place_reads[entry]     <= token_reads;
        place_line[entry]      <= token_line;
        place_bank[entry]      <= token_bank;
        place_alias[entry]     <= token_alias;
      end
    end
  end

  // Read data holds for one cycle only, so it is written in its landing
  // cycle. Each bus carries the read of its own group lane, and a lane that
  // shares a read keeps nothing and is served from the lane that read.
  always_ff @(posedge clk) begin
    bus_bank <= bus_next;
  end

  always_comb begin
    for (int bus = 0; bus < LkpLanes; bus++) begin
      bus_data[bus] = inv.data[bus_bank[bus]];
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int lane = 0; lane < BeatLanes; lane++) begin
        if (place_landing[entry][lane]) begin
          place_data[entry][lane] <= entry_half[entry] ? bus_data[BeatLanes+lane] : bus_data[lane];
        end
      end
    end
  end

  // Bank picks: each bank takes the oldest entry that waits on it, the lowest
  // lane first, or the entering beat when no entry waits. Of the banks that
  // take the same bus the oldest entry reads, and the others wait a cycle.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      place_req[entry] = entry_valid[entry] ? place_reads[entry] & ~place_issued[entry] : '0;
    end
    for (int bank = 0; bank < MultBanks; bank++) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        entry_req[bank][entry] = 1'b0;
        for (int lane = 0; lane < BeatLanes; lane++) begin
          entry_req[bank][entry] = entry_req[bank][entry]
              || place_req[entry][lane] && place_bank[entry][lane] == bank_t'(bank);
        end
      end
      for (int entry = 0; entry < DEPTH; entry++) begin
        entry_first[bank][entry] = entry_req[bank][entry];
        for (int other = 0; other < DEPTH; other++) begin
          if (entry_req[bank][other] && entry_age[other] < entry_age[entry]) begin
            entry_first[bank][entry] = 1'b0;
          end
        end
      end
      bank_waiting[bank] = entry_req[bank] != '0;
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int lane = 0; lane < BeatLanes; lane++) begin
        place_first[entry][lane] = place_req[entry][lane]
            && entry_first[place_bank[entry][lane]][entry];
        for (int other = 0; other < lane; other++) begin
          if (place_req[entry][other] && place_bank[entry][other] == place_bank[entry][lane]) begin
            place_first[entry][lane] = 1'b0;
          end
        end
      end
    end
    for (int lane = 0; lane < BeatLanes; lane++) begin
      token_req[lane]   = token_load && token_reads[lane];
      token_first[lane] = token_req[lane] && !bank_waiting[token_bank[lane]];
      for (int other = 0; other < lane; other++) begin
        if (token_req[other] && token_bank[other] == token_bank[lane]) begin
          token_first[lane] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int lane = 0; lane < BeatLanes; lane++) begin
        place_pick[entry][lane] = place_first[entry][lane];
        for (int other = 0; other < DEPTH; other++) begin
          if (place_first[other][lane] && entry_half[other] == entry_half[entry]
              && entry_age[other] < entry_age[entry]) begin
            place_pick[entry][lane] = 1'b0;
          end
        end
      end
    end
    for (int lane = 0; lane < BeatLanes; lane++) begin
      token_pick[lane] = token_first[lane];
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (place_first[entry][lane] && entry_half[entry] == token_half) begin
          token_pick[lane] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    bus_next = '0;
    for (int lane = 0; lane < BeatLanes; lane++) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (place_pick[entry][lane]) begin
          bus_next[entry_half[entry]*BeatLanes+lane] = place_bank[entry][lane];
        end
      end
      if (token_pick[lane]) begin
        bus_next[token_half*BeatLanes+lane] = token_bank[lane];
      end
    end
  end

  // The picks are one-hot per bank, so each line is an AND-OR
  always_comb begin
    for (int bank = 0; bank < MultBanks; bank++) begin
      inv.re[bank]   = 1'b0;
      inv.line[bank] = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        for (int lane = 0; lane < BeatLanes; lane++) begin
          if (place_pick[entry][lane] && place_bank[entry][lane] == bank_t'(bank)) begin
            inv.re[bank]   = 1'b1;
            inv.line[bank] = inv.line[bank] | place_line[entry][lane];
          end
        end
      end
      for (int lane = 0; lane < BeatLanes; lane++) begin
        if (token_pick[lane] && token_bank[lane] == bank_t'(bank)) begin
          inv.re[bank]   = 1'b1;
          inv.line[bank] = inv.line[bank] | token_line[lane];
        end
      end
    end
  end

  // Pair sums of the leaving beat, idle lanes counting zero
  assign stall = p2_valid && !skid_ready;

  always_comb begin
    for (int lane = 0; lane < BeatLanes; lane++) begin
      head_value[lane] = head_active[lane] ? head_data[head_alias[lane]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else if (!stall) begin
      p1_valid <= drain;
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      p1_z         <= head_z;
      p1_pass_last <= head_pass_last;
      for (int pair = 0; pair < BeatPairs; pair++) begin
        p1_h[pair] <= ext_add(head_value[2*pair], head_value[2*pair+1]);
      end
      p2_z         <= p1_z;
      p2_pass_last <= p1_pass_last;
      p2_h         <= p1_h;
      p2_sum       <= ext_add(p1_h[0], p1_h[1]);
    end
  end

  // Running sum. A Z beat reaches the skid buffer right behind the row's last
  // beat and takes the sum as it stands, and the pass's last Z beat clears it.
  assign skid_fire = p2_valid && skid_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      z_sum <= '0;
    end else if (skid_fire && p2_z && p2_pass_last) begin
      z_sum <= '0;
    end else if (skid_fire && !p2_z) begin
      z_sum <= ext_add(z_sum, p2_sum);
    end
  end

  always_comb begin
    skid_data = '0;
    for (int coeff = 0; coeff < ExtDegree; coeff++) begin
      if (p2_z) begin
        skid_data[coeff*CellBits+:CellBits] = CellBits'(z_sum[coeff]);
      end else begin
        for (int pair = 0; pair < BeatPairs; pair++) begin
          skid_data[(pair*ExtDegree+coeff)*CellBits+:CellBits] = CellBits'(p2_h[pair][coeff]);
        end
      end
    end
  end

  // Output
  gw_skid #(
      .Width(SkidW)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop),
      .in_valid (p2_valid),
      .in_ready (skid_ready),
      .in_data  ({p2_pass_last, p2_z, skid_data}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (skid_out)
  );

  assign beat_data      = skid_out[DataW-1:0];
  assign beat_row_last  = skid_out[DataW];
  assign beat_pass_last = skid_out[DataW+1];

endmodule
