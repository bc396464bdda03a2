// Lookup multiplicity counters in eight banks. Equal indices of an event
// group are merged into one increment, and each lane drops its increment into
// its own queue at the bank that holds the entry. At batch end we drain, run
// every count through the multiply-reduce in Montgomery mode, and flush the
// table line by line, zeroing each line behind the read. A clearing pass
// zeroes the banks after reset and after a batch stop.
module gw_mult
  import gw_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
           gw_cfg_if.dst  cfg,
           gw_lkp_if.dst  lkp,
           gw_redc_if.src redc,
           gw_wsrc_if.src table_src,
    output logic          table_done,
    output logic          clearing,
    output logic          empty
);

  localparam int unsigned LaneW = $clog2(LkpLanes);
  localparam int unsigned IncW = LaneW;
  localparam int unsigned ScanW = LkpIdxW;
  localparam int unsigned CellBits = 32;
  localparam int unsigned WideBits = 64;
  localparam int unsigned WideCells = DataW / WideBits;
  localparam int unsigned PendingW = LkpIdxW + 1;

  localparam logic [MultBankAddrW-1:0] LastLine = MultBankAddrW'(MultTableLines - 1);
  localparam logic [MultBankAddrW-1:0] LineScanEnd = MultBankAddrW'(MultTableLines);
  localparam logic [ScanW-1:0] EntryScanEnd = ScanW'(LkpEntries);
  localparam logic [31:0] NarrowBeats = MultTableLines;
  localparam logic [31:0] WideBeats = 2 * MultTableLines;

  typedef logic [MultBankAddrW-1:0] line_t;
  typedef logic [LaneW-1:0] bank_t;
  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic [LkpLanes-1:0] lane_valid;
    lkp_idx_t [LkpLanes-1:0] idx;
  } event_group_t;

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

  state_e                                     state;
  logic                                       stop_q;
  logic                                       stop_rise;
  logic                                       first_clear;
  logic                                       end_pending;
  logic                                       dirty;
  logic                                       wide;
  logic                                       montgomery;
  line_t                                      clear_line;

  // Event input
  logic                                       take_events;
  logic                                       event_fire;
  logic                                       spare_valid;
  event_group_t                               spare_group;
  logic                                       merge_valid;
  event_group_t                               merge_group;
  logic                                       dispatch_free;
  logic                                       dispatch_load;

  // Merge
  logic         [ LkpLanes-1:0][LkpLanes-1:0] merge_same;
  logic         [ LkpLanes-1:0]               merge_keep;
  logic         [ LkpLanes-1:0][    IncW-1:0] merge_count;

  // Dispatch
  logic         [ LkpLanes-1:0]               dispatch_pending;
  bank_t        [ LkpLanes-1:0]               dispatch_bank;
  line_t        [ LkpLanes-1:0]               dispatch_line;
  logic         [ LkpLanes-1:0][    IncW-1:0] dispatch_count;
  logic         [ LkpLanes-1:0]               dispatch_go;
  logic         [MultBanks-1:0][LkpLanes-1:0] push;
  logic         [MultBanks-1:0][LkpLanes-1:0] queued;
  logic         [MultBanks-1:0][LkpLanes-1:0] grant;
  logic         [MultBanks-1:0]               bank_busy;
  logic                                       pipe_idle;

  // Maintenance port
  logic         [MultBanks-1:0]               maint_re;
  line_t                                      maint_raddr;
  logic         [MultBanks-1:0]               maint_we;
  line_t                                      maint_waddr;
  count_t                                     maint_wdata;
  count_t       [MultBanks-1:0]               bank_rdata;

  // Encoding pass
  logic                                       entry_valid;
  lkp_idx_t                                   entry_pos;
  bank_t                                      entry_bank;
  logic         [    ScanW-1:0]               entry_next;
  logic                                       entry_room;
  logic                                       entry_capture;
  logic                                       entry_retry;
  logic                                       entry_issue;
  logic         [    ScanW-1:0]               entry_read;

  // Multiply-reduce requests and responses
  logic                                       req_fire;
  logic                                       rsp_valid;
  lkp_idx_t                                   rsp_tag;
  count_t                                     rsp_value;
  logic         [ PendingW-1:0]               redc_pending;
  logic                                       encode_done;

  // Flush
  logic                                       line_valid;
  line_t                                      line_pos;
  line_t                                      line_next;
  line_t                                      line_read;
  logic                                       line_issue;
  logic                                       line_hold;
  logic                                       line_release;
  logic                                       last_release;
  logic                                       beat_fire;
  logic                                       beat_ready;
  logic                                       out_valid;
  data_t                                      out_data;
  data_t                                      line_beat;
  logic                                       beat_half;
  bank_t                                      line_swap;
  count_t       [ LkpLanes-1:0]               line_cells;
  count_t       [ LkpLanes-1:0]               swapped_cells;
  logic                                       cmd_accepted;
  logic                                       beats_delivered;
  logic                                       flush_done;

  assign wide        = cfg.field == FieldGoldilocks;
  assign montgomery  = cfg.encoding == EncMontgomery && !wide;
  assign stop_rise   = cfg.stop && !stop_q;

  // Event input: events wait for the clearing pass after reset, and while
  // batch stop is high they are taken and dropped. Ready comes from flops
  // only, so a group taken while the dispatch register is still busy waits
  // in the spare register, and ready drops behind it.
  assign take_events = state == MultCount && !end_pending;
  assign lkp.ready   = stop_q || (take_events && !spare_valid);
  assign event_fire  = lkp.valid && take_events && !spare_valid && !stop_q && !cfg.stop;

  assign merge_valid = spare_valid || event_fire;
  assign merge_group = spare_valid ? spare_group : '{lane_valid: lkp.lane_valid, idx: lkp.idx};

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      spare_valid <= 1'b0;
    end else begin
      spare_valid <= merge_valid && !dispatch_free;
    end
  end

  // The spare follows the merge input, which is the spare itself while it is
  // full, so it needs no load enable
  always_ff @(posedge clk) begin
    spare_group <= merge_group;
  end

  // Merge equal indices into the lowest lane that holds them. The count is
  // kept as the number of lanes above it with the same index, one less than
  // the increment. Each pair of lanes is compared once.
  always_comb begin
    merge_same = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      for (int other = lane + 1; other < LkpLanes; other++) begin
        merge_same[lane][other] = merge_group.lane_valid[lane] && merge_group.lane_valid[other]
            && merge_group.idx[lane] == merge_group.idx[other];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LkpLanes; lane++) begin
      merge_keep[lane]  = merge_group.lane_valid[lane];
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

  // Dispatch: a lane goes when its queue in the target bank is empty or is
  // being picked this cycle, and the next group loads once every lane is gone
  always_comb begin
    push = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      dispatch_go[lane] = dispatch_pending[lane] && (!queued[dispatch_bank[lane]][lane]
          || grant[dispatch_bank[lane]][lane]);
      push[dispatch_bank[lane]][lane] = dispatch_go[lane];
    end
  end

  assign dispatch_free = (dispatch_pending & ~dispatch_go) == '0;
  assign dispatch_load = merge_valid && dispatch_free;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      dispatch_pending <= '0;
    end else if (dispatch_load) begin
      dispatch_pending <= merge_keep;
    end else begin
      dispatch_pending <= dispatch_pending & ~dispatch_go;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_load) begin
      for (int lane = 0; lane < LkpLanes; lane++) begin
        dispatch_bank[lane]  <= entry_bank_of(merge_group.idx[lane]);
        dispatch_line[lane]  <= merge_group.idx[lane][LkpIdxW-1:LaneW];
        dispatch_count[lane] <= merge_count[lane];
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
        .push_line  (dispatch_line),
        .push_count (dispatch_count),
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

  assign pipe_idle = !spare_valid && dispatch_pending == '0 && bank_busy == '0;

  // Encoding pass: one entry read in flight, read again while the request
  // register is full
  assign entry_room = !redc.req_valid || redc.req_ready;
  assign entry_capture = entry_valid && entry_room && !cfg.stop;
  assign entry_retry = entry_valid && !entry_room;
  assign entry_issue   = state == MultEncode && !cfg.stop
      && (entry_retry || entry_next != EntryScanEnd);
  assign entry_read = entry_retry ? entry_pos : entry_next;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= entry_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == MultDrain) begin
      entry_next <= '0;
    end else if (entry_issue) begin
      entry_next <= entry_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_issue) begin
      entry_pos  <= entry_read;
      entry_bank <= entry_bank_of(entry_read);
    end
  end

  // Multiply-reduce requests
  assign req_fire = redc.req_valid && redc.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redc.req_valid <= 1'b0;
    end else if (entry_capture) begin
      redc.req_valid <= 1'b1;
    end else if (redc.req_ready) begin
      redc.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_capture) begin
      redc.req_value <= line_cells[0];
      redc.req_tag   <= entry_pos;
    end
  end

  // Responses cannot be held off, so each one is written back the cycle
  // after it arrives. During batch stop they are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= redc.rsp_valid && state == MultEncode && !cfg.stop;
    end
  end

  always_ff @(posedge clk) begin
    rsp_tag   <= redc.rsp_tag;
    rsp_value <= redc.rsp_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop || state != MultEncode) begin
      redc_pending <= '0;
    end else begin
      case ({
        req_fire, redc.rsp_valid
      })
        2'b10:   redc_pending <= redc_pending + 1'b1;
        2'b01:   redc_pending <= redc_pending - 1'b1;
        default: redc_pending <= redc_pending;
      endcase
    end
  end

  assign encode_done = entry_next == EntryScanEnd && !entry_valid && !redc.req_valid
      && redc_pending == '0 && !rsp_valid;

  // Flush: a line read from the banks goes into the output register. A beat
  // the register cannot take is read again from the same line, and the line
  // is zeroed only once its last beat has moved on. After batch stop the
  // beat in the output register stays until it is taken, and lines still
  // being read are dropped.
  assign beat_ready = !out_valid || table_src.ready;
  assign beat_fire = line_valid && beat_ready && !cfg.stop;
  assign line_release = beat_fire && (!wide || beat_half) || line_valid && cfg.stop;
  assign line_hold = line_valid && !line_release;
  assign line_issue = line_hold || state == MultFlush && !cfg.stop && line_next != LineScanEnd;
  assign line_read = line_hold ? line_pos : line_next;
  assign last_release = line_release && line_pos == LastLine && state == MultFlush && !cfg.stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
      beat_half  <= 1'b0;
    end else begin
      line_valid <= line_issue;
      if (line_release) begin
        beat_half <= 1'b0;
      end else if (beat_fire) begin
        beat_half <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == MultDrain || state == MultEncode) begin
      line_next <= '0;
    end else if (line_issue && !line_hold) begin
      line_next <= line_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_issue) begin
      line_pos <= line_read;
    end
  end

  // Three conditional swaps, one per index bit, bring bank k ^ swap to
  // position k. They un-permute a flushed line, pick the upper half of a
  // Goldilocks line, and bring the entry being encoded to position 0.
  assign line_swap = entry_valid ? entry_bank : line_fold(line_pos) ^ {wide && beat_half, 2'b00};

  always_comb begin
    line_cells = bank_rdata;
    for (int level = 0; level < LaneW; level++) begin
      for (int lane = 0; lane < LkpLanes; lane++) begin
        swapped_cells[lane] = line_cells[lane^(1<<level)];
      end
      if (line_swap[level]) begin
        line_cells = swapped_cells;
      end
    end
  end

  // Table beats: one line per beat, or two beats of four 64-bit cells
  always_comb begin
    line_beat = '0;
    if (wide) begin
      for (int word = 0; word < WideCells; word++) begin
        line_beat[word*WideBits+:WideBits] = WideBits'(line_cells[word]);
      end
    end else begin
      for (int word = 0; word < LkpLanes; word++) begin
        line_beat[word*CellBits+:CellBits] = line_cells[word];
      end
    end
  end

  // Output register, so the write port never sees the banks' read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (beat_fire) begin
      out_valid <= 1'b1;
    end else if (table_src.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      out_data <= line_beat;
    end
  end

  assign table_src.valid = out_valid;
  assign table_src.data  = out_data;
  assign table_src.strb  = '1;

  // Maintenance reads: one bank per entry while encoding, every bank per line
  // in the flush
  always_comb begin
    maint_re    = '0;
    maint_raddr = line_read;
    if (entry_issue) begin
      maint_re[entry_bank_of(entry_read)] = 1'b1;
      maint_raddr = entry_read[LkpIdxW-1:LaneW];
    end else if (line_issue) begin
      maint_re = '1;
    end
  end

  // Maintenance writes: zero while clearing, encoded counts in place, zero
  // behind each flushed line. Clearing waits for a held beat to be taken,
  // because that beat is still being read from its line.
  always_comb begin
    maint_we    = '0;
    maint_waddr = clear_line;
    maint_wdata = '0;
    case (state)
      MultClear: begin
        maint_we = line_valid ? '0 : '1;
      end
      MultEncode: begin
        maint_we[entry_bank_of(rsp_tag)] = rsp_valid;
        maint_waddr = rsp_tag[LkpIdxW-1:LaneW];
        maint_wdata = rsp_value;
      end
      MultFlush: begin
        maint_we    = line_release && !cfg.stop ? '1 : '0;
        maint_waddr = line_pos;
      end
      default: begin
      end
    endcase
  end

  // Table command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_src.cmd_valid <= 1'b0;
    end else if (!cfg.stop && (state == MultDrain && pipe_idle && !montgomery
        || state == MultEncode && encode_done)) begin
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
      cmd_accepted    <= 1'b0;
      beats_delivered <= 1'b0;
    end else begin
      if (table_src.cmd_valid && table_src.cmd_ready) begin
        cmd_accepted <= 1'b1;
      end
      if (last_release) begin
        beats_delivered <= 1'b1;
      end
    end
  end

  assign flush_done = beats_delivered && !out_valid
      && (cmd_accepted || table_src.cmd_valid && table_src.cmd_ready);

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
      if (cfg.start && cfg.real_rows == '0 || event_fire && lkp.last) begin
        end_pending <= 1'b1;
      end
      if (event_fire) begin
        dirty <= 1'b1;
      end

      if (stop_rise) begin
        state       <= MultClear;
        clear_line  <= '0;
        end_pending <= 1'b0;
      end else begin
        case (state)
          MultClear: begin
            if (!line_valid) begin
              clear_line <= clear_line + 1'b1;
            end
            if (clear_line == LastLine && !line_valid) begin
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
              state <= montgomery ? MultEncode : MultFlush;
            end
          end
          MultEncode: begin
            if (encode_done) begin
              state <= MultFlush;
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

  assign empty = state == MultCount && !end_pending && !dirty && pipe_idle && !line_valid
      && !out_valid && !table_src.cmd_valid && !redc.req_valid;

endmodule
