// The read master. Descriptor lines and message ranges are cut into bursts
// that take turns on AR, each issued only once its destination has room
// reserved in the 64-beat read buffer (8 beats for descriptors, 56 for
// messages), so a stalled consumer never blocks the other. R is always
// ready: a beat goes straight to its output stage when the stage can take it
// and nothing older of its destination is stored, and is written into the
// buffer otherwise. The output stages read the one-port buffer in the cycles
// without a write.
module gw_rdma
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst cfg,

           gw_rdreq_if.dst        desc_req,
           gw_rddata_if.src       desc_data,
    output logic            [1:0] desc_resp,
           gw_rdreq_if.dst        msg_req,
           gw_rddata_if.src       pad_data,

    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    output addr_t       m_axi_araddr,
    output logic  [7:0] m_axi_arlen,
    output logic  [2:0] m_axi_arsize,
    output logic  [1:0] m_axi_arburst,
    output logic  [3:0] m_axi_arcache,
    output logic  [2:0] m_axi_arprot,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready,
    input  data_t       m_axi_rdata,
    input  logic  [1:0] m_axi_rresp,
    input  logic        m_axi_rlast,

    output logic        rd_err,
    output logic  [1:0] rd_err_resp,
    output addr_t       rd_err_addr,

    output logic empty
);

  localparam int unsigned BufDepth = 64;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned DescSlots = MaxReadBurstBeats;
  localparam int unsigned MsgSlots = BufDepth - DescSlots;
  localparam int unsigned DescBeatsW = 4;
  localparam int unsigned MsgBeatsW = 28;
  localparam int unsigned BeatAddrW = AddrW - 5;
  localparam int unsigned OutstW = $clog2(MaxReadOutstanding) + 1;
  localparam int unsigned BurstPtrW = $clog2(MaxReadOutstanding);
  localparam logic [BufAddrW-1:0] MsgFirst = BufAddrW'(DescSlots);
  localparam logic [BufAddrW-1:0] MsgLast = BufAddrW'(BufDepth - 1);

  // Batch stop. Reads already issued still return and are dropped, even if
  // stop falls before the last of them.
  logic              clear;
  logic              flushing;
  logic              drop;
  logic [OutstW-1:0] outstanding;
  logic              ar_pending;

  assign clear = cfg.stop;
  assign drop  = cfg.stop || flushing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else begin
      flushing <= (cfg.stop || flushing) && (outstanding != '0 || ar_pending);
    end
  end

  // Request front ends
  logic                  desc_burst_valid;
  logic [ BeatAddrW-1:0] desc_burst_addr;
  logic [           3:0] desc_burst_beats;
  logic                  desc_take;
  logic                  desc_info_valid;
  logic [DescBeatsW-1:0] desc_info_beats;
  logic                  desc_info_pop;
  logic                  desc_idle;

  logic                  msg_burst_valid;
  logic [ BeatAddrW-1:0] msg_burst_addr;
  logic [           3:0] msg_burst_beats;
  logic                  msg_take;
  logic                  msg_info_valid;
  logic [           4:0] msg_info_offset;
  logic [ MsgBeatsW-1:0] msg_info_beats;
  logic [           5:0] msg_info_last_bytes;
  logic                  msg_info_tail;
  logic [ BeatAddrW-1:0] msg_info_start;
  logic                  msg_info_pop;
  logic                  msg_idle;

  gw_rdma_req #(
      .BeatsW   (DescBeatsW),
      .InfoDepth(2)
  ) u_desc_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (clear),
      .req_valid      (desc_req.valid),
      .req_ready      (desc_req.ready),
      .req_addr       (desc_req.addr),
      .req_len        (desc_req.len),
      .burst_valid    (desc_burst_valid),
      .burst_beat_addr(desc_burst_addr),
      .burst_beats    (desc_burst_beats),
      .burst_take     (desc_take),
      .info_valid     (desc_info_valid),
      .info_offset    (),
      .info_beats     (desc_info_beats),
      .info_last_bytes(),
      .info_tail      (),
      .info_start     (),
      .info_pop       (desc_info_pop),
      .idle           (desc_idle)
  );

  gw_rdma_req #(
      .BeatsW   (MsgBeatsW),
      .InfoDepth(2)
  ) u_msg_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (clear),
      .req_valid      (msg_req.valid),
      .req_ready      (msg_req.ready),
      .req_addr       (msg_req.addr),
      .req_len        (msg_req.len),
      .burst_valid    (msg_burst_valid),
      .burst_beat_addr(msg_burst_addr),
      .burst_beats    (msg_burst_beats),
      .burst_take     (msg_take),
      .info_valid     (msg_info_valid),
      .info_offset    (msg_info_offset),
      .info_beats     (msg_info_beats),
      .info_last_bytes(msg_info_last_bytes),
      .info_tail      (msg_info_tail),
      .info_start     (msg_info_start),
      .info_pop       (msg_info_pop),
      .idle           (msg_idle)
  );

  // Buffer reservations
  logic [3:0] desc_reserved;
  logic [5:0] msg_reserved;
  logic       desc_fits;
  logic       msg_fits;

  assign desc_fits = ({1'b0, desc_reserved} + 5'(desc_burst_beats)) <= 5'(DescSlots);
  assign msg_fits  = ({1'b0, msg_reserved} + 7'(msg_burst_beats)) <= 7'(MsgSlots);

  // AR arbitration, one burst at a time, turns alternate when both can go
  logic desc_turn;
  logic can_issue;
  logic desc_ok;
  logic msg_ok;

  assign can_issue = !drop && !ar_pending && (outstanding < OutstW'(MaxReadOutstanding));
  assign desc_ok   = desc_burst_valid && desc_fits;
  assign msg_ok    = msg_burst_valid && msg_fits;
  assign desc_take = can_issue && desc_ok && (desc_turn || !msg_ok);
  assign msg_take  = can_issue && msg_ok && !(desc_turn && desc_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_turn <= 1'b1;
    end else if (desc_take) begin
      desc_turn <= 1'b0;
    end else if (msg_take) begin
      desc_turn <= 1'b1;
    end
  end

  // AR register
  logic [BeatAddrW-1:0] ar_beat_addr;
  logic [          2:0] ar_len;
  logic                 issue;
  logic [BeatAddrW-1:0] issue_addr;
  logic [          3:0] issue_beats;

  assign issue       = desc_take || msg_take;
  assign issue_addr  = msg_take ? msg_burst_addr : desc_burst_addr;
  assign issue_beats = msg_take ? msg_burst_beats : desc_burst_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending <= 1'b0;
    end else if (issue) begin
      ar_pending <= 1'b1;
    end else if (m_axi_arready) begin
      ar_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_beat_addr <= issue_addr;
      ar_len       <= 3'(issue_beats - 4'd1);
    end
  end

  // Outputs are held low while in reset, since the reset is synchronous.
  assign m_axi_arvalid = ar_pending && rst_n;
  assign m_axi_araddr  = {ar_beat_addr, 5'b0};
  assign m_axi_arlen   = {5'b0, ar_len};
  assign m_axi_arsize  = 3'b101;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_rready  = rst_n;

  // Destination of each burst in flight, oldest first
  logic                 burst_dest[MaxReadOutstanding];
  logic [BurstPtrW-1:0] burst_wr;
  logic [BurstPtrW-1:0] burst_rd;
  logic                 r_fire;
  logic                 r_done;
  logic                 head_dest;

  assign head_dest = burst_dest[burst_rd];
  assign r_fire    = m_axi_rvalid && m_axi_rready;
  assign r_done    = r_fire && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_wr    <= '0;
      burst_rd    <= '0;
      outstanding <= '0;
    end else begin
      if (issue) begin
        burst_wr <= burst_wr + 1'b1;
      end
      if (r_done) begin
        burst_rd <= burst_rd + 1'b1;
      end
      outstanding <= outstanding + OutstW'(issue) - OutstW'(r_done);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      burst_dest[burst_wr] <= msg_take ? RdDestPad : RdDestDesc;
    end
  end

  // Buffer queues
  logic  [         2:0] desc_wr_ptr;
  logic  [         2:0] desc_rd_ptr;
  logic  [         3:0] desc_stored;
  logic  [BufAddrW-1:0] msg_wr_ptr;
  logic  [BufAddrW-1:0] msg_rd_ptr;
  logic  [         5:0] msg_stored;
  logic  [         1:0] resp_flags     [BufDepth];

  // Output stages
  logic                 desc_out_valid;
  logic                 align_take;
  logic                 align_idle;

  // Buffer port: an R beat that cannot go straight on is written, and the
  // output stages read in the other cycles. A read for the message stage is
  // only issued when the realigner is free to take the data next cycle.
  logic                 read_inflight;
  logic                 read_dest;
  logic  [         1:0] read_resp;
  logic                 r_keep;
  logic                 bypass_ok;
  logic                 bypass;
  logic                 desc_read;
  logic                 msg_read;
  logic                 buf_read;
  logic                 buf_write;
  logic  [BufAddrW-1:0] buf_addr;
  data_t                buf_rdata;

  always_comb begin
    bypass_ok = 1'b0;
    if (!read_inflight) begin
      if (head_dest == RdDestDesc) begin
        bypass_ok = (desc_stored == '0) && !desc_out_valid;
      end else begin
        bypass_ok = (msg_stored == '0) && align_take;
      end
    end
  end

  assign r_keep = r_fire && !drop;
  assign bypass = r_keep && bypass_ok;
  assign buf_write = r_keep && !bypass_ok;

  assign desc_read = !clear && !buf_write && desc_stored != '0 && !desc_out_valid
                     && !(read_inflight && read_dest == RdDestDesc);
  assign msg_read  = !clear && !buf_write && !desc_read && msg_stored != '0 && align_take
                     && !(read_inflight && read_dest == RdDestPad);
  assign buf_read = desc_read || msg_read;

  always_comb begin
    if (desc_read) begin
      buf_addr = {3'b000, desc_rd_ptr};
    end else if (msg_read) begin
      buf_addr = msg_rd_ptr;
    end else if (head_dest == RdDestDesc) begin
      buf_addr = {3'b000, desc_wr_ptr};
    end else begin
      buf_addr = msg_wr_ptr;
    end
  end

  gw_ram_sp #(
      .DEPTH(BufDepth),
      .WIDTH(DataW)
  ) u_buf (
      .clk  (clk),
      .ce   (buf_read || buf_write),
      .we   (buf_write),
      .addr (buf_addr),
      .wdata(m_axi_rdata),
      .rdata(buf_rdata)
  );

  always_ff @(posedge clk) begin
    if (buf_write) begin
      resp_flags[buf_addr] <= m_axi_rresp;
    end
    if (buf_read) begin
      read_resp <= resp_flags[buf_addr];
      read_dest <= desc_read ? RdDestDesc : RdDestPad;
    end
  end

  logic desc_write;
  logic msg_write;
  logic desc_bypass;
  logic msg_bypass;

  assign desc_write  = buf_write && head_dest == RdDestDesc;
  assign msg_write   = buf_write && head_dest == RdDestPad;
  assign desc_bypass = bypass && head_dest == RdDestDesc;
  assign msg_bypass  = bypass && head_dest == RdDestPad;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_inflight <= 1'b0;
      desc_wr_ptr   <= '0;
      desc_rd_ptr   <= '0;
      desc_stored   <= '0;
      msg_wr_ptr    <= MsgFirst;
      msg_rd_ptr    <= MsgFirst;
      msg_stored    <= '0;
      desc_reserved <= '0;
      msg_reserved  <= '0;
    end else begin
      read_inflight <= buf_read;
      if (desc_write) begin
        desc_wr_ptr <= desc_wr_ptr + 3'd1;
      end
      if (desc_read) begin
        desc_rd_ptr <= desc_rd_ptr + 3'd1;
      end
      if (msg_write) begin
        msg_wr_ptr <= (msg_wr_ptr == MsgLast) ? MsgFirst : msg_wr_ptr + 1'b1;
      end
      if (msg_read) begin
        msg_rd_ptr <= (msg_rd_ptr == MsgLast) ? MsgFirst : msg_rd_ptr + 1'b1;
      end
      desc_stored <= desc_stored + 4'(desc_write) - 4'(desc_read);
      msg_stored <= msg_stored + 6'(msg_write) - 6'(msg_read);

      // A slot is reserved from AR until the beat leaves the buffer
      desc_reserved <= desc_reserved + (desc_take ? desc_burst_beats : 4'd0)
                       - 4'(desc_read) - 4'(desc_bypass);
      msg_reserved  <= msg_reserved + (msg_take ? 6'(msg_burst_beats) : 6'd0)
                       - 6'(msg_read) - 6'(msg_bypass);
    end
  end

  // Fill path into the output stages, from the buffer or straight from R
  data_t       fill_data;
  logic  [1:0] fill_resp;
  logic        desc_fill;
  logic        msg_fill;

  assign fill_data = read_inflight ? buf_rdata : m_axi_rdata;
  assign fill_resp = read_inflight ? read_resp : m_axi_rresp;
  assign desc_fill = !clear && ((read_inflight && read_dest == RdDestDesc) || desc_bypass);
  assign msg_fill  = !clear && ((read_inflight && read_dest == RdDestPad) || msg_bypass);

  // Descriptor output, one descriptor per beat
  data_t                  desc_out_data;
  logic  [           1:0] desc_out_resp;
  logic                   desc_out_last;
  logic  [DescBeatsW-1:0] desc_beat;
  logic                   desc_fill_last;

  assign desc_fill_last = (desc_beat == desc_info_beats - 1'b1);
  assign desc_info_pop  = desc_fill && desc_fill_last;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      desc_out_valid <= 1'b0;
      desc_beat      <= '0;
    end else begin
      if (desc_fill) begin
        desc_out_valid <= 1'b1;
        desc_beat      <= desc_fill_last ? '0 : desc_beat + 1'b1;
      end else if (desc_data.ready) begin
        desc_out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_fill) begin
      desc_out_data <= fill_data;
      desc_out_resp <= fill_resp;
      desc_out_last <= desc_fill_last;
    end
  end

  assign desc_data.valid = desc_out_valid;
  assign desc_data.data  = desc_out_data;
  assign desc_data.bytes = 6'd32;
  assign desc_data.last  = desc_out_last;
  assign desc_data.err   = desc_out_resp[1];
  assign desc_resp       = desc_out_resp;

  // Message output
  gw_rdma_align #(
      .BeatsW(MsgBeatsW)
  ) u_align (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (clear),
      .beat_valid     (msg_fill),
      .beat_data      (fill_data),
      .beat_resp      (fill_resp),
      .take           (align_take),
      .info_valid     (msg_info_valid),
      .info_offset    (msg_info_offset),
      .info_beats     (msg_info_beats),
      .info_last_bytes(msg_info_last_bytes),
      .info_tail      (msg_info_tail),
      .info_start     (msg_info_start),
      .info_pop       (msg_info_pop),
      .out            (pad_data),
      .rd_err         (rd_err),
      .rd_err_resp    (rd_err_resp),
      .rd_err_addr    (rd_err_addr),
      .idle           (align_idle)
  );

  assign empty = desc_idle && msg_idle && !ar_pending && outstanding == '0 && desc_stored == '0
                 && msg_stored == '0 && !read_inflight && !desc_out_valid && align_idle;

endmodule
