// Keccak rows of the check pass for every message length that reaches its adder
module tb_desc_rows;
  import gw_pkg::*;
  import desc_tb_pkg::*;

  // A message of L bytes feeds the row adder with L[21:3] only, and L of 2^22
  // or more always overflows, so every value of those 19 bits is tried once.
  localparam int unsigned UnitValues = 1 << 19;
  localparam int unsigned HugeSamples = 30_000;
  localparam int unsigned LargestHeight = 1 << 22;
  localparam longint unsigned Huge = 64'd1 << 22;
  localparam longint unsigned MaxLength = 64'h1_0000_0000;
  localparam longint unsigned HugeSpan = MaxLength - Huge + 1;
  localparam ring_ptr_t RingIndex = 17'h0_000f;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic              clear;
  logic              beat_valid;
  line_t             beat_data;
  logic       [15:0] beat_offset;
  logic              header_done;
  logic              header_ok;
  logic              body_done;
  logic              idle;
  logic              stall;
  logic              fault;
  logic              fault_set;
  status_e           fault_status;
  malformed_e        fault_reason;
  logic       [15:0] fault_offset;
  logic       [ 1:0] fault_resp;
  logic              start_err;
  logic              start_valid;
  logic              end_found;
  logic              end_irq;
  logic       [31:0] entries;
  logic       [15:0] slot_count;
  rows_t             real_rows;
  logic       [15:0] last_offset;
  hash_e             hash;
  layout_e           layout;
  field_e            field;
  encoding_e         encoding;
  rows_t             height;
  logic       [31:0] col_stride;
  addr_t             trace_base;
  addr_t             result_base;
  addr_t             mult_base;
  logic       [15:0] tag;
  logic              logup;
  ext_t              alpha;

  gw_desc_check #(
      .KECCAK(1'b1)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .ring_index  (RingIndex),
      .beat_valid  (beat_valid),
      .beat_data   (beat_data),
      .beat_err    (1'b0),
      .beat_resp   (2'b00),
      .beat_offset (beat_offset),
      .header_done (header_done),
      .header_ok   (header_ok),
      .body_done   (body_done),
      .idle        (idle),
      .stall       (stall),
      .fault       (fault),
      .fault_set   (fault_set),
      .fault_status(fault_status),
      .fault_reason(fault_reason),
      .fault_offset(fault_offset),
      .fault_resp  (fault_resp),
      .start_err   (start_err),
      .start_valid (start_valid),
      .end_found   (end_found),
      .end_irq     (end_irq),
      .entries     (entries),
      .cpl_entries (),
      .slot_count  (slot_count),
      .real_rows   (real_rows),
      .last_offset (last_offset),
      .hash        (hash),
      .layout      (layout),
      .field       (field),
      .encoding    (encoding),
      .height      (height),
      .col_stride  (col_stride),
      .trace_base  (trace_base),
      .result_base (result_base),
      .mult_base   (mult_base),
      .tag         (tag),
      .logup       (logup),
      .alpha       (alpha)
  );

  int unsigned checks = 0;
  int unsigned failures = 0;
  int unsigned overflows = 0;
  int unsigned tail_overflows = 0;

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("FAIL %s", what);
    end
  endfunction

  // Fault seen in the current batch
  bit                fault_seen;
  status_e           seen_status;
  malformed_e        seen_reason;
  logic       [15:0] seen_offset;
  logic       [ 1:0] seen_resp;
  bit                seen_in_tail;

  always @(posedge clk) begin
    if (clear) begin
      fault_seen <= 1'b0;
    end else if (fault_set) begin
      fault_seen   <= 1'b1;
      seen_status  <= fault_status;
      seen_reason  <= fault_reason;
      seen_offset  <= fault_offset;
      seen_resp    <= fault_resp;
      seen_in_tail <= u_check.tail_check;
    end
  end

  task automatic beat(input line_t data);
    beat_valid <= 1'b1;
    beat_data  <= data;
    @(posedge clk);
    beat_valid  <= 1'b0;
    beat_data   <= '0;
    beat_offset <= beat_offset + 16'd1;
  endtask

  // One batch: a Keccak batch-start, the message and the batch-end, taken as
  // fast as the check pass allows
  task automatic run_batch(input longint unsigned len, input int unsigned rows_height);
    longint unsigned rows = KecBlockRows * (len / KecRate + 1);
    bit              over = rows > 64'(rows_height);
    string           what = $sformatf("length %0d height %0d", len, rows_height);

    clear <= 1'b1;
    beat_offset <= '0;
    @(posedge clk);
    clear <= 1'b0;
    beat(make_start(0, 0, 0, 3, rows_height, 32'd0, 48'h0, 48'h0, 48'h0, 16'h1, 1));
    while (!header_done) @(posedge clk);
    if (!header_ok || hash != gw_pkg::HashKeccak256) begin
      fail({what, ": batch-start refused"});
      return;
    end

    // The pause shows in the cycle after the message is taken, and the
    // batch-end goes in the cycle after that
    beat(make_msg(len, 48'h1000));
    @(posedge clk);
    checks++;
    if (!stall) begin
      fail({what, ": no pause behind the message"});
    end
    beat(make_end(1'b0));
    if (stall) begin
      fail({what, ": pause longer than a cycle"});
    end
    while (!idle) @(posedge clk);
    @(posedge clk);

    checks++;
    if (fault_seen != over) begin
      fail($sformatf(
           "%s: overflow %0d, expected %0d (rows %0d, total %0d)",
           what,
           fault_seen,
           over,
           rows,
           real_rows
           ));
    end else if (over) begin
      overflows++;
      tail_overflows += seen_in_tail;
      if (seen_status != StatusOverflow || seen_reason != MalNone || seen_offset != 16'd1
          || seen_resp != 2'b00 || end_found) begin
        fail($sformatf(
             "%s: fault status %0d reason %0d offset %0d response %0d end %0d",
             what,
             seen_status,
             seen_reason,
             seen_offset,
             seen_resp,
             end_found
             ));
      end
    end else if (!end_found) begin
      fail({what, ": batch-end not found"});
    end

    // The total holds the exact rows whenever they fit its width, overflow
    // or not
    if (len < 64'(1 << 22) && 64'(real_rows) != rows) begin
      fail($sformatf("%s: %0d rows, expected %0d", what, real_rows, rows));
    end
  endtask

  // Heights at the row count, one row short, and anywhere
  function automatic int unsigned pick_height(longint unsigned len, int unsigned choice);
    longint unsigned rows = KecBlockRows * (len / KecRate + 1);
    longint unsigned h;
    case (choice % 3)
      0: h = rows;
      1: h = rows - 1;
      default: h = 64'($urandom_range(LargestHeight, MinHeight));
    endcase
    if (h > 64'(LargestHeight)) h = 64'(LargestHeight);
    return 32'(h);
  endfunction

  initial begin
    automatic int unsigned seed_value = 1;
    void'($value$plusargs("seed=%d", seed_value));
    void'($urandom(seed_value));
    $display("tb_desc_rows: seed %0d", seed_value);
    clear = 1'b0;
    beat_valid = 1'b0;
    beat_data = '0;
    beat_offset = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every value of L[21:3], with random low bits
    for (int unsigned eighths = 0; eighths < UnitValues; eighths++) begin
      automatic longint unsigned len = 8 * 64'(eighths) + 64'($urandom_range(7));
      run_batch(len, pick_height(len, eighths));
    end

    // Lengths of 2^22 and more: each bit alone, the ends, random lengths and
    // lengths next to a multiple of 136
    for (int b = 22; b <= 32; b++) begin
      run_batch(64'd1 << b, LargestHeight);
      run_batch((64'd1 << b) - 1, LargestHeight);
      if (b < 32) begin
        run_batch((64'd1 << b) + 64'($urandom_range(135)), LargestHeight);
      end
    end
    for (int unsigned i = 0; i < HugeSamples; i++) begin
      automatic longint unsigned len = Huge + 64'($urandom()) % HugeSpan;
      automatic longint unsigned near = KecRate * (len / KecRate) + 64'($urandom_range(2)) - 1;
      if (i % 2 != 0) begin
        len = near > MaxLength ? MaxLength : near;
      end
      run_batch(len, $urandom_range(LargestHeight, MinHeight));
    end

    if (failures == 0 && checks != 0) begin
      $display("PASS tb_desc_rows: %0d checks, %0d overflows, %0d of them found on the tail",
               checks, overflows, tail_overflows);
    end else begin
      $display("FAIL tb_desc_rows: %0d failures in %0d checks", failures, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
