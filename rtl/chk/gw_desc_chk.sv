// Assertions on batch control and the completion writer, bound into every gw_desc
module gw_desc_chk
  import gw_pkg::*;
#(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP = 1'b0,
    parameter int unsigned NumUnits = 9,
    localparam int unsigned BatchShapeW = 6 + HeightW + 32
) (
    input logic clk,
    input logic rst_n,

    input logic    cfg_start,
    input logic    cfg_active,
    input logic    cfg_stop,
    input hash_e   cfg_hash,
    input layout_e cfg_layout,
    input field_e  cfg_field,
    input rows_t   cfg_height,
    input logic    cfg_logup,
    input ext_t    cfg_alpha,

    input logic         desc_req_valid,
    input logic         desc_req_ready,
    input addr_t        desc_req_addr,
    input logic  [32:0] desc_req_len,
    input logic         desc_data_valid,
    input logic         desc_data_ready,
    input data_t        desc_data_data,
    input logic  [ 5:0] desc_data_bytes,
    input logic         desc_data_last,
    input logic         desc_data_err,

    input logic        desc_arrived,
    input logic        desc_rd_err,
    input logic        rd_err,
    input logic        run_state,
    input logic        check_state,
    input logic        run_busy,
    input logic        arrive_open,
    input logic [15:0] arrive_offset,
    input logic [15:0] take_offset,
    input logic [15:0] err_offset,
    input logic [ 2:0] err_status,

    input logic         msg_req_valid,
    input logic         msg_req_ready,
    input addr_t        msg_req_addr,
    input logic  [32:0] msg_req_len,

    input logic             job_valid,
    input logic             job_ready,
    input job_kind_e        job_kind,
    input logic      [32:0] job_len,
    input slot_t            job_slot,
    input logic             job_batch_last,

    input logic     cpl_cmd_valid,
    input logic     cpl_cmd_ready,
    input addr_t    cpl_cmd_addr,
    input logic     cpl_valid,
    input logic     cpl_ready,
    input cpl_rec_t cpl_record,
    input logic     cpl_done,

    input logic       slot_used,
    input logic [9:0] ring_log2,
    input logic [9:0] slot_log2,

    input logic [NumUnits-1:0] unit_empty,
    input logic                wr_idle,
    input logic [        31:0] entries,
    input logic [        15:0] slots,

    input logic                    batch_start_wait,
    input logic                    search_wait,
    input logic                    search_starved,
    input logic                    check_taken,
    input logic                    header_wait,
    input logic                    header_done,
    input logic                    fetch_park,
    input logic                    fetch_idle,
    input logic                    check_beat,
    input logic                    check_stall,
    input logic                    entry_add,
    input logic                    tail_add,
    input addr_t [            2:0] batch_bases,
    input logic  [BatchShapeW-1:0] batch_shape,
    input logic  [           31:0] batch_names
);

  localparam int unsigned LineFifoDepth = 16;

  logic desc_req_fire;
  logic desc_beat_fire;
  logic job_fire;
  logic cmd_fire;

  assign desc_req_fire = desc_req_valid && desc_req_ready;
  assign desc_beat_fire = desc_data_valid && desc_data_ready;
  assign job_fire = job_valid && job_ready;
  assign cmd_fire = cpl_cmd_valid && cpl_cmd_ready;

  // Handshakes hold their payload until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_addr
  ) && $stable(
      desc_req_len
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_req_valid && !msg_req_ready |=> msg_req_valid && $stable(
      msg_req_addr
  ) && $stable(
      msg_req_len
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job_kind
  ) && $stable(
      job_len
  ) && $stable(
      job_slot
  ) && $stable(
      job_batch_last
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_cmd_valid && !cpl_cmd_ready |=> cpl_cmd_valid && $stable(
      cpl_cmd_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_record
  ));

  // Descriptor beats. The source keeps a beat stable while it stays valid,
  // but may drop valid before the handshake, so every decision taken from
  // beat data must fall in a handshake cycle.
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      desc_data_valid && !desc_data_ready
  ) && desc_data_valid |-> $stable(
      desc_data_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      desc_beat_fire
  ) |-> $stable(
      batch_bases
  ) && $stable(
      batch_shape
  ) && $stable(
      batch_names
  ) && $stable(
      cfg_logup
  ) && $stable(
      cfg_alpha
  ));
  assert property (@(posedge clk) disable iff (!rst_n) check_taken |-> $past(desc_beat_fire));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && batch_start_wait
  ) && !batch_start_wait |-> $past(
      desc_beat_fire
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && search_wait
  ) && !search_wait |-> $past(
      desc_beat_fire || search_starved
  ));
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !$past(
      job_valid
  ) |-> $past(
      desc_beat_fire
  ));
  assert property (@(posedge clk) disable iff (!rst_n) msg_req_valid && !$past(
      msg_req_valid
  ) |-> $past(
      desc_beat_fire
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      desc_beat_fire
  ) |-> $stable(
      job_kind
  ) && $stable(
      job_len
  ));

  // The batch-start's check result is a one-cycle pulse, taken only while
  // gw_desc waits for it. The line reader's pointer is parked on the faulting
  // descriptor only while no line is out.
  assert property (@(posedge clk) disable iff (!rst_n) header_done |-> header_wait);
  assert property (@(posedge clk) disable iff (!rst_n) fetch_park |-> fetch_idle);

  // Descriptor lines: aligned, whole descriptors, at most eight
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid |-> desc_req_addr[4:0] == '0 && desc_req_len[4:0] == '0
      && desc_req_len != '0 && desc_req_len <= 33'd256);
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_data_valid |-> desc_data_bytes == 6'd32);

  // The last flag closes each line. Batch stop drops every line in flight.
  logic [3:0] line_beats [LineFifoDepth];
  logic [3:0] line_wr;
  logic [3:0] line_rd;
  logic [4:0] line_count;
  logic [3:0] beats_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_stop) begin
      line_wr <= '0;
      line_rd <= '0;
      line_count <= '0;
      beats_seen <= '0;
    end else begin
      if (desc_req_fire) begin
        line_beats[line_wr] <= 4'(desc_req_len[32:5]);
        line_wr <= line_wr + 4'd1;
      end
      if (desc_beat_fire && line_count != '0) begin
        if (beats_seen + 4'd1 == line_beats[line_rd]) begin
          beats_seen <= '0;
          line_rd <= line_rd + 4'd1;
        end else begin
          beats_seen <= beats_seen + 4'd1;
        end
      end
      line_count <= line_count + 5'(desc_req_fire)
                    - 5'(desc_beat_fire && line_count != '0
                         && beats_seen + 4'd1 == line_beats[line_rd]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || cfg_stop)
    desc_beat_fire |-> line_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n || cfg_stop)
    desc_beat_fire && line_count != '0
      |-> desc_data_last == (beats_seen + 4'd1 == line_beats[line_rd]));
  assert property (@(posedge clk) disable iff (!rst_n) line_count <= 5'(LineFifoDepth));

  // Batch stop is held until the completion is posted and falls only then
  assert property (@(posedge clk) disable iff (!rst_n) cfg_stop && !cpl_done |=> cfg_stop);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cfg_stop
  ) && !cfg_stop |-> $past(
      cpl_done
  ));
  assert property (@(posedge clk) disable iff (!rst_n) cfg_stop |-> cfg_active);

  // One batch at a time, with exactly one completion request
  logic        batch_open;
  logic [ 1:0] batch_cmds;
  logic        cpl_open;
  logic [31:0] jobs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_open <= 1'b0;
      batch_cmds <= '0;
      cpl_open <= 1'b0;
      jobs <= '0;
    end else begin
      if (cfg_start) begin
        batch_open <= 1'b1;
        batch_cmds <= '0;
        jobs <= '0;
      end else begin
        if (cpl_done) begin
          batch_open <= 1'b0;
        end
        if (cmd_fire && batch_cmds != 2'd3) begin
          batch_cmds <= batch_cmds + 2'd1;
        end
        if (job_fire) begin
          jobs <= jobs + 32'd1;
        end
      end
      if (cmd_fire) begin
        cpl_open <= 1'b1;
      end else if (cpl_done) begin
        cpl_open <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_start |-> !batch_open && !cpl_open && !$past(
      cfg_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n) cfg_active && !cfg_start |-> batch_open);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> !cpl_open);
  assert property (@(posedge clk) disable iff (!rst_n)
    batch_open && cpl_done |-> batch_cmds == 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) cpl_done |-> cpl_open);

  // The record of a batch that ran is requested only once every unit is empty
  // and every B is back
  assert property (@(posedge clk) disable iff (!rst_n) cpl_cmd_valid && !$past(
      cpl_cmd_valid
  ) && cfg_active |-> &unit_empty && wr_idle);

  // Jobs: never more than the result slots, and one for each of them in an
  // OK batch. A logUp batch has one slot fewer than entries, for its challenge.
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_active |-> 32'(slots) + 32'(cfg_logup) == entries);
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire |-> batch_open && jobs < 32'(slots));
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire |-> job_slot == slot_t'(jobs) && job_batch_last == (jobs + 32'd1 == 32'(slots)));
  assert property (@(posedge clk) disable iff (!rst_n) batch_open && cpl_cmd_valid && !$past(
      cpl_cmd_valid
  ) && cpl_record.status == StatusOk |-> jobs == 32'(slots));
  assert property (@(posedge clk) disable iff (!rst_n) job_valid || msg_req_valid |-> cfg_active);

  // A batch runs a hash of the build
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_active |-> cfg_hash == HashSha256
                   || (KECCAK && (cfg_hash == HashKeccak256 || cfg_hash == HashSha3_256))
                   || (RIPEMD && cfg_hash == HashRipemd160));

  // A logUp batch runs only in a build with the path, BabyBear and row-major,
  // with every challenge coefficient below p and alpha outside the base field
  function automatic logic alpha_ok(input ext_t alpha);
    logic ok = alpha[1] != '0 || alpha[2] != '0 || alpha[3] != '0;
    for (int k = 0; k < ExtDegree; k++) begin
      ok = ok && alpha[k] < BabyBearP[BaseW-1:0];
    end
    return ok;
  endfunction

  if (!LOGUP) begin : g_no_logup
    assert property (@(posedge clk) disable iff (!rst_n) !cfg_logup);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_active && cfg_logup |-> cfg_field == FieldBabyBear && cfg_layout == LayoutRowMajor
                                && alpha_ok(cfg_alpha));

  // The record's reason belongs to a malformed batch, reason 10 is never
  // given, and reason 11 only by a build that lacks a path. Reason 13 comes
  // only from a build without the logUp path, and reasons 14, 15, 17 and 18
  // only from one with it. Overflow and malformed records carry no response.
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_record.status == StatusMalformed
      |-> cpl_record.err_reason >= MalType && cpl_record.err_reason <= MalChalBase
          && cpl_record.err_reason != MalHashCode
          && !(KECCAK && RIPEMD && cpl_record.err_reason == MalHashBuild)
          && (LOGUP || !(cpl_record.err_reason inside {MalLogupField, MalLogupLayout,
                                                        MalChalRange, MalChalBase}))
          && !(LOGUP && cpl_record.err_reason == MalLogupBuild));
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_record.status != StatusMalformed |-> cpl_record.err_reason == MalNone);
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && (cpl_record.status == StatusMalformed || cpl_record.status == StatusOverflow)
      |-> cpl_record.err_resp == RespOkay);

  // Real rows: whole blocks of the batch's hash within the height, and none
  // for a batch that failed
  function automatic int unsigned hash_block_rows(hash_e hash);
    case (hash)
      HashSha256:    return BlockRows;
      HashRipemd160: return RmdBlockRows;
      default:       return KecBlockRows;
    endcase
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_record.status == StatusOk && cfg_active
      |-> cpl_record.real_rows <= cfg_height
          && 32'(cpl_record.real_rows) % hash_block_rows(cfg_hash) == 0);
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_record.status != StatusOk |-> cpl_record.real_rows == '0);

  // The slot adder's ring sizes, one cycle behind the registers, match them
  // whenever an address is taken from it
  assert property (@(posedge clk) disable iff (!rst_n) slot_used |-> slot_log2 == ring_log2);

  // Descriptor read errors count from their arrival. The run pass reads no
  // descriptor past the batch-end, the arrivals are never behind the beats
  // taken, and a read error of the running batch stops it in the next cycle
  // with the arrival's offset, so no failed beat is ever taken there.
  assert property (@(posedge clk) disable iff (!rst_n) desc_rd_err |-> desc_arrived);
  assert property (@(posedge clk) disable iff (!rst_n)
    run_state && !cfg_stop && desc_arrived |-> arrive_open);
  assert property (@(posedge clk) disable iff (!rst_n)
    (run_state || check_state) && !cfg_stop |-> arrive_offset >= take_offset);
  assert property (@(posedge clk) disable iff (!rst_n)
    run_state && desc_rd_err && arrive_open |=> cfg_stop);
  assert property (@(posedge clk) disable iff (!rst_n)
    run_state && desc_rd_err && arrive_open && !rd_err
      |=> err_status == 3'(StatusReadErr) && err_offset == $past(
      arrive_offset
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    run_state && desc_beat_fire |-> !desc_data_err);

  c_run_desc_err_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    run_state && desc_rd_err && arrive_open && run_busy);

  // The check pass takes no beat while a Keccak message's tail waits for the
  // row adder, so the adder never has two entries at once
  assert property (@(posedge clk) disable iff (!rst_n) check_stall |-> !check_beat);
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_add && tail_add));

