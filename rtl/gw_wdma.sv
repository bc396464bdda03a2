// Write DMA, the only owner of the AW, W and B channels. Each of the four
// sources has a cutter that offers one burst at a time, and a fixed-priority
// arbiter (results, table, trace, completion) loads the AW register while
// fewer than 32 bursts are out. W beats follow in AW order from a queue of
// accepted bursts into a two-entry skid that drives the W pins, and B
// responses return in the same order, so a second queue entry per burst tells
// which source to report to and which address failed. Both queues sit in
// register-file macros.
module gw_wdma
  import gw_pkg::*;
#(
    // Trace limit of the logUp pass
    parameter bit LOGUP = 1'b0
) (
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst  cfg,
    gw_wsrc_if.dst trace,
    gw_wsrc_if.dst res,
    gw_wsrc_if.dst table_src,
    gw_wsrc_if.dst cpl,

    // Write master
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output addr_t       m_axi_awaddr,
    output logic  [7:0] m_axi_awlen,
    output logic  [2:0] m_axi_awsize,
    output logic  [1:0] m_axi_awburst,
    output logic  [3:0] m_axi_awcache,
    output logic  [2:0] m_axi_awprot,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    output data_t       m_axi_wdata,
    output strb_t       m_axi_wstrb,
    output logic        m_axi_wlast,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    input  logic  [1:0] m_axi_bresp,

    // Status
    output logic        idle,
    output logic        wr_err,
    output logic  [1:0] wr_err_resp,
    output addr_t       wr_err_addr,
    output logic        beat_sent,
    output logic        empty
);

  localparam int unsigned Sources = 4;
  localparam int unsigned LenW = $clog2(MaxBurstBeats);
  localparam int unsigned OutstandingW = $clog2(MaxWriteOutstanding) + 1;
  localparam int unsigned QueueW = $clog2(MaxWriteOutstanding);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - BeatShift;
  localparam int unsigned PageBeatW = 12 - BeatShift;
  localparam int unsigned TableBeatsW = $clog2(2 * MultTableLines + 1);

  localparam logic [2:0] SizeBeat = 3'(BeatShift);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef enum logic [1:0] {
    SrcTrace  = 2'd0,
    SrcResult = 2'd1,
    SrcTable  = 2'd2,
    SrcCpl    = 2'd3
  } source_e;

  typedef struct packed {
    source_e         source;
    logic [LenW-1:0] len;
  } w_entry_t;

  typedef struct packed {
    source_e              source;
    logic                 last;
    logic [BeatAddrW-1:0] addr;
  } b_entry_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_beat_t;

  typedef logic [AddrW-1:12] page_t;
  typedef logic [PageBeatW-1:0] offset_t;

  // Source ports gathered by index
  logic     [     Sources-1:0] cmd_valid;
  logic     [     Sources-1:0] cmd_ready;
  addr_t                       cmd_addr       [Sources];
  logic     [            31:0] cmd_beats      [Sources];
  logic     [     Sources-1:0] data_valid;
  logic     [     Sources-1:0] data_ready;
  data_t                       data           [Sources];
  strb_t                       strb           [Sources];
  logic     [     Sources-1:0] done;
  logic     [     Sources-1:0] done_err;

  // Cutters and arbitration
  logic     [     Sources-1:0] flush;
  logic     [     Sources-1:0] burst_valid;
  page_t                       burst_page     [Sources];
  logic     [     Sources-1:0] burst_wrap;
  offset_t                     burst_offset   [Sources];
  logic     [        LenW-1:0] burst_len      [Sources];
  logic     [     Sources-1:0] burst_last;
  logic     [     Sources-1:0] committed;
  logic     [     Sources-1:0] may_issue;
  logic     [     Sources-1:0] eligible;
  logic     [     Sources-1:0] grant;
  source_e                     select;
  page_t                       next_page;
  logic     [OutstandingW-1:0] w_owed         [Sources];
  logic     [OutstandingW-1:0] owed_mask      [Sources];
  logic     [     Sources-1:0] built;

  // AW register and slot counts
  logic                        aw_valid;
  logic     [   BeatAddrW-1:0] aw_addr;
  logic     [        LenW-1:0] aw_len;
  source_e                     aw_source;
  logic                        aw_last;
  logic                        aw_load;
  logic                        aw_taken;
  logic                        aw_fresh;
  logic     [OutstandingW-1:0] reserved;
  logic     [OutstandingW-1:0] batch_reserved;

  // W order queue and beat builder
  logic     [      QueueW-1:0] w_head;
  logic     [      QueueW-1:0] w_tail;
  logic     [      QueueW-1:0] w_read_addr;
  logic     [OutstandingW-1:0] w_count;
  w_entry_t                    w_write_entry;
  w_entry_t                    w_stored;
  logic                        w_bypass;
  w_entry_t                    w_bypass_entry;
  w_entry_t                    w_front;
  logic     [        LenW-1:0] w_beat;
  logic                        w_fill;
  logic                        w_take;
  logic                        w_end;

  // W skid
  logic                        skid_ready;
  logic                        w_valid;
  w_beat_t                     w_out;
  logic                        w_sent;
  logic     [     Sources-1:0] w_pick;
  w_beat_t                     beat;

  // B queue and responses
  logic                        bready;
  logic     [      QueueW-1:0] b_head;
  logic     [      QueueW-1:0] b_tail;
  logic     [      QueueW-1:0] b_read_addr;
  b_entry_t                    b_write_entry;
  b_entry_t                    b_front;
  logic                        b_taken;
  logic                        b_error;
  logic     [     Sources-1:0] err_acc;

  // Source ports
  assign cmd_valid[SrcTrace]   = trace.cmd_valid;
  assign cmd_valid[SrcResult]  = res.cmd_valid;
  assign cmd_valid[SrcTable]   = table_src.cmd_valid;
  assign cmd_valid[SrcCpl]     = cpl.cmd_valid;
  assign cmd_addr[SrcTrace]    = trace.cmd_addr;
  assign cmd_addr[SrcResult]   = res.cmd_addr;
  assign cmd_addr[SrcTable]    = table_src.cmd_addr;
  assign cmd_addr[SrcCpl]      = cpl.cmd_addr;
  assign cmd_beats[SrcTrace]   = trace.cmd_beats;
  assign cmd_beats[SrcResult]  = res.cmd_beats;
  assign cmd_beats[SrcTable]   = table_src.cmd_beats;
  assign cmd_beats[SrcCpl]     = cpl.cmd_beats;
  assign data_valid[SrcTrace]  = trace.valid;
  assign data_valid[SrcResult] = res.valid;
  assign data_valid[SrcTable]  = table_src.valid;
  assign data_valid[SrcCpl]    = cpl.valid;
  assign data[SrcTrace]        = trace.data;
  assign data[SrcResult]       = res.data;
  assign data[SrcTable]        = table_src.data;
  assign data[SrcCpl]          = cpl.data;
  assign strb[SrcTrace]        = trace.strb;
  assign strb[SrcResult]       = res.strb;
  assign strb[SrcTable]        = table_src.strb;
  assign strb[SrcCpl]          = cpl.strb;

  assign trace.cmd_ready       = cmd_ready[SrcTrace];
  assign res.cmd_ready         = cmd_ready[SrcResult];
  assign table_src.cmd_ready   = cmd_ready[SrcTable];
  assign cpl.cmd_ready         = cmd_ready[SrcCpl];
  assign trace.ready           = data_ready[SrcTrace];
  assign res.ready             = data_ready[SrcResult];
  assign table_src.ready       = data_ready[SrcTable];
  assign cpl.ready             = data_ready[SrcCpl];
  assign trace.done            = done[SrcTrace];
  assign res.done              = done[SrcResult];
  assign table_src.done        = done[SrcTable];
  assign cpl.done              = done[SrcCpl];
  assign trace.err             = done_err[SrcTrace];
  assign res.err               = done_err[SrcResult];
  assign table_src.err         = done_err[SrcTable];
  assign cpl.err               = done_err[SrcCpl];

  // Batch stop drops every source but the completion
  assign flush                 = {1'b0, {(Sources - 1) {cfg.stop}}};

  // Result slots and the completion record are one beat and the table at
  // most 206, so their cutters keep only as many count bits as they need.
  // The bits above are never set by these sources, and the checker holds
  // them to it.
  function automatic int unsigned beats_width(input source_e source);
    case (source)
      SrcResult, SrcCpl: return 1;
      SrcTable:          return TableBeatsW;
      default:           return 32;
    endcase
  endfunction

  for (genvar s = 0; s < Sources; s++) begin : g_cut
    localparam int unsigned BeatsW = beats_width(source_e'(s));

    if (BeatsW < 32) begin : g_narrow
      logic [31:BeatsW] unused_beats;

      assign unused_beats = cmd_beats[s][31:BeatsW];
    end

    gw_wdma_cut #(
        .BeatsW(BeatsW)
    ) u_cut (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (flush[s]),
        .cmd_valid   (cmd_valid[s]),
        .cmd_ready   (cmd_ready[s]),
        .cmd_addr    (cmd_addr[s]),
        .cmd_beats   (cmd_beats[s][BeatsW-1:0]),
        .burst_valid (burst_valid[s]),
        .burst_grant (grant[s]),
        .burst_page  (burst_page[s]),
        .burst_wrap  (burst_wrap[s]),
        .burst_offset(burst_offset[s]),
        .burst_len   (burst_len[s]),
        .burst_last  (burst_last[s]),
        .next_page   (next_page)
    );
  end

  // Trace bursts go out ahead of their data. Any other source issues only
  // once the data of its command is on offer with nothing of its own ahead in
  // the W queue, because a burst whose data waits on the rows behind it
  // would block the W channel for good.
  logic trace_ahead;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      may_issue[s] = committed[s] || (w_owed[s] == '0 && data_valid[s]);
    end
    may_issue[SrcTrace] = trace_ahead;
  end

  // The table side of a logUp pass makes a beat only every four cycles, so
  // its bursts are raised once their beats are buffered. We keep the trace
  // at most four bursts ahead of W in that pass, so that a table burst never
  // waits behind hundreds of helper beats.
  if (LOGUP) begin : g_logup_limit
    localparam int unsigned TraceAhead = 4;

    assign trace_ahead = !cfg.logup || w_owed[SrcTrace] < OutstandingW'(TraceAhead);
  end else begin : g_no_logup_limit
    assign trace_ahead = 1'b1;
  end

  assign eligible = burst_valid & ~flush & may_issue;

  always_comb begin
    if (eligible[SrcResult]) begin
      select = SrcResult;
    end else if (eligible[SrcTable]) begin
      select = SrcTable;
    end else if (eligible[SrcTrace]) begin
      select = SrcTrace;
    end else begin
      select = SrcCpl;
    end
  end

  assign aw_taken = aw_valid && m_axi_awready;
  assign aw_load  = (!aw_valid || m_axi_awready) && eligible != '0
                 && reserved < OutstandingW'(MaxWriteOutstanding);
  assign grant = aw_load ? (Sources'(1) << select) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (flush[s] || (grant[s] && burst_last[s])) begin
          committed[s] <= 1'b0;
        end else if (burst_valid[s] && w_owed[s] == '0 && data_valid[s]) begin
          committed[s] <= 1'b1;
        end
      end
    end
  end

  // The one page incrementer serves every cutter. The granted cutter takes
  // the stepped page back for its next burst.
  assign next_page = burst_page[select] + page_t'(burst_wrap[select]);

  // AW register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_fresh <= 1'b0;
    end else begin
      aw_fresh <= aw_load;
      if (aw_load) begin
        aw_valid <= 1'b1;
      end else if (aw_taken) begin
        aw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_addr   <= {next_page, burst_offset[select]};
      aw_len    <= burst_len[select];
      aw_source <= select;
      aw_last   <= burst_last[select];
    end
  end

  // Slots are taken when the AW register loads and given back with the B,
  // so neither queue ever holds more than 32 bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved       <= '0;
      batch_reserved <= '0;
    end else begin
      reserved <= reserved + OutstandingW'(aw_load) - OutstandingW'(b_taken);
      batch_reserved <= batch_reserved + OutstandingW'(aw_load && select != SrcCpl)
                      - OutstandingW'(b_taken && b_front.source != SrcCpl);
    end
  end

  // Bursts per source whose beats are not all built yet. A one-beat source
  // is granted only with nothing owed, so it keeps the low bit alone.
  for (genvar s = 0; s < Sources; s++) begin : g_owed_mask
    assign owed_mask[s] = beats_width(source_e'(s)) == 1 ? OutstandingW'(1) : '1;
  end

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      built[s] = w_take && w_end && w_front.source == source_e'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Sources; s++) begin
        w_owed[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Sources; s++) begin
        w_owed[s] <= (w_owed[s] + OutstandingW'(grant[s]) - OutstandingW'(built[s])) & owed_mask[s];
      end
    end
  end

  // W order queue. Both queues take a burst in the cycle after it loads
  // into the AW register, from that register, so AWREADY never reaches a
  // macro pin. That cycle is at the latest the AW handshake. Only bursts
  // whose AW has been accepted count for W.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_head  <= '0;
      w_tail  <= '0;
      w_count <= '0;
    end else begin
      if (aw_fresh) begin
        w_tail <= w_tail + 1'b1;
      end
      if (w_take && w_end) begin
        w_head <= w_head + 1'b1;
      end
      w_count <= w_count + OutstandingW'(aw_taken) - OutstandingW'(w_take && w_end);
    end
  end

  // The head entry is read again every cycle. An entry written while it is
  // the one being read comes back undefined, so the written entry is kept
  // for that cycle and used in place of the read data.
  assign w_write_entry = '{source: aw_source, len: aw_len};
  assign w_read_addr   = w_head + QueueW'(w_take && w_end);

  gw_ram_1r1w #(
      .DEPTH(MaxWriteOutstanding),
      .WIDTH($bits(w_entry_t)),
      .FORCE_MACRO(1'b1)
  ) u_w_queue (
      .clk  (clk),
      .we   (aw_fresh),
      .waddr(w_tail),
      .wdata(w_write_entry),
      .re   (1'b1),
      .raddr(w_read_addr),
      .rdata(w_stored)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_bypass <= 1'b0;
    end else begin
      w_bypass <= aw_fresh && w_tail == w_read_addr;
    end
  end

  always_ff @(posedge clk) begin
    w_bypass_entry <= w_write_entry;
  end

  assign w_front = w_bypass ? w_bypass_entry : w_stored;

  // Beat builder. During batch stop a burst of the batch is finished with
  // WSTRB zero instead of waiting for data that will never come.
  assign w_fill  = flush[w_front.source];
  assign w_end   = w_beat == w_front.len;
  assign w_take  = w_count != '0 && skid_ready && (w_fill || data_valid[w_front.source]);

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      w_pick[s] = w_count != '0 && skid_ready && w_front.source == source_e'(s);
    end
  end

  assign data_ready = flush | w_pick;

  // Beat of the head burst's source. The source select is one-hot, so the
  // 256-bit multiplexer is a plain AND-OR, and it is not gated by the queue
  // count because w_take covers that.
  always_comb begin
    beat.data = '0;
    beat.strb = '0;
    for (int s = 0; s < Sources; s++) begin
      beat.data = beat.data | (w_front.source == source_e'(s) ? data[s] : '0);
      beat.strb = beat.strb | (w_front.source == source_e'(s) && !flush[s] ? strb[s] : '0);
    end
    beat.last = w_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_take) begin
      w_beat <= w_end ? '0 : w_beat + 1'b1;
    end
  end

  // W skid. Its output entry drives the pins and its ready is a flop, so
  // neither WREADY nor the queue read reaches a pin or a source ready. Batch
  // stop never flushes it, because a beat on the pins must stay until taken.
  gw_skid #(
      .Width($bits(w_beat_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_take),
      .in_ready (skid_ready),
      .in_data  (beat),
      .out_valid(w_valid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign w_sent = w_valid && m_axi_wready;

  // B queue. The head entry is read again every cycle. A read that meets the
  // write of the same entry returns undefined data, but the B of that burst
  // comes at least two cycles after the write (the write is no later than
  // AW, and the first W beat reaches the pins two cycles after AW at the
  // earliest), so the entry has been read back cleanly by then.
  assign b_write_entry = '{source: aw_source, last: aw_last, addr: aw_addr};
  assign b_read_addr = b_head + QueueW'(b_taken);

  gw_ram_1r1w #(
      .DEPTH(MaxWriteOutstanding),
      .WIDTH($bits(b_entry_t)),
      .FORCE_MACRO(1'b1)
  ) u_b_queue (
      .clk  (clk),
      .we   (aw_fresh),
      .waddr(b_tail),
      .wdata(b_write_entry),
      .re   (1'b1),
      .raddr(b_read_addr),
      .rdata(b_front)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_head <= '0;
      b_tail <= '0;
    end else begin
      if (aw_fresh) begin
        b_tail <= b_tail + 1'b1;
      end
      if (b_taken) begin
        b_head <= b_head + 1'b1;
      end
    end
  end

  // Responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      bready <= 1'b1;
    end
  end

  assign b_taken = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];

  // A command cut short by batch stop never gets the B of its last burst,
  // so its source's error is dropped once every B of the batch is back.
  // Otherwise it would show in the done of the next batch's first command.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_acc  <= '0;
      done     <= '0;
      done_err <= '0;
    end else begin
      done <= '0;
      if (b_taken) begin
        err_acc[b_front.source]  <= !b_front.last && (err_acc[b_front.source] || b_error);
        done[b_front.source]     <= b_front.last;
        done_err[b_front.source] <= err_acc[b_front.source] || b_error;
      end
      if (batch_reserved == '0) begin
        err_acc <= err_acc & ~flush;
      end
    end
  end

  // First error of the batch; the completion reports its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_err <= 1'b0;
    end else if (b_taken && b_error && !wr_err && b_front.source != SrcCpl) begin
      wr_err <= 1'b1;
    end else if (cfg.start) begin
      wr_err <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_taken && b_error && !wr_err && b_front.source != SrcCpl) begin
      wr_err_resp <= m_axi_bresp;
      wr_err_addr <= {b_front.addr, BeatShift'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_sent <= 1'b0;
    end else begin
      beat_sent <= w_sent;
    end
  end

  // Port outputs, every one a flop or a constant
  assign m_axi_awvalid = aw_valid;
  assign m_axi_awaddr = {aw_addr, BeatShift'(0)};
  assign m_axi_awlen = 8'(aw_len);
  assign m_axi_awsize = SizeBeat;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot = '0;
  assign m_axi_wvalid = w_valid;
  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;
  assign m_axi_bready = bready;

  assign idle = reserved == '0 && burst_valid == '0;
  assign empty = batch_reserved == '0 && !burst_valid[SrcTrace] && !burst_valid[SrcResult]
              && !burst_valid[SrcTable];

endmodule
