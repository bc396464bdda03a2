// Assertions on the multiplicity counters, bound into every gw_mult
module gw_mult_chk
  import gw_pkg::*;
#(
    parameter  int unsigned LANE_DEPTH = 0,
    localparam int unsigned HeldW      = LANE_DEPTH > 0 ? LANE_DEPTH : 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    start,
    input logic                                    stop,
    input field_e                                  field,
    input encoding_e                               encoding,
    input addr_t                                   mult_base,
    input logic                                    logup,
    input logic                                    lkp_valid,
    input logic                                    lkp_ready,
    input logic      [ LkpLanes-1:0]               lkp_lane_valid,
    input lkp_idx_t  [ LkpLanes-1:0]               lkp_idx,
    input logic                                    lkp_last,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input logic      [         31:0]               req_value,
    input lkp_idx_t                                req_tag,
    input logic                                    rsp_valid,
    input lkp_idx_t                                rsp_tag,
    input logic      [         31:0]               rsp_value,
    input logic                                    cmd_valid,
    input logic                                    cmd_ready,
    input addr_t                                   cmd_addr,
    input logic      [         31:0]               cmd_beats,
    input logic                                    beat_valid,
    input logic                                    beat_ready,
    input data_t                                   beat_data,
    input strb_t                                   beat_strb,
    input logic                                    cnt_valid,
    input logic                                    cnt_ready,
    input lkp_idx_t                                cnt_idx,
    input base_t                                   cnt_value,
    input logic                                    cnt_last,
    input logic                                    table_done,
    input logic                                    clearing,
    input logic                                    empty,
    // Internals
    input logic                                    encoding_pass,
    input logic                                    counting,
    input logic                                    draining,
    input logic      [ LkpLanes-1:0]               lane_pending,
    input logic                                    group_buffered,
    input logic      [ LkpLanes-1:0]               lane_sent,
    input logic      [MultBanks-1:0][LkpLanes-1:0] push,
    input logic      [MultBanks-1:0][LkpLanes-1:0] queued,
    input logic      [MultBanks-1:0][LkpLanes-1:0] grant,
    input logic      [MultBanks-1:0]               bank_busy,
    input logic      [ LkpLanes-1:0]               lane_go,
    input logic      [ LkpLanes-1:0][   HeldW-1:0] held_valid,
    input logic      [ LkpLanes-1:0][   HeldW-1:0] held_pick,
    input logic      [ LkpLanes-1:0][   HeldW-1:0] held_load
);

  localparam int unsigned TotalW = 48;
  localparam int unsigned NarrowCells = DataW / 32;
  localparam int unsigned WideCells = DataW / 64;

  typedef logic [TotalW-1:0] total_t;

  logic                    wide;
  logic                    montgomery;
  logic     [        31:0] table_beats;
  logic                    stop_prev;
  logic                    lkp_fire;
  logic                    req_fire;
  logic                    beat_fire;
  logic                    counted;
  logic                    last_beat;
  logic                    last_request;
  logic                    beat_pending;
  logic                    cmd_pending;
  logic                    req_pending;
  total_t                  events_total;
  total_t                  beat_total;
  total_t                  request_total;
  total_t                  beat_sum;
  logic     [        31:0] beat_count;
  logic                    table_done_prev;
  logic                    lkp_pending;
  logic                    cnt_fire;
  logic                    cnt_pending;
  logic     [        31:0] cnt_count;

  // One watched entry, checked exactly
  lkp_idx_t                watch_next;
  lkp_idx_t                watch_index;
  total_t                  watch_total;
  logic                    watch_beat;
  total_t                  watch_cell;
  total_t                  watch_encoded;
  lkp_idx_t                req_next;

  // Payloads held from the previous cycle
  addr_t                   cmd_addr_prev;
  logic     [        31:0] cmd_beats_prev;
  data_t                   beat_data_prev;
  strb_t                   beat_strb_prev;
  logic     [        31:0] req_value_prev;
  lkp_idx_t                req_tag_prev;
  logic     [LkpLanes-1:0] lkp_lane_valid_prev;
  lkp_idx_t [LkpLanes-1:0] lkp_idx_prev;
  logic                    lkp_last_prev;
  lkp_idx_t                cnt_idx_prev;
  base_t                   cnt_value_prev;
  logic                    cnt_last_prev;

  assign wide         = field == FieldGoldilocks;
  assign montgomery   = encoding == EncMontgomery && !wide;
  assign table_beats  = wide ? 2 * MultTableLines : MultTableLines;
  assign lkp_fire     = lkp_valid && lkp_ready;
  assign req_fire     = req_valid && req_ready;
  assign beat_fire    = beat_valid && beat_ready;
  assign cnt_fire     = cnt_valid && cnt_ready;
  assign counted      = lkp_fire && !stop && !stop_prev;
  assign last_beat    = beat_fire && beat_count == table_beats - 1;
  assign last_request = req_fire && req_tag == lkp_idx_t'(LkpEntries - 1);

  function automatic logic [3:0] lane_count(logic [LkpLanes-1:0] lanes);
    logic [3:0] count = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      count = count + 4'(lanes[lane]);
    end
    return count;
  endfunction

  function automatic logic indices_in_range(logic [LkpLanes-1:0] lanes,
                                            lkp_idx_t [LkpLanes-1:0] indices);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (lanes[lane] && indices[lane] >= lkp_idx_t'(LkpEntries)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [3:0] watch_count(logic [LkpLanes-1:0] lanes,
                                             lkp_idx_t [LkpLanes-1:0] indices, lkp_idx_t watched);
    logic [3:0] count = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      count = count + 4'(lanes[lane] && indices[lane] == watched);
    end
    return count;
  endfunction

  function automatic logic at_most_one(logic [LkpLanes-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Every lane pushes into at most one bank, and only a lane of the offered
  // group that has not gone yet pushes
  function automatic logic pushes_ok(logic [MultBanks-1:0][LkpLanes-1:0] pushed,
                                     logic [LkpLanes-1:0] pending);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      logic [MultBanks-1:0] banks;
      for (int bank = 0; bank < MultBanks; bank++) begin
        banks[bank] = pushed[bank][lane];
      end
      if (!at_most_one(banks) || (|banks && !pending[lane])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic grants_ok(logic [MultBanks-1:0][LkpLanes-1:0] granted,
                                     logic [MultBanks-1:0][LkpLanes-1:0] waiting);
    for (int bank = 0; bank < MultBanks; bank++) begin
      if (!at_most_one(granted[bank]) || (granted[bank] & ~waiting[bank]) != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Cells of a table beat, added up
  always_comb begin
    beat_sum = '0;
    if (wide) begin
      for (int word = 0; word < WideCells; word++) begin
        beat_sum = beat_sum + TotalW'(beat_data[word*64+:64]);
      end
    end else begin
      for (int word = 0; word < NarrowCells; word++) begin
        beat_sum = beat_sum + TotalW'(beat_data[word*32+:32]);
      end
    end
  end

  // Batch totals: events taken, counts sent to the multiply-reduce, counts
  // in the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_prev       <= 1'b0;
      table_done_prev <= 1'b0;
      lkp_pending     <= 1'b0;
      beat_pending    <= 1'b0;
      cmd_pending     <= 1'b0;
      req_pending     <= 1'b0;
      cnt_pending     <= 1'b0;
      cnt_count       <= '0;
      events_total    <= '0;
      beat_total      <= '0;
      request_total   <= '0;
      beat_count      <= '0;
    end else begin
      stop_prev       <= stop;
      beat_pending    <= beat_valid && !beat_ready;
      cmd_pending     <= cmd_valid && !cmd_ready;
      req_pending     <= req_valid && !req_ready;
      cnt_pending     <= cnt_valid && !cnt_ready && !stop;
      lkp_pending     <= lkp_valid && !lkp_ready && !stop;
      table_done_prev <= table_done;
      if (start || stop) begin
        events_total  <= '0;
        beat_total    <= '0;
        request_total <= '0;
        beat_count    <= '0;
        cnt_count     <= '0;
      end else begin
        if (counted) begin
          events_total <= events_total + TotalW'(lane_count(lkp_lane_valid));
        end
        if (beat_fire) begin
          beat_total <= beat_total + beat_sum;
          beat_count <= beat_count + 1'b1;
        end
        if (req_fire) begin
          request_total <= request_total + TotalW'(req_value);
        end
        if (cnt_fire) begin
          cnt_count <= cnt_count + 1'b1;
        end
      end
    end
  end

  // The watched entry moves on at every batch start, so each batch checks one
  // entry in full. A proof can make it a free constant instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_next  <= '0;
      watch_index <= '0;
      watch_total <= '0;
    end else begin
      watch_next <= watch_next == lkp_idx_t'(LkpEntries - 1) ? '0 : watch_next + 1'b1;
      if (start) begin
        watch_index <= watch_next;
      end
      if (start || stop) begin
        watch_total <= '0;
      end else if (counted) begin
        watch_total <= watch_total + TotalW'(watch_count(lkp_lane_valid, lkp_idx, watch_index));
      end
    end
  end

  // The watched entry's encoded count, as written back
  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      watch_encoded <= '0;
    end else if (rsp_valid && rsp_tag == watch_index) begin
      watch_encoded <= TotalW'(rsp_value);
    end
  end

  // Encoding requests go in index order
  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      req_next <= '0;
    end else if (req_fire) begin
      req_next <= req_tag + 1'b1;
    end
  end

  assign watch_beat = wide ? beat_count == 32'(watch_index[LkpIdxW-1:2])
                           : beat_count == 32'(watch_index[LkpIdxW-1:3]);
  assign watch_cell = wide ? TotalW'(beat_data[watch_index[1:0]*64+:64])
                           : TotalW'(beat_data[watch_index[2:0]*32+:32]);

  a_watch_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_fire && watch_beat && !montgomery && !stop && watch_cell != watch_total));

  a_watch_encoding :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_fire && req_tag == watch_index && montgomery && !stop
      && TotalW'(req_value) != watch_total));

  // Each count is encoded exactly once, and the flush carries the result
  a_encode_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_fire && !stop && req_tag != req_next));

  a_watch_encoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_fire && watch_beat && montgomery && !stop && watch_cell != watch_encoded));

  // Conservation: every event taken in a batch is in exactly one count
  a_conserve_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(last_beat && !montgomery && !stop && events_total != beat_total + beat_sum));

  a_conserve_encoding :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(last_request && montgomery && !stop && events_total != request_total + TotalW'(req_value)));

  // logUp pass: the counts go to the multiply-reduce unencoded in either
  // encoding, and leave once each, in entry order, as c R mod p
  a_logup_watch_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_fire && req_tag == watch_index && logup && !stop && TotalW'(req_value) != watch_total));

  a_logup_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(last_request && logup && !stop && events_total != request_total + TotalW'(req_value)));

  a_logup_watch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cnt_fire && cnt_idx == watch_index && !stop && TotalW'(cnt_value) != watch_encoded));

  a_logup_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cnt_valid && !stop && 32'(cnt_idx) != cnt_count));

  a_logup_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cnt_fire && !stop && cnt_count >= LkpEntries));

  a_logup_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cnt_valid && cnt_last != (cnt_idx == lkp_idx_t'(LkpEntries - 1))));

  a_logup_below_p :
  assert property (@(posedge clk) disable iff (!rst_n) !(cnt_valid && cnt_value >= BaseW'(BabyBearP)));

  a_logup_no_table :
  assert property (@(posedge clk) disable iff (!rst_n) !(logup && (cmd_valid || beat_valid)));

  a_logup_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(cnt_valid && !logup));

  a_table_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_fire && !stop && beat_count >= table_beats));

  // Handshakes: an offer stays, unchanged, until it is taken
  always_ff @(posedge clk) begin
    cmd_addr_prev       <= cmd_addr;
    cmd_beats_prev      <= cmd_beats;
    beat_data_prev      <= beat_data;
    beat_strb_prev      <= beat_strb;
    req_value_prev      <= req_value;
    req_tag_prev        <= req_tag;
    lkp_lane_valid_prev <= lkp_lane_valid;
    lkp_idx_prev        <= lkp_idx;
    lkp_last_prev       <= lkp_last;
  end

  always_ff @(posedge clk) begin
    cnt_idx_prev   <= cnt_idx;
    cnt_value_prev <= cnt_value;
    cnt_last_prev  <= cnt_last;
  end

  a_cnt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cnt_pending && !stop && !(cnt_valid && cnt_idx == cnt_idx_prev
      && cnt_value == cnt_value_prev && cnt_last == cnt_last_prev)));

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cmd_pending && !(cmd_valid && cmd_addr == cmd_addr_prev && cmd_beats == cmd_beats_prev)));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_pending && !(beat_valid && beat_data == beat_data_prev
      && beat_strb == beat_strb_prev)));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_pending && !(req_valid && req_value == req_value_prev && req_tag == req_tag_prev)));

  a_lkp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lkp_pending && !stop && !(lkp_valid && lkp_lane_valid == lkp_lane_valid_prev
      && lkp_idx == lkp_idx_prev && lkp_last == lkp_last_prev)));

  a_cmd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cmd_valid && (cmd_addr != mult_base || cmd_beats != table_beats)));

  a_beat_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && beat_strb != '1));

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) !(lkp_valid && !indices_in_range(
      lkp_lane_valid, lkp_idx
  )));

  // Lanes go only from a buffered group
  a_sent_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) lane_sent == '0 || group_buffered);

  // Queues
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (push & queued & ~grant) == '0);

  a_push_lane :
  assert property (@(posedge clk) disable iff (!rst_n) pushes_ok(push, lane_pending));

  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grants_ok(grant, queued));

  // Lane buffers: a lane of the group buffer goes into exactly one free
  // entry, an entry leaves into exactly one bank queue, and an entry waits
  // at most one round of a bank's pick for itself and for each older entry
  // of its lane
  localparam int unsigned HeldWaitW = $clog2(LkpLanes * HeldW) + 1;

  logic [LkpLanes-1:0][HeldW-1:0][HeldWaitW-1:0] held_waited;
  logic                                          held_moves_good;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LkpLanes; lane++) begin
      for (int entry = 0; entry < HeldW; entry++) begin
        if (!rst_n || stop || !held_valid[lane][entry] || held_pick[lane][entry]) begin
          held_waited[lane][entry] <= '0;
        end else begin
          held_waited[lane][entry] <= held_waited[lane][entry] + 1'b1;
        end
      end
    end
  end

  function automatic logic held_moves_ok(
      logic [LkpLanes-1:0] going, logic [LkpLanes-1:0][HeldW-1:0] loads,
      logic [LkpLanes-1:0][HeldW-1:0] picks, logic [MultBanks-1:0][LkpLanes-1:0] pushed);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      logic [MultBanks-1:0] banks;
      for (int bank = 0; bank < MultBanks; bank++) begin
        banks[bank] = pushed[bank][lane];
      end
      if ((loads[lane] & (loads[lane] - 1'b1)) != '0 || (picks[lane] & (picks[lane] - 1'b1)) != '0
          || going[lane] != (loads[lane] != '0) || (banks != '0) != (picks[lane] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic held_waits_bounded(
      logic [LkpLanes-1:0][HeldW-1:0][HeldWaitW-1:0] cycles);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      for (int entry = 0; entry < HeldW; entry++) begin
        if (cycles[lane][entry] >= HeldWaitW'(LkpLanes * HeldW)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_held_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) (held_load & held_valid & ~held_pick) == '0);

  a_held_pick_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (held_pick & ~held_valid) == '0);

  assign held_moves_good = LANE_DEPTH == 0 || held_moves_ok(lane_go, held_load, held_pick, push);

  a_held_moves :
  assert property (@(posedge clk) disable iff (!rst_n) held_moves_good);

  a_held_wait :
  assert property (@(posedge clk) disable iff (!rst_n) held_waits_bounded(held_waited));

  // Nothing stays in a lane buffer past the drain or a batch stop
  a_held_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !(held_valid != '0 && !counting));

  a_held_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !(stop_prev && held_valid != '0));

  a_held_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(empty && held_valid != '0));

  // Lane buffers empty once the drain condition holds
  a_held_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(draining && !group_buffered && lane_sent == '0 && bank_busy == '0 && held_valid != '0));

  // Clearing after reset. A batch stop during the pass still takes and drops
  // events.
  a_clearing_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) !(clearing && lkp_ready && !stop_prev));

  a_clearing_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(clearing && lkp_fire && !stop_prev));

  // Multiply-reduce traffic only in the encoding pass
  a_req_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_valid && !req_pending && !encoding_pass));

  a_rsp_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_valid && !stop && !encoding_pass));

  // Batch stop: events are taken and dropped, and nothing new is offered from
  // the cycle after stop rises
  a_stop_takes :
  assert property (@(posedge clk) disable iff (!rst_n) !(stop && stop_prev && !lkp_ready));

  a_stop_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(stop && stop_prev && beat_valid && !beat_pending));

  a_stop_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(stop && stop_prev && cmd_valid && !cmd_pending));

  a_stop_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) !(stop && stop_prev && cnt_valid));

  a_stop_no_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(stop && stop_prev && req_valid && !req_pending));

  // Status levels
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(empty && (beat_valid || cmd_valid || req_valid || cnt_valid || clearing)));

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(table_done && (beat_valid || cmd_valid || cnt_valid)));

  a_done_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(table_done && !table_done_prev && !logup && (stop || beat_count != table_beats)));

  a_done_after_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(table_done && !table_done_prev && logup && (stop || cnt_count != LkpEntries)));

