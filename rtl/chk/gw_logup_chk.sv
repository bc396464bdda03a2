// Assertions on gw_logup: helper rows of whole width, commands and beats in
// step, writes inside the pass's regions, the helper input held while the
// table is invalid, the ends only after every done, and batch stop
module gw_logup_chk
  import gw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  stop,
    input logic                  logup,
    input hash_e                 hash,
    input rows_t                 height,
    input addr_t                 trace_base,
    input addr_t                 mult_base,
    input logic                  hlkp_valid,
    input logic                  hlkp_ready,
    input logic                  cnt_valid,
    input logic                  cnt_ready,
    input logic                  trace_cmd_valid,
    input logic                  trace_cmd_ready,
    input addr_t                 trace_cmd_addr,
    input logic  [         31:0] trace_cmd_beats,
    input logic                  trace_valid,
    input logic                  trace_ready,
    input strb_t                 trace_strb,
    input logic                  trace_wsrc_done,
    input logic                  table_cmd_valid,
    input logic                  table_cmd_ready,
    input addr_t                 table_cmd_addr,
    input logic  [         31:0] table_cmd_beats,
    input logic                  table_valid,
    input logic                  table_wsrc_done,
    input logic                  trace_done,
    input logic                  table_done,
    input logic                  empty,
    // Internals
    input logic                  inverses_valid,
    input logic                  rows_read,
    input logic                  helper_valid,
    input logic                  helper_ready,
    input logic                  helper_row_last,
    input logic  [MultBanks-1:0] helper_re,
    input logic  [MultBanks-1:0] side_re
);

  localparam logic [63:0] TableBytes = 64'(LkpEntries * BeatBytes);

  // Beats of a helper row and of its slot part
  logic [7:0] row_beats;
  logic [7:0] slot_beats;

  always_comb begin
    case (hash)
      HashRipemd160:               row_beats = 8'd41;
      HashKeccak256, HashSha3_256: row_beats = 8'd85;
      default:                     row_beats = 8'd49;
    endcase
    slot_beats = row_beats - 8'd1;
  end

  // Reference counts of the pass, from the ports alone
  logic        pass_start;
  logic        trace_cmd_fire;
  logic        trace_send;
  logic        table_cmd_fire;
  logic        helper_fire;
  logic [63:0] trace_commanded;
  logic [63:0] trace_sent;
  logic [31:0] slot_parts;
  logic [31:0] z_parts;
  logic [31:0] whole_rows;
  logic [31:0] trace_open;
  logic [31:0] table_open;
  logic [ 7:0] helper_beat;
  logic        trace_done_q;
  logic        table_done_q;
  logic [63:0] trace_end;
  logic [63:0] cmd_end;
  logic [63:0] table_cmd_end;

  assign pass_start     = start && logup && !stop;
  assign trace_cmd_fire = trace_cmd_valid && trace_cmd_ready;
  assign trace_send     = trace_valid && trace_ready;
  assign table_cmd_fire = table_cmd_valid && table_cmd_ready;
  assign helper_fire    = helper_valid && helper_ready;
  assign trace_end      = 64'(trace_base) + 64'(height) * 64'(row_beats) * 64'(BeatBytes);
  assign cmd_end        = 64'(trace_cmd_addr) + 64'(trace_cmd_beats) * 64'(BeatBytes);
  assign table_cmd_end  = 64'(table_cmd_addr) + 64'(table_cmd_beats) * 64'(BeatBytes);

  always_ff @(posedge clk) begin
    if (!rst_n || stop || pass_start) begin
      trace_commanded <= '0;
      trace_sent      <= '0;
      slot_parts      <= '0;
      z_parts         <= '0;
      whole_rows      <= '0;
      trace_open      <= '0;
      table_open      <= '0;
      helper_beat     <= '0;
    end else begin
      if (trace_cmd_fire) begin
        trace_commanded <= trace_commanded + 64'(trace_cmd_beats);
        slot_parts      <= slot_parts + 32'(trace_cmd_beats == 32'(slot_beats));
        z_parts         <= z_parts + 32'(trace_cmd_beats == 32'd1);
        whole_rows      <= whole_rows + 32'(trace_cmd_beats == 32'(row_beats));
      end
      if (trace_send) begin
        trace_sent <= trace_sent + 64'd1;
      end
      trace_open <= trace_open + 32'(trace_cmd_fire) - 32'(trace_wsrc_done);
      table_open <= table_open + 32'(table_cmd_fire) - 32'(table_wsrc_done);
      if (helper_fire) begin
        helper_beat <= helper_row_last ? '0 : helper_beat + 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trace_done_q <= 1'b0;
      table_done_q <= 1'b0;
    end else begin
      trace_done_q <= trace_done;
      table_done_q <= table_done;
    end
  end

  // Helper rows are whole: the Z beat is beat 2n of every row
  a_helper_row :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    helper_fire |-> (helper_row_last == (helper_beat == slot_beats)));

  // Commands are a slot part, a Z beat or a whole row, inside the helper rows
  a_trace_shape :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    trace_cmd_valid |-> trace_cmd_beats == 32'(slot_beats) || trace_cmd_beats == 32'd1
        || trace_cmd_beats == 32'(row_beats));

  a_trace_region :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    trace_cmd_valid |-> logup && trace_cmd_addr >= trace_base && cmd_end <= trace_end);

  a_table_region :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    table_cmd_valid |-> logup && table_cmd_addr >= mult_base
        && table_cmd_end <= 64'(mult_base) + TableBytes);

  // Beats never run ahead of their commands, and at the end every row has
  // its slot part and its Z beat, or is whole
  a_beats_behind :
  assert property (@(posedge clk) disable iff (!rst_n || stop) trace_sent <= trace_commanded);

  a_trace_complete :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    trace_done && !trace_done_q && logup |-> trace_sent == trace_commanded
        && trace_sent == 64'(height) * 64'(row_beats)
        && slot_parts + whole_rows == 32'(height) && z_parts + whole_rows == 32'(height));

  // The ends come only once every done is back
  a_trace_done_after_b :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    trace_done && !trace_done_q && logup |-> trace_open == '0);

  a_table_done_after_b :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    table_done && !table_done_q && logup |-> table_open == '0);

  // The helper builder takes no group, and the table side no count, before
  // the table is valid, and the side only once the builder's reads are done
  a_helper_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hlkp_valid && hlkp_ready && !stop |-> inverses_valid);

  a_counts_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cnt_valid && cnt_ready && !stop |-> inverses_valid && rows_read);

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) helper_re == '0 || side_re == '0);

  a_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) trace_valid |-> trace_strb == '1);

  // Nothing offered outside a logUp pass, and batch stop clears everything
  // from the next cycle
  a_quiet_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    !logup |-> !trace_cmd_valid && !trace_valid && !table_cmd_valid && !table_valid);

  a_stop_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |=> !trace_cmd_valid && !trace_valid && !table_cmd_valid && !table_valid && empty);

