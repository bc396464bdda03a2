// Check pass of gw_desc: descriptor rules, the row total and the first fault
//
// Every descriptor of the batch, the batch-start at offset 0 included, runs
// down a two-stage pipeline. Stage 1 registers its field checks, and stage 2
// its own fault and the running row total, which is compared with the height
// there. The batch-start also loads the batch configuration, and its limits
// that need that configuration (stride, logUp field and layout) are checked on
// the way into stage 2. In a logUp batch the challenge at offset 1 loads alpha.
// The first fault in descriptor order goes to gw_desc's error record. Within
// one descriptor the lowest reason number wins, and overflow comes last. A
// Keccak message passes the row adder twice, so the intake pauses for one
// cycle behind it.
module gw_desc_check
  import gw_pkg::*;
#(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0,
    parameter bit LOGUP  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic      clear,
    input ring_ptr_t ring_index,

    input logic         beat_valid,
    input data_t        beat_data,
    input logic         beat_err,
    input logic  [ 1:0] beat_resp,
    input logic  [15:0] beat_offset,

    output logic header_done,
    output logic header_ok,
    output logic body_done,
    output logic idle,
    output logic stall,

    output logic              fault,
    output logic              fault_set,
    output status_e           fault_status,
    output malformed_e        fault_reason,
    output logic       [15:0] fault_offset,
    output logic       [ 1:0] fault_resp,
    output logic              start_err,
    output logic              start_valid,
    output logic              end_found,
    output logic              end_irq,
    output logic       [31:0] entries,
    output logic       [31:0] cpl_entries,
    output logic       [15:0] slot_count,
    output rows_t             real_rows,

    output logic      [15:0] last_offset,
    output hash_e            hash,
    output layout_e          layout,
    output field_e           field,
    output encoding_e        encoding,
    output rows_t            height,
    output logic      [31:0] col_stride,
    output addr_t            trace_base,
    output addr_t            result_base,
    output addr_t            mult_base,
    output logic      [15:0] tag,
    output logic             logup,
    output ext_t             alpha
);

  // A RIPEMD-160 block makes only 41 rows, so its entries need one more bit
  // of blocks than SHA-256 ones before they are sure to overflow the height.
  localparam int unsigned EntryBlockW = RIPEMD ? 17 : 16;
  localparam int unsigned MessageByteW = EntryBlockW + 6;
  localparam int unsigned BlockW = EntryBlockW + 1;
  localparam int unsigned UnitW = 19;
  localparam int unsigned AccW = 24;
  localparam int unsigned StrideW = HeightW + 3;
  localparam int unsigned TraceAlignW = 6;
  localparam int unsigned SlotAlignW = 5;

  typedef logic [BlockW-1:0] blocks_t;
  typedef logic [UnitW-1:0] units_t;

  function automatic logic start_misaligned(input desc_start_t d);
    return d.trace_base_lo[5:0] != '0 || d.result_base_lo[4:0] != '0 || d.mult_base_lo[4:0] != '0;
  endfunction

  function automatic logic height_bad(input logic [22:0] rows);
    return rows < 23'(MinHeight) || rows > 23'(MaxHeight);
  endfunction

  function automatic logic cont_count_bad(input logic [31:0] blocks);
    return blocks == '0 || blocks > MaxContinueBlocks;
  endfunction

  // Fields of the entry and batch-end views
  function automatic logic [32:0] msg_length(input desc_msg_t d);
    return {d.len_hi, d.len_lo};
  endfunction

  function automatic logic [31:0] cont_blocks(input desc_cont_t d);
    return d.blocks;
  endfunction

  function automatic logic [AddrW-1:0] cont_chain_addr(input desc_cont_t d);
    return {d.chain_addr_hi, d.chain_addr_lo};
  endfunction

  function automatic logic end_irq_bit(input desc_end_t d);
    return d.irq;
  endfunction

  function automatic logic [3:0] chal_over(input desc_chal_t d);
    logic [3:0] over;
    for (int k = 0; k < ExtDegree; k++) begin
      over[k] = d.alpha[k] >= BabyBearP;
    end
    return over;
  endfunction

  function automatic ext_t chal_alpha(input desc_chal_t d);
    ext_t value;
    for (int k = 0; k < ExtDegree; k++) begin
      value[k] = d.alpha[k][BaseW-1:0];
    end
    return value;
  endfunction

  // Beat views
  desc_start_t              beat_start;
  logic        [ 7:0][31:0] beat_words;
  logic        [ 3:0]       beat_type;
  logic        [32:0]       msg_len;
  logic        [31:0]       beat_blocks;
  addr_t                    chain_full;
  logic                     header_beat;
  logic                     body_beat;
  logic                     beat_last;
  logic                     first_entry;

  assign beat_start  = desc_start_t'(beat_data);
  assign beat_words  = beat_data;
  assign msg_len     = msg_length(desc_msg_t'(beat_data));
  assign beat_blocks = cont_blocks(desc_cont_t'(beat_data));
  assign chain_full  = cont_chain_addr(desc_cont_t'(beat_data));
  assign beat_type   = beat_words[0][3:0];
  assign header_beat = beat_valid && beat_offset == '0;
  assign body_beat   = beat_valid && beat_offset != '0 && !fault;
  assign beat_last   = beat_offset == last_offset;
  assign first_entry = beat_offset == 16'd1;

  // Reserved fields by word. The four types share most of these, so each
  // word is reduced once.
  logic w0_bit4;
  logic w0_high;
  logic w1_high;
  logic w1_set;
  logic w2_set;
  logic w3_high;
  logic w3_set;
  logic w4_set;
  logic w5_high;
  logic w5_set;
  logic w6_set;
  logic w7_high;
  logic w7_set;
  logic start_reserved;
  logic msg_reserved;
  logic cont_reserved;
  logic end_reserved;
  logic chal_reserved;
  logic chal_high;

  assign w0_bit4 = beat_words[0][4];
  assign w0_high = beat_words[0][31:5] != '0;
  assign w1_high = beat_words[1][31:23] != '0;
  assign w1_set = w1_high || beat_words[1][22:0] != '0;
  assign w2_set = beat_words[2] != '0;
  assign w3_high = beat_words[3][31:1] != '0;
  assign w3_set = w3_high || beat_words[3][0];
  assign w4_set = beat_words[4] != '0;
  assign w5_high = beat_words[5][31:16] != '0;
  assign w5_set = w5_high || beat_words[5][15:0] != '0;
  assign w6_set = beat_words[6] != '0;
  assign w7_high = beat_words[7][31:16] != '0;
  assign w7_set = w7_high || beat_words[7][15:0] != '0;

  assign start_reserved = beat_start.rsvd0 != '0 || w1_high;
  assign msg_reserved = w0_high || w0_bit4 || w1_set || w3_high || w5_high || w6_set || w7_set;
  assign cont_reserved = w0_high || w0_bit4 || w1_set || w3_set || w5_high || w7_high;
  assign end_reserved = w0_high || w1_set || w2_set || w3_set || w4_set || w5_set || w6_set
                        || w7_set;
  assign chal_reserved = w0_high || w0_bit4 || w5_set || w6_set || w7_set;

  // Challenge coefficients not below p
  assign chal_high = chal_over(desc_chal_t'(beat_data)) != '0;

  // Batch configuration
  logic [AddrW-1:TraceAlignW] trace_high;
  logic [ AddrW-1:SlotAlignW] result_high;
  logic [ AddrW-1:SlotAlignW] mult_high;
  logic [               15:0] entry_count;
  logic                       count_ok;

  assign count_ok = !beat_err && beat_type == DescBatchStart && beat_start.count[15:1] != '0;

  // The hash steers other units while they are idle, so unlike the other
  // fields it is reset. A build without the later paths only runs SHA-256.
  logic keccak_batch;
  logic ripemd_batch;

  if (KECCAK || RIPEMD) begin : g_hash
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hash <= HashSha256;
      end else if (header_beat) begin
        hash <= hash_e'(beat_start.hash);
      end
    end
  end else begin : g_sha256_only
    assign hash = HashSha256;
  end

  assign keccak_batch = KECCAK && (hash == HashKeccak256 || hash == HashSha3_256);
  assign ripemd_batch = RIPEMD && hash == HashRipemd160;

  always_ff @(posedge clk) begin
    if (header_beat) begin
      layout <= layout_e'(beat_start.layout);
      field <= field_e'(beat_start.field);
      encoding <= encoding_e'(beat_start.encoding);
      height <= beat_start.height;
      col_stride <= beat_start.col_stride;
      trace_high <= {beat_start.trace_base_hi, beat_start.trace_base_lo[31:TraceAlignW]};
      result_high <= {beat_start.result_base_hi, beat_start.result_base_lo[31:SlotAlignW]};
      mult_high <= {beat_start.mult_base_hi, beat_start.mult_base_lo[31:SlotAlignW]};
      tag <= beat_start.tag;
      entry_count <= count_ok ? beat_start.count - 16'd2 : '0;
    end
  end

  assign last_offset = entry_count + 16'd1;

  // The record counts the entries from offset 2 in a batch with the logUp
  // bit, in every build, so a count of 2 gives 0 there as well
  logic start_logup;

  always_ff @(posedge clk) begin
    if (header_beat) begin
      start_logup <= count_ok && beat_start.logup;
    end
  end

  assign cpl_entries = 32'(entry_count - 16'(start_logup && entry_count != '0));

  // Base alignment is checked on the batch-start and a batch that fails never
  // starts, so the low bits are not stored
  assign trace_base  = {trace_high, TraceAlignW'(0)};
  assign result_base = {result_high, SlotAlignW'(0)};
  assign mult_base   = {mult_high, SlotAlignW'(0)};

  // logUp batch and its challenge. The flag is reset for the same reason as
  // the hash. A build without the path has no logUp batch, and its logUp bit
  // is only a fault.
  logic logup_batch;

  if (LOGUP) begin : g_logup
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        logup_batch <= 1'b0;
      end else if (header_beat) begin
        logup_batch <= beat_start.logup;
      end
    end

    always_ff @(posedge clk) begin
      if (header_beat) begin
        slot_count <= count_ok ? beat_start.count - (beat_start.logup ? 16'd3 : 16'd2) : '0;
      end
      if (body_beat && first_entry && logup_batch) begin
        alpha <= chal_alpha(desc_chal_t'(beat_data));
      end
    end
  end else begin : g_no_logup
    assign logup_batch = 1'b0;
    assign slot_count  = entry_count;
    assign alpha       = '0;
  end

  assign logup = logup_batch;

  // Batch-start read state, kept for the record and the search
  logic h_err;
  logic h_type;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      h_err  <= 1'b0;
      h_type <= 1'b0;
    end else if (header_beat) begin
      h_err  <= beat_err;
      h_type <= !beat_err && beat_type != DescBatchStart;
    end
  end

  assign start_valid = !h_err && !h_type;
  assign start_err   = h_err;

  // A count above the ring size is at least twice the size, or has the size
  // bit and a lower bit set
  ring_ptr_t ring_full;
  ring_ptr_t count_bits;
  logic      count_high;

  assign ring_full = {ring_index[RingPtrW-2:0], 1'b1};
  assign count_bits = RingPtrW'(beat_start.count);
  assign count_high = (count_bits & ~ring_full) != '0
                      || ((count_bits & ring_full & ~ring_index) != '0
                          && (count_bits & ring_index) != '0);

  // Result slot of a chaining state, compared with the slot count in stage 2.
  // The low five bits of both addresses are checked elsewhere. Only slots
  // below 2^16 matter, so we subtract the low 16 bits of the slot addresses
  // and compare the high bits with the result base's, or with one more than
  // it when the low part borrows. A carry out of that increment means no
  // high part can match.
  localparam int unsigned SlotLowW = 16;
  localparam int unsigned SlotHighW = AddrW - 5 - SlotLowW;

  logic [  AddrW-1:5] chain_addr;
  logic [ SlotLowW:0] chain_low;
  logic [SlotHighW:0] result_next;
  logic               chain_near;

  assign chain_addr = chain_full[AddrW-1:5];
  assign chain_low = {1'b0, chain_addr[SlotLowW+4:5]} - {1'b0, result_base[SlotLowW+4:5]};
  assign result_next = {1'b0, result_base[AddrW-1:SlotLowW+5]} + (SlotHighW + 1)'(1);
  assign chain_near = chain_low[SlotLowW]
      ? {1'b0, chain_addr[AddrW-1:SlotLowW+5]} == result_next
      : chain_addr[AddrW-1:SlotLowW+5] == result_base[AddrW-1:SlotLowW+5];

  // Blocks of L bytes are (L + 72) / 64, that is L / 64 + 1, plus one more
  // when L mod 64 is 56 or above. Longer messages only saturate.
  blocks_t msg_blocks;
  logic    msg_tail_block;

  assign msg_tail_block = msg_len[5:0] >= 6'd56;
  assign msg_blocks = blocks_t'(msg_len[MessageByteW-1:6])
                      + (msg_tail_block ? blocks_t'(2) : blocks_t'(1));

  // Stage 1: field checks
  logic          s1_valid;
  logic          s1_header;
  logic          s1_last;
  logic          s1_err;
  logic   [ 1:0] s1_resp;
  logic          s1_type;
  logic          s1_reserved;
  logic          s1_align;
  logic          s1_length;
  logic          s1_height;
  logic          s1_position;
  logic          s1_field;
  logic          s1_chain_near;
  logic   [15:0] s1_chain_slot;
  logic          s1_entry;
  logic          s1_hash_build;
  logic          s1_kec_cont;
  logic          s1_kec_msg;
  logic          s1_logup_build;
  logic          s1_chal_place;
  logic          s1_chal_range;
  logic          s1_chal_base;
  units_t        s1_units;
  logic          s1_huge;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= header_beat || body_beat;
    end
  end

  // Stage registers load every cycle and are read only while their valid is set
  always_ff @(posedge clk) begin
    s1_header <= header_beat;
    s1_last <= beat_last;
    s1_err <= beat_err;
    s1_resp <= beat_resp;
    s1_height <= beat_type == DescBatchStart && height_bad(beat_start.height);
    s1_field <= beat_start.field == FieldReserved
                || (beat_start.field == FieldGoldilocks && beat_start.encoding == EncMontgomery);
    s1_entry <= !header_beat && (beat_type == DescMessage || beat_type == DescContinue);
    s1_hash_build <= (!KECCAK
                      && (beat_start.hash == HashKeccak256 || beat_start.hash == HashSha3_256))
                     || (!RIPEMD && beat_start.hash == HashRipemd160);
    s1_kec_cont <= keccak_batch && !header_beat && beat_type == DescContinue;
    s1_kec_msg <= keccak_batch && !header_beat && beat_type == DescMessage;
    s1_logup_build <= !LOGUP && beat_start.logup;

    // The challenge belongs at offset 1 of a logUp batch and nowhere else
    s1_chal_place <= !header_beat && ((beat_type == DescChallenge) != (logup_batch && first_entry));
    s1_chal_range <= LOGUP && beat_type == DescChallenge && chal_high;
    s1_chal_base <= LOGUP && beat_type == DescChallenge && !w2_set && !w3_set && !w4_set;

    if (header_beat) begin
      s1_type <= beat_type != DescBatchStart;
      s1_position <= beat_start.count[15:1] == '0 || count_high;
    end else begin
      s1_type <= beat_type == 4'd0 || beat_type > DescChallenge;
      s1_position <= beat_last ? beat_type != DescBatchEnd
                   : beat_type == DescBatchStart || beat_type == DescBatchEnd;
    end

    case (beat_type)
      DescBatchStart: begin
        s1_reserved <= start_reserved;
        s1_align <= start_misaligned(beat_start);
        s1_length <= 1'b0;
      end
      DescMessage: begin
        s1_reserved <= msg_reserved;
        s1_align <= 1'b0;
        s1_length <= msg_len > MaxMessageBytes;
      end
      DescContinue: begin
        s1_reserved <= cont_reserved;
        s1_align <= chain_full[4:0] != '0;
        s1_length <= cont_count_bad(beat_blocks);
      end
      DescBatchEnd: begin
        s1_reserved <= end_reserved;
        s1_align <= 1'b0;
        s1_length <= 1'b0;
      end
      DescChallenge: begin
        s1_reserved <= chal_reserved;
        s1_align <= 1'b0;
        s1_length <= 1'b0;
      end
      default: begin
        s1_reserved <= 1'b0;
        s1_align <= 1'b0;
        s1_length <= 1'b0;
      end
    endcase

    s1_chain_near <= beat_type == DescContinue && chain_near;
    s1_chain_slot <= chain_low[SlotLowW-1:0];

    // Blocks of a SHA-256 or RIPEMD-160 entry, or x = L >> 3 of a Keccak
    // message. A Keccak message of 2^22 bytes or more overflows every height,
    // so x needs only 19 bits.
    if (beat_type == DescContinue) begin
      s1_units <= units_t'(beat_blocks[EntryBlockW-1:0]);
      s1_huge  <= beat_blocks[31:EntryBlockW] != '0;
    end else if (keccak_batch) begin
      s1_units <= msg_len[21:3];
      s1_huge  <= msg_len[32:22] != '0;
    end else begin
      s1_units <= units_t'(msg_blocks);
      s1_huge  <= msg_len[32:MessageByteW] != '0;
    end
  end

  // Column stride of the batch-start, from the configuration registers
  logic [StrideW-1:0] stride_min;
  logic               stride_bad;

  assign stride_min = field == FieldGoldilocks ? {height, 3'd0} : {1'b0, height, 2'd0};
  assign stride_bad = layout == LayoutColMajor
                      && (col_stride[5:0] != '0 || col_stride < 32'(stride_min));

  // A logUp pass is BabyBear and row-major only
  logic logup_field_bad;
  logic logup_layout_bad;

  assign logup_field_bad  = logup_batch && field != FieldBabyBear;
  assign logup_layout_bad = logup_batch && layout == LayoutColMajor;

  // Stage 2: the descriptor's own fault
  logic             s2_valid;
  logic             s2_header;
  logic             s2_last;
  logic             s2_fault;
  logic             s2_read_err;
  logic       [1:0] s2_resp;
  malformed_e       s2_reason;
  logic             s2_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_resp <= s1_err ? s1_resp : RespOkay;
    s2_header <= s1_header;
    s2_last <= s1_last;
    s2_read_err <= s1_err;
    s2_fault <= 1'b1;
    s2_reason <= MalNone;
    if (!s1_err) begin
      if (s1_type) begin
        s2_reason <= MalType;
      end else if (s1_reserved) begin
        s2_reason <= MalReserved;
      end else if (s1_align) begin
        s2_reason <= MalAlign;
      end else if (s1_length) begin
        s2_reason <= MalLength;
      end else if (s1_height) begin
        s2_reason <= MalHeight;
      end else if (s1_position) begin
        s2_reason <= MalCount;
      end else if (s1_header && s1_field) begin
        s2_reason <= MalFieldEnc;
      end else if (s1_chain_near && s1_chain_slot < slot_count) begin
        s2_reason <= MalChainRegion;
      end else if (s1_header && stride_bad) begin
        s2_reason <= MalStride;
      end else if (s1_header && s1_hash_build) begin
        s2_reason <= MalHashBuild;
      end else if (s1_kec_cont) begin
        s2_reason <= MalKecCont;
      end else if (s1_header && s1_logup_build) begin
        s2_reason <= MalLogupBuild;
      end else if (s1_header && logup_field_bad) begin
        s2_reason <= MalLogupField;
      end else if (s1_header && logup_layout_bad) begin
        s2_reason <= MalLogupLayout;
      end else if (s1_chal_place) begin
        s2_reason <= MalChalPlace;
      end else if (s1_chal_range) begin
        s2_reason <= MalChalRange;
      end else if (s1_chal_base) begin
        s2_reason <= MalChalBase;
      end else begin
        s2_fault <= 1'b0;
      end
    end
    s2_entry <= s1_entry && !s1_err;
  end

  // Keccak message rows. With x = L >> 3 and r = x mod 17, a message makes
  // 170 (floor(x / 17) + 1) = 10 x + 10 (17 - r) rows. The adder takes 10 x
  // as the message enters stage 2, and 10 (17 - r) one cycle later. As 16 is
  // -1 mod 17, r comes from the alternating sum of the hex digits of x.
  localparam int unsigned KecDivisor = KecRateBytes / 8;
  localparam int unsigned DigitSumW = 7;
  localparam int unsigned DigitSums = 1 << DigitSumW;
  localparam int unsigned TailW = 5;

  typedef logic [TailW-1:0] tail_t;
  typedef tail_t [DigitSums-1:0] tail_table_t;

  // The digit sum carries a bias of 30 from its two complemented digits, and
  // -30 is 4 mod 17
  function automatic tail_table_t tail_table();
    tail_table_t tails;
    for (int unsigned sum = 0; sum < DigitSums; sum++) begin
      tails[sum] = TailW'(KecDivisor - (sum + 4) % KecDivisor);
    end
    return tails;
  endfunction

  localparam tail_table_t TailUnits = tail_table();

  logic  [          3:0] digit1_inverse;
  logic  [          3:0] digit3_inverse;
  logic  [DigitSumW-1:0] digit_sum;
  tail_t                 tail_units;
  logic                  tail_valid;
  logic                  tail_check;

  assign digit1_inverse = ~s1_units[7:4];
  assign digit3_inverse = ~s1_units[15:12];
  assign digit_sum = DigitSumW'(s1_units[3:0]) + DigitSumW'(digit1_inverse)
                     + DigitSumW'(s1_units[11:8]) + DigitSumW'(digit3_inverse)
                     + DigitSumW'(s1_units[18:16]);

  always_ff @(posedge clk) begin
    tail_units <= TailUnits[digit_sum];
  end

  // Row total, in one carry-propagate add as an entry enters stage 2, where
  // the total is compared with the height. A SHA-256 entry adds 65 rows per
  // block and a RIPEMD-160 entry 41, as 32 + 8 + 1. In a Keccak batch every
  // add is 10 units, and the tail of a message takes the adder in the next
  // cycle, while the intake pauses, with its own comparison after it. A
  // continuation there is malformed, so its rows never count.
  logic   [AccW-1:0] total;
  logic              total_over;
  logic   [  AccW:0] total_next;
  logic   [AccW-1:0] add_high;
  logic   [AccW-1:0] add_middle;
  logic   [AccW-1:0] add_low;
  units_t            add_units;
  logic              entry_add;

  assign entry_add = s1_valid && s1_entry && !s1_err;
  assign add_units = tail_valid ? units_t'(tail_units) : entry_add ? s1_units : '0;

  always_comb begin
    add_high   = AccW'({add_units, 6'd0});
    add_middle = '0;
    add_low    = AccW'(add_units);
    if (keccak_batch) begin
      add_high = AccW'({add_units, 3'd0});
      add_low  = AccW'({add_units, 1'd0});
    end else if (ripemd_batch) begin
      add_high   = {add_units, 5'd0};
      add_middle = AccW'({add_units, 3'd0});
    end
  end

  assign total_next = {1'b0, total} + (AccW + 1)'(add_high) + (AccW + 1)'(add_middle)
                      + (AccW + 1)'(add_low);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      total <= '0;
      total_over <= 1'b0;
      tail_valid <= 1'b0;
      tail_check <= 1'b0;
    end else begin
      total <= total_next[AccW-1:0];
      total_over <= total_over || total_next[AccW] || (entry_add && s1_huge);
      tail_valid <= entry_add && s1_kec_msg;
      tail_check <= tail_valid;
    end
  end

  // Intake pause for the tail
  assign stall = s1_valid && s1_kec_msg;

  // First fault in descriptor order. Every beat taken before a fault enters
  // stage 1, so the descriptor in stage 2, or the Keccak message whose tail
  // was just added, is one or two offsets behind the next beat. gw_desc keeps
  // the fault's fields in its error record, so only the flag is held here.
  // Stage 2 is empty while a tail is checked, and its registers hold nothing
  // of that message.
  logic over_height;
  logic entry_fault;
  logic tail_fault;

  assign over_height = total_over || total > AccW'(height);
  assign entry_fault = s2_valid && (s2_fault || (s2_entry && over_height));
  assign tail_fault = tail_check && over_height;
  assign fault_set = !fault && (entry_fault || tail_fault);
  assign fault_status = tail_check || !s2_fault ? StatusOverflow
                      : s2_read_err ? StatusReadErr : StatusMalformed;
  assign fault_reason = tail_check ? MalNone : s2_reason;
  assign fault_offset = beat_offset + (s1_valid ? 16'hfffe : 16'hffff);
  assign fault_resp = tail_check ? RespOkay : s2_resp;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fault <= 1'b0;
    end else if (fault_set) begin
      fault <= 1'b1;
    end
  end

  // gw_desc takes no other beat while it waits for the batch-start
  assign header_done = s2_valid && s2_header;
  assign header_ok   = !s2_fault;

  // The descriptor at count - 1, and the batch-end there read without an
  // error. The batch-end counts only if no earlier descriptor failed.
  logic end_seen;
  logic early_fault;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      body_done <= 1'b0;
      end_seen <= 1'b0;
      end_irq <= 1'b0;
      early_fault <= 1'b0;
    end else begin
      if (beat_valid && beat_offset != '0 && beat_last) begin
        body_done <= 1'b1;
      end
      if (body_beat && beat_last && !beat_err && beat_type == DescBatchEnd) begin
        end_seen <= 1'b1;
        end_irq  <= end_irq_bit(desc_end_t'(beat_data));
      end
      if (fault_set && (tail_check || !s2_last)) begin
        early_fault <= 1'b1;
      end
    end
  end

  assign end_found = end_seen && !early_fault;

  assign real_rows = total[HeightW-1:0];
  assign entries = 32'(entry_count);
  assign idle = !s1_valid && !s2_valid && !tail_valid && !tail_check;

endmodule
