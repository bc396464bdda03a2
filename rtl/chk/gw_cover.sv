// Cover points of the test plan, seen from the ports and buses of gw_top
module gw_cover
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic [AxilAddrW-1:2] s_axil_awword,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic [          2:0] s_axil_wdata_irq,
    input logic [          3:0] s_axil_wstrb,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,

    input logic  m_axi_arvalid,
    input logic  m_axi_arready,
    input logic  m_axi_rvalid,
    input logic  m_axi_rready,
    input logic  m_axi_rlast,
    input logic  m_axi_awvalid,
    input logic  m_axi_awready,
    input logic  m_axi_wvalid,
    input logic  m_axi_wready,
    input strb_t m_axi_wstrb,
    input logic  m_axi_bvalid,
    input logic  m_axi_bready,

    input logic            ctl_enable,
    input logic            ctl_abort,
    input addr_t           ctl_dring_base,
    input logic      [4:0] ctl_dring_log2,
    input ring_ptr_t       ctl_dring_tail,
    input ring_ptr_t       ctl_dring_head,
    input logic      [4:0] ctl_cring_log2,
    input ring_ptr_t       ctl_cring_head,
    input ring_ptr_t       ctl_cring_tail,
    input logic            ctl_busy,
    input logic            ctl_halted,
    input logic      [2:0] ctl_events,
    input logic            ctl_err_valid,
    input logic            ctl_cnt_error,
    input logic            dring_head_write,
    input logic            cring_reset,

    input logic      cfg_start,
    input logic      cfg_stop,
    input hash_e     cfg_hash,
    input layout_e   cfg_layout,
    input field_e    cfg_field,
    input encoding_e cfg_encoding,
    input rows_t     cfg_height,
    input rows_t     cfg_real_rows,

    input logic             job_valid,
    input logic             job_ready,
    input job_kind_e        job_kind,
    input logic      [32:0] job_len,

    input logic       kec_valid,
    input logic       kec_ready,
    input logic [7:0] kec_top_byte,
    input logic       kec_last,

    input logic kec_digest_valid,
    input logic kec_digest_ready,
    input logic kec_digest_last,

    input logic      gop_valid,
    input logic      gop_ready,
    input gop_kind_e gop_kind,
    input kec_ctl_t  gop_ctl,

    input logic        msg_req_valid,
    input logic        msg_req_ready,
    input logic [11:0] msg_req_offset,
    input logic [32:0] msg_req_len,

    input logic msg_valid,
    input logic msg_err,

    input logic        desc_req_valid,
    input logic        desc_req_ready,
    input addr_t       desc_req_addr,
    input logic  [3:0] desc_req_count,
    input logic        desc_data_valid,
    input logic        desc_data_ready,
    input logic  [3:0] desc_data_type,
    input logic        desc_data_err,

    input logic                    cells_valid,
    input logic                    cells_ready,
    input group_t                  cells,
    input logic   [GroupCells-1:0] cells_mask,

    input logic                    lkp_valid,
    input logic                    lkp_ready,
    input logic     [LkpLanes-1:0] lkp_lane_valid,
    input lkp_idx_t [LkpLanes-1:0] lkp_idx,

    input logic  cpl_cmd_valid,
    input logic  cpl_valid,
    input logic  cpl_ready,
    input data_t cpl_data,
    input logic  cpl_done,
    input logic  cpl_err
);

  localparam int unsigned BurstCountW = 6;
  localparam int unsigned LineMax = 8;
  localparam logic [32:0] PageBytes = 33'd4096;
  localparam logic [5:0] KecLastWord = 6'(KecRateWords - 1);
  localparam logic [7:0] KecLastRow = 8'(KecBlockRows - 1);

  typedef logic [BurstCountW-1:0] burst_count_t;
  typedef logic [RingPtrW:0] ring_wide_t;

  // Handshakes
  logic axil_write;
  logic ar_fire;
  logic r_last_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic job_fire;
  logic msg_fire;
  logic desc_req_fire;
  logic desc_beat;
  logic cells_fire;
  logic lkp_fire;
  logic record_fire;
  logic kec_fire;
  logic gop_fire;

  assign axil_write = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign job_fire = job_valid && job_ready;
  assign msg_fire = msg_req_valid && msg_req_ready;
  assign desc_req_fire = desc_req_valid && desc_req_ready;
  assign desc_beat = desc_data_valid && desc_data_ready;
  assign cells_fire = cells_valid && cells_ready;
  assign lkp_fire = lkp_valid && lkp_ready;
  assign record_fire = cpl_valid && cpl_ready;
  assign kec_fire = kec_valid && kec_ready;
  assign gop_fire = gop_valid && gop_ready;

  // Register writes by offset
  logic write_irq_status;
  logic write_err_log;
  logic write_dring_tail;

  assign write_irq_status = axil_write && s_axil_awword == RegIrqStatus[AxilAddrW-1:2] &&
      s_axil_wstrb[0];
  assign write_err_log = axil_write && s_axil_awword == RegErrLog[AxilAddrW-1:2] && |s_axil_wstrb;
  assign write_dring_tail = axil_write && s_axil_awword == RegDringTail[AxilAddrW-1:2] &&
      |s_axil_wstrb;

  // Only some fields of the record are covered
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_rec_t cpl_record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cpl_record = cpl_rec_t'(cpl_data);

  // Bursts outstanding on both masters
  burst_count_t reads_out;
  burst_count_t writes_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out  <= '0;
      writes_out <= '0;
    end else begin
      reads_out  <= reads_out + burst_count_t'(ar_fire) - burst_count_t'(r_last_fire);
      writes_out <= writes_out + burst_count_t'(aw_fire) - burst_count_t'(b_fire);
    end
  end

  // Descriptors requested and not yet taken. Batch stop drops descriptor
  // reads, so the count restarts there, as in the line reader.
  logic [4:0] desc_pending;
  logic       fetching;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_stop) begin
      desc_pending <= '0;
    end else begin
      desc_pending <= desc_pending + (desc_req_fire ? 5'(desc_req_count) : 5'd0) - 5'(desc_beat);
    end
  end

  assign fetching = desc_req_valid || desc_pending != '0;

  // Ring geometry
  ring_wide_t dring_size;
  ring_wide_t cring_size;
  ring_wide_t cring_used;
  ring_wide_t line_start;
  ring_wide_t line_end;
  logic       line_short;

  assign dring_size = ring_wide_t'(1) << ctl_dring_log2;
  assign cring_size = ring_wide_t'(1) << ctl_cring_log2;
  assign cring_used = ring_wide_t'(ctl_cring_tail - ctl_cring_head) & ((cring_size << 1) - 1'b1);
  assign line_start = ring_wide_t'((desc_req_addr - ctl_dring_base) >> 5);
  assign line_end   = line_start + ring_wide_t'(desc_req_count);
  assign line_short = desc_req_count < 4'(LineMax);

  // Register and bus history
  ring_ptr_t        dring_head_q;
  logic             head_write_q;
  logic             posted_error_q;
  logic             irq_write_q;
  logic      [ 2:0] irq_clear_q;
  logic             err_log_clear_q;
  logic             cpl_cmd_q;
  logic             message_last;
  logic             phase_valid;
  logic             phase_q;
  logic      [15:0] start_index_q;

  always_ff @(posedge clk) begin
    dring_head_q    <= ctl_dring_head;
    head_write_q    <= dring_head_write;
    posted_error_q  <= rst_n && ctl_cnt_error;
    irq_write_q     <= write_irq_status;
    irq_clear_q     <= s_axil_wdata_irq;
    err_log_clear_q <= write_err_log;
    cpl_cmd_q       <= cpl_cmd_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_start) begin
      message_last <= 1'b0;
    end else if (job_fire) begin
      message_last <= job_kind == JobMessage;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cring_reset) begin
      phase_valid <= 1'b0;
    end else if (record_fire) begin
      phase_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_fire) begin
      phase_q       <= cpl_record.phase;
      start_index_q <= cpl_record.start_index;
    end
  end

  // Finding the next batch after an error. The first read after the record
  // tells a re-read of the batch-start from a search, which starts one
  // descriptor later.
  typedef enum logic [1:0] {
    FindNone,
    FindWait,
    FindReread,
    FindSearch
  } find_e;

  find_e find;
  logic  head_moved;
  addr_t start_addr;
  logic  reread_ok;
  logic  reread_fail;
  logic  search_start;
  logic  search_end;
  logic  search_tail_halt;

  assign head_moved = ctl_dring_head != dring_head_q;
  assign start_addr = ctl_dring_base + addr_t'({start_index_q, 5'd0});
  assign reread_ok = find == FindReread && desc_beat && !desc_data_err;
  assign reread_fail = find == FindReread && desc_beat && desc_data_err;
  assign search_start = find == FindSearch && desc_beat && !desc_data_err &&
      desc_data_type == DescBatchStart;
  assign search_end = find == FindSearch && desc_beat && !desc_data_err &&
      desc_data_type == DescBatchEnd;
  assign search_tail_halt = find == FindSearch && ctl_events[IrqHalt] &&
      ctl_dring_head == ctl_dring_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find <= FindNone;
    end else begin
      case (find)
        FindNone: begin
          if (posted_error_q && !head_moved) begin
            find <= FindWait;
          end
        end
        FindWait: begin
          if (desc_req_fire) begin
            find <= desc_req_addr == start_addr ? FindReread : FindSearch;
          end else if (ctl_halted) begin
            find <= FindNone;
          end
        end
        FindReread: begin
          if (desc_beat) begin
            find <= desc_data_err ? FindNone : FindWait;
          end
        end
        FindSearch: begin
          if ((desc_beat && (desc_data_err || desc_data_type == DescBatchStart ||
              desc_data_type == DescBatchEnd)) || ctl_events[IrqHalt]) begin
            find <= FindNone;
          end
        end
        default: find <= FindNone;
      endcase
    end
  end

  // Hash of the batch and of the batch that ran before it
  function automatic logic keccak_hash(input hash_e hash);
    return hash == HashKeccak256 || hash == HashSha3_256;
  endfunction

  logic  keccak_batch;
  logic  last_hash_valid;
  hash_e last_hash;
  logic  after_sha256;
  logic  after_keccak;
  logic  ripemd_batch;
  logic  after_ripemd;
  logic  ripemd_running;

  assign keccak_batch = keccak_hash(cfg_hash);
  assign after_sha256 = last_hash_valid && last_hash == HashSha256;
  assign after_keccak = last_hash_valid && keccak_hash(last_hash);
  assign ripemd_batch = cfg_hash == HashRipemd160;
  assign after_ripemd = last_hash_valid && last_hash == HashRipemd160;

  // A RIPEMD-160 batch from its start to its completion record
  always_ff @(posedge clk) begin
    if (!rst_n || record_fire) begin
      ripemd_running <= 1'b0;
    end else if (cfg_start) begin
      ripemd_running <= ripemd_batch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_hash_valid <= 1'b0;
    end else if (cfg_start) begin
      last_hash_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_start) begin
      last_hash <= cfg_hash;
    end
  end

  // Word position in a Keccak block. Every Keccak job streams whole blocks
  // and batch stop flushes the stream, so the count stays aligned.
  logic [5:0] kec_word_pos;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_stop) begin
      kec_word_pos <= '0;
    end else if (kec_fire) begin
      kec_word_pos <= (kec_word_pos == KecLastWord) ? '0 : kec_word_pos + 6'd1;
    end
  end

  // Rounds of a permutation. The control group closes its row, so after the
  // one of rows 1 to 168 the core is working on a round row.
  logic kec_rounds;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_stop) begin
      kec_rounds <= 1'b0;
    end else if (gop_fire && gop_kind == GopControl) begin
      kec_rounds <= gop_ctl.row != '0 && gop_ctl.row != KecLastRow;
    end
  end

  // Keccak digest owed to gw_result. gw_keccak starts the handover with the
  // final control group of an entry's last block, and it ends with the last
  // lane.
  logic kec_entry_end;
  logic kec_digest_owed;

  assign kec_entry_end = gop_fire && gop_kind == GopControl && gop_ctl.row == KecLastRow &&
      gop_ctl.last;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_stop) begin
      kec_digest_owed <= 1'b0;
    end else if (kec_entry_end) begin
      kec_digest_owed <= 1'b1;
    end else if (kec_digest_valid && kec_digest_ready && kec_digest_last) begin
      kec_digest_owed <= 1'b0;
    end
  end

  // Cells whose Montgomery closed form takes the s = 0 branch: x a non-zero
  // multiple of 15 (BabyBear) or of 127 (KoalaBear), found by digit sums.
  function automatic logic multiple_of_15(input cell_t x);
    logic [5:0] sum;
    sum = 6'(x[3:0]) + 6'(x[7:4]) + 6'(x[11:8]) + 6'(x[15:12]);
    return sum == 6'd15 || sum == 6'd30 || sum == 6'd45 || sum == 6'd60;
  endfunction

  function automatic logic multiple_of_127(input cell_t x);
    logic [9:0] sum;
    logic [7:0] fold;
    sum  = 10'(x[6:0]) + 10'(x[15:7]);
    fold = 8'(sum[6:0]) + 8'(sum[9:7]);
    return fold == 8'd127;
  endfunction

  logic s_zero_babybear;
  logic s_zero_koalabear;

  always_comb begin
    s_zero_babybear  = 1'b0;
    s_zero_koalabear = 1'b0;
    for (int lane = 0; lane < GroupCells; lane++) begin
      if (cells_mask[lane] && cells[lane] != '0) begin
        s_zero_babybear  = s_zero_babybear || multiple_of_15(cells[lane]);
        s_zero_koalabear = s_zero_koalabear || multiple_of_127(cells[lane]);
      end
    end
  end

  // Lookup groups: same-index lanes, and every lane in one counter bank
  function automatic logic [2:0] bank_of(input lkp_idx_t index);
    return index[2:0] ^ index[5:3] ^ index[8:6] ^ {2'b00, index[9]};
  endfunction

  logic lkp_merge;
  logic lkp_one_bank;
  logic lkp_one_index;

  always_comb begin
    lkp_merge = 1'b0;
    lkp_one_bank = &lkp_lane_valid;
    lkp_one_index = 1'b1;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      for (int other = lane + 1; other < LkpLanes; other++) begin
        if (lkp_lane_valid[lane] && lkp_lane_valid[other] && lkp_idx[lane] == lkp_idx[other]) begin
          lkp_merge = 1'b1;
        end
      end
      if (bank_of(lkp_idx[lane]) != bank_of(lkp_idx[0])) begin
        lkp_one_bank = 1'b0;
      end
      if (lkp_idx[lane] != lkp_idx[0]) begin
        lkp_one_index = 1'b0;
      end
    end
  end

  // Messages and batches
  cp_len_edge_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && job_len == 33'd0);
  cp_len_edge_55 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && job_len == 33'd55);
  cp_len_edge_56 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && job_len == 33'd56);
  cp_len_edge_63 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && job_len == 33'd63);
  cp_len_edge_64 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && job_len == 33'd64);

  cp_page_cross_odd :
  cover property (@(posedge clk) disable iff (!rst_n)
    msg_fire && msg_req_offset[0] && 33'(msg_req_offset) + msg_req_len > PageBytes);

  // Batch stop clears the realigner before a word of a faulty beat is out, so
  // gw_pad never sees a message word with its error flag
  a_no_msg_err :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> !msg_err)
  else $error("message word offered with its error flag");

  cp_exact_fill :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_real_rows == cfg_height);
  cp_one_pad_row :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg_start && cfg_height - cfg_real_rows == rows_t'(1));
  cp_short_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg_start && cfg_layout == LayoutRowMajor && cfg_real_rows != cfg_height &&
    cfg_height - cfg_real_rows < rows_t'(TailPadRows));
  cp_short_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
    cells_fire && cfg_layout == LayoutColMajor && cells_mask != '1);
  cp_empty_batch :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && cpl_record.status == StatusOk && cpl_record.entries == '0);
  cp_cont_after_msg :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobContinue && message_last);

  // Hashes
  cp_hash_batch_sha256 :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_hash == HashSha256);
  cp_hash_batch_keccak256 :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_hash == HashKeccak256);
  cp_hash_batch_sha3_256 :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_hash == HashSha3_256);
  cp_hash_switch_sha_kec :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && keccak_batch && after_sha256);
  cp_hash_switch_kec_sha :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg_start && cfg_hash == HashSha256 && after_keccak);

  cp_hash_batch_ripemd160 :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && ripemd_batch);
  cp_hash_switch_sha_rmd :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && ripemd_batch && after_sha256);
  cp_hash_switch_rmd_sha :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg_start && cfg_hash == HashSha256 && after_ripemd);
  cp_hash_switch_kec_rmd :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && ripemd_batch && after_keccak);
  cp_hash_switch_rmd_kec :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && keccak_batch && after_ripemd);

  // RIPEMD-160 lengths, continuations, fill and abort
  cp_rmd_len_edge_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && ripemd_batch && job_len == 33'd0);
  cp_rmd_len_edge_55 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && ripemd_batch && job_len == 33'd55);
  cp_rmd_len_edge_56 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && ripemd_batch && job_len == 33'd56);
  cp_rmd_len_edge_63 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && ripemd_batch && job_len == 33'd63);
  cp_rmd_len_edge_64 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && ripemd_batch && job_len == 33'd64);
  cp_rmd_cont :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobContinue && ripemd_batch);
  cp_rmd_exact_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg_start && ripemd_batch && cfg_real_rows == cfg_height);
  cp_rmd_abort :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_abort && ripemd_running && cells_fire);

  // Keccak padding, fill and abort. Byte 135 of a last block is the top byte
  // of its last word.
  cp_kec_pad_shared_81 :
  cover property (@(posedge clk) disable iff (!rst_n)
    kec_fire && kec_last && kec_word_pos == KecLastWord && kec_top_byte == 8'h81);
  cp_kec_pad_shared_86 :
  cover property (@(posedge clk) disable iff (!rst_n)
    kec_fire && kec_last && kec_word_pos == KecLastWord && kec_top_byte == 8'h86);
  cp_kec_pad_alone :
  cover property (@(posedge clk) disable iff (!rst_n) job_fire && job_kind == JobMessage &&
    keccak_batch && job_len != '0 && job_len % 33'(KecRateBytes) == '0);
  cp_kec_empty_keccak256 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && cfg_hash == HashKeccak256 && job_len == '0);
  cp_kec_empty_sha3_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_kind == JobMessage && cfg_hash == HashSha3_256 && job_len == '0);
  cp_kec_exact_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg_start && keccak_batch && cfg_real_rows == cfg_height);
  cp_kec_abort_rounds :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_abort && kec_rounds);

  // gw_result's buffer is free long before the next digest, so gw_keccak
  // never waits with a digest lane
  a_no_digest_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    kec_entry_end || kec_digest_owed |-> kec_digest_ready)
  else $error("Keccak digest held back by gw_result");

  // Field, encoding and layout
  cp_field_enc_layout_babybear_canonical_row :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldBabyBear &&
    cfg_encoding == EncCanonical && cfg_layout == LayoutRowMajor);
  cp_field_enc_layout_babybear_canonical_col :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldBabyBear &&
    cfg_encoding == EncCanonical && cfg_layout == LayoutColMajor);
  cp_field_enc_layout_babybear_montgomery_row :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldBabyBear &&
    cfg_encoding == EncMontgomery && cfg_layout == LayoutRowMajor);
  cp_field_enc_layout_babybear_montgomery_col :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldBabyBear &&
    cfg_encoding == EncMontgomery && cfg_layout == LayoutColMajor);
  cp_field_enc_layout_koalabear_canonical_row :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldKoalaBear &&
    cfg_encoding == EncCanonical && cfg_layout == LayoutRowMajor);
  cp_field_enc_layout_koalabear_canonical_col :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldKoalaBear &&
    cfg_encoding == EncCanonical && cfg_layout == LayoutColMajor);
  cp_field_enc_layout_koalabear_montgomery_row :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldKoalaBear &&
    cfg_encoding == EncMontgomery && cfg_layout == LayoutRowMajor);
  cp_field_enc_layout_koalabear_montgomery_col :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldKoalaBear &&
    cfg_encoding == EncMontgomery && cfg_layout == LayoutColMajor);
  cp_field_enc_layout_goldilocks_canonical_row :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldGoldilocks &&
    cfg_encoding == EncCanonical && cfg_layout == LayoutRowMajor);
  cp_field_enc_layout_goldilocks_canonical_col :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_start && cfg_field == FieldGoldilocks &&
    cfg_encoding == EncCanonical && cfg_layout == LayoutColMajor);

  // Bursts outstanding, abort and stop
  cp_rd_outstanding_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
    reads_out == burst_count_t'(MaxReadOutstanding));
  cp_wr_outstanding_32 :
  cover property (@(posedge clk) disable iff (!rst_n)
    writes_out == burst_count_t'(MaxWriteOutstanding));
  cp_abort_at_32 :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctl_abort && writes_out == burst_count_t'(MaxWriteOutstanding));
  cp_stop_zero_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_stop && w_fire && m_axi_wstrb == '0);
  cp_abort_commit :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_abort && cpl_cmd_valid && !cpl_cmd_q);

  // Completion records
  cp_status_0 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire && cpl_record.status == StatusOk);
  cp_status_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && cpl_record.status == StatusReadErr);
  cp_status_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && cpl_record.status == StatusWriteErr);
  cp_status_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && cpl_record.status == StatusMalformed);
  cp_status_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && cpl_record.status == StatusOverflow);
  cp_status_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && cpl_record.status == StatusAborted);

  cp_malformed_reason_1 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalType);
  cp_malformed_reason_2 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalReserved);
  cp_malformed_reason_3 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalAlign);
  cp_malformed_reason_4 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalLength);
  cp_malformed_reason_5 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalHeight);
  cp_malformed_reason_6 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalCount);
  cp_malformed_reason_7 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalFieldEnc);
  cp_malformed_reason_8 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalChainRegion);
  cp_malformed_reason_9 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalStride);
  // Every hash code names a hash, so reason 10 can no longer be reported
  a_no_reason_10 :
  assert property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed |-> cpl_record.err_reason != MalHashCode)
  else $error("reason 10 reported");
  cp_malformed_reason_11 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalHashBuild);
  cp_malformed_reason_12 :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire &&
    cpl_record.status == StatusMalformed && cpl_record.err_reason == MalKecCont);

  // Finding the next batch
  cp_skip_by_count :
  cover property (@(posedge clk) disable iff (!rst_n) posted_error_q && head_moved);
  cp_search_start :
  cover property (@(posedge clk) disable iff (!rst_n) search_start);
  cp_search_end :
  cover property (@(posedge clk) disable iff (!rst_n) search_end);
  cp_search_tail_halt :
  cover property (@(posedge clk) disable iff (!rst_n) search_tail_halt);
  cp_start_reread_ok :
  cover property (@(posedge clk) disable iff (!rst_n) reread_ok);
  cp_start_reread_fail :
  cover property (@(posedge clk) disable iff (!rst_n) reread_fail);

  // Rings
  cp_cpl_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_done && cpl_err);
  cp_cring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctl_enable && !ctl_busy && !ctl_halted && ctl_dring_log2 != '0 &&
    ctl_dring_head != ctl_dring_tail && ctl_cring_log2 != '0 && cring_used == cring_size);
  cp_ring_wrap_desc :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_moved && !head_write_q && ((ctl_dring_head ^ dring_head_q) >> ctl_dring_log2) == 17'd1);
  cp_ring_wrap_cpl :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && phase_valid && cpl_record.phase != phase_q);
  cp_line_cut_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_req_fire && line_short && line_end < dring_size &&
    line_end == (ring_wide_t'(ctl_dring_tail) & (dring_size - 1'b1)));
  cp_line_cut_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_req_fire && line_short && line_end == dring_size);
  cp_doorbell_in_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) write_dring_tail && fetching);

  // Register port
  cp_axil_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) axil_write && s_axil_arvalid);
  cp_irq_set_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    irq_write_q && (irq_clear_q & ctl_events) != '0);
  cp_errlog_set_clear :
  cover property (@(posedge clk) disable iff (!rst_n) err_log_clear_q && ctl_err_valid);

  // Reset. An access offered in the first cycle is taken in the second,
  // since the readies are flops.
  cp_first_cycle :
  cover property (@(posedge clk)
    !rst_n ##1 rst_n && (s_axil_arvalid || (s_axil_awvalid && s_axil_wvalid))
    ##1 (s_axil_arvalid && s_axil_arready) || axil_write);
  cp_reset_traffic :
  cover property (@(posedge clk) rst_n && reads_out != '0 && writes_out != '0 ##1 !rst_n);

  // Counters and encoder
  cp_bank_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) lkp_fire && lkp_one_bank && !lkp_one_index);
  cp_merge :
  cover property (@(posedge clk) disable iff (!rst_n) lkp_fire && lkp_merge);
  cp_fenc_s_zero_babybear :
  cover property (@(posedge clk) disable iff (!rst_n)
    cells_fire && cfg_field == FieldBabyBear && cfg_encoding == EncMontgomery && s_zero_babybear);
  cp_fenc_s_zero_koalabear :
  cover property (@(posedge clk) disable iff (!rst_n) cells_fire && cfg_field == FieldKoalaBear &&
    cfg_encoding == EncMontgomery && s_zero_koalabear);

