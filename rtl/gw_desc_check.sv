// Check pass of gw_desc: descriptor rules, the row total and the first fault
//
// The batch-start (offset 0) is decoded first and held as the batch
// configuration, and two setup cycles check it against the ring size and its
// own height and report its fault. Every later descriptor runs down a
// three-stage pipeline (field checks, its own fault, running row total against
// the height), and the first fault in descriptor order goes to gw_desc's error
// record. Within one descriptor the lowest reason number wins, and overflow
// comes last.
module gw_desc_check
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       clear,
    input logic [4:0] ring_log2,

    input logic         beat_valid,
    input data_t        beat_data,
    input logic         beat_err,
    input logic  [ 1:0] beat_resp,
    input logic  [15:0] beat_offset,

    output logic header_done,
    output logic header_ok,
    output logic idle,

    output logic              fault,
    output logic              fault_set,
    output status_e           fault_status,
    output malformed_e        fault_reason,
    output logic       [15:0] fault_offset,
    output logic       [ 1:0] fault_resp,
    output logic              start_err,
    output logic              start_valid,
    output logic              end_seen,
    output logic              end_irq,
    output logic       [31:0] entries,
    output rows_t             real_rows,

    output logic      [15:0] count,
    output logic      [15:0] last_offset,
    output layout_e          layout,
    output field_e           field,
    output encoding_e        encoding,
    output rows_t            height,
    output logic      [31:0] col_stride,
    output addr_t            trace_base,
    output addr_t            result_base,
    output addr_t            mult_base,
    output logic      [15:0] tag
);

  localparam int unsigned BlockW = 17;
  localparam int unsigned AccW = 24;
  localparam int unsigned StrideW = HeightW + 3;

  typedef logic [BlockW-1:0] blocks_t;

  // Field checks shared by every position
  function automatic logic start_reserved(input desc_start_t d);
    return d.rsvd0 != '0 || d.height_rsvd != '0;
  endfunction

  function automatic logic start_misaligned(input desc_start_t d);
    return d.trace_base_lo[5:0] != '0 || d.result_base_lo[4:0] != '0 || d.mult_base_lo[4:0] != '0;
  endfunction

  function automatic logic height_bad(input logic [22:0] rows);
    return rows < 23'(MinHeight) || rows > 23'(MaxHeight);
  endfunction

  function automatic logic msg_reserved(input desc_msg_t d);
    return d.rsvd0 != '0 || d.rsvd1 != '0 || d.len_rsvd != '0 || d.addr_rsvd != '0
           || d.rsvd6 != '0 || d.rsvd7 != '0;
  endfunction

  function automatic logic cont_reserved(input desc_cont_t d);
    return d.rsvd0 != '0 || d.rsvd1 != '0 || d.rsvd3 != '0 || d.addr_rsvd != '0
           || d.chain_addr_rsvd != '0;
  endfunction

  function automatic logic end_reserved(input desc_end_t d);
    return d.rsvd0 != '0 || d.rsvd1 != '0 || d.rsvd2 != '0 || d.rsvd3 != '0 || d.rsvd4 != '0
           || d.rsvd5 != '0 || d.rsvd6 != '0 || d.rsvd7 != '0;
  endfunction

  function automatic logic cont_count_bad(input logic [31:0] blocks);
    return blocks == '0 || blocks > MaxContinueBlocks;
  endfunction

  // Header
  typedef enum logic [1:0] {
    HeaderWait,
    HeaderLimits,
    HeaderReport,
    HeaderDone
  } header_state_e;

  localparam int unsigned TraceAlignW = 6;
  localparam int unsigned SlotAlignW = 5;

  logic          [AddrW-1:TraceAlignW] trace_high;
  logic          [ AddrW-1:SlotAlignW] result_high;
  logic          [ AddrW-1:SlotAlignW] mult_high;

  header_state_e                       header_state;
  logic                                h_err;
  logic          [                1:0] h_resp;
  logic                                h_type;
  logic                                h_reserved;
  logic                                h_align;
  logic                                h_height;
  logic                                h_count_low;
  logic                                h_count_high;
  logic                                h_field;
  logic                                h_stride;
  logic          [               15:0] entry_count;
  logic          [        StrideW-1:0] stride_min;

  desc_start_t                         beat_start;
  desc_msg_t                           beat_msg;
  desc_cont_t                          beat_cont;
  desc_end_t                           beat_end;

  assign beat_start = desc_start_t'(beat_data);
  assign beat_msg   = desc_msg_t'(beat_data);
  assign beat_cont  = desc_cont_t'(beat_data);
  assign beat_end   = desc_end_t'(beat_data);

  logic header_beat;
  logic body_beat;

  assign header_beat = beat_valid && beat_offset == '0;
  assign body_beat   = beat_valid && beat_offset != '0 && !fault;

  always_ff @(posedge clk) begin
    if (header_beat) begin
      count <= beat_start.count;
      layout <= layout_e'(beat_start.layout);
      field <= field_e'(beat_start.field);
      encoding <= encoding_e'(beat_start.encoding);
      height <= beat_start.height;
      col_stride <= beat_start.col_stride;
      trace_high <= {beat_start.trace_base_hi, beat_start.trace_base_lo[31:TraceAlignW]};
      result_high <= {beat_start.result_base_hi, beat_start.result_base_lo[31:SlotAlignW]};
      mult_high <= {beat_start.mult_base_hi, beat_start.mult_base_lo[31:SlotAlignW]};
      tag <= beat_start.tag;
      h_resp <= beat_resp;
      h_reserved <= start_reserved(beat_start);
      h_align <= start_misaligned(beat_start);
      h_height <= height_bad(beat_start.height);
      h_count_low <= beat_start.count < 16'd2;
      h_field <= beat_start.field == FieldReserved
                 || (beat_start.field == FieldGoldilocks && beat_start.encoding == EncMontgomery);
    end
    if (header_state == HeaderLimits) begin
      h_count_high <= 17'(count) > (17'd1 << ring_log2);
      h_stride <= layout == LayoutColMajor
                  && (col_stride[5:0] != '0 || col_stride < 32'(stride_min));
      entry_count <= h_count_low || !start_valid ? '0 : count - 16'd2;
    end
  end

  assign last_offset = entry_count + 16'd1;
  assign stride_min  = field == FieldGoldilocks ? {height, 3'd0} : {1'b0, height, 2'd0};

  // Base alignment is checked on the batch-start and a batch that fails never
  // starts, so the low bits are not stored
  assign trace_base  = {trace_high, TraceAlignW'(0)};
  assign result_base = {result_high, SlotAlignW'(0)};
  assign mult_base   = {mult_high, SlotAlignW'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      header_state <= HeaderWait;
      h_err <= 1'b0;
      h_type <= 1'b0;
    end else begin
      case (header_state)
        HeaderWait: begin
          if (header_beat) begin
            header_state <= HeaderLimits;
            h_err <= beat_err;
            h_type <= !beat_err && beat_start.dtype != DescBatchStart;
          end
        end
        HeaderLimits: header_state <= HeaderReport;
        HeaderReport: header_state <= HeaderDone;
        default: header_state <= HeaderDone;
      endcase
    end
  end

  assign start_valid = !h_err && !h_type;
  assign start_err   = h_err;
  assign header_done = header_state == HeaderDone;

  // Header fault, lowest reason first
  logic       header_fault;
  status_e    header_status;
  malformed_e header_reason;

  always_comb begin
    header_fault  = 1'b1;
    header_status = StatusMalformed;
    header_reason = MalNone;
    if (h_err) begin
      header_status = StatusReadErr;
    end else if (h_type) begin
      header_reason = MalType;
    end else if (h_reserved) begin
      header_reason = MalReserved;
    end else if (h_align) begin
      header_reason = MalAlign;
    end else if (h_height) begin
      header_reason = MalHeight;
    end else if (h_count_low || h_count_high) begin
      header_reason = MalCount;
    end else if (h_field) begin
      header_reason = MalFieldEnc;
    end else if (h_stride) begin
      header_reason = MalStride;
    end else begin
      header_fault = 1'b0;
    end
  end

  assign header_ok = header_done && !fault;

  // Stage 1: field checks of one body descriptor
  logic                s1_valid;
  logic                s1_err;
  logic    [      1:0] s1_resp;
  logic                s1_type;
  logic                s1_reserved;
  logic                s1_align;
  logic                s1_length;
  logic                s1_height;
  logic                s1_position;
  logic                s1_chain_near;
  logic    [     15:0] s1_chain_slot;
  logic                s1_entry;
  blocks_t             s1_blocks;
  logic                s1_huge;

  logic    [      3:0] beat_type;
  logic                beat_last;
  logic    [AddrW-1:5] chain_addr;
  logic    [     32:0] msg_len;

  assign beat_type = beat_data[3:0];
  assign beat_last = beat_offset == last_offset;
  assign chain_addr = {beat_cont.chain_addr_hi, beat_cont.chain_addr_lo[31:5]};
  assign msg_len = {beat_msg.len_hi, beat_msg.len_lo};

  // Result slot of a chaining state, compared with the entry count in stage 2.
  // The low five bits of both addresses are checked elsewhere. Only slots
  // below 2^16 matter, so we subtract the low 16 bits of the slot addresses
  // and compare the high bits with the result base's, or with one more than
  // it when the low part borrows. A carry out of that increment means no
  // high part can match.
  localparam int unsigned SlotLowW = 16;
  localparam int unsigned SlotHighW = AddrW - 5 - SlotLowW;

  logic [ SlotLowW:0] chain_low;
  logic [SlotHighW:0] result_next;
  logic               chain_near;

  assign chain_low = {1'b0, chain_addr[SlotLowW+4:5]} - {1'b0, result_base[SlotLowW+4:5]};
  assign result_next = {1'b0, result_base[AddrW-1:SlotLowW+5]} + (SlotHighW + 1)'(1);
  assign chain_near = chain_low[SlotLowW]
      ? {1'b0, chain_addr[AddrW-1:SlotLowW+5]} == result_next
      : chain_addr[AddrW-1:SlotLowW+5] == result_base[AddrW-1:SlotLowW+5];

  // Blocks of L bytes are (L + 72) / 64, that is L / 64 + 1, plus one more
  // when L mod 64 is 56 or above. Counts past 16 bits only saturate.
  blocks_t msg_blocks;
  logic    msg_tail_block;

  assign msg_tail_block = msg_len[5:0] >= 6'd56;
  assign msg_blocks = blocks_t'(msg_len[21:6]) + (msg_tail_block ? blocks_t'(2) : blocks_t'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= body_beat;
    end
  end

  // Stage registers load every cycle and are read only while their valid is set
  always_ff @(posedge clk) begin
    s1_err <= beat_err;
    s1_resp <= beat_resp;
    s1_type <= beat_type == 4'd0 || beat_type > DescBatchEnd;
    s1_height <= beat_type == DescBatchStart && height_bad(beat_start.height);
    s1_position <= beat_last ? beat_type != DescBatchEnd
                 : beat_type == DescBatchStart || beat_type == DescBatchEnd;
    s1_entry <= beat_type == DescMessage || beat_type == DescContinue;
    case (beat_type)
      DescBatchStart: begin
        s1_reserved <= start_reserved(beat_start);
        s1_align <= start_misaligned(beat_start);
        s1_length <= 1'b0;
      end
      DescMessage: begin
        s1_reserved <= msg_reserved(beat_msg);
        s1_align <= 1'b0;
        s1_length <= msg_len > MaxMessageBytes;
      end
      DescContinue: begin
        s1_reserved <= cont_reserved(beat_cont);
        s1_align <= beat_cont.chain_addr_lo[4:0] != '0;
        s1_length <= cont_count_bad(beat_cont.blocks);
      end
      DescBatchEnd: begin
        s1_reserved <= end_reserved(beat_end);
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

    if (beat_type == DescContinue) begin
      s1_blocks <= blocks_t'(beat_cont.blocks[15:0]);
      s1_huge   <= beat_cont.blocks[31:16] != '0;
    end else begin
      s1_blocks <= msg_blocks;
      s1_huge   <= msg_len[32:22] != '0;
    end
  end

  // Stage 2: the descriptor's own fault
  logic             s2_valid;
  logic             s2_fault;
  logic       [1:0] s2_resp;
  status_e          s2_status;
  malformed_e       s2_reason;
  logic             s2_entry;
  blocks_t          s2_blocks;
  logic             s2_huge;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_resp   <= s1_err ? s1_resp : RespOkay;
    s2_fault  <= 1'b1;
    s2_status <= StatusMalformed;
    s2_reason <= MalNone;
    if (s1_err) begin
      s2_status <= StatusReadErr;
    end else if (s1_type) begin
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
    end else if (s1_chain_near && s1_chain_slot < entry_count) begin
      s2_reason <= MalChainRegion;
    end else begin
      s2_fault <= 1'b0;
    end
    s2_entry  <= s1_entry && !s1_err;
    s2_blocks <= s1_blocks;
    s2_huge   <= s1_huge;
  end

  // Stage 3: running row total against the height. Body descriptors come in
  // offset order from 1, so a counter gives the offset of the one in stage 3.
  logic                  s3_valid;
  logic       [    15:0] s3_offset;
  logic                  s3_fault;
  logic       [     1:0] s3_resp;
  status_e               s3_status;
  malformed_e            s3_reason;
  logic                  s3_entry;
  logic       [AccW-1:0] total;
  logic                  total_over;
  logic       [  AccW:0] total_next;

  // An entry adds 65 rows per block, summed in one carry-propagate add
  blocks_t               entry_blocks;

  assign entry_blocks = s2_valid && s2_entry ? s2_blocks : '0;
  assign total_next = {1'b0, total} + (AccW + 1)'({entry_blocks, 6'd0}) + (AccW + 1)'(entry_blocks);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid <= 1'b0;
      s3_offset <= '0;
      total <= '0;
      total_over <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_offset <= s3_offset + 16'(s2_valid);
      total <= total_next[AccW-1:0];
      total_over <= total_over || (s2_valid && s2_entry && (s2_huge || total_next[AccW]));
    end
  end

  always_ff @(posedge clk) begin
    s3_fault  <= s2_fault;
    s3_resp   <= s2_resp;
    s3_status <= s2_status;
    s3_reason <= s2_reason;
    s3_entry  <= s2_entry;
  end

  logic overflow;

  assign overflow = s3_entry && (total_over || total > AccW'(height));

  // First fault in descriptor order. gw_desc keeps its fields in the error
  // record, so only the flag is held here.
  logic header_report;

  assign header_report = header_state == HeaderReport && header_fault;
  assign fault_set = !fault && (header_report || (s3_valid && (s3_fault || overflow)));

  always_comb begin
    if (header_report) begin
      fault_status = header_status;
      fault_reason = header_reason;
      fault_offset = '0;
      fault_resp   = h_err ? h_resp : RespOkay;
    end else begin
      fault_status = s3_fault ? s3_status : StatusOverflow;
      fault_reason = s3_fault ? s3_reason : MalNone;
      fault_offset = s3_offset;
      fault_resp   = s3_fault ? s3_resp : RespOkay;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fault <= 1'b0;
    end else if (fault_set) begin
      fault <= 1'b1;
    end
  end

  // The batch-end at count - 1, read without an error
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      end_seen <= 1'b0;
      end_irq  <= 1'b0;
    end else if (body_beat && beat_last && !beat_err && beat_type == DescBatchEnd) begin
      end_seen <= 1'b1;
      end_irq  <= beat_end.irq;
    end
  end

  assign real_rows = total[HeightW-1:0];
  assign entries = 32'(entry_count);
  assign idle = header_state != HeaderLimits && header_state != HeaderReport && !s1_valid
                && !s2_valid && !s3_valid;

endmodule
