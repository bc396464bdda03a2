// Lookup multiplicity counters in eight banks. Equal indices of an event
// group are merged as the group is taken into a one-group buffer, and each
// lane of the buffered group drops its increment into its own queue at the
// bank that holds the entry, either directly or, with LANE_DEPTH set, through
// a small lane buffer that feeds the queues oldest first, so that the lanes
// do not wait for each other. Our event ready depends on our own buffers and
// queues only. At batch end we drain, run every count through the
// multiply-reduce in Montgomery mode, and stream the table from the bank
// outputs line by line, zeroing each line behind its last beat. A logUp pass
// writes no table: its counts go one by one through the multiply-reduce and
// a small buffer to gw_logup, and each line is zeroed behind its last
// request. A clearing pass zeroes the banks after reset and after a batch stop.
module gw_mult
  import gw_pkg::*;
#(
    // Entries of each lane buffer, or 0 for none. Keccak rows make lookups in
    // up to 42 groups of 49, and four entries keep the event input near one
    // group a cycle for them.
    parameter int unsigned LANE_DEPTH = 0,
    // Count stream of the logUp pass
    parameter bit          LOGUP      = 1'b0
) (
    input  logic          clk,
    input  logic          rst_n,
           gw_cfg_if.dst  cfg,
           gw_lkp_if.dst  lkp,
           gw_redc_if.src redc,
           gw_wsrc_if.src table_src,
           gw_cnt_if.src  cnt,
    output logic          table_done,
    output logic          clearing,
    output logic          empty
);

  localparam int unsigned LaneW = $clog2(LkpLanes);
  localparam int unsigned IncW = LaneW;
  localparam int unsigned HeldW = LANE_DEPTH > 0 ? LANE_DEPTH : 1;
  localparam int unsigned CellBits = 32;

  localparam logic [MultBankAddrW-1:0] LastLine = MultBankAddrW'(MultTableLines - 1);
  localparam lkp_idx_t LastEntry = lkp_idx_t'(LkpEntries - 1);
  localparam lkp_idx_t ScanEnd = lkp_idx_t'(LkpEntries);
  localparam logic [31:0] NarrowBeats = MultTableLines;
  localparam logic [31:0] WideBeats = 2 * MultTableLines;

  typedef logic [MultBankAddrW-1:0] line_t;
  typedef logic [LaneW-1:0] bank_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [2:0] {
    MultClear,
    MultCount,
    MultDrain,
    MultEncode,
    MultFlush
  } state_e;

  // Entry i sits at line i[9:3] of bank i[2:0] ^ fold(i[9:3]), with
  // fold(line) = line[2:0] ^ line[5:3] ^ {2'b00, line[6]}, so the eight
  // entries of a line are in eight banks. For a nibble-table index 16p + q,
  // a group with a common p finds its entries in bank {q[2], q[1], q[0] ^ q[3]}
  // ^ c, and one with a common q in bank {p[1], p[0] ^ p[3], p[2]} ^ c. Either
  // way the sixteen values of the other nibble fall two to a bank.
  function automatic bank_t line_fold(line_t line);
    return line[2:0] ^ line[5:3] ^ {2'b00, line[6]};
  endfunction

  function automatic bank_t entry_bank_of(lkp_idx_t index);
    return index[LaneW-1:0] ^ line_fold(index[LkpIdxW-1:LaneW]);
  endfunction

  state_e                                  state;
  logic                                    stop_q;
  logic                                    stop_rise;
  logic                                    clear_start;
  logic                                    first_clear;
  logic                                    end_pending;
  logic                                    dirty;
  logic                                    wide;
  logic                                    montgomery;
  line_t                                   clear_line;

  // Event input and the group buffer
  logic                                    take_events;
  logic                                    event_take;
  logic                                    group_valid;
  logic                                    group_done;
  logic                                    group_free;
  logic                                    event_fire;
  logic     [ LkpLanes-1:0]                lane_sent;
  logic                                    pend_valid;
  logic     [ LkpLanes-1:0]                pend_keep;
  logic     [ LkpLanes-1:0][     IncW-1:0] pend_count;
  lkp_idx_t [ LkpLanes-1:0]                pend_idx;
  logic                                    pend_last;

  // Merge
  logic     [ LkpLanes-1:0][ LkpLanes-1:0] merge_same;
  logic     [ LkpLanes-1:0]                merge_keep;
  logic     [ LkpLanes-1:0][     IncW-1:0] merge_count;

  // Dispatch
  bank_t    [ LkpLanes-1:0]                lane_bank;
  line_t    [ LkpLanes-1:0]                lane_line;
  logic     [ LkpLanes-1:0]                lane_go;
  line_t    [ LkpLanes-1:0]                push_line;
  logic     [ LkpLanes-1:0][     IncW-1:0] push_count;
  logic     [MultBanks-1:0][ LkpLanes-1:0] push;
  logic     [MultBanks-1:0][ LkpLanes-1:0] queued;
  logic     [MultBanks-1:0][ LkpLanes-1:0] grant;
  logic     [MultBanks-1:0]                bank_busy;
  logic                                    pipe_idle;

  // Lane buffers
  logic     [ LkpLanes-1:0][    HeldW-1:0] held_valid;
  logic     [ LkpLanes-1:0][    HeldW-1:0] held_pick;
  logic     [ LkpLanes-1:0][    HeldW-1:0] held_load;
  logic     [ LkpLanes-1:0]                lane_held;

  // Maintenance port
  logic     [MultBanks-1:0]                maint_re;
  line_t                                   maint_raddr;
  logic     [MultBanks-1:0]                maint_we;
  line_t                                   maint_waddr;
  count_t                                  maint_wdata;
  count_t   [MultBanks-1:0]                bank_rdata;

  // Encoding and flush reads
  logic                                    scan_pass;
  logic                                    scan_valid;
  lkp_idx_t                                scan_pos;
  lkp_idx_t                                scan_step;
  lkp_idx_t                                scan_read;
  logic                                    scan_done;
  logic                                    scan_hold;
  logic                                    scan_issue;
  line_t                                   scan_line;
  logic                                    req_fire;
  logic                                    encode_done;
  logic                                    line_done;
  logic                                    zero_valid;
  line_t                                   zero_line;

  // Table beats
  logic                                    beat_fire;
  logic                                    beat_half;
  data_t                                   line_beat;
  bank_t                                   line_swap;
  logic     [ LkpLanes-1:0][MultBanks-1:0] slot_pick;
  logic                                    cmd_accepted;
  logic                                    flush_done;

  // logUp count stream
  logic                                    logup_pass;
  logic                                    credit_ok;
  logic                                    stream_zero;
  logic                                    stream_done;

  assign wide        = cfg.field == FieldGoldilocks;
  assign montgomery  = cfg.encoding == EncMontgomery && !wide;
  assign stop_rise   = cfg.stop && !stop_q;

  // Event input: events wait for the clearing pass after reset, and while
  // batch stop is high they are taken and dropped. Each lane of the buffered
  // group goes to its queue as soon as that queue has room, and the next
  // group is taken in the cycle the last lane goes.
  assign take_events = state == MultCount && !end_pending;
  assign group_valid = pend_valid && !stop_q && !cfg.stop;
  assign group_done  = (pend_keep & ~lane_sent & ~lane_go) == '0;
  assign group_free  = !pend_valid || group_done;
  assign lkp.ready   = stop_q || (take_events && group_free);
  assign event_take  = lkp.valid && take_events && group_free && !stop_q && !cfg.stop;
  assign event_fire  = group_valid && group_done;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      pend_valid <= 1'b0;
    end else if (group_free) begin
      pend_valid <= event_take;
    end
  end

  always_ff @(posedge clk) begin
    if (event_take) begin
      pend_keep  <= merge_keep;
      pend_count <= merge_count;
      pend_idx   <= lkp.idx;
      pend_last  <= lkp.last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop || event_fire) begin
      lane_sent <= '0;
    end else begin
      lane_sent <= lane_sent | lane_go;
    end
  end

  // Merge equal indices into the lowest lane that holds them. The count is
  // kept as the number of lanes above it with the same index, one less than
  // the increment. Each pair of lanes is compared once.
  always_comb begin
    merge_same = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      for (int other = lane + 1; other < LkpLanes; other++) begin
        merge_same[lane][other] = lkp.lane_valid[lane] && lkp.lane_valid[other]
            && lkp.idx[lane] == lkp.idx[other];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LkpLanes; lane++) begin
      merge_keep[lane]  = lkp.lane_valid[lane];
      merge_count[lane] = '0;
      for (int other = 0; other < lane; other++) begin
        if (merge_same[other][lane]) begin
          merge_keep[lane] = 1'b0;
        end
      end
      for (int other = lane + 1; other < LkpLanes; other++) begin
        merge_count[lane] = merge_count[lane] + IncW'(merge_same[lane][other]);
      end
    end
  end

  if (LANE_DEPTH == 0) begin : g_direct
    // Dispatch: a lane goes when its queue in the target bank is empty or is
    // being picked this cycle
    always_comb begin
      push = '0;
      for (int lane = 0; lane < LkpLanes; lane++) begin
        lane_bank[lane] = entry_bank_of(pend_idx[lane]);
        lane_line[lane] = pend_idx[lane][LkpIdxW-1:LaneW];
        lane_go[lane]   = group_valid && pend_keep[lane] && !lane_sent[lane]
            && (!queued[lane_bank[lane]][lane] || grant[lane_bank[lane]][lane]);
        push[lane_bank[lane]][lane] = lane_go[lane];
      end
    end

    assign push_line  = lane_line;
    assign push_count = pend_count;
    assign held_valid = '0;
    assign held_pick  = '0;
    assign held_load  = '0;
    assign lane_held  = '0;

  end else begin : g_buffer
    localparam int unsigned Pairs = LANE_DEPTH * (LANE_DEPTH - 1) / 2;
    localparam int unsigned AgeW = Pairs > 0 ? Pairs : 1;

    // One age bit for each pair of entries first < second, set while first
    // holds the older increment
    function automatic int unsigned pair_of(int unsigned first, int unsigned second);
      return first * LANE_DEPTH - first * (first + 1) / 2 + second - first - 1;
    endfunction

    logic [LkpLanes-1:0][MultBanks-1:0] held_push;
    logic [LkpLanes-1:0]                lane_room;

    // Dispatch: a lane goes when its lane buffer has room
    always_comb begin
      for (int lane = 0; lane < LkpLanes; lane++) begin
        lane_bank[lane] = entry_bank_of(pend_idx[lane]);
        lane_line[lane] = pend_idx[lane][LkpIdxW-1:LaneW];
        lane_go[lane]   = group_valid && pend_keep[lane] && !lane_sent[lane] && lane_room[lane];
      end
    end

    for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_lane
      line_t [LANE_DEPTH-1:0]           held_line;
      bank_t [LANE_DEPTH-1:0]           held_bank;
      logic  [LANE_DEPTH-1:0][IncW-1:0] held_count;
      logic  [      AgeW-1:0]           held_age;
      logic  [ MultBanks-1:0]           queue_free;
      logic  [LANE_DEPTH-1:0]           held_ready;
      logic  [LANE_DEPTH-1:0]           oldest_ready;
      logic  [LANE_DEPTH-1:0]           held_free;
      bank_t                            pick_bank;

      // An entry may go when its queue at the bank is empty or is being
      // picked, and the oldest such entry goes
      always_comb begin
        for (int bank = 0; bank < MultBanks; bank++) begin
          queue_free[bank] = !queued[bank][lane] || grant[bank][lane];
        end
        for (int entry = 0; entry < LANE_DEPTH; entry++) begin
          held_ready[entry] = held_valid[lane][entry] && queue_free[held_bank[entry]];
        end
        for (int entry = 0; entry < LANE_DEPTH; entry++) begin
          oldest_ready[entry] = held_ready[entry];
          for (int other = 0; other < entry; other++) begin
            if (held_age[pair_of(other, entry)]) begin
              oldest_ready[entry] = oldest_ready[entry] && !held_ready[other];
            end
          end
          for (int other = entry + 1; other < LANE_DEPTH; other++) begin
            if (!held_age[pair_of(entry, other)]) begin
              oldest_ready[entry] = oldest_ready[entry] && !held_ready[other];
            end
          end
        end
      end

      // The lowest entry that is free after this cycle's pick takes the lane
      assign held_pick[lane] = oldest_ready;
      assign held_free       = ~held_valid[lane] | oldest_ready;
      assign held_load[lane] = lane_go[lane] ? held_free & (~held_free + 1'b1) : '0;
      assign lane_room[lane] = held_free != '0;
      assign lane_held[lane] = held_valid[lane] != '0;

      always_ff @(posedge clk) begin
        if (!rst_n || cfg.stop) begin
          held_valid[lane] <= '0;
        end else begin
          held_valid[lane] <= held_valid[lane] & ~oldest_ready | held_load[lane];
        end
      end

      always_ff @(posedge clk) begin
        for (int entry = 0; entry < LANE_DEPTH; entry++) begin
          if (held_load[lane][entry]) begin
            held_line[entry]  <= lane_line[lane];
            held_bank[entry]  <= lane_bank[lane];
            held_count[entry] <= pend_count[lane];
          end
          for (int other = entry + 1; other < LANE_DEPTH; other++) begin
            if (held_load[lane][entry]) begin
              held_age[pair_of(entry, other)] <= 1'b0;
            end else if (held_load[lane][other]) begin
              held_age[pair_of(entry, other)] <= 1'b1;
            end
          end
        end
      end

      // The pick is one-hot, so the entry read is an AND-OR
      always_comb begin
        push_line[lane]  = '0;
        push_count[lane] = '0;
        pick_bank        = '0;
        for (int entry = 0; entry < LANE_DEPTH; entry++) begin
          push_line[lane]  = push_line[lane] | (oldest_ready[entry] ? held_line[entry] : '0);
          push_count[lane] = push_count[lane] | (oldest_ready[entry] ? held_count[entry] : '0);
          pick_bank        = pick_bank | (oldest_ready[entry] ? held_bank[entry] : '0);
        end
        for (int bank = 0; bank < MultBanks; bank++) begin
          held_push[lane][bank] = oldest_ready != '0 && pick_bank == bank_t'(bank);
        end
      end
    end

    always_comb begin
      for (int bank = 0; bank < MultBanks; bank++) begin
        for (int lane = 0; lane < LkpLanes; lane++) begin
          push[bank][lane] = held_push[lane][bank];
        end
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < MultBanks; bank++) begin : g_bank
    gw_mult_bank #(
        .IncW(IncW)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .kill       (cfg.stop),
        .push       (push[bank]),
        .push_line  (push_line),
        .push_count (push_count),
        .queued     (queued[bank]),
        .grant      (grant[bank]),
        .busy       (bank_busy[bank]),
        .maint_re   (maint_re[bank]),
        .maint_raddr(maint_raddr),
        .maint_we   (maint_we[bank]),
        .maint_waddr(maint_waddr),
        .maint_wdata(maint_wdata),
        .rdata      (bank_rdata[bank])
    );
  end

  // The lane buffers need no term of their own. Once the group buffer is
  // empty, a lane that still holds an increment has another of its
  // increments queued at some bank, and that bank is busy.
  assign pipe_idle = !pend_valid && lane_sent == '0 && bank_busy == '0;

  // Encoding and flush reads. The bank outputs are the request and the table
  // beat, and the position counts entries. Encoding reads one entry a cycle,
  // and the multiply-reduce takes every request. The flush reads the line on
  // offer again every cycle, whether or not its beat is taken, so the beat
  // holds without the table ready reaching the bank pins, and it moves on a
  // line only after the line's last beat has gone. A line thus takes two
  // cycles, and the two beats of a Goldilocks line take three.
  assign req_fire = redc.req_valid && redc.req_ready;
  assign beat_fire = table_src.valid && table_src.ready;
  assign line_done = beat_fire && (!wide || beat_half || cfg.stop);

  assign scan_pass = state == MultEncode || state == MultFlush;
  assign scan_step = state == MultEncode ? lkp_idx_t'(1) : lkp_idx_t'(LkpLanes);
  assign scan_done = state == MultEncode ? req_fire : line_done;
  assign scan_hold = scan_valid && !scan_done && credit_ok;
  assign scan_read = scan_valid && req_fire ? scan_pos + lkp_idx_t'(1) : scan_pos;
  assign scan_line = state == MultEncode ? scan_read[LkpIdxW-1:LaneW] : scan_pos[LkpIdxW-1:LaneW];

  always_comb begin
    if (state == MultEncode) begin
      scan_issue = scan_valid && !req_fire || !cfg.stop && scan_read != ScanEnd;
    end else begin
      scan_issue = state == MultFlush && (scan_valid || !cfg.stop && scan_pos != ScanEnd);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      beat_half  <= 1'b0;
    end else begin
      scan_valid <= state == MultFlush && scan_valid ? !line_done : scan_issue;
      if (line_done) begin
        beat_half <= 1'b0;
      end else if (beat_fire) begin
        beat_half <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == MultDrain || encode_done) begin
      scan_pos <= '0;
    end else if (state == MultEncode) begin
      scan_pos <= scan_read;
    end else if (line_done) begin
      scan_pos <= scan_pos + scan_step;
    end
  end

  // A flushed line is zeroed in the cycle after its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_valid <= 1'b0;
    end else begin
      zero_valid <= state == MultFlush && line_done && !cfg.stop;
    end
  end

  always_ff @(posedge clk) begin
    zero_line <= scan_pos[LkpIdxW-1:LaneW];
  end

  assign redc.req_valid = scan_valid && state == MultEncode && credit_ok;
  assign redc.req_value = line_beat[CellBits-1:0];
  assign redc.req_tag = scan_pos;

  // Responses come in order, so the last entry's response ends the pass
  assign encode_done = state == MultEncode && !logup_pass && !cfg.stop && redc.rsp_valid
      && redc.rsp_tag == LastEntry;

  // Slot k of a beat takes its entry from bank k ^ swap, the swap being the
  // bank of the line's first entry, or of the entry being encoded. A
  // Goldilocks beat puts the four entries of its half in the even slots and
  // zero in the odd ones. The picks are one-hot, so each slot is an AND-OR
  // over the banks.
  assign line_swap = entry_bank_of(scan_pos);

  always_comb begin
    for (int slot = 0; slot < LkpLanes; slot++) begin
      bank_t entry;
      logic  used;
      entry = wide ? bank_t'(slot >> 1) | {beat_half, 2'b00} : bank_t'(slot);
      used  = !wide || slot % 2 == 0;
      for (int bank = 0; bank < MultBanks; bank++) begin
        slot_pick[slot][bank] = used && bank_t'(bank) == (entry ^ line_swap);
      end
    end
  end

  always_comb begin
    line_beat = '0;
    for (int slot = 0; slot < LkpLanes; slot++) begin
      for (int bank = 0; bank < MultBanks; bank++) begin
        line_beat[slot*CellBits+:CellBits] = line_beat[slot*CellBits+:CellBits]
            | (slot_pick[slot][bank] ? bank_rdata[bank] : '0);
      end
    end
  end

  assign table_src.valid = scan_valid && state == MultFlush;
  assign table_src.data  = line_beat;
  assign table_src.strb  = '1;

  // Maintenance reads: one bank per entry while encoding, every bank per line
  // in the flush
  always_comb begin
    maint_re    = '0;
    maint_raddr = scan_line;
    if (scan_issue) begin
      if (state == MultEncode) begin
        maint_re[entry_bank_of(scan_read)] = 1'b1;
      end else begin
        maint_re = '1;
      end
    end
  end

  // Maintenance writes: zero while clearing, encoded counts in place, zero
  // behind each flushed line
  always_comb begin
    maint_we    = '0;
    maint_waddr = clear_line;
    maint_wdata = '0;
    case (state)
      MultClear: begin
        maint_we = '1;
      end
      MultEncode: begin
        if (logup_pass) begin
          maint_we    = stream_zero ? '1 : '0;
          maint_waddr = zero_line;
        end else begin
          maint_we[entry_bank_of(redc.rsp_tag)] = redc.rsp_valid && !cfg.stop;
          maint_waddr = redc.rsp_tag[LkpIdxW-1:LaneW];
          maint_wdata = redc.rsp_value;
        end
      end
      default: begin
        maint_we    = zero_valid ? '1 : '0;
        maint_waddr = zero_line;
      end
    endcase
  end

  // Table command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_src.cmd_valid <= 1'b0;
    end else if (!cfg.stop && (state == MultDrain && pipe_idle && !montgomery && !logup_pass
        || encode_done)) begin
      table_src.cmd_valid <= 1'b1;
    end else if (table_src.cmd_ready) begin
      table_src.cmd_valid <= 1'b0;
    end
  end

  // The batch configuration holds until the batch has ended, so the command
  // fields are taken from it directly
  assign table_src.cmd_addr  = cfg.mult_base;
  assign table_src.cmd_beats = wide ? WideBeats : NarrowBeats;

  // The command and the beats may complete in either order
  always_ff @(posedge clk) begin
    if (!rst_n || state != MultFlush) begin
      cmd_accepted <= 1'b0;
    end else if (table_src.cmd_valid && table_src.cmd_ready) begin
      cmd_accepted <= 1'b1;
    end
  end

  assign flush_done = state == MultFlush && !cfg.stop && scan_pos == ScanEnd
      && (cmd_accepted || table_src.cmd_valid && table_src.cmd_ready);

  // logUp count stream. A request goes only when the buffer can take its
  // response along with every response still in flight, because the
  // multiply-reduce cannot hold a response off. The credits count both and
  // come back one cycle after a count leaves, so the receiver's ready
  // reaches no further than our own flops.
  if (LOGUP) begin : g_logup
    localparam int unsigned BufferDepth = 4;
    localparam int unsigned BufferPtrW = $clog2(BufferDepth);
    localparam int unsigned CreditW = $clog2(BufferDepth + 1);

    logic     [    CreditW-1:0] credits_used;
    logic     [   BufferPtrW:0] buffer_write;
    logic     [   BufferPtrW:0] buffer_read;
    base_t    [BufferDepth-1:0] buffer_value;
    lkp_idx_t                   stream_idx;
    logic                       buffer_push;
    logic                       count_fire;

    assign logup_pass  = cfg.logup;
    assign credit_ok   = !logup_pass || credits_used < CreditW'(BufferDepth);
    assign buffer_push = logup_pass && state == MultEncode && redc.rsp_valid && !cfg.stop;
    assign count_fire  = cnt.valid && cnt.ready;

    always_ff @(posedge clk) begin
      if (!rst_n || cfg.stop) begin
        credits_used <= '0;
        buffer_write <= '0;
        buffer_read  <= '0;
      end else begin
        credits_used <= credits_used + CreditW'(logup_pass && req_fire) - CreditW'(count_fire);
        if (buffer_push) begin
          buffer_write <= buffer_write + 1'b1;
        end
        if (count_fire) begin
          buffer_read <= buffer_read + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (buffer_push) begin
        buffer_value[buffer_write[BufferPtrW-1:0]] <= redc.rsp_value[BaseW-1:0];
      end
    end

    // Counts leave in request order, so the entry index is a count of them
    always_ff @(posedge clk) begin
      if (!rst_n || state == MultDrain) begin
        stream_idx <= '0;
      end else if (count_fire) begin
        stream_idx <= stream_idx + 1'b1;
      end
    end

    // A line is zeroed in the cycle after the request for its last entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stream_zero <= 1'b0;
      end else begin
        stream_zero <= logup_pass && state == MultEncode && req_fire && !cfg.stop
            && scan_pos[LaneW-1:0] == '1;
      end
    end

    assign cnt.valid   = buffer_write != buffer_read;
    assign cnt.idx     = stream_idx;
    assign cnt.value   = buffer_value[buffer_read[BufferPtrW-1:0]];
    assign cnt.last    = stream_idx == LastEntry;
    assign stream_done = state == MultEncode && !cfg.stop && count_fire && cnt.last;

  end else begin : g_no_logup
    assign logup_pass  = 1'b0;
    assign credit_ok   = 1'b1;
    assign stream_zero = 1'b0;
    assign stream_done = 1'b0;
    assign cnt.valid   = 1'b0;
    assign cnt.idx     = '0;
    assign cnt.value   = '0;
    assign cnt.last    = 1'b0;
  end

  // Batch stop starts the clearing pass, once a request or beat on offer has
  // been taken
  assign clear_start = cfg.stop && !scan_hold && (stop_rise || state == MultDrain || scan_pass);

  // Batch sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= MultClear;
      stop_q      <= 1'b0;
      first_clear <= 1'b1;
      end_pending <= 1'b0;
      dirty       <= 1'b0;
      clear_line  <= '0;
      table_done  <= 1'b0;
    end else begin
      stop_q <= cfg.stop;

      if (cfg.start) begin
        table_done <= 1'b0;
      end
      if (cfg.start && cfg.real_rows == '0 || event_fire && pend_last) begin
        end_pending <= 1'b1;
      end
      if (lane_go != '0) begin
        dirty <= 1'b1;
      end

      if (stop_rise) begin
        end_pending <= 1'b0;
      end

      if (clear_start) begin
        state      <= MultClear;
        clear_line <= '0;
      end else begin
        case (state)
          MultClear: begin
            clear_line <= clear_line + 1'b1;
            if (clear_line == LastLine) begin
              state       <= MultCount;
              first_clear <= 1'b0;
              dirty       <= 1'b0;
            end
          end
          MultCount: begin
            if (end_pending) begin
              state       <= MultDrain;
              end_pending <= 1'b0;
            end
          end
          MultDrain: begin
            if (pipe_idle) begin
              state <= montgomery || logup_pass ? MultEncode : MultFlush;
            end
          end
          MultEncode: begin
            if (encode_done) begin
              state <= MultFlush;
            end
            if (stream_done) begin
              state      <= MultCount;
              dirty      <= 1'b0;
              table_done <= 1'b1;
            end
          end
          MultFlush: begin
            if (flush_done) begin
              state      <= MultCount;
              dirty      <= 1'b0;
              table_done <= 1'b1;
            end
          end
          default: begin
            state <= MultClear;
          end
        endcase
      end
    end
  end

  assign clearing = state == MultClear && first_clear;

  assign empty = state == MultCount && !end_pending && !dirty && pipe_idle && !zero_valid
              && !table_src.cmd_valid;

endmodule
