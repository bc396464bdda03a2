// SHA-256 padding in front of the hash core. Each job starts with eight
// chaining words (the IV for a message, the stored state for a continuation)
// and then streams 16 words per block, taking gw_rdma's message words one at
// a time, so only the output words are stored. A message gets 0x80, zeros and
// its bit length after the data, and the block count from its length marks
// the last block before it starts. The output is a two-entry skid, so the
// message ready comes from our own flops at one word a cycle.
module gw_pad
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst cfg,
    gw_job_if.dst job,
    gw_msg_if.dst msg,
    gw_blk_if.src blk,

    output logic empty
);

  localparam int unsigned BlockCountW = 27;

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StChain,
    StData,
    StPad80,
    StZero
  } state_e;

  state_e                      state;
  job_kind_e                   kind;
  logic      [           32:0] len;
  slot_t                       slot;
  logic                        batch_last;
  logic      [BlockCountW-1:0] blocks_left;
  logic                        first_block;
  logic      [            3:0] word_pos;
  logic      [            2:0] chain_word;
  logic                        last_block;
  logic                        out_room;
  logic                        out_empty;

  assign last_block = (blocks_left == BlockCountW'(1));

  // Message word, big-endian over its four bytes
  logic [31:0] data_word;
  logic        data_ends;
  logic [31:0] end_word;

  assign data_word = {msg.data[7:0], msg.data[15:8], msg.data[23:16], msg.data[31:24]};
  assign data_ends = msg.last;

  // The word holding the last message bytes carries the 0x80 right after them
  always_comb begin
    case (msg.bytes)
      3'd1:    end_word = {data_word[31:24], 24'h80_0000};
      3'd2:    end_word = {data_word[31:16], 16'h8000};
      3'd3:    end_word = {data_word[31:8], 8'h80};
      default: end_word = data_word;
    endcase
  end

  // A new job is taken only once the last word of the previous one has
  // left, because the slot and kind registers drive the output directly.
  logic intake;

  assign out_empty = !blk.valid && out_room;
  assign intake = (state == StIdle) && job.valid && out_empty;

  // Next word
  logic        need_word;
  logic        can_emit;
  logic        emit;
  logic [31:0] next_word;

  assign need_word = (state == StData) || (state == StChain && kind == JobContinue);
  assign can_emit  = (state == StChain || state == StData || state == StPad80 || state == StZero)
                     && (!need_word || msg.valid);
  assign emit = can_emit && out_room;

  always_comb begin
    next_word = '0;
    case (state)
      StChain: next_word = (kind == JobContinue) ? data_word : ShaIv[chain_word];
      StData:  next_word = (kind == JobMessage && data_ends) ? end_word : data_word;
      StPad80: next_word = 32'h8000_0000;
      default: begin
        if (last_block && word_pos == 4'd14) begin
          next_word = {28'd0, len[32:29]};
        end else if (last_block && word_pos == 4'd15) begin
          next_word = {len[28:0], 3'b000};
        end
      end
    endcase
  end

  assign msg.ready = (need_word && out_room) || cfg.stop;
  assign job.ready = (state == StIdle && out_empty) || cfg.stop;

  // Sequencing
  logic block_end;

  assign block_end = emit && state != StChain && word_pos == 4'd15;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      state <= StIdle;
    end else begin
      case (state)
        StIdle: begin
          if (intake) begin
            state <= StLoad;
          end
        end
        StLoad:  state <= StChain;
        StChain: begin
          if (emit && chain_word == 3'd7) begin
            if (kind == JobMessage && len == '0) begin
              state <= StPad80;
            end else begin
              state <= StData;
            end
          end
        end
        StData: begin
          if (emit && kind == JobMessage && data_ends) begin
            state <= (msg.bytes == 3'd4) ? StPad80 : StZero;
          end else if (block_end && last_block) begin
            state <= StIdle;
          end
        end
        StPad80: begin
          if (emit) begin
            state <= StZero;
          end
        end
        StZero: begin
          if (block_end && last_block) begin
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Block count: a message of len bytes takes (len + 72) / 64 blocks
  always_ff @(posedge clk) begin
    if (intake) begin
      kind       <= job.kind;
      len        <= job.len;
      slot       <= job.slot;
      batch_last <= job.batch_last;
      if (job.kind == JobMessage) begin
        blocks_left <= BlockCountW'((job.len + 33'd72) >> 6);
      end else begin
        blocks_left <= BlockCountW'(job.blocks);
      end
    end
    if (state == StLoad) begin
      first_block <= 1'b1;
      word_pos    <= '0;
      chain_word  <= '0;
    end
    if (emit && state == StChain) begin
      chain_word <= chain_word + 3'd1;
    end
    if (emit && state != StChain) begin
      word_pos <= word_pos + 4'd1;
    end
    if (block_end) begin
      blocks_left <= blocks_left - 1'b1;
      first_block <= 1'b0;
    end
  end

  // Output words
  typedef struct packed {
    blk_kind_e   kind;
    logic [31:0] word;
    logic        first;
    logic        last;
    logic        batch_last;
  } out_word_t;

  out_word_t out_next;
  out_word_t out_head;

  assign out_next.kind       = (state == StChain) ? BlkChainWord : BlkMsgWord;
  assign out_next.word       = next_word;
  assign out_next.first      = first_block;
  assign out_next.last       = last_block;
  assign out_next.batch_last = batch_last && last_block;

  gw_skid #(
      .Width($bits(out_word_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cfg.stop),
      .in_valid (emit),
      .in_ready (out_room),
      .in_data  (out_next),
      .out_valid(blk.valid),
      .out_ready(blk.ready),
      .out_data (out_head)
  );

  assign blk.kind       = out_head.kind;
  assign blk.word       = out_head.word;
  assign blk.first      = out_head.first;
  assign blk.last       = out_head.last;
  assign blk.batch_last = out_head.batch_last;
  assign blk.cont       = (kind == JobContinue);
  assign blk.slot       = slot;
  assign empty          = (state == StIdle) && out_empty;

endmodule
