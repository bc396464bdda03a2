// Keccak-f[1600] witness core. The state lives in a 128 x 64 register file,
// a lane an entry, with two banks that swap every round, spare entries for
// theta's C and D lanes, the next block's message lanes as gw_pad delivers
// them, and the last digest. The sequencer offers one trace group a cycle
// straight to gw_decomp's skid, whose ready is a flop, and the register
// file's ports depend on the sequencer state only, so gop.ready reaches flops
// and never the macro.
module gw_keccak
  import gw_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
         gw_cfg_if.dst     cfg,
         gw_blk_if.dst     blk,
         gw_gop_if.src     gop,
         gw_kdigest_if.src digest,
  output logic             block_done,
  output logic             empty
);

  localparam int unsigned RamDepth = 128;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam logic [4:0] LastRateLane = 5'(KecRateLanes - 1);
  localparam logic [1:0] MapMessage = 2'b10;
  localparam logic [1:0] MapDigest = 2'b11;
  localparam logic [1:0] LastDigestLane = 2'd3;

  typedef enum logic [1:0] {
    MsgFill,
    MsgReady,
    MsgBusy
  } msg_e;

  logic live_q;

  // Message lanes
  msg_e msg_q;
  logic [4:0] msg_lane_q;
  logic msg_hi_q;
  logic [31:0] msg_lo_q;
  logic pend_first_q;
  logic pend_last_q;
  logic pend_batch_last_q;
  slot_t pend_slot_q;
  logic msg_accept;
  logic msg_take;
  logic msg_write;

  // Digest lanes
  logic digest_busy_q;
  logic [1:0] digest_next_q;
  logic digest_load_q;
  logic digest_ready_q;
  logic digest_read;
  logic digest_start;

  // Sequencer and path
  logic block_take;
  logic block_release;
  logic step_valid;
  logic step_go;
  logic step_op;
  gop_kind_e step_kind;
  logic [1:0] step_shift;
  logic step_hi;
  logic [2:0] p_source;
  logic [2:0] q_source;
  logic [4:0] round;
  kec_ctl_t ctl;
  logic step_last;
  logic read_en;
  logic load_en;
  logic [RamAddrW-1:0] read_addr;
  logic [2:0] read_slot;
  logic [5:0] read_rot;
  logic read_zero;
  logic write_en;
  logic [RamAddrW-1:0] write_addr;
  logic idle;
  logic [31:0] p;
  logic [31:0] q;
  logic [63:0] result;

  // Register file
  logic ram_we;
  logic [RamAddrW-1:0] ram_waddr;
  logic [63:0] ram_wdata;
  logic ram_re;
  logic [RamAddrW-1:0] ram_raddr;
  logic [63:0] ram_rdata;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
  end

  // Message intake. The high word of a lane is taken only in a cycle with no
  // result write, so the lane goes to the register file at once.
  assign msg_accept = live_q && (msg_q == MsgFill) && (!msg_hi_q || !write_en);
  assign blk.ready = live_q && (cfg.stop || msg_accept);
  assign msg_write = blk.valid && msg_accept && msg_hi_q && !cfg.stop;
  assign msg_take = block_take;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      msg_q <= MsgFill;
      msg_lane_q <= '0;
      msg_hi_q <= 1'b0;
    end else begin
      if (blk.valid && msg_accept) begin
        msg_hi_q <= !msg_hi_q;
        if (msg_hi_q) begin
          msg_lane_q <= msg_lane_q + 5'd1;
          if (msg_lane_q == LastRateLane) begin
            msg_lane_q <= '0;
            msg_q <= MsgReady;
          end
        end
      end
      if (msg_take) begin
        msg_q <= MsgBusy;
      end
      if (block_release) begin
        msg_q <= MsgFill;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk.valid && msg_accept) begin
      if (!msg_hi_q) begin
        msg_lo_q <= blk.word;
      end
      pend_first_q <= blk.first;
      pend_last_q <= blk.last;
      pend_batch_last_q <= blk.batch_last;
      pend_slot_q <= blk.slot;
    end
  end

  gw_keccak_seq u_seq (
    .clk             (clk),
    .rst_n           (rst_n),
    .stop            (cfg.stop),
    .block_ready     (msg_q == MsgReady),
    .block_first     (pend_first_q),
    .block_last      (pend_last_q),
    .block_batch_last(pend_batch_last_q),
    .block_slot      (pend_slot_q),
    .block_take      (block_take),
    .block_release   (block_release),
    .room            (gop.ready),
    .digest_busy     (digest_busy_q),
    .step_valid      (step_valid),
    .step_go         (step_go),
    .step_op         (step_op),
    .step_kind       (step_kind),
    .step_shift      (step_shift),
    .step_hi         (step_hi),
    .p_source        (p_source),
    .q_source        (q_source),
    .round           (round),
    .ctl             (ctl),
    .last            (step_last),
    .read_en         (read_en),
    .load_en         (load_en),
    .read_addr       (read_addr),
    .read_slot       (read_slot),
    .read_rot        (read_rot),
    .read_zero       (read_zero),
    .write_en        (write_en),
    .write_addr      (write_addr),
    .block_done      (block_done),
    .digest_start    (digest_start),
    .idle            (idle)
  );

  gw_keccak_path u_path (
    .clk      (clk),
    .rst_n    (rst_n),
    .stop     (cfg.stop),
    .load_en  (load_en),
    .load_slot(read_slot),
    .load_rot (read_rot),
    .load_zero(read_zero),
    .read_data(ram_rdata),
    .op_go    (step_go && step_op),
    .hi       (step_hi),
    .kind     (step_kind),
    .p_source (p_source),
    .q_source (q_source),
    .round    (round),
    .p        (p),
    .q        (q),
    .result   (result)
  );

  // Register file ports. The sequencer never reads an entry in the cycle it
  // writes it, and the digest and message lanes have entries of their own.
  assign ram_we = write_en || msg_write;
  assign ram_waddr = write_en ? write_addr : {MapMessage, msg_lane_q};
  assign ram_wdata = write_en ? result : {blk.word, msg_lo_q};
  assign ram_re = read_en || digest_read;
  assign ram_raddr = read_en ? read_addr : {MapDigest, 3'd0, digest_next_q};

  gw_ram_1r1w #(
    .DEPTH(RamDepth),
    .WIDTH(64)
  ) u_ram (
    .clk  (clk),
    .we   (ram_we),
    .waddr(ram_waddr),
    .wdata(ram_wdata),
    .re   (ram_re),
    .raddr(ram_raddr),
    .rdata(ram_rdata)
  );

  // Digest handover, one lane at a time from the digest entries. gw_result
  // drops its ready only after our last lane, so a lane read while the ready
  // was high a cycle before is taken as it lands and needs no register.
  assign digest_read = digest_busy_q && digest_ready_q && !digest_load_q && !read_en;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      digest_busy_q <= 1'b0;
      digest_next_q <= '0;
      digest_load_q <= 1'b0;
      digest_ready_q <= 1'b0;
    end else begin
      digest_load_q <= digest_read;
      digest_ready_q <= digest.ready && !(digest_load_q && digest.last);
      if (digest_start) begin
        digest_busy_q <= 1'b1;
        digest_next_q <= '0;
      end
      if (digest_load_q) begin
        digest_next_q <= digest_next_q + 2'd1;
        if (digest_next_q == LastDigestLane) begin
          digest_busy_q <= 1'b0;
        end
      end
    end
  end

  assign digest.valid = digest_load_q && !cfg.stop;
  assign digest.lane = digest_next_q;
  assign digest.data = ram_rdata;
  assign digest.last = (digest_next_q == LastDigestLane);

  // Group output
  assign gop.valid = step_valid && !cfg.stop;
  assign gop.kind = step_kind;
  assign gop.shift = step_shift;
  assign {gop.p, gop.q} = (step_kind == GopControl) ? gop.operands(ctl) : {p, q};
  assign gop.last = step_last;

  assign empty = idle && (msg_q == MsgFill) && (msg_lane_q == '0) && !msg_hi_q &&
      !digest_busy_q && !digest_load_q;

endmodule
