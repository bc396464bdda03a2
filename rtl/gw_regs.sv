// AXI4-Lite register file: ring registers, doorbell, interrupts, error log, counters
//
// The slave takes one access at a time. Its readies are flops, so it picks the
// next access a cycle ahead, while idle or in the cycle the previous response
// is taken, and a write is picked only once its address and data are both
// valid. A write is decoded as it is taken and performed in the next cycle
// from registered copies, so the host pins reach gw_desc only through flops.
// DRING_HEAD and CRING_TAIL live in gw_desc, which moves them while a batch
// runs, and host writes reach it as one-cycle requests.
module gw_regs
  import gw_pkg::*;
#(
    parameter int unsigned INSTANCE_ID = 0,
    parameter bit          KECCAK      = 1'b0,
    parameter bit          RIPEMD      = 1'b0,
    parameter bit          LOGUP       = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    gw_ctl_if.regs ctl,

    output logic      dring_head_write,
    output ring_ptr_t dring_head_value,
    output logic      cring_reset,

    input logic cnt_block,
    input logic cnt_beat,
    input logic clearing,

    output logic irq
);

  localparam int unsigned WordAddrW = AxilAddrW - 2;
  localparam int unsigned IrqBits = 3;

  // ID: the build's hashes and paths sit beside the instance number
  localparam logic [31:0] IdValue = {IdMagic, IdVersion, 5'd0, 3'(INSTANCE_ID)}
                                    | (32'd1 << IdHashSha256) | (32'(KECCAK) << IdHashKeccak)
                                    | (32'(RIPEMD) << IdHashRipemd) | (32'(LOGUP) << IdLogup);

  typedef logic [WordAddrW-1:0] word_addr_t;

  function automatic word_addr_t word(input logic [AxilAddrW-1:0] offset);
    return offset[AxilAddrW-1:2];
  endfunction

  function automatic logic ring_enabled(input logic [4:0] log2);
    return log2 != 5'd0 && log2 <= 5'(RingLog2Max);
  endfunction

  function automatic ring_ptr_t ring_mask(input logic [4:0] log2);
    return ring_ptr_t'((RingPtrW + 1)'(2) << log2) - ring_ptr_t'(1);
  endfunction

  // State
  logic                     bvalid;
  logic                     rvalid;
  logic       [       31:0] rdata;

  logic                     enable;
  logic                     abort_pulse;
  logic                     restart_pulse;
  logic       [       47:5] dring_base;
  logic       [        4:0] dring_log2;
  ring_ptr_t                dring_tail;
  logic       [       47:5] cring_base;
  logic       [        4:0] cring_log2;
  ring_ptr_t                cring_head;

  logic       [IrqBits-1:0] irq_status;
  logic       [IrqBits-1:0] irq_enable;

  logic                     err_valid;
  logic       [        7:0] err_code;
  logic       [        7:0] err_reason;
  addr_t                    err_addr;

  logic       [       31:0] cnt_batches;
  logic       [       31:0] cnt_errors;
  logic       [       31:0] cnt_blocks;
  logic       [       31:0] cnt_beats;

  // Access acceptance
  logic                     write_ready;
  logic                     read_ready;
  logic                     response_taken;
  logic                     pick_open;
  logic                     pick_write;
  logic                     pick_read;
  logic                     write_accept;
  logic                     read_accept;
  word_addr_t               write_word;
  logic       [       31:0] strobe_mask;

  // A read is picked only while no whole write is offered, so the write goes
  // first in a tie, and a host that holds write data back until a read
  // returns cannot lock the port. Request valids hold until their handshake,
  // so the access picked is still on offer when its ready rises.
  assign response_taken = (bvalid && s_axil_bready) || (rvalid && s_axil_rready);
  assign pick_open = (!write_ready && !read_ready && !bvalid && !rvalid) || response_taken;
  assign pick_write = pick_open && s_axil_awvalid && s_axil_wvalid;
  assign pick_read = pick_open && s_axil_arvalid && !(s_axil_awvalid && s_axil_wvalid);

  assign write_accept = write_ready && s_axil_awvalid && s_axil_wvalid;
  assign read_accept = read_ready && s_axil_arvalid;

  assign s_axil_awready = write_ready;
  assign s_axil_wready = write_ready;
  assign s_axil_arready = read_ready;
  assign s_axil_bvalid = bvalid;
  assign s_axil_bresp = RespOkay;
  assign s_axil_rvalid = rvalid;
  assign s_axil_rdata = rdata;
  assign s_axil_rresp = RespOkay;

  assign write_word = word(s_axil_awaddr);

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      strobe_mask[8*i+:8] = {8{s_axil_wstrb[i]}};
    end
  end

  // Write decode, registered
  typedef struct packed {
    logic ctrl;
    logic dring_base_lo;
    logic dring_base_hi;
    logic dring_size;
    logic dring_head;
    logic dring_tail;
    logic cring_base_lo;
    logic cring_base_hi;
    logic cring_size;
    logic cring_head;
    logic irq_status;
    logic irq_enable;
    logic err_log;
  } write_sel_t;

  write_sel_t        decode;
  write_sel_t        sel;
  logic       [31:0] written;
  logic       [31:0] kept;
  logic       [ 3:0] strobe;

  always_comb begin
    decode = '0;
    if (write_accept && |s_axil_wstrb) begin
      decode.ctrl = write_word == word(RegCtrl);
      decode.dring_base_lo = write_word == word(RegDringBaseLo);
      decode.dring_base_hi = write_word == word(RegDringBaseHi);
      decode.dring_size = write_word == word(RegDringSize);
      decode.dring_head = write_word == word(RegDringHead);
      decode.dring_tail = write_word == word(RegDringTail);
      decode.cring_base_lo = write_word == word(RegCringBaseLo);
      decode.cring_base_hi = write_word == word(RegCringBaseHi);
      decode.cring_size = write_word == word(RegCringSize);
      decode.cring_head = write_word == word(RegCringHead);
      decode.irq_status = write_word == word(RegIrqStatus);
      decode.irq_enable = write_word == word(RegIrqEnable);
      decode.err_log = write_word == word(RegErrLog);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel <= '0;
    end else begin
      sel <= decode;
    end
  end

  // Only read while sel is set, so it loads every cycle
  always_ff @(posedge clk) begin
    written <= s_axil_wdata & strobe_mask;
    strobe  <= s_axil_wstrb;
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      kept[8*i+:8] = {8{!strobe[i]}};
    end
  end

  // Write strobes per register
  logic hit_ctrl;
  logic hit_dring_base_lo;
  logic hit_dring_base_hi;
  logic hit_dring_size;
  logic hit_dring_head;
  logic hit_dring_tail;
  logic hit_cring_base_lo;
  logic hit_cring_base_hi;
  logic hit_cring_size;
  logic hit_cring_head;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_err_log;
  logic ring_config_open;

  // Ring geometry and the head are fixed while a batch runs
  assign ring_config_open = !ctl.busy;

  always_comb begin
    hit_ctrl = sel.ctrl;
    hit_dring_base_lo = sel.dring_base_lo && ring_config_open;
    hit_dring_base_hi = sel.dring_base_hi && ring_config_open;
    hit_dring_size = sel.dring_size && ring_config_open;
    hit_dring_head = sel.dring_head && ring_config_open && ring_enabled(dring_log2);
    hit_dring_tail = sel.dring_tail && ring_enabled(dring_log2);
    hit_cring_base_lo = sel.cring_base_lo && ring_config_open;
    hit_cring_base_hi = sel.cring_base_hi && ring_config_open;
    hit_cring_size = sel.cring_size && ring_config_open;
    hit_cring_head = sel.cring_head && ring_enabled(cring_log2);
    hit_irq_status = sel.irq_status;
    hit_irq_enable = sel.irq_enable;
    hit_err_log = sel.err_log;
  end

  // Pointer writes that land in gw_desc
  ring_ptr_t head_value;

  assign head_value = (ctl.dring_head & kept[RingPtrW-1:0]) | written[RingPtrW-1:0];
  assign dring_head_write = hit_dring_head || hit_dring_size;
  assign dring_head_value = hit_dring_size ? '0 : head_value & ring_mask(dring_log2);
  assign cring_reset = hit_cring_size;

  // Control and ring registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      abort_pulse <= 1'b0;
      restart_pulse <= 1'b0;
      dring_base <= '0;
      dring_log2 <= '0;
      dring_tail <= '0;
      cring_base <= '0;
      cring_log2 <= '0;
      cring_head <= '0;
      irq_enable <= '0;
    end else begin
      abort_pulse   <= decode.ctrl && s_axil_wstrb[0] && s_axil_wdata[CtrlAbort];
      restart_pulse <= decode.ctrl && s_axil_wstrb[0] && s_axil_wdata[CtrlRestart];
      if (hit_ctrl) begin
        enable <= (enable & kept[CtrlEnable]) | written[CtrlEnable];
      end
      if (hit_dring_base_lo) begin
        dring_base[31:5] <= (dring_base[31:5] & kept[31:5]) | written[31:5];
      end
      if (hit_dring_base_hi) begin
        dring_base[47:32] <= (dring_base[47:32] & kept[15:0]) | written[15:0];
      end
      if (hit_dring_size) begin
        dring_log2 <= (dring_log2 & kept[4:0]) | written[4:0];
        dring_tail <= '0;
      end else if (hit_dring_tail) begin
        dring_tail <= ((dring_tail & kept[RingPtrW-1:0]) | written[RingPtrW-1:0]) &
            ring_mask(dring_log2);
      end
      if (hit_cring_base_lo) begin
        cring_base[31:5] <= (cring_base[31:5] & kept[31:5]) | written[31:5];
      end
      if (hit_cring_base_hi) begin
        cring_base[47:32] <= (cring_base[47:32] & kept[15:0]) | written[15:0];
      end
      if (hit_cring_size) begin
        cring_log2 <= (cring_log2 & kept[4:0]) | written[4:0];
        cring_head <= '0;
      end else if (hit_cring_head) begin
        cring_head <= ((cring_head & kept[RingPtrW-1:0]) | written[RingPtrW-1:0]) &
            ring_mask(cring_log2);
      end
      if (hit_irq_enable) begin
        irq_enable <= (irq_enable & kept[IrqBits-1:0]) | written[IrqBits-1:0];
      end
    end
  end

  // Interrupt status: a new event wins over a clear in the same cycle
  logic [IrqBits-1:0] irq_events;
  logic [IrqBits-1:0] irq_clear;

  always_comb begin
    irq_events = '0;
    irq_events[IrqDone] = ctl.ev_done;
    irq_events[IrqError] = ctl.ev_error;
    irq_events[IrqHalt] = ctl.ev_halt;
  end

  assign irq_clear = hit_irq_status ? written[IrqBits-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

  // Error log: the first error since the last clear, and a new one beats the clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid  <= 1'b0;
      err_code   <= '0;
      err_reason <= '0;
      err_addr   <= '0;
    end else if (ctl.err_valid && (!err_valid || hit_err_log)) begin
      err_valid  <= 1'b1;
      err_code   <= ctl.err_code;
      err_reason <= ctl.err_reason;
      err_addr   <= ctl.err_addr;
    end else if (hit_err_log) begin
      err_valid  <= 1'b0;
      err_code   <= '0;
      err_reason <= '0;
      err_addr   <= '0;
    end
  end

  // Counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_batches <= '0;
      cnt_errors  <= '0;
      cnt_blocks  <= '0;
      cnt_beats   <= '0;
    end else begin
      cnt_batches <= cnt_batches + 32'(ctl.cnt_batch);
      cnt_errors  <= cnt_errors + 32'(ctl.cnt_error);
      cnt_blocks  <= cnt_blocks + 32'(cnt_block);
      cnt_beats   <= cnt_beats + 32'(cnt_beat);
    end
  end

  // Read mux
  logic [31:0] read_value;

  always_comb begin
    case (word(
        s_axil_araddr
    ))
      word(RegId): read_value = IdValue;
      word(RegCtrl): read_value = {31'd0, enable};
      word(
          RegStatus
      ): begin
        read_value = '0;
        read_value[StatusBusy] = ctl.busy;
        read_value[StatusHalted] = ctl.halted;
        read_value[StatusClearing] = clearing;
      end
      word(RegDringBaseLo): read_value = {dring_base[31:5], 5'd0};
      word(RegDringBaseHi): read_value = {16'd0, dring_base[47:32]};
      word(RegDringSize): read_value = {27'd0, dring_log2};
      word(RegDringHead): read_value = 32'(ctl.dring_head);
      word(RegDringTail): read_value = 32'(dring_tail);
      word(RegCringBaseLo): read_value = {cring_base[31:5], 5'd0};
      word(RegCringBaseHi): read_value = {16'd0, cring_base[47:32]};
      word(RegCringSize): read_value = {27'd0, cring_log2};
      word(RegCringHead): read_value = 32'(cring_head);
      word(RegCringTail): read_value = 32'(ctl.cring_tail);
      word(RegIrqStatus): read_value = {29'd0, irq_status};
      word(RegIrqEnable): read_value = {29'd0, irq_enable};
      word(RegErrLog): read_value = {15'd0, err_valid, err_reason, err_code};
      word(RegErrAddrLo): read_value = err_addr[31:0];
      word(RegErrAddrHi): read_value = {16'd0, err_addr[47:32]};
      word(RegCntBatches): read_value = cnt_batches;
      word(RegCntErrors): read_value = cnt_errors;
      word(RegCntBlocks): read_value = cnt_blocks;
      word(RegCntBeats): read_value = cnt_beats;
      default: read_value = '0;
    endcase
  end

  // Readies and responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ready <= 1'b0;
      read_ready  <= 1'b0;
      bvalid      <= 1'b0;
      rvalid      <= 1'b0;
    end else begin
      write_ready <= pick_write || (write_ready && !write_accept);
      read_ready  <= pick_read || (read_ready && !read_accept);
      bvalid      <= write_accept || (bvalid && !s_axil_bready);
      rvalid      <= read_accept || (rvalid && !s_axil_rready);
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      rdata <= read_value;
    end
  end

  // Register state seen by gw_desc
  assign ctl.enable = enable;
  assign ctl.abort = abort_pulse;
  assign ctl.restart = restart_pulse;
  assign ctl.dring_base = {dring_base, 5'd0};
  assign ctl.dring_log2 = dring_log2;
  assign ctl.dring_tail = dring_tail;
  assign ctl.cring_base = {cring_base, 5'd0};
  assign ctl.cring_log2 = cring_log2;
  assign ctl.cring_head = cring_head;

endmodule
