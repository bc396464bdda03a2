// Descriptor memory, descriptor builders and the ring model for the gw_desc testbench
package desc_tb_pkg;

  typedef logic [255:0] line_t;
  typedef logic [47:0] addr48_t;

  localparam int unsigned StOk = 0;
  localparam int unsigned StReadErr = 1;
  localparam int unsigned StWriteErr = 2;
  localparam int unsigned StMalformed = 3;
  localparam int unsigned StOverflow = 4;
  localparam int unsigned StAborted = 5;
  localparam int unsigned StCplWriteErr = 6;

  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] Decerr = 2'b11;

  localparam int Sha256Code = 0;
  localparam int Keccak256Code = 1;
  localparam int Sha3Code = 2;
  localparam int Ripemd160Code = 3;

  localparam longint unsigned ShaBlockRows = 65;
  localparam longint unsigned KecBlockRows = 170;
  localparam longint unsigned RmdBlockRows = 41;
  localparam longint unsigned KecRate = 136;

  // BabyBear prime, the bound of every challenge coefficient
  localparam logic [31:0] ChalBound = 32'h7800_0001;

  function automatic bit is_keccak(int hash);
    return hash == Keccak256Code || hash == Sha3Code;
  endfunction

  function automatic longint unsigned block_rows(int hash);
    if (is_keccak(hash)) return KecBlockRows;
    return hash == Ripemd160Code ? RmdBlockRows : ShaBlockRows;
  endfunction

  // Rows of one message in a batch of the given hash
  function automatic longint unsigned message_rows(longint unsigned len, int hash);
    if (is_keccak(hash)) return KecBlockRows * (len / KecRate + 1);
    return block_rows(hash) * ((len + 72) / 64);
  endfunction

  // Descriptor words, little-endian: word i sits in bits 32i+31:32i
  function automatic logic [31:0] word(line_t d, int i);
    return d[32*i+:32];
  endfunction

  function automatic longint unsigned bits(line_t d, int lsb, int width);
    line_t shifted = d >> lsb;
    return 64'(shifted) & ((64'd1 << width) - 1);
  endfunction

  // Reserved bits of each descriptor type
  function automatic line_t reserved_mask(int kind);
    line_t m = '0;
    case (kind)
      1: begin
        m[15:11] = '1;
        m[63:55] = '1;
      end
      2: begin
        m[31:4] = '1;
        m[63:32] = '1;
        m[127:97] = '1;
        m[191:176] = '1;
        m[255:192] = '1;
      end
      3: begin
        m[31:4] = '1;
        m[63:32] = '1;
        m[127:96] = '1;
        m[191:176] = '1;
        m[255:240] = '1;
      end
      4: begin
        m[31:5]   = '1;
        m[255:32] = '1;
      end
      5: begin
        m[31:4] = '1;
        m[255:160] = '1;
      end
      default: ;
    endcase
    return m;
  endfunction

  // One random reserved bit of a descriptor set
  function automatic line_t spoil_reserved(line_t d);
    line_t mask = reserved_mask(int'(d[3:0]));
    int unsigned bit_index;
    if (mask == '0) return d;
    do bit_index = $urandom_range(255); while (!mask[bit_index]);
    d[bit_index] = 1'b1;
    return d;
  endfunction

  function automatic line_t make_start(
      bit col_major, int field, bit montgomery, int count, int unsigned height, logic [31:0] stride,
      addr48_t trace, addr48_t result, addr48_t mult, logic [15:0] tag, int hash = Sha256Code,
      bit logup = 1'b0);
    line_t d = '0;
    d[31:0] = {16'(count), 5'd0, logup, 2'(hash), montgomery, 2'(field), col_major, 4'd1};
    d[63:32] = 32'(height);
    d[95:64] = stride;
    d[127:96] = {result[47:32], trace[47:32]};
    d[159:128] = trace[31:0];
    d[191:160] = result[31:0];
    d[223:192] = mult[31:0];
    d[255:224] = {tag, mult[47:32]};
    return d;
  endfunction

  function automatic line_t make_msg(longint unsigned len, addr48_t addr);
    line_t d = '0;
    d[31:0] = 32'd2;
    d[95:64] = len[31:0];
    d[96] = len[32];
    d[159:128] = addr[31:0];
    d[175:160] = addr[47:32];
    return d;
  endfunction

  function automatic line_t make_cont(logic [31:0] blocks, addr48_t addr, addr48_t chain);
    line_t d = '0;
    d[31:0] = 32'd3;
    d[95:64] = blocks;
    d[159:128] = addr[31:0];
    d[175:160] = addr[47:32];
    d[223:192] = chain[31:0];
    d[239:224] = chain[47:32];
    return d;
  endfunction

  function automatic line_t make_end(bit irq);
    line_t d = '0;
    d[31:0] = {27'd0, irq, 4'd4};
    return d;
  endfunction

  // Challenge of a logUp batch, alpha0 to alpha3 in w1 to w4
  function automatic line_t make_chal(logic [31:0] alpha0, logic [31:0] alpha1,
                                      logic [31:0] alpha2, logic [31:0] alpha3);
    line_t d = '0;
    d[31:0] = 32'd5;
    d[63:32] = alpha0;
    d[95:64] = alpha1;
    d[127:96] = alpha2;
    d[159:128] = alpha3;
    return d;
  endfunction

  // A batch's result region: one slot per entry, and a logUp batch's
  // challenge is no entry
  function automatic int unsigned region_bytes(int unsigned count, bit logup = 1'b0);
    return 32 * (count - 2 - int'(logup));
  endfunction

  // Descriptor memory with read-error rules. Bit i of a rule fails read
  // number i of that address, and bit 31 every read from the 31st on.
  class DescMemory;
    line_t lines[addr48_t];
    int unsigned fail_rule[addr48_t];
    logic [1:0] fail_resp[addr48_t];
    int unsigned env_reads[addr48_t];

    function void put(addr48_t addr, line_t value);
      lines[addr] = value;
    endfunction

    function line_t peek(addr48_t addr);
      return lines.exists(addr) ? lines[addr] : '0;
    endfunction

    function bit fails(addr48_t addr, int unsigned nth);
      if (!fail_rule.exists(addr)) return 1'b0;
      return fail_rule[addr][nth>=31?31 : nth];
    endfunction

    function bit env_read(addr48_t addr);
      int unsigned nth = env_reads.exists(addr) ? env_reads[addr] : 0;
      env_reads[addr] = nth + 1;
      return fails(addr, nth);
    endfunction

    function logic [1:0] resp_of(addr48_t addr);
      return fail_resp.exists(addr) ? fail_resp[addr] : Slverr;
    endfunction

    function void clear_rules();
      fail_rule.delete();
      fail_resp.delete();
      env_reads.delete();
    endfunction
  endclass

  typedef struct packed {
    logic        cont;
    logic [32:0] len;
    logic [31:0] blocks;
    logic [15:0] slot;
    logic        last;
  } job_t;

  typedef struct packed {
    addr48_t     addr;
    logic [32:0] len;
  } read_t;

  // Expected outcome of one batch
  class Outcome;
    int unsigned        start;
    bit                 started;
    bit                 halt;
    int unsigned        next_head;
    bit                 end_irq;

    int unsigned        status;
    logic        [15:0] tag;
    logic        [22:0] real_rows;
    logic        [31:0] entries;
    logic        [15:0] offset;
    logic        [ 7:0] reason;
    logic        [ 1:0] resp;
    addr48_t            err_addr;

    int                 hash;
    bit                 col_major;
    int                 field;
    bit                 montgomery;
    int unsigned        height;
    logic        [31:0] stride;
    addr48_t            trace;
    addr48_t            result;
    addr48_t            mult;
    bit                 logup;
    logic        [123:0] alpha;

    job_t               jobs       [$];
    read_t              reads      [$];
  endclass

  // What the environment does to a batch while it runs
  typedef enum int {
    InjNone,
    InjAbort,
    InjReadErr,
    InjWriteErr,
    InjLateAbort
  } inj_kind_e;

  class Injection;
    inj_kind_e         kind = InjNone;
    int unsigned       at   = 1;
    logic        [1:0] resp = Slverr;
    addr48_t           addr = '0;
  endclass

  // The ring rules of the specification, applied to the descriptor memory
  class RingModel;
    DescMemory   mem;
    addr48_t     base;
    int unsigned log2;
    int unsigned model_reads  [addr48_t];
    bit          keccak_build;
    bit          ripemd_build;
    bit          logup_build;

    function new(DescMemory memory);
      mem = memory;
    endfunction

    function int unsigned size();
      return 1 << log2;
    endfunction

    function int unsigned wrap(int unsigned ptr);
      return ptr & ((2 << log2) - 1);
    endfunction

    function addr48_t daddr(int unsigned ptr);
      int unsigned offset = 32 * (ptr & (size() - 1));
      return base + 48'(offset);
    endfunction

    function line_t desc(int unsigned ptr);
      return mem.peek(daddr(ptr));
    endfunction

    function bit readable(int unsigned ptr);
      addr48_t a = daddr(ptr);
      int unsigned nth = model_reads.exists(a) ? model_reads[a] : 0;
      model_reads[a] = nth + 1;
      return !mem.fails(a, nth);
    endfunction

    function void malformed(Outcome o, int reason, int unsigned offset, int unsigned ptr);
      o.status   = StMalformed;
      o.reason   = 8'(reason);
      o.offset   = 16'(offset);
      o.err_addr = daddr(ptr);
    endfunction

    // Reason of a batch-start at offset 0, or 0
    function int start_reason(line_t d, int unsigned count);
      int unsigned height = word(d, 1) & 32'h7f_ffff;
      int          field = int'(d[6:5]);
      int unsigned cell_bytes = field == 2 ? 8 : 4;
      int          hash = int'(d[9:8]);
      if (d[15:11] != 0 || d[63:55] != 0) return 2;
      if (d[133:128] != 0 || d[164:160] != 0 || d[196:192] != 0) return 3;
      if (height < 64 || height > (1 << 22)) return 5;
      if (count < 2 || count > size()) return 6;
      if (field == 3 || (field == 2 && d[7])) return 7;
      if (d[4] && (word(d, 2) % 64 != 0 || longint'(word(d, 2)) < longint'(height) * cell_bytes))
        return 9;
      if (is_keccak(hash) && !keccak_build) return 11;
      if (hash == Ripemd160Code && !ripemd_build) return 11;
      if (d[10] && !logup_build) return 13;
      if (d[10] && field != 0) return 14;
      if (d[10] && d[4]) return 15;
      return 0;
    endfunction

    // Reason of a challenge, where it belongs when chal_here is set
    function int chal_reason(line_t d, bit last, bit chal_here);
      if (d[31:4] != 0 || d[255:160] != 0) return 2;
      if (last) return 6;
      if (!chal_here) return 16;
      for (int k = 1; k <= 4; k++) begin
        if (word(d, k) >= ChalBound) return 17;
      end
      if (word(d, 2) == 0 && word(d, 3) == 0 && word(d, 4) == 0) return 18;
      return 0;
    endfunction

    // Reason of a descriptor at offset 1 to count - 1, or 0. chal_here marks
    // the place of a logUp batch's challenge, where any other type is
    // malformed with reason 16 once it passes its own checks.
    function int body_reason(line_t d, bit last, addr48_t region_lo, addr48_t region_hi,
                             bit keccak_batch, bit chal_here = 1'b0);
      int reason;
      if (d[3:0] == 5) return chal_reason(d, last, chal_here);
      reason = entry_reason(d, last, region_lo, region_hi, keccak_batch);
      if (reason == 0 && chal_here) return 16;
      return reason;
    endfunction

    function int entry_reason(line_t d, bit last, addr48_t region_lo, addr48_t region_hi,
                              bit keccak_batch);
      int              kind = int'(d[3:0]);
      addr48_t         chain = 48'(bits(d, 192, 48));
      longint unsigned len = bits(d, 64, 33);
      int unsigned     height = word(d, 1) & 32'h7f_ffff;
      if (kind < 1 || kind > 5) return 1;
      case (kind)
        1: begin
          if (d[15:11] != 0 || d[63:55] != 0) return 2;
          if (d[133:128] != 0 || d[164:160] != 0 || d[196:192] != 0) return 3;
          if (height < 64 || height > (1 << 22)) return 5;
          return 6;
        end
        2: begin
          if (d[31:4] != 0 || word(
                  d, 1
              ) != 0 || bits(
                  d, 97, 31
              ) != 0 || bits(
                  d, 176, 16
              ) != 0 || word(
                  d, 6
              ) != 0 || word(
                  d, 7
              ) != 0)
            return 2;
          if (len > 64'h1_0000_0000) return 4;
          return last ? 6 : 0;
        end
        3: begin
          if (d[31:4] != 0 || word(
                  d, 1
              ) != 0 || word(
                  d, 3
              ) != 0 || bits(
                  d, 176, 16
              ) != 0 || bits(
                  d, 240, 16
              ) != 0)
            return 2;
          if (bits(d, 192, 5) != 0) return 3;
          if (word(d, 2) == 0 || word(d, 2) > 32'h0400_0000) return 4;
          if (last) return 6;
          if (chain >= region_lo && chain < region_hi) return 8;
          if (keccak_batch) return 12;
          return 0;
        end
        4: begin
          if (d[31:5] != 0 || d[255:32] != 0) return 2;
          return last ? 0 : 6;
        end
        default: return 0;
      endcase
    endfunction

    // Outcomes from head to tail, the injection going to the batch of that index
    function void expect_ring(ref Outcome list[$], input int unsigned head, input int unsigned tail,
                              input Injection inj, input int unsigned inj_index);
      int unsigned s = head;
      Injection    none = new();
      while (s != tail) begin
        Outcome o = batch(s, tail, inj != null && list.size() == inj_index ? inj : none);
        list.push_back(o);
        if (o.halt) begin
          break;
        end
        s = o.next_head;
      end
    endfunction

    function Outcome batch(int unsigned s, int unsigned tail, Injection inj);
      Outcome          o = new();
      line_t           d;
      int unsigned     count = 0;
      bit              fault = 0;
      bit              start_err = 0;
      bit              end_found = 0;
      longint unsigned rows = 0;
      addr48_t         region_lo;
      addr48_t         region_hi;
      int unsigned     first;

      o.start = s;
      o.status = StOk;
      o.tag = '0;
      o.real_rows = '0;
      o.entries = '0;
      o.offset = '0;
      o.reason = '0;
      o.resp = '0;
      o.err_addr = '0;

      // The batch-start
      if (!readable(s)) begin
        fault = 1;
        start_err = 1;
        o.status = StReadErr;
        o.resp = mem.resp_of(daddr(s));
        o.err_addr = daddr(s);
      end else begin
        d = desc(s);
        if (d[3:0] != 1) begin
          fault = 1;
          malformed(o, 1, 0, s);
        end else begin
          int reason;
          count = word(d, 0) >> 16;
          o.tag = 16'(bits(d, 240, 16));
          // Entries from offset 2 with the logUp bit, in every build
          if (d[10]) o.entries = count >= 3 ? count - 3 : 0;
          else o.entries = count >= 2 ? count - 2 : 0;
          o.hash = int'(d[9:8]);
          o.col_major = d[4];
          o.field = int'(d[6:5]);
          o.montgomery = d[7];
          o.height = word(d, 1) & 32'h7f_ffff;
          o.stride = word(d, 2);
          o.trace = 48'(bits(d, 96, 16) << 32 | bits(d, 128, 32));
          o.result = 48'(bits(d, 112, 16) << 32 | bits(d, 160, 32));
          o.mult = 48'(bits(d, 224, 16) << 32 | bits(d, 192, 32));
          o.logup = logup_build && d[10];
          o.alpha = '0;
          reason = start_reason(d, count);
          if (reason != 0) begin
            fault = 1;
            malformed(o, reason, 0, s);
          end
        end
      end

      // Check pass, stopping at the first fault. Entries of a logUp batch
      // start behind its challenge.
      first = o.logup ? 2 : 1;
      if (!fault) begin
        region_lo = o.result;
        region_hi = o.result + 48'(region_bytes(count, o.logup));
        for (int unsigned k = 1; k < count; k++) begin
          int unsigned p = wrap(s + k);
          int          reason;
          if (!readable(p)) begin
            fault = 1;
            o.status = StReadErr;
            o.offset = 16'(k);
            o.resp = mem.resp_of(daddr(p));
            o.err_addr = daddr(p);
            break;
          end
          d = desc(p);
          if (k == count - 1 && d[3:0] == 4) begin
            end_found = 1;
            o.end_irq = d[4];
          end
          reason = body_reason(d, k == count - 1, region_lo, region_hi, is_keccak(o.hash),
                               o.logup && k == 1);
          if (reason != 0) begin
            fault = 1;
            malformed(o, reason, k, p);
            break;
          end
          if (o.logup && k == 1) begin
            for (int i = 0; i < 4; i++) o.alpha[31*i+:31] = d[32*(i+1)+:31];
          end
          if (d[3:0] == 2 || d[3:0] == 3) begin
            longint unsigned len = bits(d, 64, 33);
            addr48_t addr = 48'(bits(d, 128, 48));
            job_t job;
            read_t rd;
            job.slot = 16'(k - first);
            job.last = k == count - 2;
            if (d[3:0] == 2) begin
              job.cont = 0;
              job.len = 33'(len);
              // The job port carries a SHA-256 block count for every message,
              // whatever the hash. Only a continuation's count is used.
              job.blocks = 32'((len + 72) / 64);
              if (len != 0) begin
                rd.addr = addr;
                rd.len  = 33'(len);
                o.reads.push_back(rd);
              end
            end else begin
              job.cont = 1;
              job.blocks = word(d, 2);
              job.len = 33'(longint'(word(d, 2)) * 64);
              rd.addr = 48'(bits(d, 192, 48));
              rd.len = 33'd32;
              o.reads.push_back(rd);
              rd.addr = addr;
              rd.len  = job.len;
              o.reads.push_back(rd);
            end
            o.jobs.push_back(job);
            rows += job.cont ? block_rows(o.hash) * longint'(job.blocks) :
                message_rows(len, o.hash);
            if (rows > 64'(o.height)) begin
              fault = 1;
              o.status = StOverflow;
              o.offset = 16'(k);
              o.err_addr = daddr(p);
              break;
            end
          end
        end
      end

      // Run pass: every entry is read again, and a challenge is not
      if (!fault) begin
        o.started = 1;
        for (int unsigned k = first; k + 1 < count; k++) begin
          int unsigned p = wrap(s + k);
          if (!readable(p)) begin
            o.status = StReadErr;
            o.offset = 16'(k);
            o.resp = mem.resp_of(daddr(p));
            o.err_addr = daddr(p);
            break;
          end
        end
        if (o.status == StOk) begin
          case (inj.kind)
            InjAbort: o.status = StAborted;
            InjReadErr: begin
              o.status = StReadErr;
              o.resp = inj.resp;
              o.err_addr = inj.addr;
            end
            InjWriteErr: begin
              o.status = StWriteErr;
              o.resp = inj.resp;
              o.err_addr = inj.addr;
            end
            default:  ;
          endcase
        end
        if (o.status == StOk) begin
          o.real_rows = 23'(rows);
        end
      end else begin
        o.jobs.delete();
        o.reads.delete();
      end

      // Where the next batch starts
      if (o.status == StOk || end_found) begin
        o.next_head = wrap(s + count);
      end else if (start_err && !readable(s)) begin
        o.halt = 1;
        o.next_head = s;
      end else begin
        int unsigned p = wrap(s + 1);
        forever begin
          if (p == tail) begin
            o.halt = 1;
            o.next_head = tail;
            break;
          end
          if (!readable(p)) begin
            o.halt = 1;
            o.next_head = s;
            break;
          end
          d = desc(p);
          if (d[3:0] == 1) begin
            o.next_head = p;
            break;
          end
          if (d[3:0] == 4) begin
            o.next_head = wrap(p + 1);
            break;
          end
          p = wrap(p + 1);
        end
      end
      return o;
    endfunction
  endclass

  typedef struct {
    addr48_t addr;
    line_t   data;
    bit      err;
  } cpl_seen_t;

  typedef struct {
    int          hash;
    bit          col_major;
    int          field;
    bit          montgomery;
    int unsigned height;
    int unsigned real_rows;
    logic [31:0] stride;
    addr48_t     trace;
    addr48_t     result;
    addr48_t     mult;
    bit          logup;
    logic [123:0] alpha;
  } cfg_seen_t;

  // What the environment saw, and the comparison with the expected outcomes
  class Scoreboard;
    cpl_seen_t   cpl_log        [$];
    cfg_seen_t   cfg_log        [$];
    job_t        job_log        [$];
    int unsigned job_batch      [$];
    read_t       read_log       [$];
    int unsigned read_batch     [$];

    int unsigned instance_id;
    addr48_t     cring_base;
    int unsigned cring_log2;
    int unsigned dring_log2;

    int unsigned cycle;
    int unsigned checks;
    int unsigned failures;
    int unsigned cpl_checked;
    int unsigned starts_checked;
    int unsigned cpl_tail;
    int unsigned batches_ok;
    int unsigned batches_bad;
    int unsigned total_ok;
    int unsigned total_bad;

    function void clear();
      total_ok += batches_ok;
      total_bad += batches_bad;
      cpl_log.delete();
      cfg_log.delete();
      job_log.delete();
      job_batch.delete();
      read_log.delete();
      read_batch.delete();
      cpl_checked = 0;
      starts_checked = 0;
      cpl_tail = 0;
      batches_ok = 0;
      batches_bad = 0;
    endfunction

    function void fail(string what);
      failures++;
      if (failures <= 30) begin
        $display("FAIL [cycle %0d] %s", cycle, what);
      end
    endfunction

    function int unsigned slot_bytes(int unsigned ptr);
      return 32 * (ptr & ((1 << cring_log2) - 1));
    endfunction

    // One completion against its expected outcome
    function void check_record(Outcome o, string what);
      cpl_seen_t   c;
      line_t       d;
      addr48_t     slot_addr;
      addr48_t     rec_addr;
      int unsigned start_index = o.start & ((1 << dring_log2) - 1);
      bit          phase = ((cpl_tail >> cring_log2) & 1) == 0;
      checks++;
      if (cpl_checked >= cpl_log.size()) begin
        fail($sformatf("%s: no completion", what));
        return;
      end
      c = cpl_log[cpl_checked];
      cpl_checked++;
      d = c.data;
      slot_addr = cring_base + 48'(slot_bytes(cpl_tail));
      rec_addr = 48'(bits(d, 160, 48));
      if (c.addr !== slot_addr) begin
        fail($sformatf("%s: record at 0x%012h, expected 0x%012h", what, c.addr, slot_addr));
      end
      if (bits(
              d, 0, 8
          ) != 64'(o.status) || bits(
              d, 8, 3
          ) != 64'(instance_id) || bits(
              d, 11, 5
          ) != 0 || bits(
              d, 16, 16
          ) != 64'(o.tag) || bits(
              d, 32, 16
          ) != 64'(start_index) || bits(
              d, 48, 16
          ) != 0 || bits(
              d, 64, 23
          ) != 64'(o.real_rows) || bits(
              d, 87, 9
          ) != 0 || bits(
              d, 96, 32
          ) != 64'(o.entries) || bits(
              d, 128, 16
          ) != 64'(o.offset) || bits(
              d, 144, 8
          ) != 64'(o.reason) || bits(
              d, 152, 2
          ) != 64'(o.resp) || bits(
              d, 154, 6
          ) != 0 || rec_addr != o.err_addr || bits(
              d, 208, 16
          ) != 0 || bits(
              d, 224, 1
          ) != 64'(phase) || bits(
              d, 225, 31
          ) != 0) begin
        fail($sformatf(
             {
               "%s: record status %0d tag %h start %0d rows %0d entries %0d offset %0d ",
               "reason %0d resp %0d addr %h phase %0d instance %0d, expected status %0d ",
               "tag %h start %0d rows %0d entries %0d offset %0d reason %0d resp %0d ",
               "addr %h phase %0d"
             },
             what,
             bits(
                 d, 0, 8
             ),
             bits(
                 d, 16, 16
             ),
             bits(
                 d, 32, 16
             ),
             bits(
                 d, 64, 23
             ),
             bits(
                 d, 96, 32
             ),
             bits(
                 d, 128, 16
             ),
             bits(
                 d, 144, 8
             ),
             bits(
                 d, 152, 2
             ),
             rec_addr,
             bits(
                 d, 224, 1
             ),
             bits(
                 d, 8, 3
             ),
             o.status,
             o.tag,
             start_index,
             o.real_rows,
             o.entries,
             o.offset,
             o.reason,
             o.resp,
             o.err_addr,
             phase
             ));
      end
      if (!c.err) begin
        cpl_tail = (cpl_tail + 1) & ((2 << cring_log2) - 1);
      end
    endfunction

    // Jobs and reads of one started batch: all of them for OK, a prefix otherwise
    function void check_started(Outcome o, string what);
      int unsigned ordinal;
      job_t        seen_jobs                [$];
      read_t       seen_reads               [$];
      cfg_seen_t   seen;
      bit          whole = o.status == StOk;
      checks++;
      if (starts_checked >= cfg_log.size()) begin
        fail($sformatf("%s: batch never started", what));
        return;
      end
      seen = cfg_log[starts_checked];
      starts_checked++;
      ordinal = starts_checked;
      if (seen.hash != o.hash || seen.col_major != o.col_major || seen.field != o.field
          || seen.montgomery != o.montgomery
          || seen.height != o.height || seen.stride != o.stride || seen.trace != o.trace
          || seen.result != o.result || seen.mult != o.mult || seen.logup != o.logup
          || (o.logup && seen.alpha != o.alpha)) begin
        fail($sformatf("%s: batch configuration differs", what));
      end
      if (whole && seen.real_rows != 32'(o.real_rows)) begin
        fail($sformatf("%s: real rows %0d, expected %0d", what, seen.real_rows, o.real_rows));
      end
      foreach (job_log[i]) begin
        if (job_batch[i] == ordinal) seen_jobs.push_back(job_log[i]);
      end
      foreach (read_log[i]) begin
        if (read_batch[i] == ordinal) seen_reads.push_back(read_log[i]);
      end
      if (whole ? seen_jobs.size() != o.jobs.size() : seen_jobs.size() > o.jobs.size()) begin
        fail($sformatf("%s: %0d jobs, expected %0d", what, seen_jobs.size(), o.jobs.size()));
      end
      foreach (seen_jobs[i]) begin
        if (i < o.jobs.size() && seen_jobs[i] !== o.jobs[i]) begin
          fail($sformatf("%s: job %0d is %p, expected %p", what, i, seen_jobs[i], o.jobs[i]));
        end
      end
      if (whole ? seen_reads.size() != o.reads.size() : seen_reads.size() > o.reads.size()) begin
        fail($sformatf("%s: %0d reads, expected %0d", what, seen_reads.size(), o.reads.size()));
      end
      foreach (seen_reads[i]) begin
        if (i < o.reads.size() && seen_reads[i] !== o.reads[i]) begin
          fail($sformatf("%s: read %0d is %p, expected %p", what, i, seen_reads[i], o.reads[i]));
        end
      end
    endfunction

    function void check_outcomes(Outcome list[$], string what);
      foreach (list[i]) begin
        string name = $sformatf("%s batch %0d", what, i);
        check_record(list[i], name);
        if (list[i].started) begin
          check_started(list[i], name);
        end
        if (list[i].status == StOk) begin
          batches_ok++;
        end else begin
          batches_bad++;
        end
      end
      if (cfg_log.size() != starts_checked) begin
        fail($sformatf("%s: %0d batches started, expected %0d", what, cfg_log.size(), starts_checked
             ));
      end
    endfunction
  endclass

  localparam addr48_t TraceBase = 48'h3_0000_0000;
  localparam addr48_t ResultBase = 48'h3_1000_0000;
  localparam addr48_t MultBase = 48'h3_2000_0000;
  localparam addr48_t ChainBase = 48'h4_0000_0000;
  localparam int unsigned BigHeight = 1 << 20;

  // The host side of the descriptor ring: posting, batch builders, fault cases
  class Host;
    DescMemory   mem;
    RingModel    model;
    int unsigned tail;
    int unsigned tag_next       = 32'h100;
    // Random batches pick their hash when set, and are all SHA-256 otherwise.
    // ripemd_mix adds RIPEMD-160 batches to either, and logup_mix SHA-256
    // logUp batches.
    bit          hash_mix       = 1'b0;
    bit          ripemd_mix     = 1'b0;
    bit          logup_mix      = 1'b0;

    line_t       case_lines[$];
    int unsigned case_sizes[$];
    string       case_names[$];

    function new(DescMemory memory, RingModel ring);
      mem   = memory;
      model = ring;
    endfunction

    function int unsigned wrap(int unsigned ptr);
      return model.wrap(ptr);
    endfunction

    function void post(line_t value);
      mem.put(model.daddr(tail), value);
      tail = model.wrap(tail + 1);
    endfunction

    function line_t good_start(int unsigned count, int unsigned height = BigHeight,
                               int hash = Sha256Code);
      tag_next++;
      return make_start(
          0, 0, 0, count, height, 32'd0, TraceBase, ResultBase, MultBase, 16'(tag_next), hash
      );
    endfunction

    // A logUp pass is BabyBear and row-major
    function line_t logup_start(int unsigned count, int unsigned height = BigHeight,
                                int hash = Sha256Code);
      tag_next++;
      return make_start(
          0, 0, 0, count, height, 32'd0, TraceBase, ResultBase, MultBase, 16'(tag_next), hash, 1'b1
      );
    endfunction

    function logic [31:0] random_coefficient();
      return 32'($urandom_range(ChalBound - 1));
    endfunction

    function line_t good_chal();
      return make_chal(random_coefficient(), 32'($urandom_range(ChalBound - 1, 1)),
                       random_coefficient(), random_coefficient());
    endfunction

    function void post_good_logup(int unsigned entries, int unsigned height = BigHeight,
                                  bit irq = 0);
      post(logup_start(entries + 3, height));
      post(good_chal());
      repeat (entries) post(random_entry());
      post(make_end(irq));
    endfunction

    function addr48_t random_addr();
      return {16'h5000 | 16'($urandom_range(255)), $urandom()};
    endfunction

    function line_t random_entry();
      int unsigned pick = $urandom_range(9);
      case (pick)
        0: return make_msg(0, random_addr());
        1: return make_msg(55, random_addr());
        2: return make_msg(56, random_addr());
        3: return make_msg(63, random_addr());
        4: return make_msg(64, random_addr());
        5, 6: return make_msg(64'($urandom_range(4096)), random_addr());
        default:
        return make_cont(
            $urandom_range(8, 1), random_addr(), ChainBase + 48'(32 * $urandom_range(1000))
        );
      endcase
    endfunction

    // A Keccak entry is a message, mostly of up to 4 KiB and now and then up
    // to the size that still fits the largest height
    function line_t random_keccak_entry();
      case ($urandom_range(
          7
      ))
        0: return make_msg(0, random_addr());
        1:
        return make_msg(
            KecRate * 64'($urandom_range(30, 1)) - 64'($urandom_range(1)), random_addr()
        );
        2: return make_msg(64'($urandom_range(3_000_000)), random_addr());
        default: return make_msg(64'($urandom_range(4096)), random_addr());
      endcase
    endfunction

    function void post_good(int unsigned entries, int unsigned height = BigHeight, bit irq = 0,
                            int hash = Sha256Code);
      post(good_start(entries + 2, height, hash));
      repeat (entries) post(is_keccak(hash) ? random_keccak_entry() : random_entry());
      post(make_end(irq));
    endfunction

    // Read-error rule for one descriptor, counting its reads afresh
    function void set_fail_rule(int unsigned ptr, int unsigned rule, logic [1:0] resp = Slverr);
      addr48_t a = model.daddr(ptr);
      mem.fail_rule[a] = rule;
      mem.fail_resp[a] = resp;
      mem.env_reads.delete(a);
      model.model_reads.delete(a);
    endfunction

    function void add_case(string what, line_t b[$]);
      case_names.push_back(what);
      case_sizes.push_back(b.size());
      foreach (b[i]) case_lines.push_back(b[i]);
    endfunction

    // Descriptors of case i
    function void case_batch(int unsigned i, ref line_t b[$]);
      int unsigned first = 0;
      for (int unsigned j = 0; j < i; j++) first += case_sizes[j];
      b.delete();
      for (int unsigned j = 0; j < case_sizes[i]; j++) b.push_back(case_lines[first+j]);
    endfunction

    // Malformed cases, each to be followed by a good batch in the same doorbell
    function void malformed_cases();
      line_t b [$];
      line_t d;
      case_lines.delete();
      case_sizes.delete();
      case_names.delete();

      // Reason 1: bad type inside, and a head that is not a batch-start
      b = {good_start(4), make_msg(5, 48'h10), line_t'(32'h7), make_end(0)};
      add_case("type inside", b);
      b = {make_msg(5, 48'h10)};
      add_case("head not a batch-start", b);

      // Reason 2: reserved fields of every type
      d = good_start(3);
      d[12] = 1'b1;
      b = {d, make_msg(1, 48'h10), make_end(0)};
      add_case("start reserved w0", b);
      d = good_start(3);
      d[60] = 1'b1;
      b = {d, make_msg(1, 48'h10), make_end(0)};
      add_case("start reserved w1", b);
      d = make_msg(1, 48'h10);
      d[40] = 1'b1;
      b = {good_start(3), d, make_end(0)};
      add_case("message reserved", b);
      d = make_cont(2, 48'h10, ChainBase);
      d[100] = 1'b1;
      b = {good_start(3), d, make_end(0)};
      add_case("continuation reserved", b);
      d = make_end(0);
      d[70] = 1'b1;
      b = {good_start(4), make_msg(1, 48'h10), make_msg(1, 48'h10), d};
      add_case("batch-end reserved", b);

      // The lowest and highest reserved bit of every word of every type
      for (int kind = 1; kind <= 4; kind++) begin
        line_t mask = reserved_mask(kind);
        for (int w = 0; w < 8; w++) begin
          for (int end_bit = 0; end_bit < 2; end_bit++) begin
            int found = -1;
            for (int i = 0; i < 32; i++) begin
              int bit_index = 32 * w + (end_bit != 0 ? 31 - i : i);
              if (found < 0 && mask[bit_index]) found = bit_index;
            end
            if (found >= 0) begin
              b = {
                good_start(4), make_msg(1, 48'h10), make_cont(1, 48'h20, ChainBase), make_end(0)
              };
              if (kind == 4) begin
                b[3][found] = 1'b1;
              end else begin
                b[kind-1][found] = 1'b1;
              end
              add_case($sformatf("type %0d reserved bit %0d", kind, found), b);
            end
          end
        end
      end

      // Reason 3: alignment
      b = {
        make_start(0, 0, 0, 3, BigHeight, 0, TraceBase + 32, ResultBase, MultBase, 16'h1),
        make_msg(1, 48'h10),
        make_end(0)
      };
      add_case("trace base", b);
      b = {
        make_start(0, 0, 0, 3, BigHeight, 0, TraceBase, ResultBase + 16, MultBase, 16'h2),
        make_msg(1, 48'h10),
        make_end(0)
      };
      add_case("result base", b);
      b = {
        make_start(0, 0, 0, 3, BigHeight, 0, TraceBase, ResultBase, MultBase + 4, 16'h3),
        make_msg(1, 48'h10),
        make_end(0)
      };
      add_case("multiplicity base", b);
      b = {good_start(3), make_cont(1, 48'h10, ChainBase + 8), make_end(0)};
      add_case("chaining state", b);

      // Reason 4: length and block count
      b = {good_start(3), make_msg(64'h1_0000_0001, 48'h10), make_end(0)};
      add_case("message too long", b);
      b = {good_start(3), make_cont(0, 48'h10, ChainBase), make_end(0)};
      add_case("no blocks", b);
      b = {good_start(3), make_cont(32'h0400_0001, 48'h10, ChainBase), make_end(0)};
      add_case("too many blocks", b);

      // Reason 5: height
      b = {good_start(2, 63), make_end(0)};
      add_case("height 63", b);
      b = {good_start(2, (1 << 22) + 1), make_end(0)};
      add_case("height above 2^22", b);
      b = {good_start(3, 1 << 22), make_cont(64527, 48'h10, ChainBase), make_end(0)};
      add_case("height 2^22 filled", b);
      b = {good_start(3, 1 << 22), make_cont(64528, 48'h10, ChainBase), make_end(0)};
      add_case("one block past 2^22", b);

      // Reason 6: count
      b = {good_start(1), make_end(0)};
      add_case("count 1", b);
      b = {good_start(65), make_msg(1, 48'h10), make_end(0)};
      add_case("count above the ring", b);
      b = {good_start(3), make_msg(1, 48'h10), make_msg(2, 48'h10), make_end(0)};
      add_case("count one short", b);
      b = {good_start(4), make_msg(1, 48'h10), make_end(0)};
      add_case("count one long", b);
      b = {good_start(5), make_msg(1, 48'h10), make_end(0), make_msg(2, 48'h10), make_end(0)};
      add_case("batch-end inside", b);
      b = {good_start(6), make_msg(1, 48'h10), make_end(0)};
      add_case("count reaching the next batch-end", b);
      b = {good_start(3), make_msg(1, 48'h10), make_msg(2, 48'h10)};
      add_case("message where the batch-end should be", b);
      b = {good_start(3), make_msg(1, 48'h10), line_t'(32'h9)};
      add_case("bad type where the batch-end should be", b);

      // Reason 7: field and encoding
      b = {
        make_start(0, 3, 0, 2, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h4), make_end(0)
      };
      add_case("field 3", b);
      b = {
        make_start(0, 2, 1, 2, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h5), make_end(0)
      };
      add_case("Goldilocks Montgomery", b);

      // Reason 8: chaining state inside the result region, and just outside it
      b = {good_start(4), make_msg(1, 48'h10), make_cont(1, 48'h20, ResultBase), make_end(0)};
      add_case("chaining state at slot 0", b);
      b = {good_start(4), make_msg(1, 48'h10), make_cont(1, 48'h20, ResultBase + 32), make_end(0)};
      add_case("chaining state at the last slot", b);
      b = {good_start(4), make_msg(1, 48'h10), make_cont(1, 48'h20, ResultBase + 64), make_end(0)};
      add_case("chaining state past the region", b);
      b = {good_start(3), make_cont(1, 48'h20, ResultBase - 32), make_end(0)};
      add_case("chaining state below the region", b);

      // Slot addresses are compared in a low and a high part, so regions
      // across a 2 MiB boundary and slot 65,536 need their own cases
      b = {
        make_start(0, 0, 0, 4, BigHeight, 0, TraceBase, 48'h0123_401f_ffe0, MultBase, 16'h6),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, 48'h0123_4020_0000),
        make_end(0)
      };
      add_case("chaining state across a 2 MiB boundary", b);
      b = {
        make_start(0, 0, 0, 4, BigHeight, 0, TraceBase, 48'h0123_401f_ffe0, MultBase, 16'h7),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, 48'h0123_4020_0020),
        make_end(0)
      };
      add_case("chaining state just past a region across 2 MiB", b);
      b = {
        make_start(0, 0, 0, 4, BigHeight, 0, TraceBase, 48'h0123_4000_0000, MultBase, 16'h8),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, 48'h0123_4020_0000),
        make_end(0)
      };
      add_case("chaining state 65,536 slots past the result base", b);
      b = {
        make_start(0, 0, 0, 4, BigHeight, 0, TraceBase, 48'hffff_ffff_ffe0, MultBase, 16'h9),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, 48'h0000_0000_0000),
        make_end(0)
      };
      add_case("chaining state at address 0 with the results at the top", b);

      // Reason 9: column stride
      b = {make_start(1, 0, 1, 2, 1000, 3968, TraceBase, ResultBase, MultBase, 16'h6), make_end(0)};
      add_case("stride too short", b);
      b = {
        make_start(1, 0, 0, 2, 1000, 4032 + 32, TraceBase, ResultBase, MultBase, 16'h7), make_end(0)
      };
      add_case("stride not a multiple of 64", b);
      b = {make_start(1, 2, 0, 2, 1000, 4032, TraceBase, ResultBase, MultBase, 16'h8), make_end(0)};
      add_case("Goldilocks stride too short", b);
      b = {make_start(1, 1, 1, 2, 1024, 4096, TraceBase, ResultBase, MultBase, 16'h9), make_end(0)};
      add_case("stride exact", b);
      b = {make_start(0, 0, 0, 2, 1000, 17, TraceBase, ResultBase, MultBase, 16'ha), make_end(0)};
      add_case("row-major ignores the stride", b);

      // Lowest reason first within one descriptor, for each pair of neighbours
      d = make_start(0, 0, 0, 3, BigHeight, 0, TraceBase + 32, ResultBase, MultBase, 16'hc);
      d[12] = 1'b1;
      b = {d, make_msg(1, 48'h10), make_end(0)};
      add_case("reserved before alignment", b);
      d = make_cont(0, 48'h10, ChainBase + 4);
      d[40] = 1'b1;
      b = {good_start(3), d, make_end(0)};
      add_case("continuation reserved before alignment", b);
      b = {good_start(3), make_cont(0, 48'h10, ChainBase + 4), make_end(0)};
      add_case("alignment before block count", b);
      b = {good_start(3), make_msg(1, 48'h10), make_msg(64'h1_0000_0001, 48'h10)};
      add_case("length before count", b);
      b = {make_start(0, 0, 0, 1, 10, 0, TraceBase, ResultBase, MultBase, 16'hd), make_end(0)};
      add_case("height before count", b);
      b = {
        make_start(0, 3, 0, 1, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'he), make_end(0)
      };
      add_case("count before field", b);
      b = {
        make_start(1, 2, 1, 2, BigHeight, 64, TraceBase, ResultBase, MultBase, 16'hf), make_end(0)
      };
      add_case("field before stride", b);
      b = {good_start(5), make_msg(1, 48'h10), make_cont(1, 48'h20, ResultBase), make_end(0)};
      b[2] = make_start(0, 0, 0, 2, 20, 0, TraceBase, ResultBase, MultBase, 16'h10);
      add_case("height of an inner batch-start before count", b);
      b = {good_start(3), make_msg(1, 48'h10), make_cont(1, 48'h20, ResultBase)};
      add_case("count before chaining state", b);

      d = make_start(1, 3, 0, 1, 10, 7, TraceBase + 8, ResultBase, MultBase, 16'hb);
      b = {d, make_end(0)};
      add_case("alignment before height", b);
      d = make_msg(64'h1_0000_0001, 48'h10);
      d[40] = 1'b1;
      b = {good_start(3), d, make_end(0)};
      add_case("reserved before length", b);

      // Overflow, and the fault in the earlier descriptor winning
      b = {good_start(4, 130), make_msg(64, 48'h10), make_msg(0, 48'h10), make_end(0)};
      add_case("overflow at the second entry", b);
      b = {good_start(3, 64), make_msg(0, 48'h10), make_end(0)};
      add_case("one block in 64 rows", b);
      b = {good_start(3), make_msg(64'h1_0000_0000, 48'h10), make_end(0)};
      add_case("longest message overflows", b);
      b = {good_start(4, 130), make_msg(200, 48'h10), make_msg(1 << 30, 48'h10), make_end(0)};
      add_case("overflow before a later fault", b);
      b = {
        good_start(4, 130), make_cont(0, 48'h10, ChainBase), make_msg(1 << 30, 48'h10), make_end(0)
      };
      add_case("fault before a later overflow", b);
    endfunction

    // Keccak batches, each to be followed by a good batch in the same doorbell.
    // The model decides the outcome for the build, so a batch that runs with
    // the Keccak path is malformed with reason 11 without it.
    function void keccak_cases();
      line_t           b    [                                          $];
      line_t           d;
      longint unsigned edges[] = '{0, 1, 135, 136, 137, 271, 272, 4096};
      longint unsigned fill;
      case_lines.delete();
      case_sizes.delete();
      case_names.delete();

      // Hash field
      for (int hash = 0; hash < 4; hash++) begin
        b = {
          good_start(5, BigHeight, hash),
          make_msg(55, 48'h10),
          make_msg(200, 48'h1_0000_0011),
          make_msg(0, 48'h20),
          make_end(1)
        };
        add_case($sformatf("hash %0d", hash), b);
      end

      // Message rows at the edges of a block, one message a batch and all
      // of them in one batch
      foreach (edges[i]) begin
        b = {good_start(3, BigHeight, Keccak256Code), make_msg(edges[i], 48'h30), make_end(0)};
        add_case($sformatf("Keccak-256 message of %0d bytes", edges[i]), b);
      end
      b = {good_start(edges.size() + 2, BigHeight, Sha3Code)};
      foreach (edges[i]) b.push_back(make_msg(edges[i], 48'h40 + 48'(i)));
      b.push_back(make_end(0));
      add_case("SHA3-256 edge lengths together", b);
      b = {good_start(3, 1 << 22, Keccak256Code), make_msg(64'hffff_ffff, 48'h50), make_end(0)};
      add_case("message of 2^32 - 1 bytes", b);
      b = {good_start(3, 1 << 22, Sha3Code), make_msg(64'h1_0000_0000, 48'h50), make_end(0)};
      add_case("message of 2^32 bytes", b);
      b = {
        good_start(4, 1 << 22, Keccak256Code),
        make_msg(64'h3f_ffff, 48'h50),
        make_msg(64'h40_0000, 48'h50),
        make_end(0)
      };
      add_case("messages of 2^22 - 1 and 2^22 bytes", b);

      // Exact fill and one row short. The tail of a block count decides
      // the overflow for 271 bytes and its first part for 272.
      b = {good_start(3, 170, Keccak256Code), make_msg(0, 48'h60), make_end(0)};
      add_case("one block in 170 rows", b);
      b = {good_start(3, 169, Keccak256Code), make_msg(0, 48'h60), make_end(0)};
      add_case("one block in 169 rows", b);
      b = {good_start(2, 169, Sha3Code), make_end(0)};
      add_case("empty Keccak batch in 169 rows", b);
      b = {good_start(4, 510, Sha3Code), make_msg(135, 48'h60), make_msg(136, 48'h61), make_end(0)};
      add_case("exact fill of 510 rows", b);
      b = {good_start(4, 509, Sha3Code), make_msg(135, 48'h60), make_msg(136, 48'h61), make_end(0)};
      add_case("one row short of 510", b);
      b = {good_start(3, 340, Keccak256Code), make_msg(271, 48'h60), make_end(0)};
      add_case("271 bytes in 340 rows", b);
      b = {good_start(3, 339, Keccak256Code), make_msg(271, 48'h60), make_end(0)};
      add_case("271 bytes in 339 rows", b);
      b = {good_start(3, 340, Keccak256Code), make_msg(272, 48'h60), make_end(0)};
      add_case("272 bytes in 340 rows", b);
      b = {good_start(3, 339, Keccak256Code), make_msg(272, 48'h60), make_end(0)};
      add_case("272 bytes in 339 rows", b);
      fill = 24672 * KecRate;
      b = {good_start(3, 24672 * 170, Keccak256Code), make_msg(fill - 1, 48'h70), make_end(0)};
      add_case("exact fill of 4,194,240 rows", b);
      b = {good_start(3, 24672 * 170, Keccak256Code), make_msg(fill, 48'h70), make_end(0)};
      add_case("one block past 4,194,240 rows", b);
      b = {good_start(3, 1 << 22, Sha3Code), make_msg(fill, 48'h70), make_end(0)};
      add_case("one block past 2^22", b);
      b = {
        good_start(5, 1700, Keccak256Code),
        make_msg(1000, 48'h80),
        make_msg(100, 48'h81),
        make_msg(5000, 48'h82),
        make_end(0)
      };
      add_case("overflow at the third message", b);

      // Reason 10 against lower reasons of the batch-start
      b = {good_start(3, BigHeight, Ripemd160Code), make_msg(1, 48'h10), make_end(0)};
      d = b[0];
      d[12] = 1'b1;
      b[0] = d;
      add_case("reserved before hash not built", b);
      b = {
        make_start(0, 0, 0, 3, 63, 0, TraceBase, ResultBase, MultBase, 16'h21, Ripemd160Code),
        make_msg(1, 48'h10),
        make_end(0)
      };
      add_case("height before hash not built", b);
      b = {
        make_start(
            0, 0, 0, 1, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h22, Ripemd160Code
        ),
        make_end(0)
      };
      add_case("count before hash not built", b);
      b = {
        make_start(
            0, 3, 0, 2, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h23, Ripemd160Code
        ),
        make_end(0)
      };
      add_case("field before hash not built", b);
      b = {
        make_start(
            1, 0, 0, 2, 1000, 3968, TraceBase, ResultBase, MultBase, 16'h24, Ripemd160Code
        ),
        make_end(0)
      };
      add_case("stride before hash not built", b);

      // Reason 11, or a batch that runs, against the lower reasons
      b = {
        make_start(1, 0, 0, 2, 1000, 3968, TraceBase, ResultBase, MultBase, 16'h25, Keccak256Code),
        make_end(0)
      };
      add_case("stride before hash not built", b);
      b = {
        make_start(0, 2, 1, 2, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h26, Sha3Code),
        make_end(0)
      };
      add_case("field before hash not built", b);
      b = {
        make_start(1, 2, 0, 3, 1000, 8000, TraceBase, ResultBase, MultBase, 16'h27, Sha3Code),
        make_msg(3, 48'h10),
        make_end(0)
      };
      add_case("column-major Goldilocks SHA3-256", b);

      // Reason 12 and the reasons of a continuation below it
      b = {
        good_start(4, BigHeight, Keccak256Code),
        make_msg(5, 48'h10),
        make_cont(2, 48'h20, ChainBase),
        make_end(0)
      };
      add_case("continuation in a Keccak-256 batch", b);
      b = {good_start(3, BigHeight, Sha3Code), make_cont(1, 48'h20, ChainBase), make_end(0)};
      add_case("continuation in a SHA3-256 batch", b);
      d = make_cont(2, 48'h20, ChainBase);
      d[100] = 1'b1;
      b = {good_start(3, BigHeight, Keccak256Code), d, make_end(0)};
      add_case("reserved before Keccak continuation", b);
      b = {
        good_start(3, BigHeight, Keccak256Code), make_cont(2, 48'h20, ChainBase + 8), make_end(0)
      };
      add_case("alignment before Keccak continuation", b);
      b = {good_start(3, BigHeight, Sha3Code), make_cont(0, 48'h20, ChainBase), make_end(0)};
      add_case("block count before Keccak continuation", b);
      b = {
        good_start(3, BigHeight, Sha3Code), make_msg(1, 48'h10), make_cont(1, 48'h20, ChainBase)
      };
      add_case("count before Keccak continuation", b);
      b = {
        good_start(4, BigHeight, Keccak256Code),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, ResultBase),
        make_end(0)
      };
      add_case("chaining state before Keccak continuation", b);
      b = {good_start(3, 170, Keccak256Code), make_cont(64000, 48'h20, ChainBase), make_end(0)};
      add_case("Keccak continuation before overflow", b);
      b = {
        good_start(4, 170, Sha3Code),
        make_msg(136, 48'h10),
        make_cont(1, 48'h20, ChainBase),
        make_end(0)
      };
      add_case("overflow before a later Keccak continuation", b);

      // Hash bits are no reserved field of a batch-start inside a batch
      b = {
        good_start(4, BigHeight, Keccak256Code),
        make_msg(1, 48'h10),
        good_start(3, BigHeight, Sha3Code),
        make_end(0)
      };
      add_case("Keccak batch-start inside a batch", b);
    endfunction

    // RIPEMD-160 batches, each followed by a good batch. They run in a build
    // with the RIPEMD-160 path and are malformed with reason 11 without it.
    function void ripemd_cases();
      line_t           b    [$];
      longint unsigned edges[] = '{0, 55, 56, 63, 64, 119, 120, 4096};
      longint unsigned most;
      case_lines.delete();
      case_sizes.delete();
      case_names.delete();

      // Messages at the block edges, each alone in the smallest height that holds it
      foreach (edges[i]) begin
        longint unsigned rows = message_rows(edges[i], Ripemd160Code);
        int unsigned     height = rows < 64 ? 64 : int'(rows);
        b = {good_start(3, height, Ripemd160Code), make_msg(edges[i], 48'h30), make_end(0)};
        add_case($sformatf("RIPEMD-160 message of %0d bytes in %0d rows", edges[i], height), b);
      end

      // 41 rows a block: exact fills and one block over, found at the right entry
      b = {good_start(3, 82, Ripemd160Code), make_msg(56, 48'h40), make_end(0)};
      add_case("two blocks in 82 rows", b);
      b = {good_start(3, 81, Ripemd160Code), make_msg(56, 48'h40), make_end(0)};
      add_case("two blocks in 81 rows", b);
      b = {
        good_start(6, 123, Ripemd160Code),
        make_msg(0, 48'h41),
        make_cont(1, 48'h42, ChainBase),
        make_msg(55, 48'h43),
        make_msg(0, 48'h44),
        make_end(0)
      };
      add_case("fourth block past 123 rows", b);
      b = {
        good_start(5, 123, Ripemd160Code),
        make_msg(0, 48'h41),
        make_cont(1, 48'h42, ChainBase + 48'h20),
        make_msg(55, 48'h43),
        make_end(1)
      };
      add_case("exact fill of 123 rows with a continuation", b);

      // 102,300 blocks of 41 rows are the most below 2^22 rows
      most = 64 * 102_300 - 72;
      b = {good_start(3, 4_194_300, Ripemd160Code), make_msg(most + 63, 48'h50), make_end(0)};
      add_case("exact fill of 4,194,300 rows", b);
      b = {good_start(3, 4_194_300, Ripemd160Code), make_msg(most + 64, 48'h50), make_end(0)};
      add_case("one block past 4,194,300 rows", b);

      // Continuations are accepted, and their chaining state is checked as for SHA-256
      b = {
        good_start(6, BigHeight, Ripemd160Code),
        make_cont(3, 48'h60, ChainBase + 48'h40),
        make_msg(200, 48'h61),
        make_cont(1, 48'h62, ChainBase + 48'h60),
        make_msg(7, 48'h63),
        make_end(1)
      };
      add_case("continuations mixed with messages", b);
      b = {
        good_start(4, BigHeight, Ripemd160Code),
        make_msg(1, 48'h70),
        make_cont(1, 48'h71, ResultBase),
        make_end(0)
      };
      add_case("chaining state in the batch's own result slot", b);
      b = {
        good_start(3, BigHeight, Ripemd160Code), make_cont(1, 48'h72, ChainBase + 8), make_end(0)
      };
      add_case("unaligned chaining state", b);

      // Lower reasons win over reason 11
      b = {
        make_start(0, 0, 0, 3, 63, 0, TraceBase, ResultBase, MultBase, 16'h31, Ripemd160Code),
        make_msg(1, 48'h10),
        make_end(0)
      };
      add_case("height before hash not built", b);
      b = {
        make_start(0, 3, 0, 3, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h32, Ripemd160Code),
        make_msg(1, 48'h10),
        make_end(0)
      };
      add_case("field before hash not built", b);

      // A RIPEMD-160 batch-start where an entry belongs
      b = {
        good_start(4, BigHeight, Sha256Code),
        make_msg(3, 48'h80),
        good_start(3, BigHeight, Ripemd160Code),
        make_end(0)
      };
      add_case("RIPEMD-160 batch-start inside a batch", b);
    endfunction

    // logUp batches, each followed by a good batch. They run in a build with
    // the logUp path and are malformed with reason 13 at the batch-start
    // without it, while a challenge outside a logUp batch is malformed with
    // reason 16 in every build.
    function void logup_cases();
      line_t       b    [$];
      line_t       d;
      logic [31:0] top = ChalBound - 1;
      case_lines.delete();
      case_sizes.delete();
      case_names.delete();

      // Batches that run, their entries and result slots behind the challenge
      b = {
        logup_start(5),
        make_chal(32'd7, 32'd1, 32'd2, 32'd3),
        make_msg(55, 48'h10),
        make_cont(2, 48'h20, ChainBase),
        make_end(1)
      };
      add_case("logUp batch of two entries", b);
      b = {logup_start(3), good_chal(), make_end(0)};
      add_case("logUp batch without entries", b);
      b = {logup_start(4, 65), good_chal(), make_msg(55, 48'h10), make_end(0)};
      add_case("logUp batch filling 65 rows", b);
      b = {
        logup_start(5, 130), good_chal(), make_msg(64, 48'h10), make_msg(0, 48'h11), make_end(0)
      };
      add_case("logUp overflow at the second entry", b);

      // Reason 16 at offset 1 of a logUp batch, against the other reasons there
      b = {logup_start(2), make_end(0)};
      add_case("logUp batch of count 2", b);
      b = {logup_start(4), make_msg(1, 48'h10), good_chal(), make_end(0)};
      add_case("message at the challenge's place", b);
      b = {logup_start(3, 64), make_msg(0, 48'h10), make_end(0)};
      add_case("message at the challenge's place that overflows", b);
      d = make_msg(1, 48'h10);
      d[40] = 1'b1;
      b = {logup_start(4), d, good_chal(), make_end(0)};
      add_case("reserved before challenge place", b);
      b = {logup_start(4), make_end(0), good_chal(), make_end(0)};
      add_case("count before challenge place", b);
      b = {logup_start(3), line_t'(32'h6), make_end(0)};
      add_case("type 6 at the challenge's place", b);
      b = {logup_start(4), make_cont(1, 48'h20, ResultBase), make_msg(1, 48'h10), make_end(0)};
      add_case("chaining state before challenge place", b);
      b = {logup_start(4), good_start(3), make_msg(1, 48'h10), make_end(0)};
      add_case("batch-start at the challenge's place", b);

      // Reason 16 for a challenge anywhere else
      b = {logup_start(5), good_chal(), make_msg(1, 48'h10), good_chal(), make_end(0)};
      add_case("second challenge", b);
      b = {logup_start(5), good_chal(), make_msg(1, 48'h10), make_chal(ChalBound, 0, 0, 0),
           make_end(0)};
      add_case("second challenge out of range", b);
      b = {good_start(4), good_chal(), make_msg(1, 48'h10), make_end(0)};
      add_case("challenge in a batch without the logUp bit", b);
      b = {good_start(4), make_msg(1, 48'h10), good_chal(), make_end(0)};
      add_case("challenge as a later entry", b);
      d = good_chal();
      d[200] = 1'b1;
      b = {good_start(4), make_msg(1, 48'h10), d, make_end(0)};
      add_case("challenge reserved before place", b);
      d = good_chal();
      d[4] = 1'b1;
      b = {good_start(3), d, make_end(0)};
      add_case("challenge w0 bit 4 before place", b);
      b = {good_start(3), make_msg(1, 48'h10), good_chal()};
      add_case("challenge where the batch-end should be", b);
      b = {logup_start(3), good_chal(), good_chal()};
      add_case("second challenge where the batch-end should be", b);
      b = {good_chal()};
      add_case("challenge at the head", b);
      b = {good_start(4), make_msg(1, 48'h10), line_t'(32'h6), make_end(0)};
      add_case("type 6", b);

      // The lowest and highest reserved bit of every word of a challenge
      // in its place
      for (int w = 0; w < 8; w++) begin
        line_t mask = reserved_mask(5);
        for (int end_bit = 0; end_bit < 2; end_bit++) begin
          int found = -1;
          for (int i = 0; i < 32; i++) begin
            int bit_index = 32 * w + (end_bit != 0 ? 31 - i : i);
            if (found < 0 && mask[bit_index]) found = bit_index;
          end
          if (found >= 0) begin
            b = {logup_start(4), good_chal(), make_msg(1, 48'h10), make_end(0)};
            b[1][found] = 1'b1;
            add_case($sformatf("challenge reserved bit %0d", found), b);
          end
        end
      end

      // Reason 17 for each coefficient, against p - 1 accepted
      for (int k = 0; k < 4; k++) begin
        logic [31:0] alpha[4] = '{32'd9, 32'd8, 32'd7, 32'd6};
        alpha[k] = top;
        b = {logup_start(3), make_chal(alpha[0], alpha[1], alpha[2], alpha[3]), make_end(0)};
        add_case($sformatf("alpha%0d = p - 1", k), b);
        alpha[k] = ChalBound;
        b = {logup_start(3), make_chal(alpha[0], alpha[1], alpha[2], alpha[3]), make_end(0)};
        add_case($sformatf("alpha%0d = p", k), b);
        alpha[k] = 32'hffff_ffff;
        b = {logup_start(3), make_chal(alpha[0], alpha[1], alpha[2], alpha[3]), make_end(0)};
        add_case($sformatf("alpha%0d = 2^32 - 1", k), b);
      end
      b = {logup_start(3), make_chal(top, top, top, top), make_end(0)};
      add_case("every coefficient p - 1", b);
      d = make_chal(ChalBound, 1, 1, 1);
      d[250] = 1'b1;
      b = {logup_start(3), d, make_end(0)};
      add_case("reserved before challenge range", b);

      // Reason 18: alpha in the base field
      b = {logup_start(3), make_chal(32'd5, 0, 0, 0), make_end(0)};
      add_case("alpha in the base field", b);
      b = {logup_start(3), make_chal(0, 0, 0, 0), make_end(0)};
      add_case("alpha zero", b);
      b = {logup_start(3), make_chal(ChalBound, 0, 0, 0), make_end(0)};
      add_case("challenge range before base field", b);
      b = {logup_start(3), make_chal(0, 0, 0, 1), make_end(0)};
      add_case("alpha = x^3", b);
      b = {logup_start(3), make_chal(0, 1, 0, 0), make_end(0)};
      add_case("alpha = x", b);

      // Reasons 13 to 15 at the batch-start, against the lower reasons
      d = logup_start(3);
      d[11] = 1'b1;
      b = {d, good_chal(), make_end(0)};
      add_case("reserved before logUp", b);
      b = {
        make_start(0, 0, 0, 3, 63, 0, TraceBase, ResultBase, MultBase, 16'h40, Sha256Code, 1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("height before logUp", b);
      b = {
        make_start(0, 0, 0, 1, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h41, Sha256Code,
                   1'b1),
        make_end(0)
      };
      add_case("count before logUp", b);
      b = {
        make_start(0, 3, 0, 3, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h42, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("field 3 before logUp", b);
      b = {
        make_start(0, 2, 1, 3, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h43, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("Goldilocks Montgomery before logUp field", b);
      b = {
        make_start(0, 1, 1, 3, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h44, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("KoalaBear logUp", b);
      b = {
        make_start(0, 2, 0, 3, BigHeight, 0, TraceBase, ResultBase, MultBase, 16'h45, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("Goldilocks logUp", b);
      b = {
        make_start(1, 0, 0, 3, 1024, 4096, TraceBase, ResultBase, MultBase, 16'h46, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("column-major logUp", b);
      b = {
        make_start(1, 0, 0, 3, 1024, 4032, TraceBase, ResultBase, MultBase, 16'h47, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("stride before logUp layout", b);
      b = {
        make_start(1, 1, 0, 3, 1024, 4096, TraceBase, ResultBase, MultBase, 16'h48, Sha256Code,
                   1'b1),
        good_chal(),
        make_end(0)
      };
      add_case("logUp field before layout", b);
      b = {logup_start(3, BigHeight, Keccak256Code), good_chal(), make_end(0)};
      add_case("Keccak-256 logUp", b);
      b = {logup_start(4, BigHeight, Ripemd160Code), good_chal(), make_msg(3, 48'h10),
           make_end(0)};
      add_case("RIPEMD-160 logUp", b);
      d = logup_start(3);
      b = {good_start(4), make_msg(1, 48'h10), d, make_end(0)};
      add_case("logUp batch-start inside a batch", b);

      // Reason 8 over the logUp result region, one slot shorter
      b = {
        logup_start(5),
        good_chal(),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, ResultBase + 32),
        make_end(0)
      };
      add_case("chaining state at the last logUp slot", b);
      b = {
        logup_start(5),
        good_chal(),
        make_msg(1, 48'h10),
        make_cont(1, 48'h20, ResultBase + 64),
        make_end(0)
      };
      add_case("chaining state just past the logUp region", b);
    endfunction

    // A fault of a logUp batch's own kind
    function void random_logup_fault(ref line_t b[$]);
      int unsigned n = b.size();
      case ($urandom_range(6))
        0: b[1] = make_msg(5, 48'h5);
        1: b[1][32*$urandom_range(4, 1)+:32] = ChalBound + 32'($urandom_range(3));
        2: b[1][159:64] = '0;
        3: b[0][6:5] = 2'($urandom_range(2, 1));
        4: begin
          b[0][4] = 1'b1;
          b[0][95:64] = 32'h0100_0000;
        end
        5: b[0][10] = 1'b0;
        default: if (n > 3) b[$urandom_range(n - 2, 2)] = good_chal();
      endcase
    endfunction

    function void random_fault(ref line_t b[$]);
      int unsigned n = b.size();
      int unsigned k = n > 2 ? $urandom_range(n - 2, 1) : 1;
      line_t       d;
      case ($urandom_range(
          hash_mix ? 15 : 13
      ))
        0:  b[0][12] = 1'b1;
        1:  b[0][129] = 1'b1;
        2:  b[0][63:32] = 32'd40;
        3:  b[0][31:16] = 16'(n - 1);
        4:  b[0][31:16] = 16'(n + 1);
        5:  b[0][6:5] = 2'd3;
        6:  b[n-1] = make_msg(5, 48'h5);
        7: begin
          int unsigned j = $urandom_range(n - 1);
          b[j] = spoil_reserved(b[j]);
        end
        8:  if (n > 2) b[k][2:0] = 3'd6;
        9:  if (n > 2) b[k] = make_end(0);
        10: if (n > 2) b[k] = make_cont(1, 48'h1, ResultBase + 48'(32 * $urandom_range(n - 3)));
        11: if (n > 2) b[k] = make_msg(64'h1_0000_0001, 48'h1);
        12: b[0][63:32] = 32'd65 * 32'($urandom_range(3));
        14: b[0][9:8] = 2'd3;
        15: if (n > 2) b[k] = make_cont($urandom_range(8, 1), 48'h1, ChainBase);
        default: begin
          d = b[0];
          d[4] = 1'b1;
          d[95:64] = 32'd64;
          b[0] = d;
        end
      endcase
    endfunction

    // Whole batches up to room descriptors, each with a fault one time in three
    function void post_random(int unsigned room);
      while (room >= 2) begin
        int unsigned entries = $urandom_range(room - 2 < 6 ? room - 2 : 6);
        line_t       b                                                              [$];
        int          hash = hash_mix ? $urandom_range(2) : Sha256Code;
        int unsigned rows;
        int unsigned height;
        bit          logup;
        if (ripemd_mix && $urandom_range(1) == 0) hash = Ripemd160Code;
        rows = 32'(block_rows(hash));
        height = $urandom_range(3) == 0 ? rows * $urandom_range(12, 1) : BigHeight;
        logup = logup_mix && hash == Sha256Code && room >= 3 && $urandom_range(2) != 0;
        if (logup) begin
          if (entries > room - 3) entries = room - 3;
          b.push_back(logup_start(entries + 3, height));
          b.push_back(good_chal());
        end else begin
          b.push_back(good_start(entries + 2, height, hash));
        end
        repeat (entries) b.push_back(is_keccak(hash) ? random_keccak_entry() : random_entry());
        b.push_back(make_end($urandom_range(1) != 0));
        if ($urandom_range(2) == 0) begin
          if (logup && $urandom_range(1) == 0) begin
            random_logup_fault(b);
          end else if (logup_mix && !logup && b.size() > 2 && $urandom_range(3) == 0) begin
            b[$urandom_range(b.size() - 2, 1)] = good_chal();
          end else begin
            random_fault(b);
          end
        end
        foreach (b[i]) post(b[i]);
        room -= b.size();
        if ($urandom_range(2) == 0) break;
      end
    endfunction
  endclass

endpackage
