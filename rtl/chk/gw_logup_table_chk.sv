// Assertions on gw_logup_table: read and product ports idle during a build,
// writes and done, and the valid flag under reset and stop
module gw_logup_table_chk
  import gw_pkg::*;
#(
    parameter int unsigned PendingW = 3
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       start,
    input logic                                       stop,
    input logic                                       busy,
    input logic                                       done,
    input logic                                       valid,
    input logic                                       match,
    input logic [                      MultBanks-1:0] port_re,
    input logic                                       build_re,
    input logic [                      MultBanks-1:0] bank_re,
    input logic [$clog2(MultBanks)+MultBankAddrW-1:0] build_read,
    input logic                                       write,
    input logic [$clog2(MultBanks)+MultBankAddrW-1:0] write_place,
    input logic [                       PendingW-1:0] pending,
    input logic                                       ext_start,
    input logic                                       ext_start_ready,
    input logic                                       ext_out_valid,
    input logic                                       base_valid,
    input logic                                       power_busy,
    input logic                                       power_valid,
    input logic                                       product_valid
);

  localparam int unsigned LineW = MultBankAddrW;
  localparam logic [LineW-1:0] LinesUsed = LineW'(MultTableLines + 3);

  logic reset_q;
  logic done_q;
  logic stop_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    done_q  <= rst_n && done;
    stop_q  <= rst_n && stop && busy;
  end

  // Every property is one expression, so a proof can read them as they are

  // Read ports
  a_no_port_read_in_build :
  assert property (@(posedge clk) !rst_n || !busy || port_re == '0);

  a_port_read_of_valid :
  assert property (@(posedge clk) !rst_n || port_re == '0 || valid);

  a_build_reads_own :
  assert property (@(posedge clk) !rst_n || busy || bank_re == port_re);

  a_build_reads_one_bank :
  assert property (@(posedge clk) !rst_n || $onehot0(bank_re) || !busy);

  a_no_read_of_write :
  assert property (@(posedge clk) !rst_n || !(build_re && write && build_read == write_place));

  // Writes and done
  a_write_in_build :
  assert property (@(posedge clk) !rst_n || !write || busy);

  a_write_in_range :
  assert property (@(posedge clk) !rst_n || !write || write_place[LineW-1:0] < LinesUsed);

  a_done_after_last_write :
  assert property (@(posedge clk) !rst_n || !done || (pending == '0 && !write && !power_busy));

  a_no_write_after_done :
  assert property (@(posedge clk) !rst_n || !done_q || (!write && !busy));

  a_start_when_idle :
  assert property (@(posedge clk) !rst_n || !start || !busy);

  // Valid flag
  a_valid_not_in_build :
  assert property (@(posedge clk) !rst_n || !busy || !valid);

  a_done_sets_valid :
  assert property (@(posedge clk) !rst_n || !done_q || valid);

  a_reset_clears_valid :
  assert property (@(posedge clk) !rst_n || !reset_q || (!valid && !busy));

  a_stop_clears_valid :
  assert property (@(posedge clk) !rst_n || !stop_q || (!valid && !busy));

  a_match_valid :
  assert property (@(posedge clk) !rst_n || !match || valid);

  // Multiplier use: results only for started ops, base products only while
  // no extension product is in flight
  a_result_expected :
  assert property (@(posedge clk) !rst_n || !ext_out_valid || pending != '0);

  a_pending_bound :
  assert property (@(posedge clk) !rst_n || pending < PendingW'(3));

  a_start_in_build :
  assert property (@(posedge clk) !rst_n || !(ext_start && ext_start_ready) || busy);

  a_base_alone :
  assert property (@(posedge clk) !rst_n || !base_valid || (pending == '0 && ext_start_ready));

  a_no_product_in_build :
  assert property (@(posedge clk) !rst_n || !product_valid || !busy);

  a_no_product_with_power :
  assert property (@(posedge clk) !rst_n || !(product_valid && power_valid));

endmodule

bind gw_logup_table gw_logup_table_chk #(
    .PendingW(PendingW)
) u_gw_logup_table_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .stop           (stop),
    .busy           (busy),
    .done           (done),
    .valid          (valid),
    .match          (match),
    .port_re        (rd.re),
    .build_re       (build_re),
    .bank_re        (bank_re),
    .build_read     (build_read),
    .write          (write),
    .write_place    (write_place),
    .pending        (pending),
    .ext_start      (ext_start),
    .ext_start_ready(ext_start_ready),
    .ext_out_valid  (ext_out_valid),
    .base_valid     (base_valid),
    .power_busy     (power_busy),
    .power_valid    (power_valid),
    .product_valid  (product_valid)
);
