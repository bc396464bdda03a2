// Step sequencer of the Keccak core. It walks the trace of a block one group
// a cycle (two absorb rows, then seven rows per round) and, for every
// operation group, names the operand sources, the register-file write of the
// result and the read that fills a lane slot for a later operation. Reads are
// placed so that a slot is reloaded only after its last use and used no
// earlier than two groups after the read, which lets a read land in the cycle
// after it whether or not the output stalls in between.
module gw_keccak_seq
  import gw_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  logic            stop,

  input  logic            block_ready,
  input  logic            block_first,
  input  logic            block_last,
  input  logic            block_batch_last,
  input  slot_t           block_slot,
  output logic            block_take,
  output logic            block_release,

  input  logic            room,
  input  logic            digest_busy,
  output logic            step_valid,
  output logic            step_go,
  output logic            step_op,
  output gop_kind_e       step_kind,
  output logic [1:0]      step_shift,
  output logic            step_hi,
  output logic [2:0]      p_source,
  output logic [2:0]      q_source,
  output logic [4:0]      round,
  output kec_ctl_t        ctl,
  output logic            last,

  output logic            read_en,
  output logic            load_en,
  output logic [6:0]      read_addr,
  output logic [2:0]      read_slot,
  output logic [5:0]      read_rot,
  output logic            read_zero,
  output logic            write_en,
  output logic [6:0]      write_addr,

  output logic            block_done,
  output logic            digest_start,
  output logic            idle
);

  // Operand sources besides the five lane slots
  localparam logic [2:0] SrcHistory = 3'd5;
  localparam logic [2:0] SrcConstant = 3'd6;

  localparam logic [4:0] RateLanes = 5'(KecRateLanes);
  localparam logic [4:0] LastLane = 5'(KecLanes - 1);
  localparam logic [4:0] LastRound = 5'(KecRounds - 1);
  localparam logic [7:0] LastRow = 8'(KecBlockRows - 1);
  localparam logic [2:0] LastRoundRow = 3'(KecRoundRows - 1);
  localparam logic [2:0] LastGroupCol = 3'd6;
  localparam logic [4:0] ParityBase = 5'd25;

  // Register-file map. The two state banks hold lanes 0 to 24 at 0 and 32,
  // the column parities C and the lanes D sit in entries 25 to 29 of each.
  localparam logic [1:0] MapBank0 = 2'b00;
  localparam logic [1:0] MapParity = 2'b00;
  localparam logic [1:0] MapThetaD = 2'b01;
  localparam logic [1:0] MapMessage = 2'b10;
  localparam logic [1:0] MapDigest = 2'b11;

  // Source lane and rho offset of output lane X of plane Y after pi
  localparam logic [4:0] PlaneLane[5][5] = '{
    '{5'd0, 5'd6, 5'd12, 5'd18, 5'd24},
    '{5'd3, 5'd9, 5'd10, 5'd16, 5'd22},
    '{5'd1, 5'd7, 5'd13, 5'd19, 5'd20},
    '{5'd4, 5'd5, 5'd11, 5'd17, 5'd23},
    '{5'd2, 5'd8, 5'd14, 5'd15, 5'd21}
  };
  localparam logic [5:0] PlaneRho[5][5] = '{
    '{6'd0, 6'd44, 6'd43, 6'd21, 6'd14},
    '{6'd28, 6'd20, 6'd3, 6'd45, 6'd61},
    '{6'd1, 6'd6, 6'd25, 6'd8, 6'd18},
    '{6'd27, 6'd36, 6'd10, 6'd15, 6'd56},
    '{6'd62, 6'd55, 6'd39, 6'd41, 6'd2}
  };

  typedef enum logic [1:0] {
    RunIdle,
    RunPrefetch,
    RunWait,
    RunBlock
  } run_e;

  typedef enum logic [2:0] {
    PhAbsorb,
    PhParity,
    PhThetaD,
    PhThetaXor,
    PhSplit,
    PhChi,
    PhIota
  } phase_e;

  typedef struct packed {
    logic found;
    logic [2:0] pos;
  } pick_t;

  function automatic logic [2:0] inc5(input logic [2:0] value);
    return (value == 3'd4) ? 3'd0 : value + 3'd1;
  endfunction

  function automatic logic [2:0] dec5(input logic [2:0] value);
    return (value == 3'd0) ? 3'd4 : value - 3'd1;
  endfunction

  // Lane x + 5 y
  function automatic logic [4:0] lane_of(input logic [2:0] x, input logic [2:0] y);
    return 5'(x) + {y, 2'b00} + 5'(y);
  endfunction

  // Table reads compare against constant indices, so a position above 4 reads
  // zero instead of an undefined entry.
  function automatic logic [4:0] plane_lane(input logic [2:0] plane, input logic [2:0] pos);
    logic [4:0] found;
    found = '0;
    for (int y = 0; y < 5; y++) begin
      for (int x = 0; x < 5; x++) begin
        if (plane == 3'(y) && pos == 3'(x)) begin
          found = PlaneLane[y][x];
        end
      end
    end
    return found;
  endfunction

  function automatic logic [5:0] plane_rho(input logic [2:0] plane, input logic [2:0] pos);
    logic [5:0] rho;
    rho = '0;
    for (int y = 0; y < 5; y++) begin
      for (int x = 0; x < 5; x++) begin
        if (plane == 3'(y) && pos == 3'(x)) begin
          rho = PlaneRho[y][x];
        end
      end
    end
    return rho;
  endfunction

  function automatic logic has_split(input logic [2:0] plane, input logic [2:0] pos);
    return (plane_rho(plane, pos) & 6'd3) != 6'd0;
  endfunction

  // First split lane of a plane above pos, or from 0 when start is set
  function automatic pick_t next_split(input logic [2:0] plane, input logic [2:0] pos,
                                       input logic start);
    pick_t pick;
    pick = '0;
    for (int i = 4; i >= 0; i--) begin
      if (has_split(plane, 3'(i)) && (start || 3'(i) > pos)) begin
        pick.found = 1'b1;
        pick.pos = 3'(i);
      end
    end
    return pick;
  endfunction

  // The n-th lane of a plane without a split
  function automatic pick_t plain_lane(input logic [2:0] plane, input logic n);
    pick_t pick;
    logic seen;
    pick = '0;
    seen = 1'b0;
    for (int i = 0; i < 5; i++) begin
      if (!has_split(plane, 3'(i)) && !pick.found) begin
        if (seen == n) begin
          pick.found = 1'b1;
          pick.pos = 3'(i);
        end
        seen = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [6:0] state_addr(input logic which, input logic [4:0] index);
    return {1'b0, which, index};
  endfunction

  run_e run_q;
  logic primed_q;
  logic [2:0] group_col_q;
  logic [2:0] group_row_q;
  logic [7:0] row_q;
  logic absorb_q;
  logic [2:0] step_q;
  logic [4:0] round_q;
  logic first_q;
  logic last_q;
  logic batch_last_q;
  slot_t slot_q;

  phase_e phase_q;
  logic [2:0] outer_q;
  logic [4:0] inner_q;
  logic [2:0] sub_q;

  phase_e phase_d;
  logic [2:0] outer_d;
  logic [4:0] inner_d;
  logic [2:0] sub_d;

  logic bank;
  logic final_round;
  logic zero_group;
  logic control_group;
  logic row_end;
  logic block_end;
  logic prefetch;
  logic op_step;
  logic digest_hold;
  logic offer;
  logic go;
  logic op_go;

  gop_kind_e kind;
  logic [1:0] shift;
  logic hi;
  logic [2:0] p_src;
  logic [2:0] q_src;
  logic rd;
  logic [6:0] rd_addr;
  logic [2:0] rd_slot;
  logic [5:0] rd_rot;
  logic rd_zero;
  logic wr;
  logic [6:0] wr_addr;
  logic take_next;
  logic release_region;

  logic [2:0] outer;
  logic [2:0] inner;
  logic [4:0] lane;
  logic [4:0] lane_next;
  logic rate;
  logic [2:0] outer_next;
  logic [2:0] inner_next;
  pick_t split_next;
  logic [2:0] split_first;
  pick_t plain0;
  pick_t plain1;
  logic [6:0] iota_addr;
  logic [1:0] rho_here;
  logic [2:0] plane_next_first;
  logic [2:0] pick_plane;
  logic [2:0] pick_pos;
  logic [4:0] pick_lane;
  logic [5:0] pick_rho;

  assign bank = round_q[0];
  assign final_round = last_q && (round_q == LastRound);
  assign outer = outer_q;
  assign inner = inner_q[2:0];
  assign lane = inner_q;
  assign lane_next = inner_q + 5'd1;
  assign rate = inner_q < RateLanes;
  assign outer_next = inc5(outer_q);
  assign inner_next = inc5(inner_q[2:0]);
  assign split_next = next_split(outer_q, inner_q[2:0], 1'b0);
  assign split_first = next_split(outer_q, 3'd0, 1'b1).pos;
  assign plain0 = plain_lane(outer_q, 1'b0);
  assign plain1 = plain_lane(outer_q, 1'b1);
  assign rho_here = 2'(plane_rho(outer_q, inner_q[2:0]));
  assign plane_next_first = next_split(outer_next, 3'd0, 1'b1).pos;
  assign iota_addr = final_round ? {MapDigest, 5'd0} : state_addr(!bank, 5'd0);

  // One table read serves every plane read. Chi reads the next plane's first
  // split lane, and a split group reads a plain lane, the next split lane or
  // its own lane by sub.
  always_comb begin
    pick_plane = outer_q;
    case (sub_q)
      3'd0: pick_pos = plain0.pos;
      3'd1: pick_pos = plain1.pos;
      3'd2: pick_pos = split_next.pos;
      default: pick_pos = inner;
    endcase
    if (phase_q == PhChi) begin
      pick_plane = outer_next;
      pick_pos = plane_next_first;
    end
  end

  assign pick_lane = plane_lane(pick_plane, pick_pos);
  assign pick_rho = plane_rho(pick_plane, pick_pos);

  // Group position in the row
  assign zero_group = (group_col_q == LastGroupCol) && (group_row_q != LastGroupCol);
  assign control_group = (group_col_q == LastGroupCol) && (group_row_q == LastGroupCol);
  assign row_end = go && control_group;
  assign block_end = row_end && (row_q == LastRow);

  // Operation decode
  always_comb begin
    kind = GopLimbs;
    shift = 2'd0;
    hi = sub_q[0];
    p_src = 3'd0;
    q_src = 3'd0;
    rd = 1'b0;
    rd_addr = '0;
    rd_slot = '0;
    rd_rot = '0;
    rd_zero = 1'b0;
    wr = 1'b0;
    wr_addr = '0;
    take_next = 1'b0;
    release_region = 1'b0;

    case (phase_q)
      // Lane in inner, operation of the lane in sub
      PhAbsorb: begin
        p_src = 3'd4;
        q_src = lane[0] ? 3'd2 : 3'd1;
        if (rate && sub_q[1]) begin
          kind = GopXor;
        end
        if (rate ? (sub_q == 3'd3) : sub_q[0]) begin
          wr = 1'b1;
          wr_addr = {MapBank0, lane};
        end

        // S of a rate lane, then M or S of the next lane
        if (rate && sub_q == 3'd0) begin
          rd = 1'b1;
          rd_addr = {MapBank0, lane};
          rd_slot = 3'd4;
          rd_zero = first_q;
        end
        if ((rate && sub_q == 3'd2) || (!rate && sub_q == 3'd0 && lane != LastLane)) begin
          rd = 1'b1;
          rd_addr = (lane_next < RateLanes) ? {MapMessage, lane_next} : {MapBank0, lane_next};
          rd_slot = lane_next[0] ? 3'd2 : 3'd1;
          rd_zero = first_q && (lane_next >= RateLanes);
          release_region = (lane_next == RateLanes - 5'd1);
        end

        // Round 0 opens on A[0][0] and A[0][1]
        if (lane == LastLane) begin
          rd = 1'b1;
          rd_addr = {MapBank0, sub_q[0] ? 5'd5 : 5'd0};
          rd_slot = sub_q[0] ? 3'd3 : 3'd0;
        end
      end

      // Column x in outer, pair and half in sub
      PhParity: begin
        kind = GopXor;
        p_src = (sub_q[2:1] == 2'd0 && (outer != 3'd0 || round_q == 5'd0)) ? 3'd0 : SrcHistory;
        q_src = sub_q[1] ? 3'd4 : 3'd3;
        if (sub_q == 3'd7) begin
          wr = 1'b1;
          wr_addr = {MapParity, ParityBase + 5'(outer)};
        end
        rd = 1'b1;
        case (sub_q)
          3'd0: begin
            rd_addr = state_addr(bank, lane_of(outer, 3'd2));
            rd_slot = 3'd4;
          end
          3'd2: begin
            rd_addr = state_addr(bank, lane_of(outer, 3'd3));
            rd_slot = 3'd3;
          end
          3'd4: begin
            rd_addr = state_addr(bank, lane_of(outer, 3'd4));
            rd_slot = 3'd4;
          end
          3'd5: begin
            if (outer == 3'd4) begin
              rd_addr = {MapParity, ParityBase + 5'd1};
              rd_slot = 3'd1;
            end else begin
              rd_addr = state_addr(bank, lane_of(outer_next, 3'd0));
              rd_slot = 3'd0;
            end
          end
          3'd6: begin
            rd = (outer != 3'd4);
            rd_addr = state_addr(bank, lane_of(outer_next, 3'd1));
            rd_slot = 3'd3;
          end
          default: rd = 1'b0;
        endcase
      end

      // Column x in outer
      PhThetaD: begin
        if (sub_q < 3'd4) begin
          kind = sub_q[1] ? GopSplitHi : GopSplitLo;
          shift = 2'd3;
          q_src = 3'd1;
        end else begin
          kind = GopXor;
          p_src = 3'd2;
          q_src = 3'd0;
        end
        if (sub_q == 3'd5) begin
          wr = 1'b1;
          wr_addr = {MapThetaD, ParityBase + 5'(outer)};
        end

        // C[x-1], C[x+1] rotated by one, then C[x+2] for the next column
        case (sub_q)
          3'd0: begin
            rd = 1'b1;
            rd_addr = {MapParity, ParityBase + 5'(dec5(outer))};
            rd_slot = 3'd2;
          end
          3'd1: begin
            rd = 1'b1;
            rd_addr = {MapParity, ParityBase + 5'(outer_next)};
            rd_slot = 3'd0;
            rd_rot = 6'd1;
          end
          3'd3: begin
            rd = 1'b1;
            if (outer == 3'd4) begin
              rd_addr = {MapThetaD, ParityBase};
              rd_slot = 3'd3;
            end else begin
              rd_addr = {MapParity, ParityBase + 5'(inc5(outer_next))};
              rd_slot = 3'd1;
            end
          end
          3'd4: begin
            rd = (outer == 3'd4);
            rd_addr = state_addr(bank, 5'd0);
            rd_slot = 3'd4;
          end
          default: rd = 1'b0;
        endcase
      end

      // Lane (x, y) in outer and inner
      PhThetaXor: begin
        kind = GopXor;
        p_src = (outer[0] ^ inner[0]) ? 3'd2 : 3'd4;
        q_src = outer[0] ? 3'd1 : 3'd3;
        if (sub_q[0]) begin
          wr = 1'b1;
          wr_addr = state_addr(bank, lane_of(outer, inner));
          if (inner == 3'd3 && outer != 3'd4) begin
            rd = 1'b1;
            rd_addr = {MapThetaD, ParityBase + 5'(outer_next)};
            rd_slot = outer_next[0] ? 3'd1 : 3'd3;
          end
        end else if (outer == 3'd4 && inner == 3'd4) begin
          // Plane 0 opens with its first split lane
          rd = 1'b1;
          rd_addr = state_addr(bank, plane_lane(3'd0, next_split(3'd0, 3'd0, 1'b1).pos));
          rd_slot = next_split(3'd0, 3'd0, 1'b1).pos;
        end else if (inner == 3'd4) begin
          rd = 1'b1;
          rd_addr = state_addr(bank, lane_of(outer_next, 3'd0));
          rd_slot = outer_next[0] ? 3'd2 : 3'd4;
        end else begin
          rd = 1'b1;
          rd_addr = state_addr(bank, lane_of(outer, inner_next));
          rd_slot = (outer[0] ^ inner_next[0]) ? 3'd2 : 3'd4;
        end
      end

      // Plane Y in outer, output lane X in inner
      PhSplit: begin
        kind = sub_q[1] ? GopSplitHi : GopSplitLo;
        shift = 2'd0 - rho_here;
        q_src = inner;
        rd_addr = state_addr(bank, pick_lane);
        rd_slot = pick_pos;
        rd_rot = pick_rho;
        case (sub_q)
          3'd0: rd = plain0.found && (inner == split_first);
          3'd1: rd = plain1.found && (inner == split_first);
          3'd2: begin
            rd = split_next.found;
            rd_rot = '0;
          end
          default: rd = 1'b1;
        endcase
      end

      PhChi: begin
        if (sub_q[1]) begin
          kind = GopXor;
          p_src = inner;
          q_src = SrcHistory;
        end else begin
          kind = GopAndNot;
          p_src = inc5(inner);
          q_src = inc5(inc5(inner));
        end
        if (sub_q == 3'd3) begin
          wr = 1'b1;
          wr_addr = (final_round && outer == 3'd0 && inner != 3'd4) ? {MapDigest, 5'(inner)} :
              state_addr(!bank, lane_of(inner, outer));
        end

        // The next plane's first split lane, or O[0][0] for iota
        if (inner == 3'd4 && sub_q == 3'd2) begin
          rd = 1'b1;
          if (outer == 3'd4) begin
            rd_addr = iota_addr;
            rd_slot = 3'd2;
          end else begin
            rd_addr = state_addr(bank, pick_lane);
            rd_slot = plane_next_first;
          end
        end
      end

      PhIota: begin
        kind = GopXor;
        p_src = 3'd2;
        q_src = SrcConstant;
        if (sub_q[0]) begin
          wr = 1'b1;
          wr_addr = iota_addr;

          // Open the next round on A[0][1], or the next block on M_0
          if (round_q != LastRound) begin
            rd = 1'b1;
            rd_addr = state_addr(!bank, 5'd5);
            rd_slot = 3'd3;
          end else if (block_ready) begin
            rd = 1'b1;
            rd_addr = {MapMessage, 5'd0};
            rd_slot = 3'd1;
            take_next = 1'b1;
          end
        end
      end

      default: ;
    endcase
  end

  // Operation order
  always_comb begin
    phase_d = phase_q;
    outer_d = outer_q;
    inner_d = inner_q;
    sub_d = sub_q + 3'd1;

    case (phase_q)
      PhAbsorb: begin
        if (rate ? (sub_q == 3'd3) : sub_q[0]) begin
          sub_d = '0;
          inner_d = lane_next;
          if (lane == LastLane) begin
            phase_d = PhParity;
            outer_d = '0;
            inner_d = '0;
          end
        end
      end

      PhParity: begin
        if (sub_q == 3'd7) begin
          outer_d = outer_next;
          if (outer == 3'd4) begin
            phase_d = PhThetaD;
          end
        end
      end

      PhThetaD: begin
        if (sub_q == 3'd5) begin
          sub_d = '0;
          outer_d = outer_next;
          if (outer == 3'd4) begin
            phase_d = PhThetaXor;
            inner_d = '0;
          end
        end
      end

      PhThetaXor: begin
        sub_d = {2'b00, !sub_q[0]};
        if (sub_q[0]) begin
          inner_d = 5'(inner_next);
          if (inner == 3'd4) begin
            outer_d = outer_next;
            if (outer == 3'd4) begin
              phase_d = PhSplit;
              outer_d = '0;
              inner_d = 5'(next_split(3'd0, 3'd0, 1'b1).pos);
            end
          end
        end
      end

      PhSplit: begin
        if (sub_q == 3'd3) begin
          sub_d = '0;
          if (split_next.found) begin
            inner_d = 5'(split_next.pos);
          end else begin
            phase_d = PhChi;
            inner_d = '0;
          end
        end
      end

      PhChi: begin
        if (sub_q == 3'd3) begin
          sub_d = '0;
          inner_d = 5'(inc5(inner));
          if (inner == 3'd4) begin
            if (outer_q == 3'd4) begin
              phase_d = PhIota;
            end else begin
              phase_d = PhSplit;
              outer_d = outer_next;
              inner_d = 5'(plane_next_first);
            end
          end
        end
      end

      PhIota: begin
        if (sub_q[0]) begin
          sub_d = '0;
          outer_d = '0;
          inner_d = '0;
          phase_d = (round_q == LastRound) ? PhAbsorb : PhParity;
        end
      end

      default: ;
    endcase
  end

  // Step control. The register-file ports follow the current step alone and
  // repeat while it waits, so the output ready never reaches them. A repeated
  // write stores the same result, and a read lands only after its step goes.
  assign prefetch = (run_q == RunPrefetch);
  assign op_step = (run_q == RunBlock) && !zero_group && !control_group;
  assign digest_hold = op_step && wr && (wr_addr[6:5] == MapDigest) && digest_busy;
  assign offer = (run_q == RunBlock) && !digest_hold;
  assign go = offer && room;
  assign op_go = go && op_step;

  // Block count from a flop, so gop.ready stops at our own registers
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      block_done <= 1'b0;
    end else begin
      block_done <= block_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      run_q <= RunIdle;
      primed_q <= 1'b0;
      group_col_q <= '0;
      group_row_q <= '0;
      row_q <= '0;
      absorb_q <= 1'b1;
      step_q <= '0;
      round_q <= '0;
      phase_q <= PhAbsorb;
      outer_q <= '0;
      inner_q <= '0;
      sub_q <= '0;
    end else begin
      case (run_q)
        RunIdle: begin
          if (block_ready) begin
            run_q <= RunPrefetch;
          end
        end
        RunPrefetch: run_q <= RunWait;
        RunWait: run_q <= RunBlock;
        default: begin
          if (block_end && !primed_q) begin
            run_q <= RunIdle;
          end
        end
      endcase

      if (op_go) begin
        phase_q <= phase_d;
        outer_q <= outer_d;
        inner_q <= inner_d;
        sub_q <= sub_d;
        if (take_next) begin
          primed_q <= 1'b1;
        end
      end

      // Group, row, round
      if (go) begin
        group_col_q <= (group_col_q == LastGroupCol) ? '0 : group_col_q + 3'd1;
        if (group_col_q == LastGroupCol) begin
          group_row_q <= (group_row_q == LastGroupCol) ? '0 : group_row_q + 3'd1;
        end
      end
      if (row_end) begin
        row_q <= row_q + 8'd1;
        step_q <= step_q + 3'd1;
        if (absorb_q) begin
          if (step_q[0]) begin
            absorb_q <= 1'b0;
            step_q <= '0;
          end
        end else if (step_q == LastRoundRow) begin
          step_q <= '0;
          round_q <= round_q + 5'd1;
        end
      end
      if (block_end) begin
        primed_q <= 1'b0;
        row_q <= '0;
        absorb_q <= 1'b1;
        step_q <= '0;
        round_q <= '0;
      end
    end
  end

  // Block flags, loaded as the block starts
  always_ff @(posedge clk) begin
    if (prefetch || (block_end && primed_q)) begin
      first_q <= block_first;
      last_q <= block_last;
      batch_last_q <= block_batch_last;
      slot_q <= block_slot;
    end
  end

  // Outputs
  assign step_valid = offer;
  assign step_go = go;
  assign step_op = !zero_group && !control_group;
  assign step_kind = control_group ? GopControl : (zero_group ? GopZero : kind);
  assign step_shift = shift;
  assign step_hi = hi;
  assign p_source = p_src;
  assign q_source = q_src;
  assign round = round_q;

  assign ctl.slot = slot_q;
  assign ctl.row = row_q;
  assign ctl.round = absorb_q ? '0 : round_q;
  assign ctl.step = step_q;
  assign ctl.absorb = absorb_q;
  assign ctl.first = first_q;
  assign ctl.last = last_q;
  assign last = control_group && (row_q == LastRow) && batch_last_q;

  assign read_en = (op_step && rd) || prefetch;
  assign load_en = (op_go && rd) || prefetch;
  assign read_addr = prefetch ? {MapMessage, 5'd0} : rd_addr;
  assign read_slot = prefetch ? 3'd1 : rd_slot;
  assign read_rot = prefetch ? 6'd0 : rd_rot;
  assign read_zero = !prefetch && rd_zero;
  assign write_en = op_step && wr && !digest_hold;
  assign write_addr = wr_addr;

  assign block_take = prefetch || (op_go && take_next);
  assign block_release = op_go && release_region;
  assign digest_start = block_end && last_q;
  assign idle = (run_q == RunIdle) && !primed_q;

endmodule
