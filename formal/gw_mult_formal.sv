// Proof harness for gw_mult: free events and table sink, a multiply-reduce
// stand-in that adds one, and one tracked entry
module gw_mult_formal
  import gw_pkg::*;
#(
    parameter int unsigned LaneDepth = 0
) (
    input logic clk,

    // Batch control
    input logic      start,
    input logic      stop,
    input rows_t     real_rows,
    input field_e    field,
    input encoding_e encoding,

    // Lookup events
    input logic                    lkp_valid,
    input logic     [LkpLanes-1:0] lane_valid,
    input lkp_idx_t [LkpLanes-1:0] lkp_idx,
    input logic                    lkp_last,

    // Multiply-reduce and table sink
    input logic req_ready,
    input logic cmd_ready,
    input logic beat_ready,

    // Read data of the bank lines that are not tracked
    input logic [63:0] ram_junk
);

  localparam int unsigned LaneW = $clog2(LkpLanes);
  localparam int unsigned RedcLatency = 5;
  localparam int unsigned BeatW = 8;
  localparam int unsigned PendW = 8;

  typedef logic [CountW-1:0] count_t;
  typedef logic [MultBankAddrW-1:0] line_t;
  typedef logic [LaneW-1:0] bank_t;
  typedef logic [PendW-1:0] pend_t;

  // A run starts with reset in its first cycle, or warm in one of two states
  // that a run from reset reaches: idle after the clearing pass, or at the
  // end of a batch's drain with the tracked count in its bank. The warm starts
  // let a short base case reach the counting and the flush, which lie more
  // than 103 cycles after reset. The induction step does not depend on them.
  localparam logic [1:0] StartReset = 2'd0;
  localparam logic [1:0] StartIdle = 2'd1;
  localparam logic [1:0] StartDrained = 2'd2;

  // Only the formal tools give the initial value a meaning
  /* verilator lint_off PROCASSINIT */
  logic       first = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [1:0] start_point;
  logic       rst_n;

  always_ff @(posedge clk) begin
    first       <= 1'b0;
    start_point <= start_point;
  end

  assign rst_n = !first || start_point != StartReset;

  // The tracked entry holds its value and has no reset, so the solver picks
  // it freely in the first cycle
  lkp_idx_t track;

  always_ff @(posedge clk) begin
    track <= track;
  end

  // Unit under proof
  gw_cfg_if cfg ();
  gw_lkp_if lkp ();
  gw_redc_if redc ();
  gw_wsrc_if table_src ();
  gw_cnt_if cnt ();

  logic table_done;
  logic clearing;
  logic empty;

  assign cfg.start       = start;
  assign cfg.active      = 1'b1;
  assign cfg.stop        = stop;
  assign cfg.layout      = LayoutRowMajor;
  assign cfg.field       = field;
  assign cfg.encoding    = encoding;
  assign cfg.height      = rows_t'(MinHeight);
  assign cfg.real_rows   = real_rows;
  assign cfg.col_stride  = '0;
  assign cfg.trace_base  = '0;
  assign cfg.result_base = '0;
  assign cfg.mult_base   = '0;

  assign lkp.valid       = lkp_valid;
  assign lkp.lane_valid  = lane_valid;
  assign lkp.idx         = lkp_idx;
  assign lkp.last        = lkp_last;

  assign redc.req_ready  = req_ready;
  assign table_src.cmd_ready = cmd_ready;
  assign table_src.ready     = beat_ready;

  gw_mult #(
      .LANE_DEPTH(LaneDepth)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lkp       (lkp),
      .redc      (redc),
      .table_src (table_src),
      .cnt       (cnt),
      .table_done(table_done),
      .clearing  (clearing),
      .empty     (empty)
  );

  // Multiply-reduce stand-in: fixed latency, in order, value plus one, so an
  // entry encoded twice or never shows in the table
  logic     [RedcLatency-1:0] redc_valid;
  lkp_idx_t                   redc_tag  [RedcLatency];
  count_t                     redc_value[RedcLatency];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redc_valid <= '0;
    end else begin
      redc_valid <= {redc_valid[RedcLatency-2:0], redc.req_valid && req_ready};
    end
    redc_tag[0]   <= redc.req_tag;
    redc_value[0] <= redc.req_value + 1'b1;
    for (int stage = 1; stage < RedcLatency; stage++) begin
      redc_tag[stage]   <= redc_tag[stage-1];
      redc_value[stage] <= redc_value[stage-1];
    end
  end

  assign redc.rsp_valid = redc_valid[RedcLatency-1];
  assign redc.rsp_tag   = redc_tag[RedcLatency-1];
  assign redc.rsp_value = redc_value[RedcLatency-1];

  // Batch state seen by the producer
  logic                    stop_prev;
  logic                    running;
  logic                    events_open;
  logic                    lkp_held;
  field_e                  field_prev;
  encoding_e               encoding_prev;
  logic     [LkpLanes-1:0] lane_valid_prev;
  lkp_idx_t [LkpLanes-1:0] lkp_idx_prev;
  logic                    lkp_last_prev;

  always_ff @(posedge clk) begin
    field_prev      <= field;
    encoding_prev   <= encoding;
    lane_valid_prev <= lane_valid;
    lkp_idx_prev    <= lkp_idx;
    lkp_last_prev   <= lkp_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_prev   <= 1'b0;
      running     <= 1'b0;
      events_open <= 1'b0;
      lkp_held    <= 1'b0;
    end else begin
      stop_prev <= stop;
      lkp_held  <= lkp_valid && !lkp.ready && !stop;
      if (stop) begin
        running <= 1'b0;
      end else if (start) begin
        running <= 1'b1;
      end else if (table_done) begin
        running <= 1'b0;
      end
      if (stop || lkp_valid && lkp.ready && lkp_last) begin
        events_open <= 1'b0;
      end else if (start) begin
        events_open <= real_rows != '0;
      end
    end
  end

  // Bank and line of the tracked entry
  function automatic bank_t bank_of(lkp_idx_t index);
    line_t line;
    line = index[LkpIdxW-1:LaneW];
    return index[LaneW-1:0] ^ line[2:0] ^ line[5:3] ^ {2'b00, line[6]};
  endfunction

  bank_t track_bank;
  line_t track_line;

  assign track_bank = bank_of(track);
  assign track_line = track[LkpIdxW-1:LaneW];

  // Environment
  logic wide;
  logic montgomery;
  logic between;

  assign between = !stop && !running && (empty || clearing);

  assign wide       = field == FieldGoldilocks;
  assign montgomery = encoding == EncMontgomery && !wide;

  always_comb begin
    if (rst_n) begin
      assume (field != FieldReserved);
      assume (track < lkp_idx_t'(LkpEntries));

      // A batch starts once the last one has left the unit, or while the
      // banks are cleared after reset, and only then may its field and
      // encoding change
      assume (!start || between);
      assume (between || field == field_prev && encoding == encoding_prev);

      // Batch stop falls only once the unit is empty, and while it is high
      // the multiply-reduce takes every request
      assume (!(stop_prev && !stop) || empty);
      assume (!stop || req_ready);

      // Events only between start and the last group, with indices in range.
      // A group that was not taken is offered again unchanged, unless batch
      // stop drops it.
      assume (!lkp_valid || events_open);
      assume (!lkp_held || (lkp_valid && lane_valid == lane_valid_prev
          && lkp_idx == lkp_idx_prev && lkp_last == lkp_last_prev));
      for (int lane = 0; lane < LkpLanes; lane++) begin
        assume (!(lkp_valid && lane_valid[lane]) || lkp_idx[lane] < lkp_idx_t'(LkpEntries));
      end
    end
  end

  // Events of the tracked entry taken in this batch
  logic   [LaneW:0] group_hits;
  logic             counted;
  count_t           total;
  logic   [BeatW-1:0] beat_count;
  logic             beat_fire;
  logic   [BeatW-1:0] track_beat;
  logic   [63:0]    track_cell;
  count_t           expected;
  logic   [BeatW-1:0] release_beat;
  logic             released;

  always_comb begin
    group_hits = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      group_hits = group_hits + (LaneW + 1)'(lane_valid[lane] && lkp_idx[lane] == track);
    end
  end

  assign counted   = lkp_valid && lkp.ready && !stop && !stop_prev;
  assign beat_fire = table_src.valid && beat_ready;

  // The tracked entry's line is zeroed with its last beat
  assign release_beat = wide ? {track[LkpIdxW-1:LaneW], 1'b1} : BeatW'(track[LkpIdxW-1:3]);

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      total      <= '0;
      beat_count <= '0;
      released   <= 1'b0;
    end else begin
      if (beat_fire && beat_count == release_beat) begin
        released <= 1'b1;
      end
      if (counted) begin
        total <= total + CountW'(group_hits);
      end
      if (beat_fire) begin
        beat_count <= beat_count + 1'b1;
      end
    end
  end

  // Where the tracked entry sits in the table
  assign track_beat = wide ? BeatW'(track[LkpIdxW-1:2]) : BeatW'(track[LkpIdxW-1:3]);
  assign track_cell = wide ? table_src.data[track[1:0]*64+:64]
                           : 64'(table_src.data[track[2:0]*32+:32]);
  assign expected   = montgomery ? total + 1'b1 : total;

  // The flushed entry equals the number of its events, encoded once
  always_comb begin
    if (rst_n && beat_fire && !stop && beat_count == track_beat) begin
      a_count_exact : assert (track_cell == 64'(expected));
    end
  end

  // The table is exactly one cell per entry
  always_comb begin
    if (rst_n && beat_fire && !stop) begin
      a_table_length : assert (beat_count < (wide ? BeatW'(2 * MultTableLines)
                                                  : BeatW'(MultTableLines)));
    end
  end

  // Inductive invariants. They tie the tracked count to the unit's state,
  // so the proof closes without running the clearing pass from reset.
  localparam logic [2:0] StClear = 3'd0;
  localparam logic [2:0] StCount = 3'd1;
  localparam logic [2:0] StDrain = 3'd2;
  localparam logic [2:0] StEncode = 3'd3;
  localparam logic [2:0] StFlush = 3'd4;

  localparam int unsigned IncW = LaneW;
  localparam lkp_idx_t ScanEnd = lkp_idx_t'(LkpEntries);

  logic [2:0] state;
  logic       scan_pass;

  assign state     = u_dut.state;
  assign scan_pass = state == StEncode || state == StFlush;

  // The tracked bank
  count_t                          track_word;
  count_t                          bank_rdata;
  logic                            bank_idle;
  logic                            read_valid;
  line_t                           read_line;
  logic   [IncW-1:0]               read_count;
  logic                            add_valid;
  line_t                           add_line;
  logic   [IncW-1:0]               add_count;
  logic   [LkpLanes-1:0]           bank_queued;
  logic   [LkpLanes-1:0]           bank_grant;
  line_t  [LkpLanes-1:0]           bank_queue_line;
  logic   [LkpLanes-1:0][IncW-1:0] bank_queue_count;

  // Every bank is probed, and the tracked entry's bank is picked
  count_t                         track_word_of[MultBanks];
  count_t                         bank_rdata_of[MultBanks];
  logic [LkpLanes-1:0]            bank_queued_of[MultBanks];
  logic [LkpLanes-1:0]            bank_grant_of[MultBanks];
  line_t [LkpLanes-1:0]           bank_queue_line_of[MultBanks];
  logic [LkpLanes-1:0][IncW-1:0]  bank_queue_count_of[MultBanks];
  logic                           read_valid_of[MultBanks];
  line_t                          read_line_of[MultBanks];
  logic [IncW-1:0]                read_count_of[MultBanks];
  logic                           add_valid_of[MultBanks];
  line_t                          add_line_of[MultBanks];
  logic [IncW-1:0]                add_count_of[MultBanks];

  for (genvar bank = 0; bank < MultBanks; bank++) begin : g_probe
    assign track_word_of[bank]       = u_dut.g_bank[bank].u_bank.u_ram.g_macro.g_128x64.u_macro.word[CountW-1:0];
    assign bank_rdata_of[bank]       = u_dut.g_bank[bank].u_bank.u_ram.g_macro.g_128x64.u_macro.rdata_out[CountW-1:0];
    assign bank_queued_of[bank]      = u_dut.g_bank[bank].u_bank.queued;
    assign bank_grant_of[bank]       = u_dut.g_bank[bank].u_bank.grant;
    assign bank_queue_line_of[bank]  = u_dut.g_bank[bank].u_bank.queue_line;
    assign bank_queue_count_of[bank] = u_dut.g_bank[bank].u_bank.queue_count;
    assign read_valid_of[bank]       = u_dut.g_bank[bank].u_bank.read_valid;
    assign read_line_of[bank]        = u_dut.g_bank[bank].u_bank.read_line;
    assign read_count_of[bank]       = u_dut.g_bank[bank].u_bank.read_count;
    assign add_valid_of[bank]        = u_dut.g_bank[bank].u_bank.add_valid;
    assign add_line_of[bank]         = u_dut.g_bank[bank].u_bank.add_line;
    assign add_count_of[bank]        = u_dut.g_bank[bank].u_bank.add_count;
  end

  assign track_word       = track_word_of[track_bank];
  assign bank_rdata       = bank_rdata_of[track_bank];
  assign bank_queued      = bank_queued_of[track_bank];
  assign bank_grant       = bank_grant_of[track_bank];
  assign bank_queue_line  = bank_queue_line_of[track_bank];
  assign bank_queue_count = bank_queue_count_of[track_bank];
  assign read_valid       = read_valid_of[track_bank];
  assign read_line        = read_line_of[track_bank];
  assign read_count       = read_count_of[track_bank];
  assign add_valid        = add_valid_of[track_bank];
  assign add_line         = add_line_of[track_bank];
  assign add_count        = add_count_of[track_bank];
  assign bank_idle        = bank_queued == '0 && !read_valid && !add_valid;

  // Increments of the tracked entry in the read and add stages of its bank
  pend_t pipe_pending;

  always_comb begin
    pipe_pending = '0;
    if (read_valid && read_line == track_line) begin
      pipe_pending = pipe_pending + PendW'(read_count) + 1'b1;
    end
    if (add_valid && add_line == track_line) begin
      pipe_pending = pipe_pending + PendW'(add_count) + 1'b1;
    end
  end

  // Increments of the tracked entry in the offered group as it is merged,
  // and in the buffered group. The merge leaves at most one lane with the
  // entry.
  localparam int unsigned HitW = LaneW + 1;

  typedef logic [HitW:0] hit_t;

  logic [LkpLanes-1:0] merge_hit;
  hit_t                merge_amount;
  hit_t                merge_hits;
  logic [LkpLanes-1:0] kept_hit;

  always_comb begin
    merge_amount = '0;
    merge_hits   = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      merge_hit[lane] = u_dut.merge_keep[lane] && lkp_idx[lane] == track;
      if (merge_hit[lane]) begin
        merge_amount = merge_amount | (hit_t'(u_dut.merge_count[lane]) + 1'b1);
      end
      merge_hits = merge_hits + hit_t'(lane_valid[lane] && lkp_idx[lane] == track);
      kept_hit[lane] = u_dut.pend_valid && u_dut.pend_keep[lane] && u_dut.pend_idx[lane] == track;
    end
  end

  // A buffered lane merged at most the lanes above it
  logic pend_counts_ok;

  always_comb begin
    pend_counts_ok = 1'b1;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (32'(u_dut.pend_count[lane]) >= LkpLanes - lane) begin
        pend_counts_ok = 1'b0;
      end
    end
  end

  // Increments of the tracked entry lane by lane: waiting in the group
  // buffer, leaving it, in flight in the lane buffer and the lane's queue at
  // the tracked bank, and granted from that queue. A sum over all lanes of
  // what is in flight would change in several lanes at once and is slow to
  // step, so we keep a chain of running counts instead, from the bank's
  // grants (link 0) to the group buffer's output (link 16). For lane k, link
  // 2k + 1 leads link 2k by the lane's queue, and link 2k + 2 leads link
  // 2k + 1 by the lane buffer. Each link moves by what enters and leaves the
  // stages below it, so every link steps on the terms of one stage.
  localparam int unsigned FlightW = 8;

  typedef logic [FlightW-1:0] flight_t;

  count_t  [  LkpLanes-1:0] lane_waiting;
  count_t  [  LkpLanes-1:0] lane_load;
  count_t  [  LkpLanes-1:0] lane_push;
  count_t  [  LkpLanes-1:0] lane_grant;
  flight_t [  LkpLanes-1:0] lane_held_amount;
  flight_t [  LkpLanes-1:0] lane_queued;
  logic    [  LkpLanes-1:0] lane_counts_ok;
  count_t  [2*LkpLanes:0]   link;
  count_t  [2*LkpLanes:0]   link_step;
  count_t                   waiting_total;
  count_t                   front_in;
  count_t                   read_in;

  for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_account
    count_t amount;

    assign amount             = CountW'(u_dut.pend_count[lane]) + 1'b1;
    assign lane_waiting[lane] = kept_hit[lane] && !u_dut.lane_sent[lane] ? amount : '0;
    assign lane_load[lane]    = kept_hit[lane] && u_dut.lane_go[lane] ? amount : '0;
    assign lane_queued[lane]  = bank_queued[lane] && bank_queue_line[lane] == track_line
        ? FlightW'(bank_queue_count[lane]) + 1'b1 : '0;
    assign lane_push[lane]    = u_dut.push[track_bank][lane] && u_dut.push_line[lane] == track_line
        ? CountW'(u_dut.push_count[lane]) + 1'b1 : '0;
    assign lane_grant[lane]   = bank_grant[lane] && bank_queue_line[lane] == track_line
        ? CountW'(bank_queue_count[lane]) + 1'b1 : '0;

    if (LaneDepth == 0) begin : g_direct
      assign lane_held_amount[lane] = '0;
      assign lane_counts_ok[lane]   = 1'b1;

    end else begin : g_buffer
      // Several entries may hold the tracked entry
      always_comb begin
        lane_held_amount[lane] = '0;
        lane_counts_ok[lane]   = 1'b1;
        for (int entry = 0; entry < LaneDepth; entry++) begin
          if (u_dut.held_valid[lane][entry]
              && u_dut.g_buffer.g_lane[lane].held_line[entry] == track_line
              && u_dut.g_buffer.g_lane[lane].held_bank[entry] == track_bank) begin
            lane_held_amount[lane] = lane_held_amount[lane]
                + FlightW'(u_dut.g_buffer.g_lane[lane].held_count[entry]) + 1'b1;
          end
          if (u_dut.held_valid[lane][entry]
              && 32'(u_dut.g_buffer.g_lane[lane].held_count[entry]) >= LkpLanes - lane) begin
            lane_counts_ok[lane] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    waiting_total = '0;
    link_step[0]  = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      waiting_total = waiting_total + lane_waiting[lane];
      link_step[0]  = link_step[0] + lane_grant[lane];
    end
  end

  for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_link_step
    assign link_step[2*lane+1] = link_step[2*lane] + lane_push[lane] - lane_grant[lane];
    assign link_step[2*lane+2] = link_step[2*lane+1] + lane_load[lane] - lane_push[lane];
  end

  always_ff @(posedge clk) begin
    for (int step = 0; step <= 2 * LkpLanes; step++) begin
      if (!rst_n || start || stop) begin
        link[step] <= '0;
      end else begin
        link[step] <= link[step] + link_step[step];
      end
    end
  end

  assign read_in  = link[0];
  assign front_in = link[2*LkpLanes];

  // The tracked entry in the encoding pass. Entries are read in index order,
  // so one has been sent once the read position has passed it, and the
  // responses come back in the same order.
  logic   [3:0] encode_copies;
  logic         encode_values_ok;
  logic         redc_tags_ok;
  logic         track_sent;

  assign track_sent = u_dut.scan_pos > track;

  always_comb begin
    encode_copies    = '0;
    encode_values_ok = 1'b1;
    redc_tags_ok     = 1'b1;
    for (int stage = 0; stage < RedcLatency; stage++) begin
      if (redc_valid[stage] && redc_tag[stage] == track) begin
        encode_copies = encode_copies + 1'b1;
        encode_values_ok = encode_values_ok && redc_value[stage] == total + 1'b1;
      end
      if (redc_valid[stage] && redc_tag[stage] >= u_dut.scan_pos) begin
        redc_tags_ok = 1'b0;
      end
      for (int older = stage + 1; older < RedcLatency; older++) begin
        if (redc_valid[stage] && redc_valid[older] && redc_tag[older] >= redc_tag[stage]) begin
          redc_tags_ok = 1'b0;
        end
      end
    end
  end

  // Responses still on their way when batch stop starts the clearing pass
  logic redc_draining;

  always_comb begin
    redc_draining = 1'b1;
    for (int stage = 0; stage < RedcLatency; stage++) begin
      if (redc_valid[stage] && u_dut.clear_line > 7'(stage)) begin
        redc_draining = 1'b0;
      end
    end
  end

  // Flush position in beats
  logic [BeatW-1:0] flush_beats;

  assign flush_beats = wide ? {u_dut.scan_pos[LkpIdxW-1:LaneW], u_dut.beat_half}
                            : BeatW'(u_dut.scan_pos[LkpIdxW-1:LaneW]);

  // Beats flushed once the line waiting to be zeroed had gone
  logic [BeatW-1:0] zero_beats;

  assign zero_beats = wide ? {u_dut.zero_line + 1'b1, 1'b0} : BeatW'(u_dut.zero_line) + 1'b1;

  always_comb begin
    if (rst_n) begin
      // Control state
      i_state : assert (state <= StFlush);
      i_stop : assert (u_dut.stop_q == stop_prev);
      i_clear_line : assert (state != StClear || u_dut.clear_line <= 7'(MultTableLines - 1));
      i_end_pending : assert (!u_dut.end_pending
          || ((state == StCount || state == StClear) && !events_open && !u_dut.pend_valid));
      i_events_open : assert (!events_open
          || ((state == StCount || state == StClear) && !u_dut.table_done && !released));
      i_first_clear : assert (!u_dut.first_clear || (state == StClear && !u_dut.scan_valid
          && !u_dut.beat_half && !u_dut.table_done));
      i_pass_stop : assert (!stop_prev || state == StClear || state == StCount
          || (scan_pass && u_dut.scan_valid));
      i_clear_stop : assert (state != StClear || u_dut.first_clear || stop_prev);
      i_running : assert (running || !(events_open || u_dut.end_pending || state == StDrain
          || scan_pass && !stop_prev));
      i_between : assert (running || state == StClear || stop_prev && scan_pass
          || (track_word == '0 && (released || total == '0)));
      i_done : assert (!u_dut.table_done || state == StClear
          || (state == StCount && !u_dut.end_pending && !events_open && (released || !running)));
      i_stop_ends : assert (!stop_prev || (!u_dut.end_pending && !events_open && !running
          && total == '0 && !released && beat_count == '0));

      // Event path empty outside counting, a buffered group only while
      // counting, and lanes sent only from a buffered group
      i_idle : assert (state == StCount && running && !released || state == StDrain
          || (!u_dut.pend_valid && u_dut.lane_sent == '0 && bank_idle
          && u_dut.held_valid == '0));
      i_pend : assert (!u_dut.pend_valid || (state == StCount && running && !released
          && !stop_prev && !u_dut.end_pending && (events_open || u_dut.pend_last)));
      i_pend_last : assert (!(u_dut.pend_valid && u_dut.pend_last) || !events_open);
      i_sent : assert (u_dut.lane_sent == '0 || (u_dut.pend_valid
          && (u_dut.lane_sent & ~u_dut.pend_keep) == '0));
      i_base : assert (!(add_valid && add_line == track_line) || bank_rdata == track_word);

      // Encoding and flush reads only in their passes, and multiply-reduce
      // traffic only in the encoding pass
      i_scan : assert (scan_pass || (!u_dut.scan_valid && !u_dut.beat_half));
      i_scan_pos : assert (!scan_pass || (u_dut.scan_pos <= ScanEnd
          && (!u_dut.scan_valid || u_dut.scan_pos < ScanEnd)
          && (state == StEncode || u_dut.scan_pos[LaneW-1:0] == '0)));
      i_redc_idle : assert (state == StEncode
          || (state == StClear ? redc_draining : redc_valid == '0));
      i_redc_tags : assert (state != StEncode || redc_tags_ok);
      i_encode_mode : assert (state != StEncode || montgomery);

      // Flush position
      i_half : assert (!u_dut.beat_half || (wide && u_dut.scan_valid && state == StFlush));
      i_beats : assert (state != StFlush || stop_prev || (beat_count == flush_beats
          && released == (beat_count > release_beat)));
      i_no_beats : assert (!(state == StDrain || state == StEncode
          || state == StCount && !u_dut.table_done) || (beat_count == '0 && !released));

      // The tracked count
      i_clear_count : assert (state != StClear || (total == '0 && !released && beat_count == '0
          && (u_dut.clear_line <= track_line || track_word == '0)));
      i_merge : assert ((merge_hit & (merge_hit - 1'b1)) == '0 && merge_amount == merge_hits);
      i_kept : assert ((kept_hit & (kept_hit - 1'b1)) == '0);
      i_pend_count : assert (!u_dut.pend_valid || pend_counts_ok);
      i_front : assert (total == front_in + waiting_total);
      i_held_counts : assert (lane_counts_ok == '1);
      i_count : assert (!(state == StCount || state == StDrain)
          || (released ? '0 : read_in) == track_word + CountW'(pipe_pending));
      i_encode_before : assert (state != StEncode || stop_prev || track_sent
          || (encode_copies == '0 && track_word == total));
      i_encode_after : assert (state != StEncode || stop_prev || !track_sent
          || (encode_copies <= 4'd1 && track_word == (encode_copies == '0 ? total + 1'b1 : total)));
      i_encode_values : assert (state != StEncode || stop_prev || encode_values_ok);
      i_encode_read : assert (!(state == StEncode && u_dut.scan_valid && u_dut.scan_pos == track)
          || bank_rdata == track_word);
      i_flush_before : assert (state != StFlush || stop_prev || flush_beats <= release_beat
          || track_word == '0 || (u_dut.zero_valid && u_dut.zero_line == track_line));
      i_zero : assert (!u_dut.zero_valid || (state == StFlush && !stop_prev
          && flush_beats == zero_beats));
      i_flush_pending : assert (state != StFlush || stop_prev || flush_beats > release_beat
          || track_word == expected);
      i_flush_read : assert (!(state == StFlush && u_dut.scan_valid
          && u_dut.scan_pos[LkpIdxW-1:LaneW] == track_line) || bank_rdata == track_word);
    end
  end

  // Chain links
  for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_balance
    always_comb begin
      if (rst_n) begin
        i_link_queue : assert (link[2*lane+1] == link[2*lane] + CountW'(lane_queued[lane]));
        i_link_held : assert (link[2*lane+2] == link[2*lane+1] + CountW'(lane_held_amount[lane]));
      end
    end
  end

  // Lane buffers at the drain and in a clean count. The drain condition
  // leaves the lane buffers out. That is safe because, once the group buffer
  // is empty, an increment held in a lane buffer always has its lane's queue
  // occupied in some bank, so the banks' busy term is still set.
  logic [LkpLanes-1:0] lane_queued_somewhere;
  logic                drain_ready;
  logic                count_clean;

  always_comb begin
    lane_queued_somewhere = '0;
    for (int bank = 0; bank < MultBanks; bank++) begin
      lane_queued_somewhere = lane_queued_somewhere | u_dut.queued[bank];
    end
  end

  assign drain_ready = state == StDrain && !u_dut.pend_valid && u_dut.lane_sent == '0
      && u_dut.bank_busy == '0;
  assign count_clean = state == StCount && !u_dut.end_pending && !u_dut.dirty;

  for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_held_blocked
    always_comb begin
      if (rst_n) begin
        i_held_blocked : assert (!(state == StDrain && u_dut.held_valid[lane] != '0)
            || lane_queued_somewhere[lane]);
      end
    end
  end

  // The age bits have no reset, so only the valid entries of a lane are
  // ordered. Without this the step may start from a cycle of ages among
  // ready entries, where no entry is oldest and the lane stalls.
  if (LaneDepth > 2) begin : g_held_order
    function automatic int unsigned pair_of(int unsigned lower, int unsigned upper);
      return lower * LaneDepth - lower * (lower + 1) / 2 + upper - lower - 1;
    endfunction

    for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_lane
      logic ordered;

      always_comb begin
        ordered = 1'b1;
        for (int low = 0; low < LaneDepth; low++) begin
          for (int mid = low + 1; mid < LaneDepth; mid++) begin
            for (int high = mid + 1; high < LaneDepth; high++) begin
              logic low_mid;
              logic mid_high;
              logic low_high;
              low_mid  = u_dut.g_buffer.g_lane[lane].held_age[pair_of(low, mid)];
              mid_high = u_dut.g_buffer.g_lane[lane].held_age[pair_of(mid, high)];
              low_high = u_dut.g_buffer.g_lane[lane].held_age[pair_of(low, high)];
              if (u_dut.held_valid[lane][low] && u_dut.held_valid[lane][mid]
                  && u_dut.held_valid[lane][high] && low_mid == mid_high && low_high != low_mid) begin
                ordered = 1'b0;
              end
            end
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          i_held_order : assert (ordered);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_drain_held : assert (!drain_ready || u_dut.held_valid == '0);
      a_clean_held : assert (!count_clean || u_dut.held_valid == '0);
    end
  end

  // Warm starts
  logic [MultBanks-1:0] banks_idle;
  logic [MultBanks-1:0] banks_clear;
  logic [2*LkpLanes:0]  links_equal;

  for (genvar bank = 0; bank < MultBanks; bank++) begin : g_warm
    assign banks_idle[bank] = u_dut.g_bank[bank].u_bank.queued == '0
        && !u_dut.g_bank[bank].u_bank.read_valid && !u_dut.g_bank[bank].u_bank.add_valid;
    assign banks_clear[bank] = u_dut.g_bank[bank].u_bank.last_lane == '0
        && u_dut.g_bank[bank].u_bank.u_ram.g_macro.g_128x64.u_macro.word == '0;
  end

  for (genvar step = 0; step <= 2 * LkpLanes; step++) begin : g_links
    assign links_equal[step] = link[step] == total;
  end

  always_comb begin
    if (first) begin
      assume (start_point <= StartDrained);
    end
    if (first && start_point != StartReset) begin
      assume (!u_dut.stop_q && !u_dut.first_clear && !u_dut.end_pending && !u_dut.table_done
          && u_dut.clear_line == 7'(MultTableLines));
      assume (!u_dut.pend_valid && u_dut.lane_sent == '0 && u_dut.held_valid == '0
          && banks_idle == '1);
      assume (!u_dut.scan_valid && !u_dut.beat_half && u_dut.scan_pos == '0
          && !u_dut.zero_valid && !table_src.cmd_valid && !u_dut.cmd_accepted);
      assume (redc_valid == '0 && !stop_prev && !events_open && !lkp_held && beat_count == '0
          && !released);
    end
    if (first && start_point == StartIdle) begin
      assume (state == StCount && !u_dut.dirty && !running && total == '0 && link == '0
          && banks_clear == '1);
    end
    if (first && start_point == StartDrained) begin
      assume (state == StDrain && running && (u_dut.dirty || total == '0) && links_equal == '1
          && track_word == total);
    end
  end

endmodule
