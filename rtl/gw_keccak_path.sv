// Lane slots and operand path of the Keccak core. A lane read from the
// register file lands, rotated, in one of five 64-bit slots in the cycle
// after its read. Each operation picks its two 32-bit operands from the slot
// halves, the result of the operation two before it, or the round constant,
// and the result pair of a lane goes back to the register file. A rotation
// by 32 or more is not applied to the data. The slot keeps a flag instead and
// hands out its halves the other way round.
module gw_keccak_path
  import gw_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  input  logic        stop,

  input  logic        load_en,
  input  logic [2:0]  load_slot,
  input  logic [5:0]  load_rot,
  input  logic        load_zero,
  input  logic [63:0] read_data,

  input  logic        op_go,
  input  logic        hi,
  input  gop_kind_e   kind,
  input  logic [2:0]  p_source,
  input  logic [2:0]  q_source,
  input  logic [4:0]  round,
  output logic [31:0] p,
  output logic [31:0] q,
  output logic [63:0] result
);

  localparam int unsigned Slots = 5;
  localparam int unsigned RotateStages = 4;
  localparam int unsigned SlotTurn = 1 << RotateStages;
  localparam int unsigned SwapBit = RotateStages + 1;
  localparam logic [2:0] SrcHistory = 3'd5;
  localparam logic [2:0] SrcConstant = 3'd6;

  logic [63:0] slot_q[Slots];
  logic [Slots-1:0] swap_q;
  logic load_q;
  logic [2:0] load_slot_q;
  logic [5:0] load_rot_q;
  logic load_zero_q;
  logic [31:0] previous_q;
  logic [31:0] before_previous_q;

  logic [RotateStages:0][63:0] rotate;
  logic [63:0] turned;
  logic [31:0] constant;
  logic [31:0] value;

  // Read landing
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      load_q <= 1'b0;
    end else begin
      load_q <= load_en;
    end
  end

  always_ff @(posedge clk) begin
    load_slot_q <= load_slot;
    load_rot_q <= load_rot;
    load_zero_q <= load_zero;
  end

  // Rho rotator, left by load_rot modulo 16. The turn by 16 is left to the
  // slot gates, and a turn by 32 to the swap flag.
  assign rotate[0] = read_data;
  for (genvar i = 0; i < RotateStages; i++) begin : g_rotate
    localparam int unsigned Step = 1 << i;
    assign rotate[i+1] = load_rot_q[i] ? {rotate[i][63-Step:0], rotate[i][63:64-Step]} :
        rotate[i];
  end

  assign turned = {rotate[RotateStages][63-SlotTurn:0], rotate[RotateStages][63:64-SlotTurn]};

  // A slot takes the rotator output, the same turned by 16 or its own value,
  // one-hot, so every slot bit is one AND-OR gate in front of its flop. A zero
  // load takes none of them.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      logic hit;
      logic take;
      logic take_turned;

      hit = load_q && load_slot_q == 3'(i);
      take = hit && !load_zero_q && !load_rot_q[RotateStages];
      take_turned = hit && !load_zero_q && load_rot_q[RotateStages];
      slot_q[i] <= ({64{take}} & rotate[RotateStages]) | ({64{take_turned}} & turned) |
          ({64{!hit}} & slot_q[i]);
      if (hit) begin
        swap_q[i] <= load_rot_q[SwapBit];
      end
    end
  end

  // Round constant, read against constant indices so that no round number
  // selects an undefined entry
  always_comb begin
    constant = '0;
    for (int i = 0; i < KecRounds; i++) begin
      if (round == 5'(i)) begin
        constant = hi ? KecRc[i][63:32] : KecRc[i][31:0];
      end
    end
  end

  // Operands, one-hot over every slot half, the history and the constant, so
  // the choice of half costs no mux of its own. Sources 6 and 7 of p and
  // source 7 of q read slot 0.
  always_comb begin
    logic [Slots-1:0] p_pick;
    logic [Slots-1:0] q_pick;

    for (int i = 0; i < Slots; i++) begin
      p_pick[i] = (p_source == 3'(i));
      q_pick[i] = (q_source == 3'(i));
    end
    p_pick[0] = p_pick[0] || p_source > SrcHistory;
    q_pick[0] = q_pick[0] || q_source > SrcConstant;

    p = {32{p_source == SrcHistory}} & before_previous_q;
    q = ({32{q_source == SrcHistory}} & before_previous_q) |
        ({32{q_source == SrcConstant}} & constant);
    for (int i = 0; i < Slots; i++) begin
      logic high;

      high = hi ^ swap_q[i];
      p |= ({32{p_pick[i] && high}} & slot_q[i][63:32]) |
          ({32{p_pick[i] && !high}} & slot_q[i][31:0]);
      q |= ({32{q_pick[i] && high}} & slot_q[i][63:32]) |
          ({32{q_pick[i] && !high}} & slot_q[i][31:0]);
    end
  end

  // Result and history
  always_comb begin
    case (kind)
      GopXor: value = p ^ q;
      GopAndNot: value = ~p & q;
      default: value = q;
    endcase
  end

  always_ff @(posedge clk) begin
    if (op_go) begin
      previous_q <= value;
      before_previous_q <= previous_q;
    end
  end

  assign result = {value, previous_q};

endmodule