endmodule

bind gw_top gw_cover u_gw_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awword   (s_axil_awaddr[AxilAddrW-1:2]),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata_irq(s_axil_wdata[2:0]),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rlast     (m_axi_rlast),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .ctl_enable      (ctl.enable),
    .ctl_abort       (ctl.abort),
    .ctl_dring_base  (ctl.dring_base),
    .ctl_dring_log2  (ctl.dring_log2),
    .ctl_dring_tail  (ctl.dring_tail),
    .ctl_dring_head  (ctl.dring_head),
    .ctl_cring_log2  (ctl.cring_log2),
    .ctl_cring_head  (ctl.cring_head),
    .ctl_cring_tail  (ctl.cring_tail),
    .ctl_busy        (ctl.busy),
    .ctl_halted      (ctl.halted),
    .ctl_events      ({ctl.ev_halt, ctl.ev_error, ctl.ev_done}),
    .ctl_err_valid   (ctl.err_valid),
    .ctl_cnt_error   (ctl.cnt_error),
    .dring_head_write(dring_head_write),
    .cring_reset     (cring_reset),
    .cfg_start       (cfg.start),
    .cfg_stop        (cfg.stop),
    .cfg_hash        (cfg.hash),
    .cfg_layout      (cfg.layout),
    .cfg_field       (cfg.field),
    .cfg_encoding    (cfg.encoding),
    .cfg_height      (cfg.height),
    .cfg_real_rows   (cfg.real_rows),
    .job_valid       (job.valid),
    .job_ready       (job.ready),
    .job_kind        (job.kind),
    .job_len         (job.len),
    .kec_valid       (kec_blk.valid),
    .kec_ready       (kec_blk.ready),
    .kec_top_byte    (kec_blk.word[31:24]),
    .kec_last        (kec_blk.last),
    .kec_digest_valid(kec_digest.valid),
    .kec_digest_ready(kec_digest.ready),
    .kec_digest_last (kec_digest.last),
    .gop_valid       (gop.valid),
    .gop_ready       (gop.ready),
    .gop_kind        (gop.kind),
    .gop_ctl         (gop.control(gop.p, gop.q)),
    .msg_req_valid   (msg_req.valid),
    .msg_req_ready   (msg_req.ready),
    .msg_req_offset  (msg_req.addr[11:0]),
    .msg_req_len     (msg_req.len),
    .msg_valid       (msg.valid),
    .msg_err         (msg.err),
    .desc_req_valid  (desc_req.valid),
    .desc_req_ready  (desc_req.ready),
    .desc_req_addr   (desc_req.addr),
    .desc_req_count  (desc_req.len[8:5]),
    .desc_data_valid (desc_data.valid),
    .desc_data_ready (desc_data.ready),
    .desc_data_type  (desc_data.data[3:0]),
    .desc_data_err   (desc_data.err),
    .cells_valid     (tile_cells.valid),
    .cells_ready     (tile_cells.ready),
    .cells           (tile_cells.cells),
    .cells_mask      (tile_cells.mask),
    .lkp_valid       (lkp.valid),
    .lkp_ready       (lkp.ready),
    .lkp_lane_valid  (lkp.lane_valid),
    .lkp_idx         (lkp.idx),
    .cpl_cmd_valid   (cpl_src.cmd_valid),
    .cpl_valid       (cpl_src.valid),
    .cpl_ready       (cpl_src.ready),
    .cpl_data        (cpl_src.data),
    .cpl_done        (cpl_src.done),
    .cpl_err         (cpl_src.err)
);