endmodule

bind gw_mult gw_mult_chk #(
    .LANE_DEPTH(LANE_DEPTH)
) u_gw_mult_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (cfg.start),
    .stop          (cfg.stop),
    .field         (cfg.field),
    .encoding      (cfg.encoding),
    .mult_base     (cfg.mult_base),
    .logup         (logup_pass),
    .lkp_valid     (lkp.valid),
    .lkp_ready     (lkp.ready),
    .lkp_lane_valid(lkp.lane_valid),
    .lkp_idx       (lkp.idx),
    .lkp_last      (lkp.last),
    .req_valid     (redc.req_valid),
    .req_ready     (redc.req_ready),
    .req_value     (redc.req_value),
    .req_tag       (redc.req_tag),
    .rsp_valid     (redc.rsp_valid),
    .rsp_tag       (redc.rsp_tag),
    .rsp_value     (redc.rsp_value),
    .cmd_valid     (table_src.cmd_valid),
    .cmd_ready     (table_src.cmd_ready),
    .cmd_addr      (table_src.cmd_addr),
    .cmd_beats     (table_src.cmd_beats),
    .beat_valid    (table_src.valid),
    .beat_ready    (table_src.ready),
    .beat_data     (table_src.data),
    .beat_strb     (table_src.strb),
    .cnt_valid     (cnt.valid),
    .cnt_ready     (cnt.ready),
    .cnt_idx       (cnt.idx),
    .cnt_value     (cnt.value),
    .cnt_last      (cnt.last),
    .table_done    (table_done),
    .clearing      (clearing),
    .empty         (empty),
    .encoding_pass (state == MultEncode),
    .counting      (state == MultCount || state == MultDrain),
    .draining      (state == MultDrain),
    .lane_pending  (LANE_DEPTH == 0 ? (pend_valid ? pend_keep & ~lane_sent : '0) : lane_held),
    .group_buffered(pend_valid),
    .lane_sent     (lane_sent),
    .push          (push),
    .queued        (queued),
    .grant         (grant),
    .bank_busy     (bank_busy),
    .lane_go       (lane_go),
    .held_valid    (held_valid),
    .held_pick     (held_pick),
    .held_load     (held_load)
);
