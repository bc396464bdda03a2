// Descriptor fetch, batch control and completion writer
//
// A batch is handled in two passes. The check pass reads its descriptors from
// the batch-start to the batch-end through gw_desc_check, and only a clean
// batch raises cfg.start, after which the run pass reads the entries again and
// turns each into its read requests and a job for gw_pad. When the back end
// has written everything, or after an error when every unit is empty, the
// completion record is written, and a failed batch is followed by the search
// for the next batch-start. Beat data is used only in the cycle its beat is
// taken, because gw_rdma withdraws a waiting beat whenever another access
// needs its read buffer port. The run pass of a logUp batch starts behind its
// challenge, at offset 2. A descriptor's read error counts from its R beat,
// which gw_rdma reports as it arrives, placed by counting the arrivals.
module gw_desc
  import gw_pkg::*;
#(
    parameter int unsigned INSTANCE_ID = 0,
    parameter bit          KECCAK      = 1'b0,
    parameter bit          RIPEMD      = 1'b0,
    parameter bit          LOGUP       = 1'b0,
    parameter int unsigned NumUnits    = 9
) (
    input logic clk,
    input logic rst_n,

    gw_ctl_if.desc   ctl,
    gw_cfg_if.src    cfg,
    gw_rdreq_if.src  desc_req,
    gw_rddata_if.dst desc_data,
    gw_rdreq_if.src  msg_req,
    gw_job_if.src    job,
    gw_wsrc_if.src   cpl,
    gw_wsrc_if.mon   res_mon,

    input logic [1:0] desc_resp,

    input logic  [NumUnits-1:0] unit_empty,
    input logic                 trace_done,
    input logic                 table_done,
    input logic                 wr_idle,
    input logic                 wr_err,
    input logic  [         1:0] wr_err_resp,
    input addr_t                wr_err_addr,
    input logic                 rd_err,
    input logic  [         1:0] rd_err_resp,
    input addr_t                rd_err_addr,
    input logic                 desc_arrived,
    input logic                 desc_rd_err,

    input logic      dring_head_write,
    input ring_ptr_t dring_head_value,
    input logic      cring_reset
);

  typedef enum logic [3:0] {
    StIdle,
    StHead,
    StSetup,
    StBody,
    StCheckEnd,
    StStart,
    StRun,
    StDrain,
    StPrep,
    StAddr,
    StPost,
    StReread,
    StSearch,
    StSearchEnd,
    StHalted
  } state_e;

  state_e state;

  // Malformed reasons fit in five bits
  localparam int unsigned ReasonW = 5;

  typedef logic [ReasonW-1:0] reason_t;

  // Ring geometry
  function automatic ring_ptr_t index_mask(input logic [4:0] log2);
    ring_ptr_t mask;
    for (int i = 0; i < RingPtrW; i++) begin
      mask[i] = 5'(i) < log2;
    end
    return mask;
  endfunction

  function automatic logic ring_on(input logic [4:0] log2);
    return log2 != 5'd0 && log2 <= 5'(RingLog2Max);
  endfunction

  ring_ptr_t dring_index;
  ring_ptr_t dring_full;
  ring_ptr_t cring_index;
  ring_ptr_t cring_full;

  assign dring_index = index_mask(ctl.dring_log2);
  assign dring_full  = {dring_index[RingPtrW-2:0], 1'b1};
  assign cring_index = index_mask(ctl.cring_log2);
  assign cring_full  = {cring_index[RingPtrW-2:0], 1'b1};

  // Ring pointers owned here
  ring_ptr_t head;
  ring_ptr_t cring_tail;
  logic      cring_wrap;
  logic      cring_borrow;
  logic      cring_room;
  logic      can_start;

  // The ring has room when tail - head over the index bits and the wrap bit
  // is below the ring size, that is when the wrap bit of the difference is
  // clear. We form that bit from the wrap bits and the borrow of the index
  // bits rather than subtracting.
  assign cring_wrap = ((cring_tail ^ ctl.cring_head) & cring_full & ~cring_index) != '0;
  assign cring_borrow = (cring_tail & cring_index) < (ctl.cring_head & cring_index);
  assign cring_room = cring_wrap == cring_borrow;
  assign can_start = state == StIdle && ctl.enable && !dring_head_write && ring_on(
      ctl.dring_log2
  ) && ring_on(
      ctl.cring_log2
  ) && head != ctl.dring_tail && cring_room;

  // Descriptor beats
  logic beat_ready;
  logic beat_fire;
  logic [3:0] beat_type;

  assign beat_fire = desc_data.valid && beat_ready;
  assign beat_type = desc_data.data[3:0];
  assign desc_data.ready = beat_ready;

  // Line reader
  logic              fetch_go;
  ring_ptr_t         fetch_go_ptr;
  logic              fetch_go_bounded;
  logic       [15:0] fetch_go_limit;
  logic              fetch_set_limit;
  logic              fetch_halt;
  logic              fetch_idle;
  logic              fetch_starved;
  logic              stop_q;
  logic              drain_settled;
  ring_ptr_t         fetch_ptr;
  addr_t             slot_addr;

  // Check pass
  logic              check_clear;
  logic              check_beat;
  logic              header_done;
  logic              header_ok;
  logic              body_done;
  logic              check_idle;
  logic              check_stall;
  logic              check_fault;
  logic              check_fault_set;
  status_e           check_status;
  malformed_e        check_reason;
  logic       [15:0] check_offset;
  logic       [ 1:0] check_resp;
  logic              start_err;
  logic              start_valid;
  logic              end_found;
  logic              end_irq;
  logic       [31:0] entries;
  logic       [31:0] cpl_entries;
  logic       [15:0] slot_count;
  logic              batch_logup;
  rows_t             real_rows;
  logic       [15:0] last_offset;
  logic       [15:0] tag;
  ring_ptr_t         offset;

  logic              body_open;

  assign body_open  = !body_done;
  assign check_beat = beat_fire && (state == StHead || (state == StBody && body_open));

  gw_desc_fetch u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_addr (slot_addr),
      .line_ptr  (fetch_ptr),
      .ring_index(dring_index),
      .ring_tail (ctl.dring_tail),
      .go        (fetch_go),
      .go_ptr    (fetch_go_ptr),
      .go_bounded(fetch_go_bounded),
      .go_limit  (fetch_go_limit),
      .set_limit (fetch_set_limit),
      .limit     (entries[15:0]),
      .halt      (fetch_halt),
      .stop      (stop_q),
      .beat      (beat_fire && !stop_q),
      .desc_req  (desc_req),
      .idle      (fetch_idle),
      .starved   (fetch_starved)
  );

  gw_desc_check #(
      .KECCAK(KECCAK),
      .RIPEMD(RIPEMD),
      .LOGUP (LOGUP)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (check_clear),
      .ring_index  (dring_index),
      .beat_valid  (check_beat),
      .beat_data   (desc_data.data),
      .beat_err    (desc_data.err),
      .beat_resp   (desc_resp),
      .beat_offset (offset[15:0]),
      .header_done (header_done),
      .header_ok   (header_ok),
      .body_done   (body_done),
      .idle        (check_idle),
      .stall       (check_stall),
      .fault       (check_fault),
      .fault_set   (check_fault_set),
      .fault_status(check_status),
      .fault_reason(check_reason),
      .fault_offset(check_offset),
      .fault_resp  (check_resp),
      .start_err   (start_err),
      .start_valid (start_valid),
      .end_found   (end_found),
      .end_irq     (end_irq),
      .entries     (entries),
      .cpl_entries (cpl_entries),
      .slot_count  (slot_count),
      .real_rows   (real_rows),
      .last_offset (last_offset),
      .hash        (cfg.hash),
      .layout      (cfg.layout),
      .field       (cfg.field),
      .encoding    (cfg.encoding),
      .height      (cfg.height),
      .col_stride  (cfg.col_stride),
      .trace_base  (cfg.trace_base),
      .result_base (cfg.result_base),
      .mult_base   (cfg.mult_base),
      .tag         (tag),
      .logup       (batch_logup),
      .alpha       (cfg.alpha)
  );

  // Batch registers
  ring_ptr_t        start_ptr;
  ring_ptr_t        ptr_step;
  logic      [ 1:0] ptr_extra;
  ring_ptr_t        ptr_sum;
  logic             search_halt;
  logic             abort_seen;
  logic             active_q;
  logic      [15:0] results;

  logic             err_set;
  logic      [ 2:0] err_status;
  reason_t          err_reason;
  logic      [15:0] err_offset;
  logic      [ 1:0] err_resp;
  addr_t            err_addr;
  logic             err_from_desc;
  addr_t            cpl_addr;
  logic             cmd_valid;
  logic             data_valid;

  // Run pass signals
  logic             run_ready;
  logic             dispatch_done;
  logic             run_busy;

  // Errors of a running batch, where a read or write error beats an abort
  logic             run_phase;
  logic             desc_fault;
  logic             run_fault;
  logic             run_abort;
  logic             finish;
  logic             all_empty;
  logic             ends_armed;

  // Descriptor arrivals, counted from the same offset as the beats taken. A
  // read error on a descriptor at or before the batch-end belongs to the
  // batch, and one past it to the next batch.
  localparam int unsigned ArriveW = 5;

  logic [ArriveW-1:0] arrive_ahead;
  logic [       15:0] arrive_offset;
  logic               arrive_open;
  logic               arrived_err;
  logic               check_phase;
  logic               check_err_seen;
  logic               abort_check;

  assign arrived_err = desc_rd_err && arrive_open;

  assign all_empty = &unit_empty;
  assign run_phase = state == StStart || state == StRun;
  assign desc_fault = state == StRun && arrived_err;
  assign run_fault = (run_phase && rd_err) || desc_fault || (state == StRun && wr_err);
  assign run_abort = run_phase && ctl.abort;

  // In the check pass a read error that arrives no later than an abort keeps
  // the pass going to its first fault in ring order, which then decides the
  // status, so the abort is dropped.
  assign check_phase = state == StHead || state == StSetup || state == StBody;
  assign abort_check = ctl.abort && !check_err_seen && !(check_phase && arrived_err);
  assign finish = state == StRun && ends_armed && dispatch_done && trace_done && table_done
                  && results == slot_count && wr_idle && all_empty && !run_fault;

  // Run pass
  gw_desc_run #(
      .RIPEMD(RIPEMD)
  ) u_run (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (state == StRun),
      .hold      (run_fault || run_abort),
      .logup     (batch_logup),
      .offset    (offset[15:0]),
      .last      (last_offset),
      .beat_valid(desc_data.valid),
      .beat_data (desc_data.data),
      .beat_err  (desc_data.err),
      .beat_ready(run_ready),
      .done      (dispatch_done),
      .busy      (run_busy),
      .msg_req   (msg_req),
      .job       (job)
  );

  // Posting
  logic posted;
  logic post_failed;
  logic search_halted;
  logic skip_by_count;

  assign posted = state == StPost && cpl.done && !cpl.err;
  assign post_failed = state == StPost && cpl.done && cpl.err;
  assign search_halted = state == StSearchEnd && fetch_idle && search_halt;
  assign skip_by_count = !err_set || end_found;

  always_comb begin
    case (state)
      StSetup: beat_ready = 1'b0;
      StBody:  beat_ready = !check_stall;
      StRun:   beat_ready = run_ready;
      default: beat_ready = 1'b1;
    endcase
  end

  // Line reader commands
  always_comb begin
    fetch_go = 1'b0;
    fetch_go_ptr = head;
    fetch_go_bounded = 1'b0;
    fetch_go_limit = '0;
    case (state)
      StIdle:  fetch_go = can_start;
      StStart: begin
        fetch_go = 1'b1;
        fetch_go_ptr = ptr_sum;
        fetch_go_bounded = 1'b1;
        fetch_go_limit = slot_count;
      end
      // The reader is halted up to the posting, and a read bounded to nothing
      // parks its pointer on the faulting descriptor for StAddr
      StPrep: begin
        fetch_go = 1'b1;
        fetch_go_ptr = ptr_sum;
        fetch_go_bounded = 1'b1;
      end
      StPost: begin
        fetch_go = posted && !skip_by_count;
        fetch_go_ptr = start_err ? start_ptr : ptr_sum;
        fetch_go_bounded = start_err;
        fetch_go_limit = 16'd1;
      end
      StReread: begin
        fetch_go = beat_fire && !desc_data.err;
        fetch_go_ptr = ptr_sum;
      end
      default: ;
    endcase
  end

  assign fetch_set_limit = state == StSetup && header_done && header_ok && !abort_seen;
  assign fetch_halt = state == StCheckEnd || state == StDrain || state == StSearchEnd
                      || (state == StRun && (run_fault || run_abort)) || state == StPrep
                      || state == StAddr || state == StPost;
  assign check_clear = can_start;

  // Batch-start read taken. gw_rdma takes a request in the cycle after the
  // AR handshake of its last burst, and an abort written in the AR's cycle
  // reaches us in that same later cycle, so it counts from the request
  // handshake on.
  logic head_issued;
  logic head_running;

  assign head_running = head_issued || (desc_req.valid && desc_req.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || state != StHead) begin
      head_issued <= 1'b0;
    end else if (desc_req.valid && desc_req.ready) begin
      head_issued <= 1'b1;
    end
  end

  // Batch state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      head <= '0;
      cring_tail <= '0;
      stop_q <= 1'b0;
      active_q <= 1'b0;
      abort_seen <= 1'b0;
      search_halt <= 1'b0;
      err_set <= 1'b0;
      cmd_valid <= 1'b0;
      data_valid <= 1'b0;
    end else begin
      if (cmd_valid && cpl.cmd_ready) begin
        cmd_valid <= 1'b0;
      end
      if (data_valid && cpl.ready) begin
        data_valid <= 1'b0;
      end

      // A batch runs from the AR of its batch-start on, so an abort counts
      // from there even before the batch-start arrives
      if (abort_check && ((state == StHead && head_running) || state == StSetup
                          || state == StBody || state == StCheckEnd)) begin
        abort_seen <= 1'b1;
      end

      case (state)
        StIdle: begin
          if (dring_head_write) begin
            head <= dring_head_value;
          end else if (can_start) begin
            state <= StHead;
          end
          if (cring_reset) begin
            cring_tail <= '0;
          end
          abort_seen <= 1'b0;
          search_halt <= 1'b0;
          err_set <= 1'b0;
        end

        StHead: begin
          if (beat_fire) begin
            state <= StSetup;
          end
        end

        StSetup: begin
          if (header_done) begin
            state <= header_ok && !abort_seen && !abort_check ? StBody : StCheckEnd;
          end
        end

        StBody: begin
          if (check_fault || abort_check || !body_open) begin
            state <= StCheckEnd;
          end
        end

        // Beats still in flight are dropped and the pipeline settles
        StCheckEnd: begin
          if (fetch_idle && check_idle) begin
            if (check_fault) begin
              state   <= StPrep;
              err_set <= 1'b1;
            end else if (abort_seen || abort_check) begin
              state   <= StPrep;
              err_set <= 1'b1;
            end else begin
              state <= StStart;
              active_q <= 1'b1;
            end
          end
        end

        StStart, StRun: begin
          if (finish) begin
            state <= StPrep;
          end else if (run_fault || run_abort) begin
            state   <= StDrain;
            stop_q  <= 1'b1;
            err_set <= 1'b1;
          end else begin
            state <= StRun;
          end
        end

        StDrain: begin
          if (drain_settled && all_empty && wr_idle && fetch_idle && !run_busy) begin
            state <= StPrep;
          end
        end

        // Commit point: nothing below reacts to an abort
        StPrep: state <= StAddr;

        StAddr: begin
          state <= StPost;
          cmd_valid <= 1'b1;
          data_valid <= 1'b1;
        end

        StPost: begin
          if (cpl.done) begin
            stop_q   <= 1'b0;
            active_q <= 1'b0;
            if (cpl.err) begin
              state <= StHalted;
            end else begin
              cring_tail <= (cring_tail + ring_ptr_t'(1)) & cring_full;
              if (skip_by_count) begin
                state <= StIdle;
                head  <= ptr_sum;
              end else if (start_err) begin
                state <= StReread;
              end else begin
                state <= StSearch;
              end
            end
          end
        end

        StReread: begin
          if (beat_fire) begin
            if (desc_data.err) begin
              state <= StSearchEnd;
              search_halt <= 1'b1;
            end else begin
              state <= StSearch;
            end
          end
        end

        // First batch-start or batch-end after the failed batch-start
        StSearch: begin
          if (beat_fire) begin
            if (desc_data.err) begin
              state <= StSearchEnd;
              search_halt <= 1'b1;
            end else if (beat_type == DescBatchStart || beat_type == DescBatchEnd) begin
              state <= StSearchEnd;
              head  <= ptr_sum;
            end
          end else if (fetch_starved && fetch_idle) begin
            state <= StSearchEnd;
            search_halt <= 1'b1;
            head <= ptr_sum;
          end
        end

        StSearchEnd: begin
          if (fetch_idle) begin
            state <= search_halt ? StHalted : StIdle;
          end
        end

        StHalted: begin
          if (dring_head_write) begin
            head <= dring_head_value;
          end
          if (cring_reset) begin
            cring_tail <= '0;
          end
          if (ctl.restart) begin
            state <= StIdle;
          end
        end

        default: state <= StIdle;
      endcase
    end
  end

  // The head only moves off the batch-start once start_ptr is no longer read
  assign start_ptr = head;

  // Offset from the batch-start of the next beat in the check pass, the run
  // pass and the search. The search starts at 1, and the run pass at its
  // first entry.
  logic offset_step;

  assign offset_step = check_beat || (beat_fire && (state == StRun || state == StSearch));

  always_ff @(posedge clk) begin
    if (!rst_n || can_start) begin
      offset <= '0;
    end else if (state == StStart && batch_logup) begin
      offset <= ring_ptr_t'(2);
    end else if (state == StStart || state == StPost) begin
      offset <= ring_ptr_t'(1);
    end else begin
      offset <= offset + ring_ptr_t'(offset_step);
    end
  end

  // Arrivals ahead of the offset, reset with it. No descriptor is in flight
  // at those points. A descriptor arrives before it is taken and the reader
  // keeps at most 16 in flight, so the count fits in five bits wherever the
  // arrival offset is read. The batch-end's offset is known from the
  // batch-start on, and the first line of a batch holds offsets 0 and 1
  // only, which always belong to it.
  always_ff @(posedge clk) begin
    if (!rst_n || can_start || state == StStart || state == StPost) begin
      arrive_ahead <= '0;
      arrive_open  <= 1'b1;
    end else begin
      arrive_ahead <= arrive_ahead + ArriveW'(desc_arrived) - ArriveW'(offset_step);
      if (desc_arrived && state != StHead && arrive_offset == last_offset) begin
        arrive_open <= 1'b0;
      end
    end
  end

  assign arrive_offset = offset[15:0] + 16'(arrive_ahead);

  always_ff @(posedge clk) begin
    if (!rst_n || can_start) begin
      check_err_seen <= 1'b0;
    end else if (check_phase && arrived_err) begin
      check_err_seen <= 1'b1;
    end
  end

  // One adder moves ring pointers from the batch-start: the first entry for
  // the run pass, one on for the search, the skip by count, the end of the
  // search (one further past a batch-end) and the faulting descriptor in
  // StPrep. The third operand is two bits wide, so the sum is still one
  // carry-propagate add.
  always_comb begin
    ptr_step  = ring_ptr_t'(err_offset);
    ptr_extra = 2'd0;
    case (state)
      StStart: begin
        ptr_step  = '0;
        ptr_extra = batch_logup ? 2'd2 : 2'd1;
      end
      StReread: begin
        ptr_step  = '0;
        ptr_extra = 2'd1;
      end
      StPost: begin
        ptr_step  = skip_by_count ? ring_ptr_t'(entries[15:0]) : '0;
        ptr_extra = skip_by_count ? 2'd2 : 2'd1;
      end
      StSearch: begin
        ptr_step  = offset;
        ptr_extra = {1'b0, beat_fire && beat_type == DescBatchEnd};
      end
      default: ;
    endcase
  end

  assign ptr_sum = (start_ptr + ptr_step + ring_ptr_t'(ptr_extra)) & dring_full;

  // One adder for every ring slot address: the line reader's request, the
  // faulting descriptor in StAddr and the record from StPost on
  logic      [AddrW-1:5] slot_base;
  ring_ptr_t             slot_index;
  logic      [      4:0] slot_dring_log2;
  logic      [      4:0] slot_cring_log2;

  // The adder takes the ring sizes from flops one cycle behind ctl, because
  // a size straight through the index mask and the adder to the address
  // ports does not fit a unit's port budgets. The sizes change only while
  // the block is idle, which the checker asserts for every cycle the adder's
  // result is used.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_dring_log2 <= '0;
      slot_cring_log2 <= '0;
    end else begin
      slot_dring_log2 <= ctl.dring_log2;
      slot_cring_log2 <= ctl.cring_log2;
    end
  end

  always_comb begin
    slot_base  = ctl.dring_base[AddrW-1:5];
    slot_index = fetch_ptr & index_mask(slot_dring_log2);
    if (state == StPost) begin
      slot_base  = ctl.cring_base[AddrW-1:5];
      slot_index = cring_tail & index_mask(slot_cring_log2);
    end
  end

  assign slot_addr = {slot_base + (AddrW - 5)'(slot_index), 5'd0};

  // Pointers and the error record
  always_ff @(posedge clk) begin
    if (can_start) begin
      err_status <= 3'(StatusOk);
      err_reason <= ReasonW'(MalNone);
      err_offset <= '0;
      err_resp <= '0;
      err_addr <= '0;
      err_from_desc <= 1'b0;
    end

    if (check_fault_set) begin
      err_status <= 3'(check_status);
      err_reason <= ReasonW'(check_reason);
      err_offset <= check_offset;
      err_resp <= check_resp;
      err_from_desc <= 1'b1;
    end else if (state == StCheckEnd && fetch_idle && check_idle && !check_fault
                 && (abort_seen || abort_check)) begin
      err_status <= 3'(StatusAborted);
    end

    if (run_phase && !finish) begin
      if (rd_err) begin
        err_status <= 3'(StatusReadErr);
        err_resp   <= rd_err_resp;
        err_addr   <= rd_err_addr;
      end else if (desc_fault) begin
        err_status <= 3'(StatusReadErr);
        err_offset <= arrive_offset;
        err_resp <= rd_err_resp;
        err_from_desc <= 1'b1;
      end else if (state == StRun && wr_err) begin
        err_status <= 3'(StatusWriteErr);
        err_resp   <= wr_err_resp;
        err_addr   <= wr_err_addr;
      end else if (run_abort) begin
        err_status <= 3'(StatusAborted);
      end
    end

    if (state == StAddr && err_from_desc) begin
      err_addr <= slot_addr;
    end

  end

  // Results counted on the result source. The done levels of the previous
  // batch only count once both have been seen low in this one.
  always_ff @(posedge clk) begin
    if (!rst_n || state == StStart) begin
      results <= '0;
      ends_armed <= 1'b0;
    end else begin
      results <= results + 16'(res_mon.cmd_valid && res_mon.cmd_ready);
      if (!trace_done && !table_done) begin
        ends_armed <= 1'b1;
      end
    end
  end

  // Completion record
  cpl_rec_t record;

  always_comb begin
    record = '0;
    record.status = err_set ? 8'(err_status) : StatusOk;
    record.instance_id = 3'(INSTANCE_ID);
    record.tag = start_valid ? tag : '0;
    record.start_index = 16'(start_ptr & dring_index);
    record.real_rows = err_set ? '0 : real_rows;
    record.entries = cpl_entries;
    record.err_offset = err_offset;
    record.err_reason = 8'(err_reason);
    record.err_resp = err_resp;
    record.err_addr_lo = err_addr[31:0];
    record.err_addr_hi = err_addr[47:32];
    record.phase = (cring_tail & ~cring_index) == '0;
  end

  assign cpl.cmd_valid = cmd_valid;
  assign cpl.cmd_addr = cpl_addr;

  // The ring registers cannot change while the block is busy, so the slot
  // address holds for as long as it is needed
  assign cpl_addr = slot_addr;
  assign cpl.cmd_beats = 32'd1;
  assign cpl.valid = data_valid;
  assign cpl.data = data_t'(record);
  assign cpl.strb = '1;

  // Batch configuration
  assign cfg.start = state == StStart;
  assign cfg.active = active_q;
  // The units answer batch stop from the cycle after it rises, so their empty
  // flags are not sampled in the first drain cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_settled <= 1'b0;
    end else begin
      drain_settled <= state == StDrain;
    end
  end

  assign cfg.stop = stop_q;
  assign cfg.real_rows = real_rows;
  assign cfg.logup = batch_logup;

  // Pointers, status and events for gw_regs
  assign ctl.dring_head = head;
  assign ctl.cring_tail = cring_tail;
  assign ctl.busy = !(state == StIdle || state == StHalted) || !wr_idle;
  assign ctl.halted = state == StHalted;
  assign ctl.ev_done = posted && (err_set || end_irq);
  assign ctl.ev_error = (posted && err_set) || post_failed;
  assign ctl.ev_halt = post_failed || search_halted;
  assign ctl.err_valid = (posted && err_set) || post_failed;
  assign ctl.err_code = post_failed ? StatusCplWriteErr : status_e'(8'(err_status));
  assign ctl.err_reason = post_failed ? MalNone : malformed_e'(8'(err_reason));
  assign ctl.err_index = err_offset;
  assign ctl.err_addr = post_failed ? cpl_addr : err_addr;
  assign ctl.cnt_batch = posted;
  assign ctl.cnt_error = posted && err_set;

endmodule
