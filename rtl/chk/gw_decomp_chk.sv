// Assertions on the row decomposer, bound into every gw_decomp
module gw_decomp_chk
  import gw_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      stop,
    input field_e                    field,
    input logic                      keccak,
    input logic                      ripemd,
    input logic                      row_valid,
    input logic                      row_ready,
    input row_rec_t                  row_rec,
    input logic                      gop_valid,
    input logic                      gop_ready,
    input gop_kind_e                 gop_kind,
    input logic     [           1:0] gop_shift,
    input logic     [          31:0] gop_p,
    input logic     [          31:0] gop_q,
    input kec_ctl_t                  gop_ctl,
    input logic                      gop_last,
    input logic                      cell_valid,
    input logic                      cell_ready,
    input group_t                    cell_cells,
    input logic     [GroupCells-1:0] cell_mask,
    input logic                      cell_row_end,
    input logic                      lkp_valid,
    input logic                      lkp_ready,
    input logic     [  LkpLanes-1:0] lkp_lane_valid,
    input lkp_idx_t [  LkpLanes-1:0] lkp_idx,
    input logic                      lkp_last,
    input logic                      start,
    input rows_t                     real_rows,
    input logic                      logup,
    input logic                      hlkp_valid,
    input logic                      hlkp_ready,
    input logic     [  LkpLanes-1:0] hlkp_lanes,
    input lkp_idx_t [  LkpLanes-1:0] hlkp_idx,
    input logic     [LogupSlotW-1:0] hlkp_slot,
    input logic                      hlkp_row_last,
    input logic                      hlkp_batch_end,
    input logic                      empty,
    // Pipeline internals
    input logic                      taken,
    input logic     [ GroupIdxW-1:0] group_idx,
    input logic                      record_first,
    input logic                      cur_final,
    input logic                      cur_batch_last,
    input logic                      load,
    input logic                      has_lkp,
    input logic                      op_valid,
    input gop_kind_e                 op_kind,
    input logic     [           1:0] op_shift,
    input logic                      op_last
);

  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(RowGroups - 1);
  localparam logic [GroupIdxW-1:0] CarryGroup = GroupIdxW'(25);
  localparam logic [GroupIdxW-1:0] FinalCarryGroup = GroupIdxW'(27);

  // Lanes that make a lookup, per row kind
  function automatic logic [LkpLanes-1:0] lookup_lanes(logic [GroupIdxW-1:0] group,
                                                       logic final_row);
    if (final_row) begin
      return (group == CarryGroup || group == FinalCarryGroup) ? '1 : '0;
    end
    if (group == CarryGroup) begin
      return 8'h3f;
    end
    return (group[0] && group < LastGroup) ? '1 : '0;
  endfunction

  // RIPEMD-160 rows: lookups on the odd groups of each step-line, four carries
  // at its end, and in the feed-forward row the carries and both T_79 groups
  function automatic logic [LkpLanes-1:0] ripemd_lanes(logic [GroupIdxW-1:0] group,
                                                       logic final_row);
    if (final_row) begin
      case (group)
        6'd1, 6'd5, 6'd7: return '1;
        6'd3: return 8'h03;
        default: return '0;
      endcase
    end
    if (group >= GroupIdxW'(RmdTailGroup)) begin
      return '0;
    end
    if (group == 6'd9 || group == 6'd19 || group == 6'd29 || group == 6'd39) begin
      return 8'h0f;
    end
    return group[0] ? '1 : '0;
  endfunction

  function automatic logic ripemd_take_group(logic [GroupIdxW-1:0] group, logic final_row);
    return group == 6'd1 || (!final_row && (group == 6'd11 || group == 6'd21 || group == 6'd31
                                            || group == 6'd41));
  endfunction

  // Keccak rows: zero groups at 6, 13, 20, 27, 34 and 41, control at 48
  function automatic logic keccak_spacer(logic [GroupIdxW-1:0] group);
    return group % 7 == 6;
  endfunction

  function automatic logic kind_has_lookups(gop_kind_e kind);
    return kind == GopXor || kind == GopAndNot || kind == GopSplitLo;
  endfunction

  function automatic logic kind_reads_p(gop_kind_e kind);
    return kind == GopXor || kind == GopAndNot;
  endfunction

  function automatic logic kind_reads_q(gop_kind_e kind);
    return kind != GopZero && kind != GopControl;
  endfunction

  function automatic logic indices_in_range(lkp_idx_t [LkpLanes-1:0] indices);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (indices[lane] >= lkp_idx_t'(LkpEntries)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Helper slots of the trace layout: SHA-256 odd groups 1 to 47, RIPEMD-160
  // odd groups 1 to 39, and Keccak operation k in group k + k / 6
  localparam logic [GroupIdxW-1:0] ShaLastSlot = GroupIdxW'(47);
  localparam logic [GroupIdxW-1:0] RipemdLastSlot = GroupIdxW'(39);
  localparam logic [GroupIdxW-1:0] KeccakLastSlot = GroupIdxW'(47);
  localparam int unsigned SlotQueueDepth = 4;
  localparam int unsigned SlotCountW = $clog2(SlotQueueDepth + 1);
  localparam int unsigned SlotIndexW = $clog2(SlotQueueDepth);

  function automatic logic slot_group(logic [GroupIdxW-1:0] group, logic on_keccak,
                                      logic on_ripemd);
    if (on_keccak) begin
      return !keccak_spacer(group);
    end
    return group[0] && group <= (on_ripemd ? RipemdLastSlot : ShaLastSlot);
  endfunction

  function automatic logic [LogupSlotW-1:0] slot_of(logic [GroupIdxW-1:0] group, logic on_keccak);
    return on_keccak ? group - group / GroupIdxW'(7) : group >> 1;
  endfunction

  function automatic logic last_slot_group(logic [GroupIdxW-1:0] group, logic on_keccak,
                                           logic on_ripemd);
    if (on_keccak) begin
      return group == KeccakLastSlot;
    end
    return group == (on_ripemd ? RipemdLastSlot : ShaLastSlot);
  endfunction

  // Group shadows of the output registers
  logic [GroupIdxW-1:0] cell_group;
  logic [GroupIdxW-1:0] lkp_group;
  logic                 lkp_final;
  logic                 lkp_batch_last;
  logic                 lkp_keccak;
  logic                 lkp_ripemd;
  gop_kind_e            lkp_kind;
  logic                 lkp_op_last;
  logic [GroupIdxW-1:0] row_groups;
  logic                 cell_fire_prev;

  always_ff @(posedge clk) begin
    if (load) begin
      cell_group <= group_idx;
    end
    if (load && has_lkp) begin
      lkp_group      <= group_idx;
      lkp_final      <= cur_final;
      lkp_batch_last <= cur_batch_last;
      lkp_keccak     <= keccak;
      lkp_ripemd     <= ripemd;
      lkp_kind       <= op_kind;
      lkp_op_last    <= op_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      row_groups     <= '0;
      cell_fire_prev <= 1'b0;
    end else begin
      cell_fire_prev <= cell_valid && cell_ready;
      if (cell_valid && cell_ready) begin
        row_groups <= cell_row_end ? '0 : row_groups + 1'b1;
      end
    end
  end

  // Helper groups. Besides its own row of slots, the checker queues the
  // lookup groups of each output that the other output has not sent yet.
  typedef struct packed {
    logic [GroupIdxW-1:0]    group;
    logic [LkpLanes-1:0]     lanes;
    lkp_idx_t [LkpLanes-1:0] idx;
  } slot_lookup_t;

  logic                          hlkp_fire;
  logic                          lkp_fire;
  logic                          marker;
  logic         [ GroupIdxW-1:0] hlkp_group;
  logic                          hlkp_keccak;
  logic                          hlkp_ripemd;
  logic                          row_end_last;
  logic                          row_open;
  logic         [LogupSlotW-1:0] prev_slot;
  logic                          rows_owed;
  logic                          ended;
  logic                          mult_push;
  logic                          helper_push;
  logic                          matched;
  slot_lookup_t                  mult_queue   [SlotQueueDepth];
  slot_lookup_t                  helper_queue [SlotQueueDepth];
  logic         [SlotCountW-1:0] mult_count;
  logic         [SlotCountW-1:0] helper_count;

  assign hlkp_fire   = hlkp_valid && hlkp_ready && !stop;
  assign lkp_fire    = lkp_valid && lkp_ready && !stop;
  assign marker      = hlkp_batch_end && !hlkp_row_last;
  assign mult_push   = lkp_fire && logup && lkp_lane_valid != '0;
  assign helper_push = hlkp_fire && !marker && hlkp_lanes != '0;
  assign matched     = mult_count != '0 && helper_count != '0;

  always_ff @(posedge clk) begin
    if (load && logup && slot_group(group_idx, keccak, ripemd)) begin
      hlkp_group  <= group_idx;
      hlkp_keccak <= keccak;
      hlkp_ripemd <= ripemd;
    end
    if (load && logup && group_idx == LastGroup) begin
      row_end_last <= keccak ? op_last : cur_final && cur_batch_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      row_open     <= 1'b0;
      rows_owed    <= 1'b0;
      ended        <= 1'b0;
      mult_count   <= '0;
      helper_count <= '0;
    end else begin
      if (hlkp_fire && !marker) begin
        row_open  <= !hlkp_row_last;
        prev_slot <= hlkp_slot;
      end
      if (load && logup && group_idx == LastGroup) begin
        rows_owed <= 1'b1;
      end else if (hlkp_fire && hlkp_row_last) begin
        rows_owed <= 1'b0;
      end
      if (start) begin
        ended <= 1'b0;
      end else if (hlkp_fire && hlkp_batch_end) begin
        ended <= 1'b1;
      end

      // Queues, popped in pairs
      for (int i = 0; i < SlotQueueDepth - 1; i++) begin
        if (matched) begin
          mult_queue[i]   <= mult_queue[i+1];
          helper_queue[i] <= helper_queue[i+1];
        end
      end
      if (mult_push) begin
        mult_queue[SlotIndexW'(mult_count-SlotCountW'(matched))] <= '{
            group: lkp_group,
            lanes: lkp_lane_valid,
            idx: lkp_idx
        };
      end
      if (helper_push) begin
        helper_queue[SlotIndexW'(helper_count-SlotCountW'(matched))] <= '{
            group: hlkp_group,
            lanes: hlkp_lanes,
            idx: hlkp_idx
        };
      end
      mult_count   <= mult_count + SlotCountW'(mult_push) - SlotCountW'(matched);
      helper_count <= helper_count + SlotCountW'(helper_push) - SlotCountW'(matched);
    end
  end

  a_hlkp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_valid && !hlkp_ready |=> hlkp_valid && $stable(
      hlkp_lanes
  ) && $stable(
      hlkp_idx
  ) && $stable(
      hlkp_slot
  ) && $stable(
      hlkp_row_last
  ) && $stable(
      hlkp_batch_end
  ));

  a_hlkp_reset :
  assert property (@(posedge clk) !rst_n |=> !hlkp_valid);

  a_hlkp_trace_pass :
  assert property (@(posedge clk) disable iff (!rst_n || stop) !logup |-> !hlkp_valid);

  a_logup_no_cells :
  assert property (@(posedge clk) disable iff (!rst_n || stop) logup |-> !cell_valid);

  a_logup_start :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    start && logup |-> !hlkp_valid && !rows_owed && !load);

  // Slots in order, every slot of a row, and the row's last one marked once
  a_hlkp_slot :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_valid && !marker
      |-> hlkp_slot == slot_of(hlkp_group, hlkp_keccak)
          && hlkp_row_last == last_slot_group(hlkp_group, hlkp_keccak, hlkp_ripemd));

  a_hlkp_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_fire && !marker && row_open |-> hlkp_slot > prev_slot);

  a_hlkp_slot_every :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_fire && !marker |-> hlkp_slot == (row_open ? prev_slot + 1'b1 : '0));

  a_hlkp_row_last :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_fire && !marker |-> hlkp_row_last == rows_owed);

  a_hlkp_row_owed :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load && logup && group_idx == LastGroup |-> !rows_owed);

  // The batch end comes with the row whose last group carries gw_mult's last,
  // or alone in a batch without real rows
  a_hlkp_batch_end :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_valid && hlkp_row_last |-> hlkp_batch_end == row_end_last);

  a_hlkp_marker :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_valid && marker |-> real_rows == '0 && hlkp_lanes == '0);

  a_hlkp_one_end :
  assert property (@(posedge clk) disable iff (!rst_n || stop) hlkp_valid |-> !ended);

  // Every lookup group of a logUp pass has a slot and leaves on both outputs
  // with the same lanes and indices
  a_lookup_slot :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && logup && lkp_lane_valid != '0 |-> slot_group(lkp_group, lkp_keccak, lkp_ripemd));

  a_hlkp_lookups :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    matched |-> mult_queue[0] == helper_queue[0]);

  a_hlkp_lookups_room :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    mult_count < SlotCountW'(SlotQueueDepth) && helper_count < SlotCountW'(SlotQueueDepth));

  a_hlkp_lookups_drained :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    empty |=> mult_count == '0 && helper_count == '0);

  c_hlkp_marker :
  cover property (@(posedge clk) disable iff (!rst_n || stop) hlkp_fire && marker);

  c_hlkp_batch_end :
  cover property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_fire && hlkp_row_last && hlkp_batch_end);

  c_hlkp_fork_wait :
  cover property (@(posedge clk) disable iff (!rst_n || stop)
    hlkp_valid && !hlkp_ready && lkp_valid && lkp_ready);

  c_lkp_fork_wait :
  cover property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && !lkp_ready && hlkp_valid && hlkp_ready);

  // Handshakes
  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && !row_ready |=> row_valid && $stable(
      row_rec
  ));

  a_cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cell_valid && !cell_ready |=> cell_valid && $stable(
      cell_cells
  ) && $stable(
      cell_row_end
  ) && $stable(
      cell_mask
  ));

  a_lkp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && !lkp_ready |=> lkp_valid && $stable(
      lkp_lane_valid
  ) && $stable(
      lkp_idx
  ) && $stable(
      lkp_last
  ));

  // A SHA-256 record is read in place for groups 0 to 20 and a RIPEMD-160
  // record for its first group
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    !keccak && !taken && !record_first |-> row_valid);

  a_take_group :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && row_ready |-> (ripemd ? ripemd_take_group(group_idx, cur_final)
                                       : group_idx == GroupIdxW'(21)));

  a_cell_mask :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid |-> cell_mask == '1);

  a_goldilocks_rate :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    field == FieldGoldilocks && cell_fire_prev |-> !(cell_valid && cell_ready));

  // Group order
  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) group_idx <= LastGroup);

  a_row_length :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cell_valid && cell_ready |-> (cell_row_end ? row_groups == LastGroup : row_groups < LastGroup));

  a_row_end :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    cell_valid |-> cell_row_end == (cell_group == LastGroup));

  // Lookups
  a_lookup_sent :
  assert property (@(posedge clk) disable iff (!rst_n || stop) load && !keccak && !ripemd
                                                               && lookup_lanes(
      group_idx, cur_final
  ) != '0 |-> has_lkp);

  a_lookup_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && !lkp_keccak && !lkp_ripemd |-> lkp_lane_valid == lookup_lanes(
      lkp_group, lkp_final
  ));

  // The first group of a RIPEMD-160 record loads before ctrl_q has its row
  // kind, but that group makes no lookup in either kind
  a_ripemd_lookup_sent :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load && ripemd && !record_first && ripemd_lanes(group_idx, cur_final) != '0 |-> has_lkp);

  a_ripemd_lookup_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && lkp_ripemd |-> lkp_lane_valid == ripemd_lanes(lkp_group, lkp_final));

  a_lookup_last :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && !lkp_keccak
      |-> lkp_last == (lkp_group == LastGroup && lkp_final && lkp_batch_last));

  // Keccak operations
  a_gop_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    gop_valid && !gop_ready |=> gop_valid && $stable(
      gop_kind
  ) && $stable(
      gop_shift
  ) && $stable(
      gop_last
  ) && (!kind_reads_p(
      gop_kind
  ) || $stable(
      gop_p
  )) && (!kind_reads_q(
      gop_kind
  ) || $stable(
      gop_q
  )) && (gop_kind != GopControl || $stable(
      gop_ctl
  )));

  a_gop_reset :
  assert property (@(posedge clk) !rst_n |-> !gop_ready);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    (gop_valid || op_valid) |-> keccak);

  a_no_records :
  assert property (@(posedge clk) disable iff (!rst_n || stop) row_valid |-> !keccak);

  a_keccak_spacers :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load && keccak |-> (keccak_spacer(group_idx) ? (op_kind == (group_idx == LastGroup ? GopControl
                                                                                         : GopZero))
                                                  : (op_kind != GopZero && op_kind != GopControl)));

  a_keccak_shift :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load && keccak && (op_kind == GopSplitLo || op_kind == GopSplitHi) |-> op_shift != 2'd0);

  a_keccak_last_group :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load && keccak && op_last |-> group_idx == LastGroup);

  a_keccak_lookup_sent :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    load && keccak |-> has_lkp == (kind_has_lookups(op_kind) || op_last));

  a_keccak_lookup_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    lkp_valid && lkp_keccak |-> lkp_lane_valid == (kind_has_lookups(lkp_kind) ? 8'hff : 8'h00)
                                && lkp_last == lkp_op_last);

  c_keccak_last :
  cover property (@(posedge clk) disable iff (!rst_n || stop) lkp_valid && lkp_keccak && lkp_last);

  c_keccak_wait :
  cover property (@(posedge clk) disable iff (!rst_n || stop) gop_valid && !gop_ready);

  for (genvar kind = int'(GopLimbs); kind <= int'(GopSplitHi); kind++) begin : g_kind
    c_kind :
    cover property (@(posedge clk) disable iff (!rst_n || stop)
      load && keccak && op_kind == gop_kind_e'(kind));
  end

  for (genvar shift = 1; shift < 4; shift++) begin : g_shift
    c_split_lo :
    cover property (@(posedge clk) disable iff (!rst_n || stop)
      load && keccak && op_kind == GopSplitLo && op_shift == 2'(shift));

    c_split_hi :
    cover property (@(posedge clk) disable iff (!rst_n || stop)
      load && keccak && op_kind == GopSplitHi && op_shift == 2'(shift));
  end

  // Batch stop and empty
  // A Keccak operation may be on offer straight from gw_keccak, but none is held
  a_stop_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |=> !cell_valid && !lkp_valid && !hlkp_valid && !taken && group_idx == '0
             && (!op_valid || gop_valid));

  a_stop_takes :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> row_ready && (!keccak || gop_ready));

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    empty |-> !cell_valid && !lkp_valid && !hlkp_valid && !rows_owed && !taken && group_idx == '0
              && (!op_valid || gop_valid));

  // RIPEMD-160 records leave their unused words and carries zero
  a_ripemd_step_words :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && ripemd && !row_rec.ctrl.final_row
      |-> row_rec.word[RecWords-1:RmdRecD+1] == '0
          && row_rec.carry[RecCarries-1:RmdRecCtHi+1] == '0);

  a_ripemd_final_words :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && ripemd && row_rec.ctrl.final_row
      |-> row_rec.word[RecWords-1:RmdRecRightT+1] == '0 && row_rec.carry[RecCarries-1:10] == '0
          && row_rec.ctrl.round == 6'(RmdStepRows));

  a_ripemd_step_row :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && ripemd && !row_rec.ctrl.final_row |-> row_rec.ctrl.round < 6'(RmdStepRows));

  for (genvar func = 0; func < 5; func++) begin : g_ripemd_function
    c_ripemd_function :
    cover property (@(posedge clk) disable iff (!rst_n || stop)
      row_valid && row_ready && ripemd && !cur_final && row_rec.ctrl.func == 3'(func));
  end

  for (genvar split = 0; split < 4; split++) begin : g_ripemd_split
    c_ripemd_split :
    cover property (@(posedge clk) disable iff (!rst_n || stop)
      row_valid && row_ready && ripemd && group_idx < GroupIdxW'(RmdTailGroup)
        && row_rec.ctrl.split == 2'(split));
  end

  c_ripemd_final :
  cover property (@(posedge clk) disable iff (!rst_n || stop) lkp_valid && lkp_ripemd && lkp_last);

  // Rounds 0 to 15 carry no schedule words
  a_early_schedule :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    row_valid && !ripemd && !row_rec.ctrl.final_row && row_rec.ctrl.round < 6'd16
      |-> row_rec.word[RecW2] == '0 && row_rec.word[RecW7] == '0 && row_rec.word[RecW15] == '0
        && row_rec.word[RecW16] == '0 && row_rec.carry[RecCwLo] == '0
        && row_rec.carry[RecCwHi] == '0);

endmodule

bind gw_decomp gw_decomp_chk u_gw_decomp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .stop          (cfg.stop),
    .field         (cfg.field),
    .keccak        (keccak),
    .ripemd        (ripemd),
    .row_valid     (row.valid),
    .row_ready     (row.ready),
    .row_rec       (row.rec),
    .gop_valid     (gop.valid),
    .gop_ready     (gop.ready),
    .gop_kind      (gop.kind),
    .gop_shift     (gop.shift),
    .gop_p         (gop.p),
    .gop_q         (gop.q),
    .gop_ctl       (gop.control(gop.p, gop.q)),
    .gop_last      (gop.last),
    .cell_valid    (cells.valid),
    .cell_ready    (cells.ready),
    .cell_cells    (cells.cells),
    .cell_mask     (cells.mask),
    .cell_row_end  (cells.row_end),
    .lkp_valid     (lkp.valid),
    .lkp_ready     (lkp.ready),
    .lkp_lane_valid(lkp.lane_valid),
    .lkp_idx       (lkp.idx),
    .lkp_last      (lkp.last),
    .start         (cfg.start),
    .real_rows     (cfg.real_rows),
    .logup         (LOGUP && cfg.logup),
    .hlkp_valid    (hlkp.valid),
    .hlkp_ready    (hlkp.ready),
    .hlkp_lanes    (hlkp.lane_valid),
    .hlkp_idx      (hlkp.idx),
    .hlkp_slot     (hlkp.slot),
    .hlkp_row_last (hlkp.row_last),
    .hlkp_batch_end(hlkp.batch_end),
    .empty         (empty),
    .taken         (taken_q),
    .group_idx     (group_idx),
    .record_first  (record_first),
    .cur_final     (ctrl_q.final_row),
    .cur_batch_last(ctrl_q.batch_last),
    .load          (load),
    .has_lkp       (has_lkp),
    .op_valid      (operation_valid),
    .op_kind       (operation.kind),
    .op_shift      (operation.shift),
    .op_last       (operation.last)
);
