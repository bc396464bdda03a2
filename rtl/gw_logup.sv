// logUp path of a logUp pass: the inverse table, the helper builder, the table
// side and the write order of the helper rows. At the pass's start we build
// the table unless its tag matches, and the helper builder takes no group
// until the table is valid. Its beats are reordered on the way to gw_wdma:
// the head padding rows' slot beats go first, each real row's Z beat is held
// and sent after the next row's slot beats, and the head rows' Z beats go
// last. The table side takes the counts once the helper builder has made its
// last read, and the two share the bank read ports in that order.
module gw_logup
  import gw_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
           gw_cfg_if.dst  cfg,
           gw_hlkp_if.dst hlkp,
           gw_cnt_if.dst  cnt,
           gw_wsrc_if.src trace,
           gw_wsrc_if.src table_src,
    output logic          trace_done,
    output logic          table_done,
    output logic          empty
);

  localparam int unsigned ProductTagW = 3;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - BeatShift;
  localparam int unsigned RowBeatW = 7;
  localparam int unsigned HeadRows = 8;
  localparam int unsigned HeadW = $clog2(HeadRows + 1);
  localparam int unsigned SetupSteps = 8;
  localparam int unsigned SetupW = $clog2(SetupSteps);
  localparam int unsigned TermSteps = 4;
  localparam int unsigned OpenW = 7;
  localparam int unsigned CellBits = 32;

  typedef logic [BeatAddrW-1:0] beat_addr_t;
  typedef logic [RowBeatW-1:0] row_beat_t;

  typedef enum logic [2:0] {
    CmdIdle,
    CmdSetup,
    CmdHead,
    CmdReal,
    CmdLastZ,
    CmdTail,
    CmdAdjust,
    CmdHeadZ
  } cmd_e;

  typedef enum logic [2:0] {
    BeatIdle,
    BeatSetup,
    BeatHead,
    BeatReal,
    BeatLastZ,
    BeatTail,
    BeatHeadZ
  } beat_e;

  // Pass
  logic                             pass_start;
  logic                             trace_active;
  logic                             trace_end;
  logic                             side_open;
  logic                             rows_read;
  logic       [    SetupW-1:0]      setup_step;
  logic                             setup_end;

  // Row geometry of the hash, in beats
  logic       [LogupSlotW-1:0]      slots;
  row_beat_t                        slot_beats;
  row_beat_t                        row_beats;
  row_beat_t                        next_slots;
  logic       [ TermSteps-1:0][2:0] term_shift;
  logic       [ TermSteps-1:0]      term_used;

  // Padding split: gap = height - real rows, head = min(gap, 8), tail the rest
  rows_t                            gap_rows;
  logic       [     HeadW-1:0]      head_rows;
  rows_t                            tail_rows;
  rows_t                            head_first;
  logic                             has_real;
  logic                             has_head;
  logic                             has_tail;

  // Commands
  cmd_e                             cmd_state;
  rows_t                            cmd_rows_left;
  logic                             cmd_first;
  logic                             cmd_z;
  logic                             cmd_valid;
  row_beat_t                        cmd_beats;
  beat_addr_t                       cmd_addr;
  beat_addr_t                       addr_step;
  logic                             addr_reload;
  logic                             cmd_fire;
  logic                             cmd_row_end;
  logic       [     OpenW-1:0]      cmd_open;

  // Beats
  beat_e                            beat_state;
  rows_t                            beat_rows_left;
  row_beat_t                        beat_count;
  logic                             hold_valid;
  ext_t                             hold_z;
  logic                             out_valid;
  logic                             out_hold;
  logic                             out_zero;
  logic                             beat_fire;
  logic                             helper_take;
  logic                             helper_z_take;
  logic                             beat_row_end;

  // Units
  gw_hlkp_if helper_hlkp ();
  gw_cnt_if side_cnt ();
  gw_inv_if table_inv ();
  gw_inv_if helper_inv ();
  gw_inv_if side_inv ();

  logic                    table_start;
  logic                    table_busy;
  logic                    table_built;
  logic                    table_valid;
  logic                    table_match;
  logic                    table_open;
  logic                    product_valid;
  base_t                   product_a;
  base_t                   product_b;
  logic  [ProductTagW-1:0] product_tag;
  logic                    product_out_valid;
  base_t                   product_out_value;
  logic  [ProductTagW-1:0] product_out_tag;
  logic                    helper_valid;
  logic                    helper_ready;
  data_t                   helper_data;
  logic                    helper_row_last;
  logic                    helper_pass_last;
  logic                    side_busy;
  logic                    side_done;
  logic                    side_err;

  assign pass_start = cfg.start && cfg.logup && !cfg.stop;

  // Row geometry: n slots, 2n slot beats and 2n + 1 beats a row, which is
  // 32 + 16 + 1 for SHA-256, 32 + 8 + 1 for RIPEMD-160 and 64 + 16 + 4 + 1
  // for Keccak
  always_comb begin
    case (cfg.hash)
      HashRipemd160: begin
        slots      = LogupSlotW'(20);
        term_shift = {3'd0, 3'd0, 3'd3, 3'd5};
        term_used  = 4'b0111;
      end
      HashKeccak256, HashSha3_256: begin
        slots      = LogupSlotW'(42);
        term_shift = {3'd0, 3'd2, 3'd4, 3'd6};
        term_used  = 4'b1111;
      end
      default: begin
        slots      = LogupSlotW'(24);
        term_shift = {3'd0, 3'd0, 3'd4, 3'd5};
        term_used  = 4'b0111;
      end
    endcase
    slot_beats = {slots, 1'b0};
    row_beats  = {slots, 1'b1};
    next_slots = row_beats + 1'b1;
  end

  // The batch fields hold still from start on, so the split is registered
  // every cycle and settles within the setup steps
  always_ff @(posedge clk) begin
    gap_rows   <= cfg.height - cfg.real_rows;
    head_rows  <= gap_rows > rows_t'(HeadRows) ? HeadW'(HeadRows) : HeadW'(gap_rows);
    tail_rows  <= gap_rows > rows_t'(HeadRows) ? gap_rows - rows_t'(HeadRows) : '0;
    head_first <= cfg.real_rows + tail_rows;
    has_real   <= cfg.real_rows != '0;
    has_head   <= head_rows != '0;
    has_tail   <= tail_rows != '0;
  end

  // Pass state
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      trace_active <= 1'b0;
      setup_step   <= '0;
      rows_read    <= 1'b0;
    end else begin
      if (pass_start) begin
        trace_active <= 1'b1;
        setup_step   <= '0;
        rows_read    <= 1'b0;
      end else if (trace_end) begin
        trace_active <= 1'b0;
      end
      if (cmd_state == CmdSetup) begin
        setup_step <= setup_step + 1'b1;
      end
      if (setup_end && !has_real || helper_z_take && beat_state == BeatReal && beat_row_end) begin
        rows_read <= 1'b1;
      end
    end
  end

  assign setup_end = cmd_state == CmdSetup && setup_step == SetupW'(SetupSteps - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trace_done <= 1'b0;
      table_done <= 1'b0;
    end else if (cfg.start) begin
      trace_done <= 1'b0;
      table_done <= 1'b0;
    end else begin
      if (trace_end) begin
        trace_done <= 1'b1;
      end
      if (side_done && !cfg.stop) begin
        table_done <= 1'b1;
      end
    end
  end

  // Every command raised and its done back, every beat sent
  assign trace_end = trace_active && cmd_state == CmdIdle && cmd_open == '0
      && beat_state == BeatIdle && !hold_valid;

  assign empty = !trace_active && !side_busy && !table_busy;

  // Commands. The address register steps from one command to the next: a
  // row on between slot parts, one beat back from a row's slot part to the
  // Z beat of the row before, and from there to the next row's slot part.
  always_comb begin
    addr_step   = '0;
    addr_reload = 1'b0;
    if (cmd_state == CmdSetup) begin
      for (int term = 0; term < TermSteps; term++) begin
        if (setup_step == SetupW'(SetupSteps - TermSteps - 1 + term) && term_used[term]) begin
          addr_step = beat_addr_t'(head_first) << term_shift[term];
        end
      end
      // Without head rows the first command is real row 0 at the trace base
      addr_reload = setup_step == SetupW'(SetupSteps - TermSteps - 1) || setup_end && !has_head;
    end else if (cmd_state == CmdAdjust) begin
      addr_step = beat_addr_t'(slot_beats);
    end else if (cmd_fire) begin
      case (cmd_state)
        CmdHead: begin
          addr_step   = cmd_row_end ? '0 : beat_addr_t'(row_beats);
          addr_reload = cmd_row_end;
        end
        CmdReal: begin
          if (!cmd_z && cmd_first) begin
            addr_step = cmd_row_end ? beat_addr_t'(slot_beats) : beat_addr_t'(row_beats);
          end else if (!cmd_z) begin
            addr_step = '1;
          end else begin
            addr_step = cmd_rows_left == '0 ? beat_addr_t'(row_beats) : beat_addr_t'(next_slots);
          end
        end
        CmdLastZ: addr_step = beat_addr_t'(1);
        default:  addr_step = beat_addr_t'(row_beats);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    cmd_addr <= (addr_reload ? cfg.trace_base[AddrW-1:BeatShift] : cmd_addr) + addr_step;
  end

  assign cmd_fire    = cmd_valid && trace.cmd_ready;
  assign cmd_row_end = cmd_rows_left == rows_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      cmd_state <= CmdIdle;
      cmd_valid <= 1'b0;
    end else if (pass_start) begin
      cmd_state <= CmdSetup;
      cmd_valid <= 1'b0;
    end else begin
      case (cmd_state)
        CmdSetup: begin
          if (setup_end) begin
            cmd_state <= has_head ? CmdHead : CmdReal;
            cmd_valid <= 1'b1;
          end
        end
        CmdHead: begin
          if (cmd_fire && cmd_row_end) begin
            cmd_state <= has_real ? CmdReal : CmdTail;
          end
        end
        CmdReal: begin
          if (cmd_fire && (cmd_z || cmd_first) && cmd_rows_left == (cmd_z ? rows_t'(0) : rows_t'(1)))
          begin
            cmd_state <= CmdLastZ;
          end
        end
        CmdLastZ: begin
          if (cmd_fire) begin
            cmd_state <= has_tail ? CmdTail : has_head ? CmdAdjust : CmdIdle;
            cmd_valid <= has_tail;
          end
        end
        CmdTail: begin
          if (cmd_fire && cmd_row_end) begin
            cmd_state <= has_head ? CmdAdjust : CmdIdle;
            cmd_valid <= 1'b0;
          end
        end
        CmdAdjust: begin
          cmd_state <= CmdHeadZ;
          cmd_valid <= 1'b1;
        end
        CmdHeadZ: begin
          if (cmd_fire && cmd_row_end) begin
            cmd_state <= CmdIdle;
            cmd_valid <= 1'b0;
          end
        end
        default: begin
          cmd_state <= CmdIdle;
        end
      endcase
    end
  end

  // Rows left in the command phase, counted as each slot part or whole row
  // is raised. In the real rows a slot part is followed by the Z beat of the
  // row before, except after row 0.
  always_ff @(posedge clk) begin
    if (setup_end) begin
      cmd_rows_left <= has_head ? rows_t'(head_rows) : cfg.real_rows;
      cmd_first     <= 1'b1;
      cmd_z         <= 1'b0;
    end else if (cmd_fire) begin
      case (cmd_state)
        CmdHead: begin
          cmd_rows_left <= cmd_row_end ? (has_real ? cfg.real_rows : tail_rows) : cmd_rows_left - 1'b1;
        end
        CmdReal: begin
          if (!cmd_z) begin
            cmd_rows_left <= cmd_rows_left - 1'b1;
            cmd_first     <= 1'b0;
            cmd_z         <= !cmd_first;
          end else begin
            cmd_z <= 1'b0;
          end
        end
        CmdLastZ: begin
          cmd_rows_left <= has_tail ? tail_rows : rows_t'(head_rows);
        end
        CmdTail: begin
          cmd_rows_left <= cmd_row_end ? rows_t'(head_rows) : cmd_rows_left - 1'b1;
        end
        default: begin
          cmd_rows_left <= cmd_rows_left - 1'b1;
        end
      endcase
    end
  end

  always_comb begin
    case (cmd_state)
      CmdHead: cmd_beats = slot_beats;
      CmdTail: cmd_beats = row_beats;
      CmdReal: cmd_beats = cmd_z ? row_beat_t'(1) : slot_beats;
      default: cmd_beats = row_beat_t'(1);
    endcase
  end

  assign trace.cmd_valid = cmd_valid;
  assign trace.cmd_addr  = {cmd_addr, BeatShift'(0)};
  assign trace.cmd_beats = 32'(cmd_beats);

  // Commands whose done has not come back. A done after batch stop belongs
  // to the stopped pass and is not counted.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop || pass_start) begin
      cmd_open <= '0;
    end else begin
      cmd_open <= cmd_open + OpenW'(cmd_fire) - OpenW'(trace_active && trace.done);
    end
  end

  // Beats, in the order of the commands. A real row's Z beat is held and
  // swapped for the next row's Z beat, so the one after the last real row
  // is sent on its own. The helper builder makes the real and tail rows
  // only, and the head rows' Z beats are the last real row's Z again, zero
  // without real rows.
  assign beat_row_end = beat_rows_left == rows_t'(1);

  always_comb begin
    out_valid   = 1'b0;
    out_hold    = 1'b0;
    out_zero    = 1'b0;
    helper_take = 1'b0;
    case (beat_state)
      BeatHead: begin
        out_valid = 1'b1;
        out_zero  = 1'b1;
      end
      BeatReal: begin
        if (helper_row_last && hold_valid) begin
          out_valid   = helper_valid;
          out_hold    = 1'b1;
          helper_take = trace.ready;
        end else if (helper_row_last) begin
          helper_take = 1'b1;
        end else begin
          out_valid   = helper_valid;
          helper_take = trace.ready;
        end
      end
      BeatLastZ: begin
        out_valid = 1'b1;
        out_hold  = 1'b1;
      end
      BeatTail: begin
        out_valid   = helper_valid;
        helper_take = trace.ready;
      end
      BeatHeadZ: begin
        out_valid = 1'b1;
        out_hold  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign helper_ready  = helper_take;
  assign beat_fire     = out_valid && trace.ready;
  assign helper_z_take = helper_valid && helper_take && helper_row_last;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      beat_state <= BeatIdle;
      hold_valid <= 1'b0;
    end else if (pass_start) begin
      beat_state <= BeatSetup;
      hold_valid <= 1'b0;
    end else begin
      case (beat_state)
        BeatSetup: begin
          if (setup_end) begin
            beat_state <= has_head ? BeatHead : BeatReal;
          end
        end
        BeatHead: begin
          if (beat_fire && beat_count == slot_beats - 1'b1 && beat_row_end) begin
            beat_state <= has_real ? BeatReal : BeatTail;
          end
        end
        BeatReal: begin
          if (helper_z_take) begin
            hold_valid <= 1'b1;
            if (beat_row_end) begin
              beat_state <= BeatLastZ;
            end
          end
        end
        BeatLastZ: begin
          if (beat_fire) begin
            hold_valid <= 1'b0;
            beat_state <= has_tail ? BeatTail : has_head ? BeatHeadZ : BeatIdle;
          end
        end
        BeatTail: begin
          if (helper_z_take && beat_row_end) begin
            beat_state <= has_head ? BeatHeadZ : BeatIdle;
          end
        end
        BeatHeadZ: begin
          if (beat_fire && beat_row_end) begin
            beat_state <= BeatIdle;
          end
        end
        default: begin
          beat_state <= BeatIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (setup_end) begin
      beat_rows_left <= has_head ? rows_t'(head_rows) : cfg.real_rows;
      beat_count     <= '0;
    end else begin
      case (beat_state)
        BeatHead: begin
          if (beat_fire) begin
            beat_count <= beat_count == slot_beats - 1'b1 ? '0 : beat_count + 1'b1;
            if (beat_count == slot_beats - 1'b1) begin
              beat_rows_left <= !beat_row_end ? beat_rows_left - 1'b1 :
                  has_real ? cfg.real_rows : tail_rows;
            end
          end
        end
        BeatLastZ: begin
          beat_rows_left <= has_tail ? tail_rows : rows_t'(head_rows);
        end
        BeatTail: begin
          if (helper_z_take) begin
            beat_rows_left <= beat_row_end ? rows_t'(head_rows) : beat_rows_left - 1'b1;
          end
        end
        BeatHeadZ: begin
          if (beat_fire) begin
            beat_rows_left <= beat_rows_left - 1'b1;
          end
        end
        default: begin
          if (helper_z_take) begin
            beat_rows_left <= beat_rows_left - 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      hold_z <= '0;
    end else if (beat_state == BeatReal && helper_z_take) begin
      for (int coeff = 0; coeff < ExtDegree; coeff++) begin
        hold_z[coeff] <= helper_data[coeff*CellBits+:BaseW];
      end
    end
  end

  always_comb begin
    trace.data = '0;
    if (out_hold) begin
      for (int coeff = 0; coeff < ExtDegree; coeff++) begin
        trace.data[coeff*CellBits+:CellBits] = CellBits'(hold_z[coeff]);
      end
    end else if (!out_zero) begin
      trace.data = helper_data;
    end
  end

  assign trace.valid = out_valid;
  assign trace.strb  = '1;

  // Inverse table. A pass whose challenge and encoding match the tag keeps
  // the table as it is.
  assign table_start = pass_start && !table_match;
  assign table_open  = table_valid && !cfg.start;

  gw_logup_table #(
      .ProductTagW(ProductTagW)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (table_start),
      .stop             (cfg.stop),
      .alpha            (cfg.alpha),
      .encoding         (cfg.encoding),
      .busy             (table_busy),
      .done             (table_built),
      .valid            (table_valid),
      .match            (table_match),
      .rd               (table_inv),
      .product_valid    (product_valid),
      .product_a        (product_a),
      .product_b        (product_b),
      .product_tag      (product_tag),
      .product_out_valid(product_out_valid),
      .product_out_value(product_out_value),
      .product_out_tag  (product_out_tag)
  );

  // Bank reads: the helper builder's until it has sent the last real row's
  // Z beat, by when every read of its own has landed, and the table side's
  // after that
  assign table_inv.re           = rows_read ? side_inv.re : helper_inv.re;
  assign table_inv.line         = rows_read ? side_inv.line : helper_inv.line;
  assign helper_inv.data        = table_inv.data;
  assign side_inv.data          = table_inv.data;

  // Helper builder, held off until the table is valid
  assign helper_hlkp.valid      = hlkp.valid && (table_open || cfg.stop);
  assign helper_hlkp.lane_valid = hlkp.lane_valid;
  assign helper_hlkp.idx        = hlkp.idx;
  assign helper_hlkp.slot       = hlkp.slot;
  assign helper_hlkp.row_last   = hlkp.row_last;
  assign helper_hlkp.batch_end  = hlkp.batch_end;
  assign hlkp.ready             = helper_hlkp.ready && (table_open || cfg.stop);

  gw_logup_helper u_helper (
      .clk           (clk),
      .rst_n         (rst_n),
      .stop          (cfg.stop),
      .slots         (slots),
      .height        (head_first),
      .hlkp          (helper_hlkp),
      .inv           (helper_inv),
      .beat_valid    (helper_valid),
      .beat_ready    (helper_ready),
      .beat_data     (helper_data),
      .beat_row_last (helper_row_last),
      .beat_pass_last(helper_pass_last)
  );

  // Table side, fed once the bank reads are its own
  assign side_open      = table_open && rows_read;
  assign side_cnt.valid = cnt.valid && side_open;
  assign side_cnt.idx   = cnt.idx;
  assign side_cnt.value = cnt.value;
  assign side_cnt.last  = cnt.last;
  assign cnt.ready      = side_cnt.ready && side_open;

  gw_logup_side #(
      .ProductTagW(ProductTagW)
  ) u_side (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (pass_start),
      .stop             (cfg.stop),
      .mult_base        (cfg.mult_base),
      .busy             (side_busy),
      .done             (side_done),
      .err              (side_err),
      .cnt              (side_cnt),
      .inv              (side_inv),
      .product_valid    (product_valid),
      .product_a        (product_a),
      .product_b        (product_b),
      .product_tag      (product_tag),
      .product_out_valid(product_out_valid),
      .product_out_value(product_out_value),
      .product_out_tag  (product_out_tag),
      .table_src        (table_src)
  );

  // Write errors reach gw_desc through gw_wdma, and the build's end shows
  // in the table's valid
  logic unused;

  assign unused = ^{side_err, trace.err, table_built, helper_pass_last};

endmodule
