// Table side of a logUp pass. For each count c R from gw_mult we read the
// entry's inverse, take four products REDC(c R inv_k) on the inverse table's
// multiplier and add them into the running sum, one coefficient a cycle on
// one modular adder. Each entry leaves one beat, t_i then S_i, in a 64-beat
// buffer, and a command of up to 16 beats, cut at 512-byte boundaries so it
// never crosses a page, is raised only once all of its beats are buffered.
module gw_logup_side
  import gw_pkg::*;
#(
    parameter int unsigned ProductTagW = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            stop,
    input  addr_t                           mult_base,
    output logic                            busy,
    output logic                            done,
    output logic                            err,
           gw_cnt_if.dst                    cnt,
           gw_inv_if.rd                     inv,
    // Products on gw_logup_table's multiplier
    output logic                            product_valid,
    output base_t                           product_a,
    output base_t                           product_b,
    output logic          [ProductTagW-1:0] product_tag,
    input  logic                            product_out_valid,
    input  base_t                           product_out_value,
    input  logic          [ProductTagW-1:0] product_out_tag,
           gw_wsrc_if.src                   table_src
);

  localparam int unsigned CoeffW = $clog2(ExtDegree);
  localparam int unsigned BankW = $clog2(MultBanks);
  localparam int unsigned BufferDepth = 64;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned HeldW = $clog2(BufferDepth + 1);
  localparam int unsigned HalfW = 2 * BaseW;
  localparam int unsigned CellBits = 32;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBeatW = 12 - BeatShift;
  localparam int unsigned BlockBeatW = $clog2(MaxBurstBeats);
  localparam int unsigned CmdBeatsW = BlockBeatW + 1;
  localparam int unsigned MaxCommands = LkpEntries / MaxBurstBeats + 2;
  localparam int unsigned OpenW = $clog2(MaxCommands + 1);
  localparam int unsigned SumW = BaseW + 1;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [CoeffW-1:0] coeff_t;
  typedef logic [HeldW-1:0] held_t;
  typedef logic [AddrW-1:12] page_t;
  typedef logic [PageBeatW-1:0] offset_t;
  typedef logic [CmdBeatsW-1:0] cmd_beats_t;
  typedef logic [OpenW-1:0] open_t;
  typedef logic [SumW-1:0] sum_t;

  // Product tag: the pass it belongs to and its coefficient
  typedef struct packed {
    logic   pass;
    coeff_t coeff;
  } product_tag_t;

  // One buffer word is two cells, t_k and S_k
  typedef logic [HalfW-1:0] half_t;
  typedef half_t [ExtDegree-1:0] beat_word_t;

  localparam lkp_idx_t EntryCount = lkp_idx_t'(LkpEntries);
  localparam held_t BufferFull = held_t'(BufferDepth);
  localparam cmd_beats_t BlockBeats = cmd_beats_t'(MaxBurstBeats);

  if (ProductTagW != $bits(product_tag_t)) begin : g_bad_tag
    $error("gw_logup_side: ProductTagW must be %0d", $bits(product_tag_t));
  end

  function automatic bank_t line_fold(logic [MultBankAddrW-1:0] at);
    return at[2:0] ^ at[5:3] ^ {2'b00, at[6]};
  endfunction

  // Pass
  logic                         active;
  logic                         pass;
  logic                         err_seen;

  // Counts and reads
  lkp_idx_t                     taken;
  held_t                        held;
  logic                         count_fire;
  logic                         count_valid;
  lkp_idx_t                     count_idx;
  base_t                        count_value;
  bank_t                        count_bank;
  logic                         read_go;
  logic                         land_valid;

  // Product issue
  logic                         issue_valid;
  coeff_t                       issue_step;
  base_t                        issue_count;
  ext_t                         issue_inv;
  product_tag_t                 issue_tag;
  product_tag_t                 result_tag;
  logic                         result_take;

  // Running sum: add, then reduce, one carry-propagate add each
  logic                         sum_valid;
  coeff_t                       sum_coeff;
  base_t                        sum_term;
  sum_t                         sum_total;
  logic         [       SumW:0] total_minus_p;
  base_t                        reduced;
  ext_t                         running;

  // Buffer
  logic                         beat_write;
  lkp_idx_t                     written;
  logic         [ExtDegree-1:0] word_we;
  beat_word_t                   word_rdata;
  lkp_idx_t                     fetch;
  logic                         fetch_go;
  logic                         landed;
  logic                         hold_valid;
  beat_word_t                   hold_data;
  beat_word_t                   out_words;
  logic                         send;
  logic                         drop;
  lkp_idx_t                     sent;

  // Commands
  logic                         cmd_left;
  lkp_idx_t                     cmd_first;
  lkp_idx_t                     cmd_end;
  cmd_beats_t                   cmd_beats;
  cmd_beats_t                   next_beats;
  lkp_idx_t                     next_remaining;
  page_t                        cmd_page;
  offset_t                      cmd_offset;
  logic         [  PageBeatW:0] offset_sum;
  logic                         cmd_fire;
  open_t                        cmd_open;
  logic         [BeatShift-1:0] unused_base;

  assign unused_base = mult_base[BeatShift-1:0];

  // Pass state. A new pass takes the other pass bit, so products of a
  // stopped pass that are still in the multiplier are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (done) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass     <= 1'b0;
      err_seen <= 1'b0;
    end else if (start && !stop) begin
      pass     <= !pass;
      err_seen <= 1'b0;
    end else if (active && table_src.done && table_src.err) begin
      err_seen <= 1'b1;
    end
  end

  assign busy = active;
  assign err = err_seen;
  assign done = active && !cmd_left && cmd_open == '0 && sent == EntryCount;

  // Counts. An entry is taken only when the buffer has room for its beat
  // beside every entry already taken and not yet sent. The count and index
  // hold through the cycle after the read, when the inverse lands.
  assign cnt.ready = active && taken != EntryCount && held != BufferFull && !count_valid;
  assign count_fire = cnt.valid && cnt.ready;
  assign send = table_src.valid && table_src.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      taken <= '0;
      held  <= '0;
    end else begin
      if (count_fire) begin
        taken <= taken + 1'b1;
      end
      held <= held + held_t'(count_fire) - held_t'(send);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      count_valid <= 1'b0;
    end else if (count_fire) begin
      count_valid <= 1'b1;
    end else if (read_go) begin
      count_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (count_fire) begin
      count_idx   <= cnt.idx;
      count_value <= cnt.value;
    end
  end

  // Inverse read, timed so that its data lands as the issue stage starts
  // its last product or is empty
  assign count_bank = count_idx[BankW-1:0] ^ line_fold(count_idx[LkpIdxW-1:BankW]);
  assign read_go    = count_valid && !land_valid && (!issue_valid || issue_step[CoeffW-1]);

  always_comb begin
    for (int b = 0; b < MultBanks; b++) begin
      inv.re[b]   = read_go && count_bank == bank_t'(b);
      inv.line[b] = count_idx[LkpIdxW-1:BankW];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      land_valid <= 1'b0;
    end else begin
      land_valid <= read_go;
    end
  end

  // Product issue, one coefficient a cycle
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      issue_valid <= 1'b0;
      issue_step  <= '0;
    end else if (land_valid) begin
      issue_valid <= 1'b1;
      issue_step  <= '0;
    end else if (issue_valid) begin
      issue_valid <= issue_step != coeff_t'(ExtDegree - 1);
      issue_step  <= issue_step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid) begin
      issue_inv   <= inv.data[count_bank];
      issue_count <= count_value;
    end
  end

  assign issue_tag.pass  = pass;
  assign issue_tag.coeff = issue_step;
  assign product_valid   = issue_valid;
  assign product_a       = issue_count;
  assign product_b       = issue_inv[issue_step];
  assign product_tag     = issue_tag;

  // Results: t_k, and S_k from the running sum of the same coefficient
  assign result_tag      = product_tag_t'(product_out_tag);
  assign result_take     = product_out_valid && active && result_tag.pass == pass;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= result_take;
    end
  end

  always_ff @(posedge clk) begin
    sum_coeff <= result_tag.coeff;
    sum_term  <= product_out_value;
    sum_total <= {1'b0, running[result_tag.coeff]} + {1'b0, product_out_value};
  end

  assign total_minus_p = {1'b0, sum_total} - (SumW + 1)'(BabyBearP);
  assign reduced = total_minus_p[SumW] ? BaseW'(sum_total) : BaseW'(total_minus_p);

  always_ff @(posedge clk) begin
    if (start) begin
      running <= '0;
    end else if (sum_valid) begin
      running[sum_coeff] <= reduced;
    end
  end

  // Buffer writes: word k holds t_k and S_k, written as S_k is reduced, and
  // the beat counts as written with its last word
  assign beat_write = sum_valid && sum_coeff == coeff_t'(ExtDegree - 1);

  always_comb begin
    word_we            = '0;
    word_we[sum_coeff] = sum_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      written <= '0;
    end else if (beat_write) begin
      written <= written + 1'b1;
    end
  end

  for (genvar w = 0; w < ExtDegree; w++) begin : g_word
    gw_ram_1r1w #(
        .DEPTH      (BufferDepth),
        .WIDTH      (HalfW),
        .FORCE_MACRO(1'b1)
    ) u_word (
        .clk  (clk),
        .we   (word_we[w]),
        .waddr(written[BufferAddrW-1:0]),
        .wdata({reduced, sum_term}),
        .re   (fetch_go),
        .raddr(fetch[BufferAddrW-1:0]),
        .rdata(word_rdata[w])
    );
  end

  // Buffer reads. Beats of accepted commands are read ahead into the RAM
  // output and one holding register. A beat that lands while the holding
  // register is still on offer is dropped and read again, which keeps
  // ready away from the RAM pins.
  assign fetch_go = active && fetch < cmd_first && !(hold_valid && landed);
  assign drop     = hold_valid && landed && !table_src.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      fetch <= '0;
      sent  <= '0;
    end else begin
      fetch <= fetch + lkp_idx_t'(fetch_go) - lkp_idx_t'(drop);
      if (send) begin
        sent <= sent + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      landed     <= 1'b0;
      hold_valid <= 1'b0;
    end else begin
      landed     <= fetch_go;
      hold_valid <= hold_valid ? !table_src.ready || landed : landed && !table_src.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (landed && (!hold_valid || table_src.ready)) begin
      hold_data <= word_rdata;
    end
  end

  assign out_words = hold_valid ? hold_data : word_rdata;

  always_comb begin
    table_src.data = '0;
    for (int k = 0; k < ExtDegree; k++) begin
      table_src.data[CellBits*k+:CellBits] = CellBits'(out_words[k][BaseW-1:0]);
      table_src.data[CellBits*(ExtDegree+k)+:CellBits] = CellBits'(out_words[k][HalfW-1:BaseW]);
    end
  end

  assign table_src.valid = hold_valid || landed;
  assign table_src.strb = '1;

  // Commands. The first one runs to the next 512-byte boundary and every
  // later one is a whole block but the last, so none crosses a page.
  assign next_remaining = EntryCount - cmd_end;
  assign next_beats = next_remaining < lkp_idx_t'(MaxBurstBeats) ?
      cmd_beats_t'(next_remaining) : BlockBeats;
  assign offset_sum = {1'b0, cmd_offset} + (PageBeatW + 1)'(cmd_beats);
  assign cmd_fire = table_src.cmd_valid && table_src.cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_left <= 1'b0;
    end else if (start) begin
      cmd_left <= 1'b1;
    end else if (cmd_fire && cmd_end == EntryCount) begin
      cmd_left <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cmd_first  <= '0;
      cmd_beats  <= BlockBeats - cmd_beats_t'(mult_base[BeatShift+:BlockBeatW]);
      cmd_end    <= lkp_idx_t'(BlockBeats) - lkp_idx_t'(mult_base[BeatShift+:BlockBeatW]);
      cmd_page   <= mult_base[AddrW-1:12];
      cmd_offset <= mult_base[11:BeatShift];
    end else if (cmd_fire) begin
      cmd_first  <= cmd_end;
      cmd_beats  <= next_beats;
      cmd_end    <= cmd_end + lkp_idx_t'(next_beats);
      cmd_page   <= cmd_page + page_t'(offset_sum[PageBeatW]);
      cmd_offset <= offset_sum[PageBeatW-1:0];
    end
  end

  assign table_src.cmd_valid = active && cmd_left && written >= cmd_end;
  assign table_src.cmd_addr  = {cmd_page, cmd_offset, BeatShift'(0)};
  assign table_src.cmd_beats = 32'(cmd_beats);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      cmd_open <= '0;
    end else begin
      cmd_open <= cmd_open + open_t'(cmd_fire) - open_t'(active && table_src.done);
    end
  end

endmodule
