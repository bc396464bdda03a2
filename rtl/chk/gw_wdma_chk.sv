// Assertions on gw_wdma: AXI write rules, outstanding limit, W beats per AW,
// done only after the last B, batch stop and reset
module gw_wdma_chk
  import gw_pkg::*;
#(
    parameter int unsigned CmdDepth = 64,
    parameter int unsigned AwDepth  = 64
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,

    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input addr_t       m_axi_awaddr,
    input logic  [7:0] m_axi_awlen,
    input logic  [2:0] m_axi_awsize,
    input logic  [1:0] m_axi_awburst,
    input logic  [3:0] m_axi_awcache,
    input logic  [2:0] m_axi_awprot,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input data_t       m_axi_wdata,
    input strb_t       m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,

    input logic  [ 3:0] cmd_valid,
    input logic  [ 3:0] cmd_ready,
    input logic  [31:0] cmd_beats  [4],
    input addr_t        cmd_addr   [4],
    input logic  [ 3:0] done,
    input logic  [ 1:0] aw_source,
    input logic  [ 3:0] grant,
    input logic  [ 3:0] owed,
    input logic  [ 3:0] built,
    input logic  [ 5:0] trace_owed,
    input logic         logup,
    input logic         queue_write,
    input logic  [ 4:0] queue_tail,

    input logic idle,
    input logic empty,
    input logic wr_err
);

  localparam int unsigned Sources = 4;
  localparam int unsigned Cpl = 3;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned AwIdxW = $clog2(AwDepth);
  localparam int unsigned CmdIdxW = $clog2(CmdDepth);
  localparam int unsigned QueueW = $clog2(MaxWriteOutstanding);

  logic aw_taken;
  logic w_taken;
  logic b_taken;

  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign w_taken  = m_axi_wvalid && m_axi_wready;
  assign b_taken  = m_axi_bvalid && m_axi_bready;

  // Accepted AWs in order, with their source label
  logic [       8:0] aw_beats    [AwDepth];
  logic [       1:0] aw_label    [AwDepth];
  logic [AwIdxW-1:0] aw_tail;
  logic [AwIdxW-1:0] w_head;
  logic [AwIdxW-1:0] b_head;
  logic [  AwIdxW:0] w_pending;
  logic [  AwIdxW:0] outstanding;
  logic [       8:0] w_beat;
  logic              w_last_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_tail     <= '0;
      w_head      <= '0;
      b_head      <= '0;
      w_pending   <= '0;
      outstanding <= '0;
      w_beat      <= '0;
    end else begin
      if (aw_taken) begin
        aw_tail <= aw_tail + 1'b1;
      end
      if (w_taken && m_axi_wlast) begin
        w_head <= w_head + 1'b1;
      end
      if (b_taken) begin
        b_head <= b_head + 1'b1;
      end
      w_pending   <= w_pending + (AwIdxW + 1)'(aw_taken) - (AwIdxW + 1)'(w_taken && m_axi_wlast);
      outstanding <= outstanding + (AwIdxW + 1)'(aw_taken) - (AwIdxW + 1)'(b_taken);
      if (w_taken) begin
        w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_taken) begin
      aw_beats[aw_tail] <= 9'(m_axi_awlen) + 9'd1;
      aw_label[aw_tail] <= aw_source;
    end
  end

  assign w_last_ok = m_axi_wlast == (w_beat + 9'd1 == aw_beats[w_head]);

  // Per-source commands and the beats their returned Bs cover
  logic [       31:0]              cmd_queue  [Sources][CmdDepth];
  logic [Sources-1:0][CmdIdxW-1:0] cmd_head;
  logic [Sources-1:0][CmdIdxW-1:0] cmd_tail;
  logic [Sources-1:0][  CmdIdxW:0] cmd_count;
  logic [Sources-1:0][       31:0] acked;
  logic [Sources-1:0]              done_ok;

  logic [Sources-1:0]              forget;
  logic [Sources-1:0]              cmd_push;
  logic [Sources-1:0]              cmd_pop;
  logic [Sources-1:0][       31:0] returned;
  logic [Sources-1:0][CmdIdxW-1:0] open_head;
  logic [Sources-1:0][CmdIdxW-1:0] open_tail;
  logic [Sources-1:0][  CmdIdxW:0] open_count;
  logic [Sources-1:0][       31:0] open_acked;

  // A new batch starts with nothing open, but a command taken in the start
  // cycle itself still counts. Once batch stop has emptied the unit, the
  // commands it cut short are forgotten too.
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      forget[s]     = start || (s != Cpl && stop && empty);
      cmd_push[s]   = cmd_valid[s] && cmd_ready[s] && (s == Cpl || !stop) && cmd_beats[s] != '0;
      cmd_pop[s]    = done[s] && !forget[s];
      returned[s]   = (b_taken && aw_label[b_head] == 2'(s)) ? 32'(aw_beats[b_head]) : '0;
      open_head[s]  = forget[s] ? '0 : cmd_head[s];
      open_tail[s]  = forget[s] ? '0 : cmd_tail[s];
      open_count[s] = forget[s] ? '0 : cmd_count[s];
      open_acked[s] = forget[s] ? '0 : acked[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_head  <= '0;
      cmd_tail  <= '0;
      cmd_count <= '0;
      acked     <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        cmd_head[s] <= open_head[s] + CmdIdxW'(cmd_pop[s]);
        cmd_tail[s] <= open_tail[s] + CmdIdxW'(cmd_push[s]);
        cmd_count[s] <= open_count[s] + (CmdIdxW + 1)'(cmd_push[s]) - (CmdIdxW + 1)'(cmd_pop[s]);
        acked[s] <= open_acked[s] + returned[s] - (cmd_pop[s] ? cmd_queue[s][open_head[s]] : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sources; s++) begin
      if (cmd_push[s]) begin
        cmd_queue[s][open_tail[s]] <= cmd_beats[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      done_ok[s] = cmd_count[s] != '0 && acked[s] >= cmd_queue[s][cmd_head[s]];
    end
  end

  // Commands whose bursts are not all accepted yet, oldest first, with the
  // beats already sent as AWs against the oldest. The cutter holds one
  // command and the AW register the last burst of another, so a source
  // never has more than two of them.
  localparam int unsigned OpenCmds = 2;

  logic [Sources-1:0][CmdIdxW-1:0] cut_head;
  logic [Sources-1:0][  CmdIdxW:0] cut_count;
  logic [Sources-1:0][       31:0] cut_sent;
  logic [       32:0]              aw_span;
  logic [Sources-1:0]              aw_here;
  logic [Sources-1:0]              aw_in_cmd;
  logic [Sources-1:0]              aw_ends_cmd;
  logic [Sources-1:0]              open_ok;

  assign aw_span = 33'(m_axi_awlen) + 33'd1;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      aw_here[s]     = aw_taken && aw_source == 2'(s);
      aw_in_cmd[s]   = cut_count[s] != '0
          && 33'(cut_sent[s]) + aw_span <= 33'(cmd_queue[s][cut_head[s]]);
      aw_ends_cmd[s] = aw_here[s] && cut_count[s] != '0
          && 33'(cut_sent[s]) + aw_span == 33'(cmd_queue[s][cut_head[s]]);
      open_ok[s]     = !cmd_push[s] || forget[s] || cut_count[s] < (CmdIdxW + 1)'(OpenCmds)
          || aw_ends_cmd[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_head  <= '0;
      cut_count <= '0;
      cut_sent  <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (forget[s]) begin
          cut_head[s]  <= '0;
          cut_count[s] <= (CmdIdxW + 1)'(cmd_push[s]);
          cut_sent[s]  <= '0;
        end else begin
          cut_count[s] <= cut_count[s] + (CmdIdxW + 1)'(cmd_push[s])
              - (CmdIdxW + 1)'(aw_ends_cmd[s]);
          if (aw_ends_cmd[s]) begin
            cut_head[s] <= cut_head[s] + 1'b1;
            cut_sent[s] <= '0;
          end else if (aw_here[s]) begin
            cut_sent[s] <= cut_sent[s] + 32'(aw_span);
          end
        end
      end
    end
  end

  // Handshake and status history
  logic aw_waiting;
  addr_t waiting_awaddr;
  logic [7:0] waiting_awlen;
  logic [2:0] waiting_awsize;
  logic [1:0] waiting_awburst;
  logic [3:0] waiting_awcache;
  logic [2:0] waiting_awprot;
  logic w_waiting;
  data_t waiting_wdata;
  strb_t waiting_wstrb;
  logic waiting_wlast;
  logic err_held;

  always_ff @(posedge clk) begin
    aw_waiting      <= rst_n && m_axi_awvalid && !m_axi_awready;
    waiting_awaddr  <= m_axi_awaddr;
    waiting_awlen   <= m_axi_awlen;
    waiting_awsize  <= m_axi_awsize;
    waiting_awburst <= m_axi_awburst;
    waiting_awcache <= m_axi_awcache;
    waiting_awprot  <= m_axi_awprot;
    w_waiting       <= rst_n && m_axi_wvalid && !m_axi_wready;
    waiting_wdata   <= m_axi_wdata;
    waiting_wstrb   <= m_axi_wstrb;
    waiting_wlast   <= m_axi_wlast;
    err_held        <= rst_n && wr_err && !start;
  end

  logic aw_fields_ok;
  logic aw_page_ok;

  assign aw_fields_ok = m_axi_awsize == 3'(BeatShift) && m_axi_awburst == 2'b01
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000
      && m_axi_awaddr[BeatShift-1:0] == '0 && m_axi_awlen < 8'(MaxBurstBeats);
  assign aw_page_ok = 9'(m_axi_awaddr[11:BeatShift]) + 9'(m_axi_awlen) < 9'(PageBeats);

  // Every property is a single expression, so a proof can read them directly

  // Proof targets
  a_w_after_aw :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid || w_pending != '0);

  a_wlast_exact :
  assert property (@(posedge clk) !rst_n || !w_taken || w_last_ok);

  a_done_after_last_b :
  assert property (@(posedge clk) !rst_n || (done & ~done_ok) == '0);

  // done comes in the cycle after the last B, not later
  a_done_on_time :
  assert property (@(posedge clk) !rst_n || (done_ok & ~done) == '0);

  a_outstanding_limit :
  assert property (@(posedge clk) !rst_n || outstanding <= (AwIdxW + 1)'(MaxWriteOutstanding));

  a_aw_in_cmd :
  assert property (@(posedge clk) !rst_n || (aw_here & ~aw_in_cmd) == '0);

  a_open_bound :
  assert property (@(posedge clk) !rst_n || open_ok == '1);

  // AXI write channel rules. A presented AW or W beat holds until taken,
  // through batch stop too.
  a_aw_hold :
  assert property (@(posedge clk) !rst_n || !aw_waiting || (m_axi_awvalid
      && m_axi_awaddr == waiting_awaddr && m_axi_awlen == waiting_awlen
      && m_axi_awsize == waiting_awsize && m_axi_awburst == waiting_awburst
      && m_axi_awcache == waiting_awcache && m_axi_awprot == waiting_awprot));

  a_w_hold :
  assert property (@(posedge clk) !rst_n || !w_waiting || (m_axi_wvalid
      && m_axi_wdata == waiting_wdata && m_axi_wstrb == waiting_wstrb
      && m_axi_wlast == waiting_wlast));

  a_aw_fields :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid || (aw_fields_ok && aw_page_ok));

  // The outputs are flops, low in every cycle after an edge in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // Status
  a_idle :
  assert property (@(posedge clk) !rst_n || !idle
      || (outstanding == '0 && !m_axi_awvalid && !m_axi_wvalid && empty));

  a_wr_err_sticky :
  assert property (@(posedge clk) !rst_n || !err_held || wr_err);

  // The W and B queues take each burst once, from the AW register, in the
  // cycle after it loads and no later than its AW handshake
  a_queue_write_held :
  assert property (@(posedge clk) !rst_n || !queue_write || m_axi_awvalid);

  a_queue_written :
  assert property (@(posedge clk) !rst_n
      || queue_tail == aw_tail[QueueW-1:0] + QueueW'(m_axi_awvalid && !queue_write));

  a_one_grant :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 4'd1)) == '0);

  // Batch stop issues nothing new except the completion
  a_stop_no_issue :
  assert property (@(posedge clk) !rst_n || !stop || grant[Cpl-1:0] == '0);

  // A source's last burst is built only while it owes one, and the one-beat
  // sources, whose count is one bit, are granted only when they owe none
  localparam logic [Sources-1:0] OneBeat = 4'b1010;

  a_owed_built :
  assert property (@(posedge clk) !rst_n || (built & ~owed) == '0);

  a_owed_one_beat :
  assert property (@(posedge clk) !rst_n || (grant & owed & OneBeat) == '0);

  // In a logUp pass of a build with the path, at most four trace bursts have
  // their AW out and W beats still to send
  localparam int unsigned TraceAhead = 4;

  a_logup_trace_ahead :
  assert property (@(posedge clk) !rst_n || !logup || trace_owed <= 6'(TraceAhead));

  a_logup_trace_grant :
  assert property (@(posedge clk) !rst_n || !logup || !grant[0] || trace_owed < 6'(TraceAhead));

  // What the AXI slave and the sources must do: checked in simulation,
  // assumed in a proof
  logic               b_order_ok;
  logic [Sources-1:0] cmd_ok;

  assign b_order_ok = !b_taken || w_head != b_head;

  // Result slots and the completion record are single beats, and the table
  // fits the cutter's 8-bit count. Any source may send a command of zero
  // beats, which is dropped.
  localparam int unsigned Result = 1;
  localparam int unsigned Table = 2;
  localparam int unsigned TableBeatsMax = 2 * MultTableLines;

  function automatic logic beats_ok(input int unsigned source, input logic [31:0] beats);
    if (source == Result || source == Cpl) begin
      return beats <= 32'd1;
    end
    if (source == Table) begin
      return beats <= TableBeatsMax;
    end
    return 1'b1;
  endfunction

  for (genvar s = 0; s < Sources; s++) begin : g_source
    addr_t        source_addr;
    logic  [31:0] source_beats;
    logic         waiting;
    addr_t        waiting_addr;
    logic  [31:0] waiting_beats;

    assign source_addr  = cmd_addr[s];
    assign source_beats = cmd_beats[s];

    // A command offered and not taken stays on offer unchanged
    always_ff @(posedge clk) begin
      waiting       <= rst_n && !stop && cmd_valid[s] && !cmd_ready[s];
      waiting_addr  <= source_addr;
      waiting_beats <= source_beats;
    end

    assign cmd_ok[s] = (stop || !waiting
        || (cmd_valid[s] && source_addr == waiting_addr && source_beats == waiting_beats))
        && (!cmd_valid[s] || (beats_ok(s, source_beats) && source_addr[BeatShift-1:0] == '0))
        && cmd_count[s] < (CmdIdxW + 1)'(CmdDepth);
  end

`ifdef FORMAL
  m_b_order :
  assume property (@(posedge clk) !rst_n || b_order_ok);

  m_sources :
  assume property (@(posedge clk) !rst_n || cmd_ok == '1);

  // A batch starts and batch stop ends only while the unit is idle
  logic stop_seen;
  logic stop_idle;

  always_ff @(posedge clk) begin
    stop_seen <= rst_n && stop;
    stop_idle <= rst_n && stop && idle;
  end

  m_start_idle :
  assume property (@(posedge clk) !rst_n || !start || idle);

  m_stop_ends_idle :
  assume property (@(posedge clk) !rst_n || !stop_seen || stop || stop_idle);
`else
  a_b_order :
  assert property (@(posedge clk) !rst_n || b_order_ok);

  a_sources :
  assert property (@(posedge clk) !rst_n || cmd_ok == '1);
`endif

endmodule

bind gw_wdma gw_wdma_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (cfg.start),
    .stop         (cfg.stop),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd_beats    (cmd_beats),
    .cmd_addr     (cmd_addr),
    .done         (done),
    .aw_source    (aw_source),
    .grant        (grant),
    .owed         ({w_owed[3] != '0, w_owed[2] != '0, w_owed[1] != '0, w_owed[0] != '0}),
    .built        (built),
    .trace_owed   (w_owed[0]),
    .logup        (LOGUP && cfg.logup),
    .queue_write  (aw_fresh),
    .queue_tail   (w_tail),
    .idle         (idle),
    .empty        (empty),
    .wr_err       (wr_err)
);
