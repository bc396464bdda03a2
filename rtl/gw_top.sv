// Glasswort-SWE witness extractor, one instance
module gw_top
  import gw_pkg::*;
#(
  parameter int unsigned INSTANCE_ID = 0,
  parameter bit          KECCAK      = 1'b0,
  parameter bit          RIPEMD      = 1'b0,
  parameter bit          LOGUP       = 1'b0
) (
  input  logic clk,
  input  logic rst_n,

  // Register port
  input  logic                 s_axil_awvalid,
  output logic                 s_axil_awready,
  input  logic [AxilAddrW-1:0] s_axil_awaddr,
  input  logic [2:0]           s_axil_awprot,
  input  logic                 s_axil_wvalid,
  output logic                 s_axil_wready,
  input  logic [31:0]          s_axil_wdata,
  input  logic [3:0]           s_axil_wstrb,
  output logic                 s_axil_bvalid,
  input  logic                 s_axil_bready,
  output logic [1:0]           s_axil_bresp,
  input  logic                 s_axil_arvalid,
  output logic                 s_axil_arready,
  input  logic [AxilAddrW-1:0] s_axil_araddr,
  input  logic [2:0]           s_axil_arprot,
  output logic                 s_axil_rvalid,
  input  logic                 s_axil_rready,
  output logic [31:0]          s_axil_rdata,
  output logic [1:0]           s_axil_rresp,

  // Read master
  output logic         m_axi_arvalid,
  input  logic         m_axi_arready,
  output addr_t        m_axi_araddr,
  output logic [7:0]   m_axi_arlen,
  output logic [2:0]   m_axi_arsize,
  output logic [1:0]   m_axi_arburst,
  output logic [3:0]   m_axi_arcache,
  output logic [2:0]   m_axi_arprot,
  input  logic         m_axi_rvalid,
  output logic         m_axi_rready,
  input  data_t        m_axi_rdata,
  input  logic [1:0]   m_axi_rresp,
  input  logic         m_axi_rlast,

  // Write master
  output logic         m_axi_awvalid,
  input  logic         m_axi_awready,
  output addr_t        m_axi_awaddr,
  output logic [7:0]   m_axi_awlen,
  output logic [2:0]   m_axi_awsize,
  output logic [1:0]   m_axi_awburst,
  output logic [3:0]   m_axi_awcache,
  output logic [2:0]   m_axi_awprot,
  output logic         m_axi_wvalid,
  input  logic         m_axi_wready,
  output data_t        m_axi_wdata,
  output strb_t        m_axi_wstrb,
  output logic         m_axi_wlast,
  input  logic         m_axi_bvalid,
  output logic         m_axi_bready,
  input  logic [1:0]   m_axi_bresp,

  output logic irq
);

  localparam int unsigned NumUnits = 12;

  gw_ctl_if    ctl ();
  gw_cfg_if    cfg ();
  gw_rdreq_if  desc_req ();
  gw_rddata_if desc_data ();
  gw_rdreq_if  msg_req ();
  gw_msg_if    msg ();
  gw_job_if    job ();
  gw_blk_if    blk ();
  gw_blk_if    kec_blk ();
  gw_gop_if    gop ();
  gw_kdigest_if kec_digest ();
  gw_sched_if  sched ();
  gw_row_if    row ();
  gw_digest_if digest ();
  gw_cell_if   decomp_cells ();
  gw_cell_if   tile_cells ();
  gw_lkp_if    lkp ();
  gw_hlkp_if   hlkp ();
  gw_redc_if   redc ();
  gw_cnt_if    counts ();
  gw_wsrc_if   trace_src ();
  gw_wsrc_if   result_src ();
  gw_wsrc_if   table_src ();
  gw_wsrc_if   cpl_src ();
  gw_wsrc_if   wr_trace ();
  gw_wsrc_if   wr_table ();

  logic cnt_block;
  logic sha_block_done;
  logic kec_block_done;
  logic cnt_beat;
  logic clearing;
  logic trace_done;
  logic table_done;
  logic tile_trace_done;
  logic mult_table_done;
  logic wr_idle;
  logic wr_err;
  logic [1:0] wr_err_resp;
  addr_t wr_err_addr;
  logic rd_err;
  logic desc_arrived;
  logic desc_rd_err;
  logic [1:0] desc_resp;
  logic dring_head_write;
  ring_ptr_t dring_head_value;
  logic cring_reset;
  logic [1:0] rd_err_resp;
  addr_t rd_err_addr;

  logic rdma_empty;
  logic pad_empty;
  logic sched_empty;
  logic round_empty;
  logic result_empty;
  logic decomp_empty;
  logic mult_empty;
  logic tile_empty;
  logic fenc_empty;
  logic wdma_empty;
  logic keccak_empty;
  logic logup_empty;
  logic [NumUnits-1:0] unit_empty;

  assign unit_empty = {
    rdma_empty, pad_empty, sched_empty, round_empty, result_empty,
    decomp_empty, mult_empty, tile_empty, fenc_empty, wdma_empty, keccak_empty, logup_empty
  };

  assign cnt_block = sha_block_done || kec_block_done;

  // Control path
  gw_regs #(
    .INSTANCE_ID(INSTANCE_ID),
    .KECCAK     (KECCAK),
    .RIPEMD     (RIPEMD),
    .LOGUP      (LOGUP)
  ) u_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .ctl           (ctl),
    .cnt_block     (cnt_block),
    .cnt_beat      (cnt_beat),
    .clearing      (clearing),
    .dring_head_write(dring_head_write),
    .dring_head_value(dring_head_value),
    .cring_reset   (cring_reset),
    .irq           (irq)
  );

  gw_desc #(
    .INSTANCE_ID(INSTANCE_ID),
    .KECCAK     (KECCAK),
    .RIPEMD     (RIPEMD),
    .LOGUP      (LOGUP),
    .NumUnits   (NumUnits)
  ) u_desc (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctl        (ctl),
    .cfg        (cfg),
    .desc_req   (desc_req),
    .desc_data  (desc_data),
    .msg_req    (msg_req),
    .job        (job),
    .cpl        (cpl_src),
    .res_mon    (result_src),
    .unit_empty (unit_empty),
    .trace_done (trace_done),
    .table_done (table_done),
    .wr_idle    (wr_idle),
    .wr_err     (wr_err),
    .wr_err_resp(wr_err_resp),
    .wr_err_addr(wr_err_addr),
    .rd_err     (rd_err),
    .rd_err_resp(rd_err_resp),
    .rd_err_addr(rd_err_addr),
    .desc_arrived(desc_arrived),
    .desc_rd_err(desc_rd_err),
    .desc_resp  (desc_resp),
    .dring_head_write(dring_head_write),
    .dring_head_value(dring_head_value),
    .cring_reset(cring_reset)
  );

  // Front end
  gw_rdma u_rdma (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .desc_req     (desc_req),
    .desc_data    (desc_data),
    .desc_resp    (desc_resp),
    .msg_req      (msg_req),
    .msg          (msg),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .rd_err       (rd_err),
    .rd_err_resp  (rd_err_resp),
    .rd_err_addr  (rd_err_addr),
    .desc_arrived (desc_arrived),
    .desc_rd_err  (desc_rd_err),
    .empty        (rdma_empty)
  );

  gw_pad #(
    .KECCAK(KECCAK),
    .RIPEMD(RIPEMD)
  ) u_pad (
    .clk     (clk),
    .rst_n   (rst_n),
    .cfg     (cfg),
    .job     (job),
    .msg     (msg),
    .blk     (blk),
    .kec     (kec_blk),
    .empty   (pad_empty)
  );

  // Hash core
  gw_sched #(
    .RIPEMD(RIPEMD)
  ) u_sched (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .blk  (blk),
    .sched(sched),
    .empty(sched_empty)
  );

  gw_round #(
    .RIPEMD(RIPEMD)
  ) u_round (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .sched     (sched),
    .row       (row),
    .digest    (digest),
    .block_done(sha_block_done),
    .empty     (round_empty)
  );

  // Keccak core, or its interfaces tied off so that nothing of the path is
  // built
  if (KECCAK) begin : g_keccak
    gw_keccak u_keccak (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .blk       (kec_blk),
      .gop       (gop),
      .digest    (kec_digest),
      .block_done(kec_block_done),
      .empty     (keccak_empty)
    );
  end else begin : g_no_keccak
    assign kec_blk.ready = 1'b0;

    assign gop.valid = 1'b0;
    assign gop.kind  = GopZero;
    assign gop.shift = '0;
    assign gop.p     = '0;
    assign gop.q     = '0;
    assign gop.last  = 1'b0;

    assign kec_digest.valid = 1'b0;
    assign kec_digest.lane  = '0;
    assign kec_digest.data  = '0;
    assign kec_digest.last  = 1'b0;

    assign kec_block_done = 1'b0;
    assign keccak_empty   = 1'b1;
  end

  gw_result #(
    .KECCAK(KECCAK),
    .RIPEMD(RIPEMD)
  ) u_result (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .sha  (digest),
    .kec  (kec_digest),
    .res  (result_src),
    .empty(result_empty)
  );

  gw_decomp #(
    .KECCAK(KECCAK),
    .RIPEMD(RIPEMD),
    .LOGUP (LOGUP)
  ) u_decomp (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .row  (row),
    .gop  (gop),
    .cells(decomp_cells),
    .lkp  (lkp),
    .hlkp (hlkp),
    .empty(decomp_empty)
  );

  // Back end
  gw_mult #(
    .LANE_DEPTH(KECCAK ? 4 : 0),
    .LOGUP     (LOGUP)
  ) u_mult (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .lkp       (lkp),
    .redc      (redc),
    .table_src (table_src),
    .cnt       (counts),
    .table_done(mult_table_done),
    .clearing  (clearing),
    .empty     (mult_empty)
  );

  gw_tile u_tile (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .rows_in   (decomp_cells),
    .cells_out (tile_cells),
    .cmd       (trace_src),
    .trace_done(tile_trace_done),
    .empty     (tile_empty)
  );

  gw_fenc u_fenc (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .cells(tile_cells),
    .beat (trace_src),
    .redc (redc),
    .empty(fenc_empty)
  );

  // logUp path. In a logUp pass gw_logup takes the writer's trace and table
  // ports and reports their ends, and otherwise gw_tile with gw_fenc and
  // gw_mult do. A build without the path passes those straight through.
  if (LOGUP) begin : g_logup
    gw_wsrc_if logup_trace ();
    gw_wsrc_if logup_table ();
    logic      logup_trace_done;
    logic      logup_table_done;

    gw_logup u_logup (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .hlkp      (hlkp),
      .cnt       (counts),
      .trace     (logup_trace),
      .table_src (logup_table),
      .trace_done(logup_trace_done),
      .table_done(logup_table_done),
      .empty     (logup_empty)
    );

    assign wr_trace.cmd_valid    = cfg.logup ? logup_trace.cmd_valid : trace_src.cmd_valid;
    assign wr_trace.cmd_addr     = cfg.logup ? logup_trace.cmd_addr : trace_src.cmd_addr;
    assign wr_trace.cmd_beats    = cfg.logup ? logup_trace.cmd_beats : trace_src.cmd_beats;
    assign wr_trace.valid        = cfg.logup ? logup_trace.valid : trace_src.valid;
    assign wr_trace.data         = cfg.logup ? logup_trace.data : trace_src.data;
    assign wr_trace.strb         = cfg.logup ? logup_trace.strb : trace_src.strb;
    assign trace_src.cmd_ready   = !cfg.logup && wr_trace.cmd_ready;
    assign trace_src.ready       = !cfg.logup && wr_trace.ready;
    assign trace_src.done        = !cfg.logup && wr_trace.done;
    assign trace_src.err         = wr_trace.err;
    assign logup_trace.cmd_ready = cfg.logup && wr_trace.cmd_ready;
    assign logup_trace.ready     = cfg.logup && wr_trace.ready;
    assign logup_trace.done      = cfg.logup && wr_trace.done;
    assign logup_trace.err       = wr_trace.err;

    assign wr_table.cmd_valid    = cfg.logup ? logup_table.cmd_valid : table_src.cmd_valid;
    assign wr_table.cmd_addr     = cfg.logup ? logup_table.cmd_addr : table_src.cmd_addr;
    assign wr_table.cmd_beats    = cfg.logup ? logup_table.cmd_beats : table_src.cmd_beats;
    assign wr_table.valid        = cfg.logup ? logup_table.valid : table_src.valid;
    assign wr_table.data         = cfg.logup ? logup_table.data : table_src.data;
    assign wr_table.strb         = cfg.logup ? logup_table.strb : table_src.strb;
    assign table_src.cmd_ready   = !cfg.logup && wr_table.cmd_ready;
    assign table_src.ready       = !cfg.logup && wr_table.ready;
    assign table_src.done        = !cfg.logup && wr_table.done;
    assign table_src.err         = wr_table.err;
    assign logup_table.cmd_ready = cfg.logup && wr_table.cmd_ready;
    assign logup_table.ready     = cfg.logup && wr_table.ready;
    assign logup_table.done      = cfg.logup && wr_table.done;
    assign logup_table.err       = wr_table.err;

    assign trace_done = cfg.logup ? logup_trace_done : tile_trace_done;
    assign table_done = cfg.logup ? logup_table_done : mult_table_done;
  end else begin : g_no_logup
    assign hlkp.ready   = 1'b0;
    assign counts.ready = 1'b0;
    assign logup_empty  = 1'b1;

    assign wr_trace.cmd_valid  = trace_src.cmd_valid;
    assign wr_trace.cmd_addr   = trace_src.cmd_addr;
    assign wr_trace.cmd_beats  = trace_src.cmd_beats;
    assign wr_trace.valid      = trace_src.valid;
    assign wr_trace.data       = trace_src.data;
    assign wr_trace.strb       = trace_src.strb;
    assign trace_src.cmd_ready = wr_trace.cmd_ready;
    assign trace_src.ready     = wr_trace.ready;
    assign trace_src.done      = wr_trace.done;
    assign trace_src.err       = wr_trace.err;

    assign wr_table.cmd_valid  = table_src.cmd_valid;
    assign wr_table.cmd_addr   = table_src.cmd_addr;
    assign wr_table.cmd_beats  = table_src.cmd_beats;
    assign wr_table.valid      = table_src.valid;
    assign wr_table.data       = table_src.data;
    assign wr_table.strb       = table_src.strb;
    assign table_src.cmd_ready = wr_table.cmd_ready;
    assign table_src.ready     = wr_table.ready;
    assign table_src.done      = wr_table.done;
    assign table_src.err       = wr_table.err;

    assign trace_done = tile_trace_done;
    assign table_done = mult_table_done;
  end

  gw_wdma #(
    .LOGUP(LOGUP)
  ) u_wdma (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .trace        (wr_trace),
    .res          (result_src),
    .table_src    (wr_table),
    .cpl          (cpl_src),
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
    .m_axi_bresp  (m_axi_bresp),
    .idle         (wr_idle),
    .wr_err       (wr_err),
    .wr_err_resp  (wr_err_resp),
    .wr_err_addr  (wr_err_addr),
    .beat_sent    (cnt_beat),
    .empty        (wdma_empty)
  );

endmodule
