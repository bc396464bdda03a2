// Assertions on one counter bank, bound into every gw_mult_bank
module gw_mult_bank_chk
  import gw_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           kill,
    input logic [     LkpLanes-1:0]                       push,
    input logic [     LkpLanes-1:0][$clog2(LkpLanes)-1:0] push_count,
    input logic [     LkpLanes-1:0]                       queued,
    input logic [     LkpLanes-1:0]                       grant,
    input logic                                           read_valid,
    input logic                                           add_valid,
    input logic                                           maint_re,
    input logic                                           maint_we,
    input logic [       CountW-1:0]                       maint_wdata,
    input logic                                           ram_re,
    input logic [MultBankAddrW-1:0]                       ram_raddr,
    input logic                                           ram_we,
    input logic [MultBankAddrW-1:0]                       ram_waddr
);

  localparam int unsigned WaitW = $clog2(LkpLanes) + 1;

  logic collision_prev;
  logic maint_read_prev;
  logic [LkpLanes-1:0][WaitW-1:0] waited;

  // Cycles each queued increment has waited for its pick
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (!rst_n || kill || !queued[lane] || grant[lane]) begin
        waited[lane] <= '0;
      end else begin
        waited[lane] <= waited[lane] + 1'b1;
      end
    end
  end

  function automatic logic waits_bounded(logic [LkpLanes-1:0][WaitW-1:0] cycles);
    for (int slot = 0; slot < LkpLanes; slot++) begin
      if (cycles[slot] >= WaitW'(LkpLanes)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic counts_in_range(logic [LkpLanes-1:0] lanes,
                                           logic [LkpLanes-1:0][$clog2(LkpLanes)-1:0] counts);
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (lanes[lane] && 32'(counts[lane]) >= LkpLanes - lane) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A read that met a write to its own line returns undefined data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collision_prev  <= 1'b0;
      maint_read_prev <= 1'b0;
    end else begin
      collision_prev  <= ram_re && ram_we && ram_raddr == ram_waddr;
      maint_read_prev <= maint_re;
    end
  end

  a_collision_merged :
  assert property (@(posedge clk) disable iff (!rst_n || kill)
    !(collision_prev && (add_valid || maint_read_prev)));

  // The upper lanes keep only the count bits a merge can fill
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) counts_in_range(push, push_count));

  a_ports_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(read_valid && maint_re) && !(add_valid && maint_we));

  // The bank ORs the sum with the maintenance write data
  a_maint_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(add_valid && maint_wdata != '0));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kill) (push & queued & ~grant) == '0);

  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n) waits_bounded(waited));

  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant & (grant - 1'b1)) == '0 && (grant & ~queued) == '0 && (queued == '0 || grant != '0));

endmodule

bind gw_mult_bank gw_mult_bank_chk u_gw_mult_bank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .kill       (kill),
    .push       (push),
    .push_count (push_count),
    .queued     (queued),
    .grant      (grant),
    .read_valid (read_valid),
    .add_valid  (add_valid),
    .maint_re   (maint_re),
    .maint_we   (maint_we),
    .maint_wdata(maint_wdata),
    .ram_re     (ram_re),
    .ram_raddr  (ram_raddr),
    .ram_we     (ram_we),
    .ram_waddr  (ram_waddr)
);