endmodule

bind gw_logup gw_logup_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (cfg.start),
    .stop           (cfg.stop),
    .logup          (cfg.logup),
    .hash           (cfg.hash),
    .height         (cfg.height),
    .trace_base     (cfg.trace_base),
    .mult_base      (cfg.mult_base),
    .hlkp_valid     (hlkp.valid),
    .hlkp_ready     (hlkp.ready),
    .cnt_valid      (cnt.valid),
    .cnt_ready      (cnt.ready),
    .trace_cmd_valid(trace.cmd_valid),
    .trace_cmd_ready(trace.cmd_ready),
    .trace_cmd_addr (trace.cmd_addr),
    .trace_cmd_beats(trace.cmd_beats),
    .trace_valid    (trace.valid),
    .trace_ready    (trace.ready),
    .trace_strb     (trace.strb),
    .trace_wsrc_done(trace.done),
    .table_cmd_valid(table_src.cmd_valid),
    .table_cmd_ready(table_src.cmd_ready),
    .table_cmd_addr (table_src.cmd_addr),
    .table_cmd_beats(table_src.cmd_beats),
    .table_valid    (table_src.valid),
    .table_wsrc_done(table_src.done),
    .trace_done     (trace_done),
    .table_done     (table_done),
    .empty          (empty),
    .inverses_valid (table_valid),
    .rows_read      (rows_read),
    .helper_valid   (helper_valid),
    .helper_ready   (helper_ready),
    .helper_row_last(helper_row_last),
    .helper_re      (helper_inv.re),
    .side_re        (side_inv.re)
);