endmodule

bind gw_desc gw_desc_chk #(
    .KECCAK  (KECCAK),
    .RIPEMD  (RIPEMD),
    .LOGUP   (LOGUP),
    .NumUnits(NumUnits)
) u_gw_desc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_start(cfg.start),
    .cfg_active(cfg.active),
    .cfg_stop(cfg.stop),
    .cfg_hash(cfg.hash),
    .cfg_layout(cfg.layout),
    .cfg_field(cfg.field),
    .cfg_height(cfg.height),
    .cfg_logup(cfg.logup),
    .cfg_alpha(cfg.alpha),
    .desc_req_valid(desc_req.valid),
    .desc_req_ready(desc_req.ready),
    .desc_req_addr(desc_req.addr),
    .desc_req_len(desc_req.len),
    .desc_data_valid(desc_data.valid),
    .desc_data_ready(desc_data.ready),
    .desc_data_data(desc_data.data),
    .desc_data_bytes(desc_data.bytes),
    .desc_data_last(desc_data.last),
    .desc_data_err(desc_data.err),
    .desc_arrived(desc_arrived),
    .desc_rd_err(desc_rd_err),
    .rd_err(rd_err),
    .run_state(state == StRun),
    .check_state(check_phase),
    .run_busy(run_busy),
    .arrive_open(arrive_open),
    .arrive_offset(arrive_offset),
    .take_offset(offset[15:0]),
    .err_offset(err_offset),
    .err_status(err_status),
    .msg_req_valid(msg_req.valid),
    .msg_req_ready(msg_req.ready),
    .msg_req_addr(msg_req.addr),
    .msg_req_len(msg_req.len),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_kind(job.kind),
    .job_len(job.len),
    .job_slot(job.slot),
    .job_batch_last(job.batch_last),
    .cpl_cmd_valid(cpl.cmd_valid),
    .cpl_cmd_ready(cpl.cmd_ready),
    .cpl_cmd_addr(cpl.cmd_addr),
    .cpl_valid(cpl.valid),
    .cpl_ready(cpl.ready),
    .cpl_record(record),
    .cpl_done(cpl.done),
    .slot_used(desc_req.valid || state == StAddr || state == StPost),
    .ring_log2({ctl.dring_log2, ctl.cring_log2}),
    .slot_log2({slot_dring_log2, slot_cring_log2}),
    .unit_empty(unit_empty),
    .wr_idle(wr_idle),
    .entries(entries),
    .slots(slot_count),
    .batch_start_wait(state == StHead),
    .search_wait(state == StReread || state == StSearch),
    .search_starved(fetch_starved && fetch_idle),
    .check_taken(u_check.s1_valid),
    .header_wait(state == StSetup),
    .header_done(header_done),
    .fetch_park(state == StPrep),
    .fetch_idle(fetch_idle),
    .check_beat(check_beat),
    .check_stall(check_stall),
    .entry_add(u_check.entry_add),
    .tail_add(u_check.tail_valid),
    .batch_bases({cfg.trace_base, cfg.result_base, cfg.mult_base}),
    .batch_shape({cfg.hash, cfg.layout, cfg.field, cfg.encoding, cfg.height, cfg.col_stride}),
    .batch_names({entries[15:0], tag})
);
