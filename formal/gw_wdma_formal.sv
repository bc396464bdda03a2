// Proof harness for gw_wdma: free sources and AXI slave, one tracked AW
module gw_wdma_formal
  import gw_pkg::*;
(
    input logic clk,

    // Batch control
    input logic start,
    input logic stop,

    // Sources
    input logic  [ 3:0] cmd_valid,
    input addr_t        cmd_addr [4],
    input logic  [31:0] cmd_beats[4],
    input logic  [ 3:0] data_valid,

    // AXI slave
    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input logic [1:0] bresp
);

  localparam int unsigned Sources = 4;
  localparam int unsigned Cpl = 3;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned SeqW = 7;
  localparam int unsigned SumW = 40;
  localparam int unsigned BeatAddrW = AddrW - BeatShift;
  localparam int unsigned QuarterBeatW = BeatAddrW - 2;
  localparam int unsigned SpanW = QuarterBeatW + 1;
  localparam int unsigned OutW = 7;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [SumW-1:0] sum_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Unit under proof
  gw_cfg_if cfg ();
  gw_wsrc_if source[Sources] ();

  logic        awvalid;
  addr_t       awaddr;
  logic  [7:0] awlen;
  logic  [2:0] awsize;
  logic  [1:0] awburst;
  logic  [3:0] awcache;
  logic  [2:0] awprot;
  logic        wvalid;
  data_t       wdata;
  strb_t       wstrb;
  logic        wlast;
  logic        bready;
  logic        idle;
  logic        wr_err;
  logic  [1:0] wr_err_resp;
  addr_t       wr_err_addr;
  logic        beat_sent;
  logic        empty;
  logic  [3:0] cmd_ready;
  logic  [3:0] done;

  assign cfg.start       = start;
  assign cfg.active      = 1'b1;
  assign cfg.stop        = stop;
  assign cfg.layout      = LayoutRowMajor;
  assign cfg.field       = FieldBabyBear;
  assign cfg.encoding    = EncCanonical;
  assign cfg.height      = rows_t'(MinHeight);
  assign cfg.real_rows   = '0;
  assign cfg.col_stride  = '0;
  assign cfg.trace_base  = '0;
  assign cfg.result_base = '0;
  assign cfg.mult_base   = '0;

  for (genvar s = 0; s < Sources; s++) begin : g_source
    assign source[s].cmd_valid = cmd_valid[s];
    assign source[s].cmd_addr  = cmd_addr[s];
    assign source[s].cmd_beats = cmd_beats[s];
    assign source[s].valid     = data_valid[s];
    assign source[s].data      = '0;
    assign source[s].strb      = '1;
    assign cmd_ready[s]        = source[s].cmd_ready;
    assign done[s]             = source[s].done;
  end

  gw_wdma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .trace        (source[0]),
      .res          (source[1]),
      .table_src    (source[2]),
      .cpl          (source[3]),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bresp  (bresp),
      .idle         (idle),
      .wr_err       (wr_err),
      .wr_err_resp  (wr_err_resp),
      .wr_err_addr  (wr_err_addr),
      .beat_sent    (beat_sent),
      .empty        (empty)
  );

  // Handshakes
  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic [Sources-1:0] cmd_fire;
  logic [Sources-1:0] cmd_opens;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      cmd_fire[s]  = cmd_valid[s] && cmd_ready[s] && (s == Cpl || !stop);
      cmd_opens[s] = cmd_fire[s] && cmd_beats[s] != '0;
    end
  end

  // The tracked AW number holds its value and has no reset, so the solver
  // picks it freely in the first cycle
  seq_t track_aw;

  always_ff @(posedge clk) begin
    track_aw <= track_aw;
  end

  // Burst counts: AWs accepted, W bursts finished, Bs returned
  seq_t            aw_seq;
  seq_t            w_seq;
  seq_t            b_seq;
  logic [OutW-1:0] w_open;
  logic [OutW-1:0] b_open;
  logic [OutW-1:0] outstanding;
  logic [     4:0] w_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seq      <= '0;
      w_seq       <= '0;
      b_seq       <= '0;
      w_open      <= '0;
      b_open      <= '0;
      outstanding <= '0;
      w_beat      <= '0;
    end else begin
      aw_seq      <= aw_seq + SeqW'(aw_fire);
      w_seq       <= w_seq + SeqW'(w_fire && wlast);
      b_seq       <= b_seq + SeqW'(b_fire);
      w_open      <= w_open + OutW'(aw_fire) - OutW'(w_fire && wlast);
      b_open      <= b_open + OutW'(w_fire && wlast) - OutW'(b_fire);
      outstanding <= outstanding + OutW'(aw_fire) - OutW'(b_fire);
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
      end
    end
  end

  // One tracked AW: its length is kept when it is accepted and checked
  // against the W beats of the burst with the same number
  logic [3:0] track_len;

  always_ff @(posedge clk) begin
    if (aw_fire && aw_seq == track_aw) begin
      track_len <= awlen[3:0];
    end
  end

  // Commands per source in beats. A command's end is its place in the sum of
  // the source's command lengths, and an AW of the source ends its command
  // when the same sum over the source's AWs reaches that end. Two commands
  // can be open per source, one in the cutter and one whose last burst waits
  // in the AW register. A command of zero beats opens nothing, so any AW it
  // caused would fail a_aw_in_cmd.
  localparam int unsigned OpenCmds = 2;

  typedef logic [1:0] source_t;

  source_t                     aw_label;
  sum_t                        aw_end;
  logic                        aw_ends_cmd;
  sum_t    [Sources-1:0]       cmd_sum;
  sum_t    [Sources-1:0]       aw_sum;
  sum_t    [Sources-1:0][OpenCmds-1:0] cmd_end;
  logic    [Sources-1:0][1:0]  cmd_open;
  logic                        stopped;

  assign aw_label    = awaddr[AddrW-1-:2];
  assign aw_end      = aw_sum[aw_label] + SumW'(awlen) + 1'b1;
  assign aw_ends_cmd = cmd_open[aw_label] != '0 && aw_end == cmd_end[aw_label][0];

  // A new batch starts with nothing open, but a command taken in the start
  // cycle itself counts
  sum_t [Sources-1:0]               next_cmd_sum;
  sum_t [Sources-1:0]               next_aw_sum;
  sum_t [Sources-1:0][OpenCmds-1:0] next_cmd_end;
  logic [Sources-1:0][1:0]          next_cmd_open;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      next_cmd_sum[s]  = start ? '0 : cmd_sum[s];
      next_aw_sum[s]   = start ? '0 : aw_sum[s];
      next_cmd_end[s]  = cmd_end[s];
      next_cmd_open[s] = start ? '0 : cmd_open[s];
      if (aw_fire && aw_label == source_t'(s)) begin
        next_aw_sum[s] = aw_end;
        if (aw_ends_cmd) begin
          next_cmd_end[s][0] = cmd_end[s][1];
          next_cmd_open[s]   = next_cmd_open[s] - 1'b1;
        end
      end
      if (cmd_opens[s]) begin
        next_cmd_sum[s] = next_cmd_sum[s] + SumW'(cmd_beats[s]);
        next_cmd_end[s][next_cmd_open[s][0]] = next_cmd_sum[s];
        next_cmd_open[s] = next_cmd_open[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_sum  <= '0;
      aw_sum   <= '0;
      cmd_open <= '0;
      stopped  <= 1'b0;
    end else begin
      cmd_sum  <= next_cmd_sum;
      aw_sum   <= next_aw_sum;
      cmd_open <= next_cmd_open;
      if (start) begin
        stopped <= 1'b0;
      end
      if (stop) begin
        stopped <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    cmd_end <= next_cmd_end;
  end

  // The tracked AW also gets its source and whether it ends a command, and
  // its B must be followed by exactly that source's done
  source_t            track_label;
  logic               track_ends;
  logic [Sources-1:0] done_expected;

  always_ff @(posedge clk) begin
    if (aw_fire && aw_seq == track_aw) begin
      track_label <= aw_label;
      track_ends  <= aw_ends_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_expected <= '0;
    end else if (b_fire) begin
      done_expected <= 4'(track_ends) << track_label;
    end else begin
      done_expected <= '0;
    end
  end

  logic b_seen;
  logic b_seen_track;

  always_ff @(posedge clk) begin
    b_seen       <= rst_n && b_fire;
    b_seen_track <= rst_n && b_fire && b_seq == track_aw;
  end

  // Batch state seen by the sources
  logic running;
  logic stop_seen;
  logic stop_idle;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stop_seen <= rst_n && stop;
    stop_idle <= rst_n && stop && idle;
  end

  // Environment
  always_comb begin
    if (rst_n) begin
      // Each source writes aligned beats in its own quarter of the address
      // space, and no command runs past the end of its quarter
      for (int s = 0; s < Sources; s++) begin
        assume (!cmd_valid[s] || (cmd_addr[s][AddrW-1-:2] == 2'(s)
            && cmd_addr[s][BeatShift-1:0] == '0
            && SpanW'(cmd_addr[s][AddrW-3:BeatShift]) + SpanW'(cmd_beats[s])
            <= SpanW'(1) << QuarterBeatW));
      end

      // Results and the completion record are one beat, the table at most
      // two beats per line, and any command may be empty
      assume (!cmd_valid[1] || cmd_beats[1] <= 32'd1);
      assume (!cmd_valid[2] || cmd_beats[2] <= 2 * MultTableLines);
      assume (!cmd_valid[3] || cmd_beats[3] <= 32'd1);

      // Batch sources offer commands only while their batch runs
      for (int s = 0; s < Cpl; s++) begin
        assume (!cmd_valid[s] || running || start || stop);
      end

      // A B only for a burst whose W has finished
      assume (!b_fire || b_open != '0);

      // Batches start and batch stop ends only while the unit is idle
      assume (!start || idle);
      assume (!stop_seen || stop || stop_idle);
    end
  end

  // W beats only for accepted AWs
  always_comb begin
    if (rst_n) begin
      a_w_after_aw : assert (!wvalid || w_open != '0);
    end
  end

  // WLAST exactly on beat awlen + 1 of each burst
  always_comb begin
    if (rst_n && w_fire && w_seq == track_aw) begin
      a_wlast_exact : assert (wlast == (w_beat == 5'(track_len)));
    end
  end

  // At most 32 bursts outstanding
  always_comb begin
    if (rst_n) begin
      a_outstanding : assert (outstanding <= OutW'(MaxWriteOutstanding));
    end
  end

  // done exactly after the B of a command's last burst
  always_comb begin
    if (rst_n) begin
      a_done_after_last_b : assert (done == '0 || b_seen);
    end
  end

  always_comb begin
    if (rst_n && b_seen_track) begin
      a_done_exact : assert (done == done_expected);
    end
  end

  // Every AW belongs to an open command and ends within it
  always_comb begin
    if (rst_n && aw_fire) begin
      a_aw_in_cmd : assert (cmd_open[aw_label] != '0
          && cmd_end[aw_label][0] - aw_end < SumW'(1 << (SumW - 1)));
    end
  end

  for (genvar s = 0; s < Sources; s++) begin : g_open
    always_comb begin
      if (rst_n && cmd_opens[s]) begin
        a_open_bound : assert (start || cmd_open[s] < 2'(OpenCmds)
            || aw_fire && aw_label == 2'(s) && aw_ends_cmd);
      end
    end
  end

  // Reachability of the checks above
  always_comb begin
    if (rst_n) begin
      c_done_checked : cover (b_seen_track && done != '0 && stopped);
      c_wlast_checked : cover (w_fire && w_seq == track_aw && wlast && track_len == 4'd2);
    end
  end

  // Legal AW fields
  always_comb begin
    if (rst_n && awvalid) begin
      a_aw_fields : assert (awsize == 3'(BeatShift) && awburst == 2'b01
          && awaddr[BeatShift-1:0] == '0 && awlen < 8'(MaxBurstBeats)
          && 9'(awaddr[11:BeatShift]) + 9'(awlen) < 9'(PageBeats));
    end
  end

  // A bounded run from reset leaves the invariants out, so a fault is
  // reported against the property it breaks
`ifndef TARGETS_ONLY

  // Inductive invariants on the W and B bookkeeping, so the proof needs no
  // run from reset
  localparam int unsigned QueueW = $clog2(MaxWriteOutstanding);
  localparam int unsigned PageBeatW = 12 - BeatShift;
  localparam int unsigned WEntryW = 2 + 4;

  // The W skid: the output entry on the pins and the spare behind it, each
  // with its WLAST in bit 0
  logic               out_valid;
  logic               out_last;
  logic               spare_valid;
  logic               spare_last;
  logic [        1:0] skid_lasts;
  logic [        4:0] built_beat;
  logic               newest_ends;
  seq_t               w_base;
  seq_t               track_ahead;
  logic [WEntryW-1:0] head_entry;
  logic [        3:0] head_len;
  logic [        3:0] track_queued_len;

  assign out_valid   = u_dut.u_w_skid.out_valid;
  assign out_last    = out_valid && u_dut.u_w_skid.out_data[0];
  assign spare_valid = u_dut.u_w_skid.spare_valid;
  assign spare_last  = spare_valid && u_dut.u_w_skid.spare_data[0];
  assign skid_lasts  = 2'(out_last) + 2'(spare_last);

  // Beat number the builder must be at, counted from the channel's beat past
  // what the skid holds
  always_comb begin
    if (spare_valid) begin
      built_beat  = spare_last ? '0 : out_last ? 5'd1 : w_beat + 5'd2;
      newest_ends = spare_last;
    end else if (out_valid) begin
      built_beat  = out_last ? '0 : w_beat + 5'd1;
      newest_ends = out_last;
    end else begin
      built_beat  = w_beat;
      newest_ends = w_beat == '0;
    end
  end

  // The queues take a burst in the cycle after it loads into the AW
  // register, so a burst still held there is in them already
  logic aw_held;
  seq_t aw_written;

  assign aw_held    = u_dut.aw_valid && !u_dut.aw_fresh;
  assign aw_written = aw_seq + SeqW'(aw_held);

  assign w_base           = w_seq + SeqW'(skid_lasts);
  assign track_ahead      = track_aw - w_base;
  assign head_entry       = u_dut.u_w_queue.g_macro.g_32x46.u_macro.mem[u_dut.w_head][WEntryW-1:0];
  assign head_len         = u_dut.w_front.len;
  assign track_queued_len = u_dut.u_w_queue.g_macro.g_32x46.u_macro.mem[track_aw[QueueW-1:0]][3:0];

  // Burst cutters that split commands into bursts
  logic [Sources-1:0] cut_ok;

  for (genvar s = 0; s < Sources; s++) begin : g_cut
    if (s == 0 || s == 2) begin : g_many
      assign cut_ok[s] = !u_dut.g_cut[s].u_cut.valid
          || (u_dut.g_cut[s].u_cut.g_many.count != '0
          && u_dut.g_cut[s].u_cut.g_many.count <= 5'(MaxBurstBeats)
          && {1'b0, u_dut.g_cut[s].u_cut.offset}
          + 8'(u_dut.g_cut[s].u_cut.g_many.count) <= 8'(PageBeats)
          && (!u_dut.g_cut[s].u_cut.g_many.wrap || u_dut.g_cut[s].u_cut.offset == '0));
    end else begin : g_one
      assign cut_ok[s] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Counts of bursts in each phase
      i_open : assert (w_open == OutW'(aw_seq - w_seq) && b_open == OutW'(w_seq - b_seq)
          && outstanding == w_open + b_open && w_open <= OutW'(MaxWriteOutstanding)
          && b_open <= OutW'(MaxWriteOutstanding));
      i_reserved : assert (u_dut.reserved == 6'(outstanding) + 6'(u_dut.aw_valid)
          && u_dut.reserved <= 6'(MaxWriteOutstanding));
      i_pointers : assert (u_dut.w_tail == aw_written[QueueW-1:0]
          && u_dut.w_head == w_base[QueueW-1:0] && u_dut.b_tail == aw_written[QueueW-1:0]
          && u_dut.b_head == b_seq[QueueW-1:0]);
      i_aw_fresh : assert (!u_dut.aw_fresh || u_dut.aw_valid);
      i_w_count : assert (OutW'(u_dut.w_count) == w_open - OutW'(skid_lasts));

      // The queue head as read back from the macro or the bypass
      i_w_front : assert (u_dut.w_count == '0 || u_dut.w_front == head_entry);

      // Beats of the burst on the W channel and in the skid
      i_skid_order : assert (!spare_valid || out_valid);
      i_w_beat : assert (5'(u_dut.w_beat) == built_beat);
      i_w_idle : assert (u_dut.w_count != '0 || (u_dut.w_beat == '0 && newest_ends));
      i_w_head : assert (u_dut.w_count == '0 || u_dut.w_beat <= head_len);
      i_w_track : assert (7'(track_ahead) >= 7'(u_dut.w_count) || track_queued_len == track_len);
      i_w_out : assert (!(out_valid && w_seq == track_aw)
          || u_dut.u_w_skid.out_data[0] == (w_beat == 5'(track_len)));
      i_w_spare : assert (!(spare_valid && w_seq + SeqW'(out_last) == track_aw)
          || u_dut.u_w_skid.spare_data[0] == ((out_last ? '0 : w_beat + 5'd1) == 5'(track_len)));

      // Burst shape
      i_cut : assert (cut_ok == '1);
      i_aw : assert (!u_dut.aw_valid || {1'b0, u_dut.aw_addr[PageBeatW-1:0]}
          + 8'(u_dut.aw_len) < 8'(PageBeats));
    end
  end

  // Inductive invariants on commands, the AW register and the B queue
  localparam int unsigned EntryW = 2 + 1 + BeatAddrW;

  logic collided;

  // A B queue read that met the write of its own entry returns junk for one
  // cycle, and that entry's burst cannot have its B yet
  always_ff @(posedge clk) begin
    collided <= rst_n && u_dut.aw_fresh && u_dut.b_tail == u_dut.b_read_addr;
  end

  logic [ EntryW-1:0] track_entry;
  logic               track_queued;
  logic [ EntryW-1:0] b_newest;
  logic [WEntryW-1:0] w_newest;

  assign w_newest = u_dut.u_w_queue.g_macro.g_32x46.u_macro.mem[u_dut.w_tail - 1'b1][WEntryW-1:0];
  assign b_newest = u_dut.u_b_queue.g_macro.g_32x46.u_macro.mem[u_dut.b_tail - 1'b1][EntryW-1:0];

  assign track_entry  = u_dut.u_b_queue.g_macro.g_32x46.u_macro.mem[track_aw[QueueW-1:0]][EntryW-1:0];
  assign track_queued = OutW'(track_aw - b_seq) < outstanding;

  logic [Sources-1:0] source_ok;

  for (genvar s = 0; s < Sources; s++) begin : g_cmd
    logic aw_here;
    logic aw_ends_here;
    sum_t issued;
    sum_t cut_end;
    logic cut_valid;
    logic [BeatAddrW-1:0] cut_addr;
    logic shape_ok;

    assign aw_here      = u_dut.aw_valid && u_dut.aw_source == 2'(s);
    assign aw_ends_here = aw_here && u_dut.aw_last;
    assign issued       = aw_sum[s] + (aw_here ? SumW'(u_dut.aw_len) + 1'b1 : '0);
    assign cut_end      = aw_ends_here ? cmd_end[s][1] : cmd_end[s][0];
    assign cut_valid    = u_dut.g_cut[s].u_cut.valid;
    assign cut_addr     = {u_dut.g_cut[s].u_cut.page + (BeatAddrW - PageBeatW)'(u_dut.burst_wrap[s]),
                           u_dut.g_cut[s].u_cut.offset};

    // What is left in the cutter matches the open command
    if (s == 0 || s == 2) begin : g_many
      localparam int unsigned CutBeatsW = s == 0 ? 32 : $clog2(2 * MultTableLines + 1);

      logic [31:0] remaining;

      always_comb begin
        remaining = '0;
        remaining[CutBeatsW-1:0] = u_dut.g_cut[s].u_cut.g_many.remaining;
      end
      assign shape_ok  = SumW'(remaining) == cut_end - issued
          && 32'(u_dut.g_cut[s].u_cut.g_many.count) <= remaining
          && SpanW'(cut_addr[QuarterBeatW-1:0]) + SpanW'(remaining)
          <= SpanW'(1) << QuarterBeatW;
    end else begin : g_one
      assign shape_ok = cut_end - issued == SumW'(1);
    end

    assign source_ok[s] = (cmd_open[s] == '0 ? !aw_here && cmd_sum[s] == aw_sum[s]
        : cmd_end[s][cmd_open[s] - 1'b1] == cmd_sum[s] && cmd_open[s] <= 2'(OpenCmds))
        && (!aw_here || cmd_open[s] != '0)
        && (stopped && s != Cpl ? !cut_valid && cmd_open[s] <= 2'd1 + 2'(aw_ends_here)
        : cmd_open[s] == 2'(cut_valid) + 2'(aw_ends_here))
        && (!cut_valid || (cut_addr[BeatAddrW-1-:2] == 2'(s) && shape_ok));
  end

  always_comb begin
    if (rst_n) begin
      i_sources : assert (source_ok == '1);
      i_aw_cmd : assert (!u_dut.aw_valid || (u_dut.aw_addr[BeatAddrW-1-:2] == u_dut.aw_source
          && u_dut.aw_last == (aw_sum[u_dut.aw_source] + SumW'(u_dut.aw_len) + 1'b1
          == cmd_end[u_dut.aw_source][0])
          && cmd_end[u_dut.aw_source][0] - aw_sum[u_dut.aw_source] - SumW'(u_dut.aw_len) - 1'b1
          < SumW'(1 << (SumW - 1))));
      i_stopped : assert ((!stop_seen || stopped) && !(stopped && running));
      i_b_entry : assert (!track_queued || (track_entry[EntryW-1-:2] == track_label
          && track_entry[EntryW-3] == track_ends));
      i_b_front : assert (!(b_seq == track_aw && outstanding != '0 && !collided)
          || (u_dut.b_front.source == track_label && u_dut.b_front.last == track_ends));
      i_collided : assert (!collided || b_open == '0);
      i_aw_written : assert (!aw_held || (w_newest == {u_dut.aw_source, u_dut.aw_len}
          && b_newest == {u_dut.aw_source, u_dut.aw_last, u_dut.aw_addr}));
    end
  end

`endif

endmodule
