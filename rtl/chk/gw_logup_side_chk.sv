// Assertions on gw_logup_side: entries read once and in order, commands only
// over buffered beats and within a page, beats in entry order, the buffer
// bounds, stable handshakes and batch stop
module gw_logup_side_chk
  import gw_pkg::*;
#(
    parameter  int unsigned HeldW  = 7,
    parameter  int unsigned OpenW  = 6,
    localparam int unsigned CoeffW = $clog2(ExtDegree)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        start,
    input logic                                        stop,
    input addr_t                                       mult_base,
    input logic                                        busy,
    input logic                                        done,
    input logic                                        cnt_valid,
    input logic                                        cnt_ready,
    input lkp_idx_t                                    cnt_idx,
    input logic                                        cnt_last,
    input logic     [MultBanks-1:0]                    inv_re,
    input logic     [MultBanks-1:0][MultBankAddrW-1:0] inv_line,
    input logic                                        product_valid,
    input logic     [   CoeffW-1:0]                    product_step,
    input logic                                        cmd_valid,
    input logic                                        cmd_ready,
    input addr_t                                       cmd_addr,
    input logic     [         31:0]                    cmd_beats,
    input logic                                        data_valid,
    input logic                                        data_ready,
    input data_t                                       data,
    input strb_t                                       strb,
    input logic                                        wsrc_done,
    // Internals
    input lkp_idx_t                                    taken,
    input logic     [    HeldW-1:0]                    held,
    input lkp_idx_t                                    written,
    input lkp_idx_t                                    fetch,
    input logic                                        fetch_go,
    input logic                                        landed,
    input logic                                        hold_valid,
    input lkp_idx_t                                    sent,
    input lkp_idx_t                                    cmd_first,
    input logic     [    OpenW-1:0]                    cmd_open
);

  localparam int unsigned BufferDepth = 64;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BankW = $clog2(MultBanks);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam lkp_idx_t EntryCount = lkp_idx_t'(LkpEntries);
  localparam lkp_idx_t LastEntry = lkp_idx_t'(LkpEntries - 1);

  typedef logic [BankW-1:0] bank_t;

  function automatic bank_t line_fold(logic [MultBankAddrW-1:0] at);
    return at[2:0] ^ at[5:3] ^ {2'b00, at[6]};
  endfunction

  // Reference state, kept from the ports alone
  lkp_idx_t                     reads;
  lkp_idx_t                     covered;
  lkp_idx_t                     beats_sent;
  addr_t                        base;
  logic     [             31:0] commands;
  logic     [             31:0] dones;
  lkp_idx_t                     landed_index;
  logic                         count_fire;
  logic                         cmd_fire;
  logic                         send;
  logic                         read;
  bank_t                        read_bank;
  logic     [MultBankAddrW-1:0] read_line;
  logic     [       CoeffW-1:0] step;
  logic     [       CoeffW-1:0] last_step;
  logic                         last_product;
  logic                         stop_q;
  logic                         cmd_wait_q;
  addr_t                        cmd_addr_q;
  logic     [             31:0] cmd_beats_q;
  logic                         data_wait_q;
  data_t                        data_q;
  logic     [             31:0] page_end;
  lkp_idx_t                     unsent;

  assign count_fire = cnt_valid && cnt_ready;
  assign cmd_fire   = cmd_valid && cmd_ready;
  assign send       = data_valid && data_ready;
  assign read       = inv_re != '0;
  assign read_bank  = reads[BankW-1:0] ^ line_fold(reads[LkpIdxW-1:BankW]);
  assign read_line  = reads[LkpIdxW-1:BankW];
  assign step       = product_step;
  assign page_end   = 32'(cmd_addr[11:BeatShift]) + cmd_beats;
  assign unsent     = written - sent;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reads      <= '0;
      covered    <= '0;
      beats_sent <= '0;
      commands   <= '0;
      dones      <= '0;
    end else begin
      if (read) begin
        reads <= reads + 1'b1;
      end
      if (cmd_fire) begin
        covered  <= covered + lkp_idx_t'(cmd_beats);
        commands <= commands + 1'b1;
      end
      if (send) begin
        beats_sent <= beats_sent + 1'b1;
      end
      if (busy && wsrc_done) begin
        dones <= dones + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      base <= mult_base;
    end
    if (fetch_go) begin
      landed_index <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_product <= 1'b0;
      stop_q       <= 1'b0;
      cmd_wait_q   <= 1'b0;
      data_wait_q  <= 1'b0;
    end else begin
      last_product <= product_valid;
      stop_q       <= stop;
      cmd_wait_q   <= cmd_valid && !cmd_ready && !stop;
      data_wait_q  <= data_valid && !data_ready && !stop;
    end
    last_step   <= step;
    cmd_addr_q  <= cmd_addr;
    cmd_beats_q <= cmd_beats;
    data_q      <= data;
  end

  // Every property is one expression, so a proof can read them as they are

  // Pass
  a_start_idle :
  assert property (@(posedge clk) !rst_n || !start || !busy);

  a_base_aligned :
  assert property (@(posedge clk) !rst_n || !start || mult_base[BeatShift-1:0] == '0);

  a_done_complete :
  assert property (@(posedge clk) !rst_n || !done || (covered == EntryCount
      && beats_sent == EntryCount && dones == commands && reads == EntryCount));

  a_done_expected :
  assert property (@(posedge clk) !rst_n || !(busy && wsrc_done) || cmd_open != '0);

  a_stop_drops :
  assert property (@(posedge clk) !rst_n || !stop_q || (!busy && !cnt_ready && !cmd_valid
      && !data_valid && !product_valid && inv_re == '0));

  // Counts and reads: every entry once, in index order
  a_count_in_order :
  assert property (@(posedge clk) !rst_n || !count_fire || cnt_idx == taken);

  a_count_last :
  assert property (@(posedge clk) !rst_n || !count_fire || cnt_last == (cnt_idx == LastEntry));

  a_count_in_pass :
  assert property (@(posedge clk) !rst_n || !cnt_ready || (busy && taken != EntryCount));

  a_read_one_bank :
  assert property (@(posedge clk) !rst_n || $onehot0(inv_re));

  a_read_in_order :
  assert property (@(posedge clk) !rst_n || !read || (busy && reads < taken
      && inv_re[read_bank] && inv_line[read_bank] == read_line));

  // Products: four coefficients in a row for each entry
  a_product_in_pass :
  assert property (@(posedge clk) !rst_n || !product_valid || busy);

  a_product_order :
  assert property (@(posedge clk) !rst_n || !product_valid || step == '0
      || (last_product && step == last_step + 1'b1));

  a_product_whole :
  assert property (@(posedge clk) !rst_n || !last_product || last_step == '1 || stop_q
      || (product_valid && step == last_step + 1'b1));

  // Buffer
  a_held :
  assert property (@(posedge clk) !rst_n || !busy || (held == HeldW'(taken - sent)
      && held <= HeldW'(BufferDepth)));

  a_buffer_bound :
  assert property (@(posedge clk) !rst_n || !busy || (sent <= written
      && unsent <= lkp_idx_t'(BufferDepth) && written <= taken));

  a_fetch_written :
  assert property (@(posedge clk) !rst_n || !fetch_go || (fetch < written && fetch >= sent));

  a_beat_in_order :
  assert property (@(posedge clk) !rst_n || !busy || !landed
      || landed_index == sent + lkp_idx_t'(hold_valid));

  // Commands: buffered beats only, in order, at most 16 beats, within a page
  a_cmd_buffered :
  assert property (@(posedge clk) !rst_n || !cmd_valid || (busy
      && 32'(written) >= 32'(covered) + cmd_beats && covered == cmd_first));

  a_cmd_size :
  assert property (@(posedge clk) !rst_n || !cmd_valid || (cmd_beats != '0
      && cmd_beats <= MaxBurstBeats));

  a_cmd_page :
  assert property (@(posedge clk) !rst_n || !cmd_valid || page_end <= PageBeats);

  a_cmd_addr :
  assert property (@(posedge clk) !rst_n || !cmd_valid
      || cmd_addr == base + (addr_t'(covered) << BeatShift));

  a_data_covered :
  assert property (@(posedge clk) !rst_n || !data_valid || (busy && beats_sent < covered
      && beats_sent == sent && strb == '1));

  // Handshakes
  a_cmd_stable :
  assert property (@(posedge clk) !rst_n || !cmd_wait_q || (cmd_valid && cmd_addr == cmd_addr_q
      && cmd_beats == cmd_beats_q));

  a_data_stable :
  assert property (@(posedge clk) !rst_n || !data_wait_q || (data_valid && data == data_q));

endmodule

bind gw_logup_side gw_logup_side_chk #(
    .HeldW(HeldW),
    .OpenW(OpenW)
) u_gw_logup_side_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .stop         (stop),
    .mult_base    (mult_base),
    .busy         (busy),
    .done         (done),
    .cnt_valid    (cnt.valid),
    .cnt_ready    (cnt.ready),
    .cnt_idx      (cnt.idx),
    .cnt_last     (cnt.last),
    .inv_re       (inv.re),
    .inv_line     (inv.line),
    .product_valid(product_valid),
    .product_step (issue_step),
    .cmd_valid    (table_src.cmd_valid),
    .cmd_ready    (table_src.cmd_ready),
    .cmd_addr     (table_src.cmd_addr),
    .cmd_beats    (table_src.cmd_beats),
    .data_valid   (table_src.valid),
    .data_ready   (table_src.ready),
    .data         (table_src.data),
    .strb         (table_src.strb),
    .wsrc_done    (table_src.done),
    .taken        (taken),
    .held         (held),
    .written      (written),
    .fetch        (fetch),
    .fetch_go     (fetch_go),
    .landed       (landed),
    .hold_valid   (hold_valid),
    .sent         (sent),
    .cmd_first    (cmd_first),
    .cmd_open     (cmd_open)
);
