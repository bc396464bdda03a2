// The read master. Descriptor lines and message ranges are cut into bursts
// that take turns on AR, each issued only once its destination has room
// reserved in the 64-beat read buffer (8 beats for descriptors, 56 for
// messages). Every R beat is written into the buffer, and the descriptor
// output and the message realigner read it back in the cycles without a
// write. The buffer's read data is valid only in the cycle after a read, so
// each reader repeats its read for as long as it needs the beat, and the two
// take turns when both do. Reads are chosen from our own flops only, so a
// reader that may finish its beat reads the next one ahead and reads its
// head again if it did not. Read errors are reported from flops as their R
// beats arrive, those of descriptor beats too, so none waits behind the beats
// queued ahead of it.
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
           gw_msg_if.src          msg,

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
    output logic        desc_arrived,
    output logic        desc_rd_err,

    output logic empty
);

  localparam int unsigned BufDepth = 64;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned DescSlots = MaxReadBurstBeats;
  localparam int unsigned MsgSlots = BufDepth - DescSlots;
  localparam int unsigned DescPtrW = $clog2(DescSlots);
  localparam int unsigned MsgBeatsW = 28;
  localparam int unsigned MsgBurstBeats = MsgSlots / MaxReadOutstanding;
  localparam int unsigned BeatAddrW = AddrW - 5;
  localparam int unsigned PageBeatW = 7;
  localparam int unsigned LenW = 3;
  localparam int unsigned OutstW = $clog2(MaxReadOutstanding) + 1;
  localparam int unsigned BurstPtrW = $clog2(MaxReadOutstanding);
  localparam logic [BufAddrW-1:0] MsgLast = BufAddrW'(MsgSlots - 1);
  localparam logic [BufAddrW-DescPtrW-1:0] DescBase = '1;

  // Batch stop. Reads already issued still return and are dropped, even if
  // stop falls before the last of them.
  logic                  clear;
  logic                  flushing;
  logic                  drop;
  logic     [OutstW-1:0] outstanding;
  logic                  ar_pending;
  rd_dest_e              ar_dest;

  assign clear = cfg.stop;
  assign drop  = cfg.stop || flushing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else begin
      flushing <= (cfg.stop || flushing) && (outstanding != '0 || ar_pending);
    end
  end

  logic ar_fire;
  logic desc_ar_wait;
  logic desc_ar_done;
  logic msg_ar_done;

  assign ar_fire      = ar_pending && m_axi_arready;
  assign desc_ar_wait = ar_pending && ar_dest == RdDestDesc;
  assign desc_ar_done = ar_fire && ar_dest == RdDestDesc;
  assign msg_ar_done  = ar_fire && ar_dest == RdDestPad;

  // Descriptor bursts. A line is at most 8 beats, so it splits at most once
  // at a page end, and gw_desc holds the request until its last burst has
  // been accepted on AR.
  logic [BeatAddrW-1:0] desc_first_beat;
  logic [     LenW-1:0] desc_total;
  logic [PageBeatW-1:0] desc_to_page;
  logic                 desc_split;
  logic                 desc_second;
  logic [BeatAddrW-1:0] desc_burst_addr;
  logic [     LenW-1:0] desc_burst_len;
  logic [          3:0] desc_burst_beats;
  logic                 desc_last_burst;

  assign desc_first_beat = desc_req.addr[AddrW-1:5];
  assign desc_total = LenW'(desc_req.len[8:5] - 4'd1);
  assign desc_to_page = ~desc_first_beat[PageBeatW-1:0];
  assign desc_split = desc_to_page[PageBeatW-1:LenW] == '0 && desc_to_page[LenW-1:0] < desc_total;
  assign desc_burst_len   = desc_second ? desc_total - desc_to_page[LenW-1:0] - 1'b1
                          : desc_split ? desc_to_page[LenW-1:0] : desc_total;
  assign desc_burst_beats = {1'b0, desc_burst_len} + 4'd1;
  assign desc_last_burst = desc_second || !desc_split;

  always_comb begin
    desc_burst_addr = desc_first_beat;
    if (desc_second) begin
      desc_burst_addr = {desc_first_beat[BeatAddrW-1:PageBeatW] + 1'b1, PageBeatW'(0)};
    end
  end

  // A request is taken in the cycle after its last burst is accepted on AR,
  // so neither ARREADY nor the request's own range reaches the ready. It
  // issues nothing more in that cycle. During stop a request is dropped at
  // once, unless ARADDR still shows it.
  logic desc_sent;

  assign desc_req.ready = desc_sent || (clear && !desc_ar_wait);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_sent <= 1'b0;
    end else begin
      desc_sent <= desc_ar_done && (desc_last_burst || clear);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_second <= 1'b0;
    end else if (desc_ar_done) begin
      desc_second <= !desc_second && desc_split && !clear;
    end else if (clear && !desc_ar_wait) begin
      desc_second <= 1'b0;
    end
  end

  // Beat count of each descriptor request taken, for the last flag. The
  // beats of a request still being split are not shown before it is taken.
  localparam int unsigned DescInfoDepth = 2;

  logic [LenW-1:0] desc_info       [DescInfoDepth];
  logic            desc_info_wr;
  logic            desc_info_rd;
  logic [     1:0] desc_info_count;
  logic            desc_info_full;
  logic            desc_info_push;
  logic            desc_info_pop;
  logic [LenW-1:0] desc_beat;
  logic            desc_out_last;

  assign desc_info_full = desc_info_count == 2'(DescInfoDepth);

  // Message requests. The realigner holds the shape of a request and the
  // burst cutter its range. The next request is taken once every beat of
  // the open one is stored, so the R side follows the beat address of one
  // request at a time for its read errors.
  logic        align_open;
  logic        align_waiting;
  logic        msg_arrived;
  logic        msg_idle;
  logic        msg_load;
  logic [ 5:0] offset_m1;
  logic [32:0] msg_end;

  assign offset_m1 = {1'b0, msg_req.addr[4:0]} - 6'd1;
  assign msg_end = msg_req.len + {{27{offset_m1[5]}}, offset_m1};
  assign msg_req.ready = clear || (!drop && (!align_open || (!align_waiting && msg_arrived)));
  assign msg_load = msg_req.valid && msg_req.ready && !clear;

  logic [BeatAddrW-1:0] msg_burst_addr;
  logic [     LenW-1:0] msg_burst_len;
  logic [          3:0] msg_burst_beats;
  logic                 msg_burst_valid;

  // Message beats leave the buffer only between R beats, so a stream of R
  // beats frees no slot. Bursts of 7 let the 56 message slots hold 8 reads.
  gw_rdma_req #(
      .BeatsW  (MsgBeatsW),
      .MaxBeats(MsgBurstBeats)
  ) u_msg_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (clear),
      .load           (msg_load),
      .load_beat      (msg_req.addr[AddrW-1:5]),
      .load_beats_m1  (msg_end[32:5]),
      .idle           (msg_idle),
      .burst_valid    (msg_burst_valid),
      .burst_beat_addr(msg_burst_addr),
      .burst_len      (msg_burst_len),
      .burst_beats    (msg_burst_beats),
      .burst_take     (msg_ar_done)
  );

  // Buffer reservations
  logic [3:0] desc_reserved;
  logic [5:0] msg_reserved;
  logic       desc_fits;
  logic       msg_fits;

  assign desc_fits = ({1'b0, desc_reserved} + 5'(desc_burst_beats)) <= 5'(DescSlots);
  assign msg_fits  = ({1'b0, msg_reserved} + 7'(msg_burst_beats)) <= 7'(MsgSlots);

  // AR arbitration, one burst at a time, turns alternate when both can go.
  // The granted burst is registered for AR, so the descriptor address adder
  // and the page step behind it never reach the port.
  logic desc_turn;
  logic can_issue;
  logic desc_ok;
  logic msg_ok;
  logic desc_take;
  logic msg_take;
  logic issue;

  assign can_issue = !drop && !ar_pending && (outstanding < OutstW'(MaxReadOutstanding));
  assign desc_ok   = desc_req.valid && !desc_sent && desc_fits && (desc_second || !desc_info_full);
  assign msg_ok    = msg_burst_valid && msg_fits;
  assign desc_take = can_issue && desc_ok && (desc_turn || !msg_ok);
  assign msg_take  = can_issue && msg_ok && !(desc_turn && desc_ok);
  assign issue     = desc_take || msg_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_turn <= 1'b1;
    end else if (desc_take) begin
      desc_turn <= 1'b0;
    end else if (msg_take) begin
      desc_turn <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending <= 1'b0;
    end else if (issue) begin
      ar_pending <= 1'b1;
    end else if (m_axi_arready) begin
      ar_pending <= 1'b0;
    end
  end

  logic [BeatAddrW-1:0] ar_beat_addr;
  logic [     LenW-1:0] ar_len;

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_dest      <= msg_take ? RdDestPad : RdDestDesc;
      ar_beat_addr <= msg_take ? msg_burst_addr : desc_burst_addr;
      ar_len       <= msg_take ? msg_burst_len : desc_burst_len;
    end
  end

  // R is always taken, from the second cycle after reset on
  logic rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
    end else begin
      rready <= 1'b1;
    end
  end

  // Port outputs, every one a flop or a constant
  assign m_axi_arvalid = ar_pending;
  assign m_axi_araddr  = {ar_beat_addr, 5'b0};
  assign m_axi_arlen   = {5'b0, ar_len};
  assign m_axi_arsize  = 3'b101;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_rready  = rready;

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
  logic     [DescPtrW-1:0] desc_wr_ptr;
  logic     [DescPtrW-1:0] desc_rd_ptr;
  logic     [BufAddrW-1:0] msg_wr_ptr;
  logic     [BufAddrW-1:0] msg_rd_ptr;
  logic     [         3:0] desc_stored;
  logic     [         5:0] msg_stored;
  logic     [         1:0] desc_flags  [DescSlots];
  logic                    msg_flags   [ MsgSlots];

  // Buffer port. R writes win, and the readers share the other cycles. The
  // read data belongs to the reader that read in the last cycle, and any
  // other access, a write included, takes it away. port_valid says that the
  // beat read is still the head of its reader's queue.
  logic                    port_valid;
  rd_dest_e                port_dest;
  logic     [         1:0] read_resp;
  logic                    read_err;
  logic                    buf_write;
  logic                    desc_write;
  logic                    msg_write;
  logic                    desc_fire;
  logic                    msg_pop;
  logic                    align_want;
  logic                    align_ends;
  logic                    desc_shown;
  logic                    msg_shown;
  logic                    desc_ahead;
  logic                    msg_ahead;
  logic                    desc_want;
  logic                    msg_want;
  logic                    read_turn;
  logic                    desc_read;
  logic                    msg_read;
  logic                    buf_read;
  logic     [DescPtrW-1:0] desc_head;
  logic     [BufAddrW-1:0] msg_head;
  logic     [BufAddrW-1:0] msg_next;
  logic     [BufAddrW-1:0] buf_addr;
  data_t                   buf_rdata;

  assign buf_write = r_fire && !drop;
  assign desc_write = buf_write && head_dest == RdDestDesc;
  assign msg_write = buf_write && head_dest == RdDestPad;

  // Read address. While a reader's head is on the port and may be done with
  // this cycle, it reads the beat behind it, and a head that stays is read
  // again in the next turn. A beat of the next descriptor request is read
  // only once that request has been taken.
  assign desc_shown = port_valid && port_dest == RdDestDesc;
  assign msg_shown = port_valid && port_dest == RdDestPad;
  assign desc_ahead = desc_shown && desc_stored > 4'd1
                      && (!desc_out_last || desc_info_count > 2'd1);
  assign msg_ahead = msg_shown && align_ends && msg_stored > 6'd1;
  assign desc_head = desc_rd_ptr + DescPtrW'(desc_ahead);
  assign msg_next = (msg_rd_ptr == MsgLast) ? '0 : msg_rd_ptr + 1'b1;
  assign msg_head = msg_ahead ? msg_next : msg_rd_ptr;

  // Port turns
  assign desc_want = !clear && desc_stored != '0 && desc_info_count != '0;
  assign msg_want = !clear && msg_stored != '0 && align_want;
  assign desc_read = !buf_write && desc_want && (!msg_want || read_turn);
  assign msg_read = !buf_write && msg_want && !desc_read;
  assign buf_read = desc_read || msg_read;

  always_comb begin
    if (buf_write) begin
      buf_addr = (head_dest == RdDestDesc) ? {DescBase, desc_wr_ptr} : msg_wr_ptr;
    end else if (desc_read) begin
      buf_addr = {DescBase, desc_head};
    end else begin
      buf_addr = msg_head;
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

  // Responses of the stored beats. A message beat only needs its error
  // flag, since its read error is reported as it arrives.
  always_ff @(posedge clk) begin
    if (desc_write) begin
      desc_flags[desc_wr_ptr] <= m_axi_rresp;
    end
    if (msg_write) begin
      msg_flags[msg_wr_ptr] <= m_axi_rresp[1];
    end
    if (desc_read) begin
      read_resp <= desc_flags[desc_head];
    end
    if (msg_read) begin
      read_err <= msg_flags[msg_head];
    end
    if (buf_read) begin
      port_dest <= desc_read ? RdDestDesc : RdDestPad;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_turn <= 1'b1;
    end else if (desc_read && msg_want) begin
      read_turn <= 1'b0;
    end else if (msg_read && desc_want) begin
      read_turn <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      port_valid    <= 1'b0;
      desc_wr_ptr   <= '0;
      desc_rd_ptr   <= '0;
      desc_stored   <= '0;
      msg_wr_ptr    <= '0;
      msg_rd_ptr    <= '0;
      msg_stored    <= '0;
      desc_reserved <= '0;
      msg_reserved  <= '0;
    end else begin
      port_valid <= (desc_read && desc_ahead == desc_fire) || (msg_read && msg_ahead == msg_pop);
      if (desc_write) begin
        desc_wr_ptr <= desc_wr_ptr + 1'b1;
      end
      desc_rd_ptr <= desc_rd_ptr + DescPtrW'(desc_fire);
      if (msg_write) begin
        msg_wr_ptr <= (msg_wr_ptr == MsgLast) ? '0 : msg_wr_ptr + 1'b1;
      end
      if (msg_pop) begin
        msg_rd_ptr <= msg_next;
      end
      desc_stored <= desc_stored + 4'(desc_write) - 4'(desc_fire);
      msg_stored <= msg_stored + 6'(msg_write) - 6'(msg_pop);

      // A slot is reserved from AR until the beat leaves the buffer
      desc_reserved <= desc_reserved + (desc_take ? desc_burst_beats : 4'd0) - 4'(desc_fire);
      msg_reserved <= msg_reserved + (msg_take ? 6'(msg_burst_beats) : 6'd0) - 6'(msg_pop);
    end
  end

  // Descriptor output, straight from the read port
  assign desc_fire       = desc_data.valid && desc_data.ready && !clear;
  assign desc_out_last   = desc_beat == desc_info[desc_info_rd];
  assign desc_info_push  = desc_ar_done && desc_last_burst && !clear;
  assign desc_info_pop   = desc_fire && desc_out_last;

  assign desc_data.valid = desc_shown;
  assign desc_data.data  = buf_rdata;
  assign desc_data.bytes = 6'd32;
  assign desc_data.last  = desc_out_last;
  assign desc_data.err   = read_resp[1];
  assign desc_resp       = read_resp;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      desc_info_wr    <= 1'b0;
      desc_info_rd    <= 1'b0;
      desc_info_count <= '0;
      desc_beat       <= '0;
    end else begin
      if (desc_info_push) begin
        desc_info_wr <= !desc_info_wr;
      end
      if (desc_info_pop) begin
        desc_info_rd <= !desc_info_rd;
      end
      desc_info_count <= desc_info_count + 2'(desc_info_push) - 2'(desc_info_pop);
      if (desc_fire) begin
        desc_beat <= desc_out_last ? '0 : desc_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_info_push) begin
      desc_info[desc_info_wr] <= desc_total;
    end
  end

  // Message output
  logic align_idle;

  assign msg_arrived = msg_idle && msg_reserved == msg_stored;

  gw_rdma_align u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .load       (msg_load),
      .load_offset(msg_req.addr[4:0]),
      .load_end   (msg_end[4:0]),
      .load_left  (msg_stored - 6'(msg_pop)),
      .open       (align_open),
      .waiting    (align_waiting),
      .beat_valid (msg_shown),
      .beat_data  (buf_rdata),
      .beat_err   (read_err),
      .last_alone (msg_idle && msg_reserved == 6'd1),
      .beat_done  (msg_pop),
      .beat_ends  (align_ends),
      .want_beat  (align_want),
      .out        (msg),
      .idle       (align_idle)
  );

  // Read errors of message beats, reported as they arrive. The beat address
  // follows the written beats, and the response and address are only valid
  // while rd_err is high (the response also while desc_rd_err is). RVALID
  // only sets the step flop, and the address takes the step a cycle later,
  // in the cycle rd_err reports the beat, so no carry chain hangs off the
  // input port.
  logic [BeatAddrW-1:0] r_beat_addr;
  logic [BeatAddrW-1:0] r_beat_now;
  logic                 r_step;
  logic                 r_fresh;

  assign r_beat_now = r_beat_addr + BeatAddrW'(r_step);

  always_ff @(posedge clk) begin
    if (msg_load) begin
      r_beat_addr <= msg_req.addr[AddrW-1:5];
    end else begin
      r_beat_addr <= r_beat_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_step  <= 1'b0;
      r_fresh <= 1'b0;
      rd_err  <= 1'b0;
    end else begin
      r_step <= msg_write && !r_fresh;
      if (msg_load) begin
        r_fresh <= 1'b1;
      end else if (msg_write) begin
        r_fresh <= 1'b0;
      end
      rd_err <= msg_write && m_axi_rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    rd_err_resp <= m_axi_rresp;
  end

  // Descriptor beats as they are stored. gw_desc counts them to place a
  // descriptor's read error, which it acts on from here and not when it
  // takes the beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_arrived <= 1'b0;
      desc_rd_err  <= 1'b0;
    end else begin
      desc_arrived <= desc_write;
      desc_rd_err  <= desc_write && m_axi_rresp[1];
    end
  end

  assign rd_err_addr = {r_beat_now, 5'b0};

  assign empty = msg_idle && !desc_second && desc_info_count == '0 && !ar_pending
                 && outstanding == '0 && desc_stored == '0 && msg_stored == '0 && align_idle;

endmodule
