// Assertions for gw_rdma
module gw_rdma_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stop,

    input logic        arvalid,
    input logic        arready,
    input addr_t       araddr,
    input logic  [7:0] arlen,
    input logic  [2:0] arsize,
    input logic  [1:0] arburst,
    input logic  [3:0] arcache,
    input logic  [2:0] arprot,
    input logic        rvalid,
    input logic        rready,
    input logic        rlast,

    input logic         desc_req_valid,
    input logic         desc_req_ready,
    input addr_t        desc_req_addr,
    input logic  [32:0] desc_req_len,
    input logic         msg_req_valid,
    input logic         msg_req_ready,
    input addr_t        msg_req_addr,
    input logic  [32:0] msg_req_len,

    input logic         desc_valid,
    input logic         desc_ready,
    input data_t        desc_data,
    input logic         desc_last,
    input logic         desc_err,
    input logic         msg_valid,
    input logic         msg_ready,
    input logic  [31:0] msg_data,
    input logic  [ 2:0] msg_bytes,
    input logic         msg_last,
    input logic         msg_err,

    input logic desc_write,
    input logic desc_arrived,
    input logic desc_rd_err,
    input logic rd_err,
    input logic rd_err_resp_err,

    input logic [3:0] outstanding,
    input logic [3:0] desc_reserved,
    input logic [5:0] msg_reserved,
    input logic [3:0] desc_stored,
    input logic [5:0] msg_stored,
    input logic       buf_read,
    input logic       buf_write,
    input logic       desc_read,
    input logic       msg_read,
    input logic [5:0] buf_addr,
    input logic [2:0] desc_rd_ptr,
    input logic [5:0] msg_rd_ptr,
    input logic       align_beat,
    input logic       align_idle,
    input logic       empty
);

  localparam int unsigned DescSlots = 8;
  localparam int unsigned MsgSlots = 56;

  // Reads in flight as seen on the bus, with their lengths
  logic [7:0] pending_len[MaxReadOutstanding];
  logic [2:0] pending_wr;
  logic [2:0] pending_rd;
  logic [3:0] pending;
  logic [7:0] r_beat;
  logic       ar_fire;
  logic       r_fire;

  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_wr <= '0;
      pending_rd <= '0;
      pending    <= '0;
      r_beat     <= '0;
    end else begin
      if (ar_fire) begin
        pending_len[pending_wr] <= arlen;
        pending_wr <= pending_wr + 3'd1;
      end
      if (r_fire) begin
        r_beat <= rlast ? 8'd0 : r_beat + 8'd1;
      end
      if (r_fire && rlast) begin
        pending_rd <= pending_rd + 3'd1;
      end
      pending <= pending + 4'(ar_fire) - 4'(r_fire && rlast);
    end
  end

  // Reset. The outputs are flops, low in every cycle after an edge in reset.
  logic was_reset;

  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !arvalid && !rready);

  // AR channel. A presented AR holds, batch stop included.
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      arsize
  ) && $stable(
      arburst
  ) && $stable(
      arcache
  ) && $stable(
      arprot
  ));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> araddr[4:0] == 5'd0 && arlen < 8'(MaxReadBurstBeats)
                && arsize == 3'b101 && arburst == 2'b01);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> ({1'b0, araddr[11:5]} + arlen) < 8'd128);
  a_ar_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !$past(arvalid) |-> !$past(stop));

  // Outstanding reads
  a_outstanding_bus :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 4'(MaxReadOutstanding));
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= 4'(MaxReadOutstanding) && outstanding >= pending);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> pending != 4'd0);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> rlast == (r_beat == pending_len[pending_rd]));

  // Buffer reservations
  a_desc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_reserved <= 4'(DescSlots) && desc_stored <= desc_reserved);
  a_msg_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_reserved <= 6'(MsgSlots) && msg_stored <= msg_reserved);
  a_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_read && buf_write));
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rready);

  // Read port: data is used only in the cycle after its own read, and only
  // for the beat at the head of its queue
  a_desc_beat :
  assert property (@(posedge clk) disable iff (!rst_n || stop) desc_valid |-> $past(
      desc_read
  ) && $past(
      buf_addr
  ) == {3'b111, desc_rd_ptr});
  a_msg_beat :
  assert property (@(posedge clk) disable iff (!rst_n || stop) align_beat |-> $past(
      msg_read
  ) && $past(
      buf_addr
  ) == msg_rd_ptr);
  a_desc_stored :
  assert property (@(posedge clk) disable iff (!rst_n || stop) desc_valid |-> desc_stored != 4'd0);
  a_msg_stored :
  assert property (@(posedge clk) disable iff (!rst_n || stop) align_beat |-> msg_stored != 6'd0);

  // A reader reads its head or, ahead of the handshake, the stored beat
  // behind it, never a slot that holds nothing
  logic [2:0] desc_ahead;
  logic [5:0] msg_ahead;

  assign desc_ahead = buf_addr[2:0] - desc_rd_ptr;
  assign msg_ahead = (buf_addr >= msg_rd_ptr) ? buf_addr - msg_rd_ptr
                   : buf_addr + 6'(MsgSlots) - msg_rd_ptr;

  a_desc_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    desc_read |-> desc_ahead <= 3'd1 && 4'(desc_ahead) < desc_stored);
  a_msg_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_read |-> msg_ahead <= 6'd1 && msg_ahead < msg_stored);

  // Requests in
  a_desc_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    desc_req_valid |-> desc_req_addr[4:0] == 5'd0 && desc_req_len[4:0] == 5'd0
                       && desc_req_len != '0 && desc_req_len <= 33'd256);
  a_msg_req_len :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_req_valid |-> msg_req_len != '0 && msg_req_len <= MaxMessageBytes);
  a_desc_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_addr
  ) && $stable(
      desc_req_len
  ));

  // A descriptor request is taken in the cycle after the AR of its last
  // burst, while it is still offered
  a_desc_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    desc_req_ready |-> desc_req_valid && $past(
      arvalid && arready
  ));
  a_msg_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_req_valid && !msg_req_ready |=> msg_req_valid && $stable(
      msg_req_addr
  ) && $stable(
      msg_req_len
  ));

  // Outputs. A descriptor beat can vanish without a handshake, but never
  // changes while it shows.
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop) desc_valid && $past(
      desc_valid && !desc_ready
  ) |-> $stable(
      desc_data
  ) && $stable(
      desc_last
  ) && $stable(
      desc_err
  ));
  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_valid && !msg_ready |=> msg_valid && $stable(
      msg_data
  ) && $stable(
      msg_bytes
  ) && $stable(
      msg_last
  ) && $stable(
      msg_err
  ));
  a_msg_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_valid |-> msg_bytes != 3'd0 && msg_bytes <= 3'd4 && (msg_last || msg_bytes == 3'd4));
  a_quiet_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stop && $past(
      stop
  ) |-> !desc_valid && !msg_valid);

  // Descriptor arrivals: one report per stored beat, from flops, a read error
  // with its response, and every beat taken reported before its handshake
  logic [3:0] desc_reported;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      desc_reported <= '0;
    end else begin
      desc_reported <= desc_reported + 4'(desc_arrived) - 4'(desc_valid && desc_ready);
    end
  end

  a_desc_arrived :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) desc_arrived == $past(
      desc_write
  ));
  a_desc_rd_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_rd_err |-> desc_arrived && rd_err_resp_err && !rd_err);
  a_desc_reported :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    desc_valid && desc_ready |-> desc_reported != 4'd0);
  a_desc_reported_max :
  assert property (@(posedge clk) disable iff (!rst_n) desc_reported <= 4'(DescSlots));

  // Empty
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    empty |-> pending == 4'd0 && !arvalid && !desc_valid && !msg_valid && align_idle);

  c_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == 4'(MaxReadOutstanding));
  c_msg_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) msg_reserved == 6'(MsgSlots));
  c_both_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) desc_stored != 4'd0 && msg_stored != 6'd0);
  // Reached by the unit testbench only. gw_cover asserts that gw_top never gets
  // here.
  c_msg_err :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid && msg_ready && msg_err);
  c_desc_lost :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      desc_valid && !desc_ready
  ) && !desc_valid);
  c_desc_ahead_missed :
  cover property (@(posedge clk) disable iff (!rst_n || stop) $past(
      desc_read && desc_ahead != 3'd0
  ) && !desc_valid);
  c_msg_ahead_missed :
  cover property (@(posedge clk) disable iff (!rst_n || stop) $past(
      msg_read && msg_ahead != 6'd0
  ) && !align_beat);
  c_msg_stalled_desc :
  cover property (@(posedge clk) disable iff (!rst_n)
    msg_valid && !msg_ready && desc_valid && desc_ready);

