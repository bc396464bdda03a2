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

    input logic        desc_valid,
    input logic        desc_ready,
    input data_t       desc_data,
    input logic        desc_last,
    input logic        desc_err,
    input logic        desc_info_valid,
    input logic        desc_fill,
    input logic        pad_valid,
    input logic        pad_ready,
    input data_t       pad_data,
    input logic  [5:0] pad_bytes,
    input logic        pad_last,
    input logic        pad_err,

    input logic [3:0] outstanding,
    input logic [3:0] desc_reserved,
    input logic [5:0] msg_reserved,
    input logic [3:0] desc_stored,
    input logic [5:0] msg_stored,
    input logic       buf_read,
    input logic       buf_write,
    input logic       msg_fill,
    input logic       align_take,
    input logic       align_high,
    input logic       high_entry_part,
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

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !rready);

  // AR channel
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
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
  assert property (@(posedge clk) disable iff (!rst_n) rready);

  // Realigner: every beat offered is taken, and a high step finishes a beat
  // that the previous low step started
  a_align_take :
  assert property (@(posedge clk) disable iff (!rst_n || stop) msg_fill |-> align_take);
  a_align_high :
  assert property (@(posedge clk) disable iff (!rst_n || stop) align_high |-> high_entry_part);
  a_desc_shape_known :
  assert property (@(posedge clk) disable iff (!rst_n || stop) desc_fill |-> desc_info_valid);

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
  a_msg_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    msg_req_valid && !msg_req_ready |=> msg_req_valid && $stable(
      msg_req_addr
  ) && $stable(
      msg_req_len
  ));

  // Outputs
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_data
  ) && $stable(
      desc_last
  ) && $stable(
      desc_err
  ));
  a_pad_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    pad_valid && !pad_ready |=> pad_valid && $stable(
      pad_data
  ) && $stable(
      pad_bytes
  ) && $stable(
      pad_last
  ) && $stable(
      pad_err
  ));
  a_pad_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    pad_valid |-> pad_bytes != 6'd0 && pad_bytes <= 6'd32 && (pad_last || pad_bytes == 6'd32));
  a_quiet_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stop && $past(
      stop
  ) |-> !desc_valid && !pad_valid);

  // Empty
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    empty |-> pending == 4'd0 && !arvalid && !desc_valid && !pad_valid);

  c_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == 4'(MaxReadOutstanding));
  c_msg_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) msg_reserved == 6'(MsgSlots));
  c_both_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) desc_stored != 4'd0 && msg_stored != 6'd0);
  c_pad_err :
  cover property (@(posedge clk) disable iff (!rst_n) pad_valid && pad_ready && pad_err);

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
    .desc_info_valid(desc_info_valid),
    .desc_fill      (desc_fill),
    .pad_valid      (pad_data.valid),
    .pad_ready      (pad_data.ready),
    .pad_data       (pad_data.data),
    .pad_bytes      (pad_data.bytes),
    .pad_last       (pad_data.last),
    .pad_err        (pad_data.err),
    .outstanding    (outstanding),
    .desc_reserved  (desc_reserved),
    .msg_reserved   (msg_reserved),
    .desc_stored    (desc_stored),
    .msg_stored     (msg_stored),
    .buf_read       (buf_read),
    .buf_write      (buf_write),
    .msg_fill       (msg_fill),
    .align_take     (align_take),
    .align_high     (u_align.do_high),
    .high_entry_part(u_align.hold_state == u_align.HoldPart),
    .empty          (empty)
);
