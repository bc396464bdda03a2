// Padding in front of the hash cores, taking gw_rdma's message words one at a
// time and storing only the output words. A SHA-256 job starts with eight
// chaining words (the IV for a message, the stored state for a continuation)
// and streams 16-word blocks, with 0x80, zeros and the bit length after a
// message. A Keccak-256 or SHA3-256 message streams 34-word blocks in lane
// byte order to gw_keccak instead, with the domain byte, zeros and the final
// 0x80 after the data. A RIPEMD-160 job pads as SHA-256 does with
// little-endian words and length, after five chaining words. One two-entry
// skid serves both ports, so the message ready comes from our own flops at
// one word a cycle.
module gw_pad
  import gw_pkg::*;
#(
    parameter bit KECCAK = 1'b0,
    parameter bit RIPEMD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    gw_cfg_if.dst cfg,
    gw_job_if.dst job,
    gw_msg_if.dst msg,
    gw_blk_if.src blk,
    gw_blk_if.src kec,

    output logic empty
);

  localparam int unsigned BlockCountW = 27;
  localparam int unsigned LengthW = 33;
  // Only a build with Keccak blocks counts words up to 33
  localparam int unsigned WordPosW = KECCAK ? 6 : 4;
  localparam logic [WordPosW-1:0] ShaLastWord = WordPosW'(15);
  localparam logic [WordPosW-1:0] KecLastWord = WordPosW'(KecRateWords - 1);
  localparam logic [LengthW-1:0] KecRate = LengthW'(KecRateBytes);

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StChain,
    StData,
    StPadStart,
    StZero
  } state_e;

  state_e                      state;
  job_kind_e                   kind;
  logic      [    LengthW-1:0] len;
  slot_t                       slot;
  logic                        batch_last;
  logic      [BlockCountW-1:0] blocks_left;
  logic                        first_block;
  logic      [   WordPosW-1:0] word_pos;
  logic      [            2:0] chain_word;
  logic                        keccak;
  logic                        ripemd;
  logic                        last_block;
  logic                        last_word;
  logic                        out_room;
  logic                        out_empty;
  logic                        out_valid;
  logic                        out_ready;

  // A Keccak message counts its length down by 136 bytes a block, so its last
  // block is the one that starts with fewer than 136 bytes left.
  assign keccak     = KECCAK && (RIPEMD ? cfg.hash inside {HashKeccak256, HashSha3_256}
                                          : cfg.hash != HashSha256);
  assign ripemd     = RIPEMD && cfg.hash == HashRipemd160;
  assign last_block = keccak ? len < KecRate : blocks_left == BlockCountW'(1);
  assign last_word  = word_pos == (keccak ? KecLastWord : ShaLastWord);

  // Message word, big-endian over its four bytes for SHA-256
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

  // Keccak words keep the stream's byte order, and the last message word
  // carries the domain byte right after its bytes
  logic [ 7:0] domain;
  logic [31:0] kec_end_word;

  assign domain = (cfg.hash == HashSha3_256) ? KecDomainSha3 : KecDomainKeccak;

  always_comb begin
    case (msg.bytes)
      3'd1:    kec_end_word = {16'd0, domain, msg.data[7:0]};
      3'd2:    kec_end_word = {8'd0, domain, msg.data[15:0]};
      3'd3:    kec_end_word = {domain, msg.data[23:0]};
      default: kec_end_word = msg.data;
    endcase
  end

  // A new job is taken only once the last word of the previous one has
  // left, because the slot and kind registers drive the output directly.
  logic intake;

  assign out_empty = !out_valid && out_room;
  assign intake = (state == StIdle) && job.valid && out_empty;

  // Next word
  logic        need_word;
  logic        can_emit;
  logic        emit;
  logic [31:0] sha_word;
  logic [31:0] kec_word;
  logic [31:0] next_word;

  assign need_word = (state == StData) || (state == StChain && kind == JobContinue);
  assign can_emit  = (state == StChain || state == StData || state == StPadStart || state == StZero)
                     && (!need_word || msg.valid);
  assign emit = can_emit && out_room;

  // A RIPEMD-160 chaining state is the first five words of its read. We drop
  // any words that follow up to the read's last, so it does not matter
  // whether 20 or 32 bytes were fetched.
  logic chain_end;
  logic chain_drop;

  assign chain_drop = ripemd && (state == StChain) && chain_word > 3'(RmdChainWords - 1);
  assign chain_end  = !ripemd ? chain_word == 3'd7
                    : (kind == JobContinue) ? msg.last
                    : chain_word == 3'(RmdChainWords - 1);

  always_comb begin
    sha_word = '0;
    case (state)
      StChain:    sha_word = (kind == JobContinue) ? data_word : ShaIv[chain_word];
      StData:     sha_word = (kind == JobMessage && data_ends) ? end_word : data_word;
      StPadStart: sha_word = 32'h8000_0000;
      default: begin
        if (last_block && word_pos == WordPosW'(14)) begin
          sha_word = {28'd0, len[32:29]};
        end else if (last_block && word_pos == WordPosW'(15)) begin
          sha_word = {len[28:0], 3'b000};
        end
      end
    endcase
  end

  // Byte 135 of a Keccak message's last block always has bit 7 set. The
  // message never reaches that byte, so the bit is simply ORed in, and with
  // 135 bytes left the domain byte and the bit share it (0x81 or 0x86).
  always_comb begin
    case (state)
      StData:     kec_word = data_ends ? kec_end_word : msg.data;
      StPadStart: kec_word = 32'(domain);
      default:    kec_word = '0;
    endcase
    if (last_block && last_word) begin
      kec_word[31] = 1'b1;
    end
  end

  // RIPEMD-160 words keep the stream's byte order, and the bit length goes
  // low word first
  logic [31:0] rmd_word;

  if (RIPEMD) begin : g_rmd_word
    logic [31:0] rmd_end_word;
    logic [31:0] rmd_iv_word;

    always_comb begin
      case (msg.bytes)
        3'd1:    rmd_end_word = {16'd0, 8'h80, msg.data[7:0]};
        3'd2:    rmd_end_word = {8'd0, 8'h80, msg.data[15:0]};
        3'd3:    rmd_end_word = {8'h80, msg.data[23:0]};
        default: rmd_end_word = msg.data;
      endcase
    end

    always_comb begin
      case (chain_word)
        3'd0:    rmd_iv_word = RmdIv[0];
        3'd1:    rmd_iv_word = RmdIv[1];
        3'd2:    rmd_iv_word = RmdIv[2];
        3'd3:    rmd_iv_word = RmdIv[3];
        default: rmd_iv_word = RmdIv[4];
      endcase
    end

    always_comb begin
      rmd_word = '0;
      case (state)
        StChain:    rmd_word = (kind == JobContinue) ? msg.data : rmd_iv_word;
        StData:     rmd_word = (kind == JobMessage && data_ends) ? rmd_end_word : msg.data;
        StPadStart: rmd_word = 32'h0000_0080;
        default: begin
          if (last_block && word_pos == WordPosW'(14)) begin
            rmd_word = {len[28:0], 3'b000};
          end else if (last_block && word_pos == WordPosW'(15)) begin
            rmd_word = {28'd0, len[32:29]};
          end
        end
      endcase
    end
  end else begin : g_no_rmd_word
    assign rmd_word = '0;
  end

  assign next_word = keccak ? kec_word : ripemd ? rmd_word : sha_word;

  assign msg.ready = (need_word && out_room) || cfg.stop;
  assign job.ready = (state == StIdle && out_empty) || cfg.stop;

  // Sequencing
  logic block_end;

  assign block_end = emit && state != StChain && last_word;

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
        StLoad: begin
          if (!keccak) begin
            state <= StChain;
          end else if (len == '0) begin
            state <= StPadStart;
          end else begin
            state <= StData;
          end
        end
        StChain: begin
          if (emit && chain_end) begin
            if (kind == JobMessage && len == '0) begin
              state <= StPadStart;
            end else begin
              state <= StData;
            end
          end
        end
        StData: begin
          if (emit && keccak && data_ends && block_end && last_block) begin
            state <= StIdle;
          end else if (emit && kind == JobMessage && data_ends) begin
            state <= (msg.bytes == 3'd4) ? StPadStart : StZero;
          end else if (block_end && last_block) begin
            state <= StIdle;
          end
        end
        StPadStart: begin
          if (keccak && block_end && last_block) begin
            state <= StIdle;
          end else if (emit) begin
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

  // Block count: a SHA-256 message of len bytes takes (len + 72) / 64 blocks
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
    // Four bits wrap by themselves at the end of a SHA-256 block
    if (emit && state != StChain) begin
      word_pos <= (KECCAK && block_end) ? '0 : word_pos + 1'b1;
    end
    if (block_end) begin
      blocks_left <= blocks_left - 1'b1;
      first_block <= 1'b0;
      if (keccak) begin
        len <= len - KecRate;
      end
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
      .in_valid (emit && !chain_drop),
      .in_ready (out_room),
      .in_data  (out_next),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_head)
  );

  // Output ports, steered by the batch's hash
  assign out_ready      = keccak ? kec.ready : blk.ready;

  assign blk.valid      = out_valid && !keccak;
  assign blk.kind       = out_head.kind;
  assign blk.word       = out_head.word;
  assign blk.first      = out_head.first;
  assign blk.last       = out_head.last;
  assign blk.batch_last = out_head.batch_last;
  assign blk.cont       = (kind == JobContinue);
  assign blk.slot       = slot;

  assign kec.valid      = out_valid && keccak;
  assign kec.kind       = BlkMsgWord;
  assign kec.word       = out_head.word;
  assign kec.first      = out_head.first;
  assign kec.last       = out_head.last;
  assign kec.batch_last = out_head.batch_last;
  assign kec.cont       = 1'b0;
  assign kec.slot       = slot;

  assign empty          = (state == StIdle) && out_empty;

endmodule