endmodule

bind gw_rdma gw_rdma_chk u_gw_rdma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stop           (cfg.stop),
    .arvalid        (m_axi_arvalid),
    .arready        (m_axi_arready),
    .araddr         (m_axi_araddr),
    .arlen          (m_axi_arlen),
    .arsize         (m_axi_arsize),
    .arburst        (m_axi_arburst),
    .arcache        (m_axi_arcache),
    .arprot         (m_axi_arprot),
    .rvalid         (m_axi_rvalid),
    .rready         (m_axi_rready),
    .rlast          (m_axi_rlast),
    .desc_req_valid (desc_req.valid),
    .desc_req_ready (desc_req.ready),
    .desc_req_addr  (desc_req.addr),
    .desc_req_len   (desc_req.len),
    .msg_req_valid  (msg_req.valid),
    .msg_req_ready  (msg_req.ready),
    .msg_req_addr   (msg_req.addr),
    .msg_req_len    (msg_req.len),
    .desc_valid     (desc_data.valid),
    .desc_ready     (desc_data.ready),
    .desc_data      (desc_data.data),
    .desc_last      (desc_data.last),
    .desc_err       (desc_data.err),
    .msg_valid      (msg.valid),
    .msg_ready      (msg.ready),
    .msg_data       (msg.data),
    .msg_bytes      (msg.bytes),
    .msg_last       (msg.last),
    .msg_err        (msg.err),
    .desc_write     (desc_write),
    .desc_arrived   (desc_arrived),
    .desc_rd_err    (desc_rd_err),
    .rd_err         (rd_err),
    .rd_err_resp_err(rd_err_resp[1]),
    .outstanding    (outstanding),
    .desc_reserved  (desc_reserved),
    .msg_reserved   (msg_reserved),
    .desc_stored    (desc_stored),
    .msg_stored     (msg_stored),
    .buf_read       (buf_read),
    .buf_write      (buf_write),
    .desc_read      (desc_read),
    .msg_read       (msg_read),
    .buf_addr       (buf_addr),
    .desc_rd_ptr    (desc_rd_ptr),
    .msg_rd_ptr     (msg_rd_ptr),
    .align_beat     (u_align.beat_valid),
    .align_idle     (align_idle),
    .empty          (empty)
);
