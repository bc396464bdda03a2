#include "harness.h"

#include <openssl/evp.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sstream>

namespace gw {

TestInfo g_test;

std::string hash_name(int hash) {
  switch (hash) {
    case kHashSha256: return "SHA-256";
    case kHashKeccak256: return "Keccak-256";
    case kHashSha3_256: return "SHA3-256";
    case kHashRipemd160: return "RIPEMD-160";
    default: return "hash " + std::to_string(hash);
  }
}

std::string hex(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

void fail(const std::string& what, const std::string& stimulus, const std::string& expected,
          const std::string& seen) {
  std::printf("FAIL %s seed=%llu cycle=%llu: %s\n", g_test.name.c_str(), static_cast<unsigned long long>(g_test.seed),
              static_cast<unsigned long long>(g_test.cycle), what.c_str());
  if (!stimulus.empty()) {
    std::printf("  stimulus:\n%s%s", stimulus.c_str(), stimulus.back() == '\n' ? "" : "\n");
  }
  if (!expected.empty()) std::printf("  expected: %s\n", expected.c_str());
  if (!seen.empty()) std::printf("  seen:     %s\n", seen.c_str());
  std::fflush(stdout);
  std::exit(1);
}

namespace {

std::string record_text(const uint32_t* w) {
  std::string out;
  char buf[160];
  for (int i = 0; i < 8; i++) {
    std::snprintf(buf, sizeof buf, "%s%08x", i ? " " : "", w[i]);
    out += buf;
  }
  std::snprintf(buf, sizeof buf,
                " [status %u instance %u tag %04x start %u rows %u entries %u offset %u reason %u response %u]",
                w[0] & 0xff, (w[0] >> 8) & 7, w[0] >> 16, w[1] & 0xffff, w[2] & 0x7fffff, w[3], w[4] & 0xffff,
                (w[4] >> 16) & 0xff, (w[4] >> 24) & 3);
  out += buf;
  return out;
}

std::string hex_bytes(const uint8_t* b, size_t n) {
  std::string out;
  char buf[4];
  for (size_t i = 0; i < n; i++) {
    std::snprintf(buf, sizeof buf, "%02x", b[i]);
    out += buf;
  }
  return out;
}

// Every result slot of a Keccak-256 or SHA3-256 batch against OpenSSL's
// digest of the message bytes in memory. Returns an empty string when all
// agree.
std::string check_keccak_slots(const Batch& batch, const Memory& memory) {
  const char* name = batch.config.hash == kHashSha3_256 ? "SHA3-256" : "KECCAK-256";
  EVP_MD* md = EVP_MD_fetch(nullptr, name, nullptr);
  if (!md) return std::string("OpenSSL has no ") + name + " digest";
  std::string error;
  for (size_t m = 0; m < batch.entries.size() && error.empty(); m++) {
    const Entry& e = batch.entries[m];
    std::vector<uint8_t> message(e.length);
    memory.read(e.addr, message.data(), message.size());
    uint8_t digest[32], slot[32];
    unsigned length = 0;
    if (!EVP_Digest(message.data(), message.size(), digest, &length, md, nullptr) || length != 32) {
      error = std::string("OpenSSL ") + name + " failed on entry " + std::to_string(m);
      break;
    }
    memory.read(batch.config.result_base + 32 * m, slot, 32);
    if (std::memcmp(slot, digest, 32) != 0) {
      error = "result slot " + std::to_string(m) + " (" + std::to_string(e.length) + " bytes): written " +
              hex_bytes(slot, 32) + " OpenSSL " + hex_bytes(digest, 32);
    }
  }
  EVP_MD_free(md);
  return error;
}

void check_burst(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst, unsigned cache,
                 unsigned max_beats) {
  std::string error;
  if (size != 5) error = "size is not 32 bytes";
  if (burst != 1) error = "burst is not INCR";
  if (cache != 3) error = "cache is not 4'b0011";
  if (len + 1 > max_beats) error = "more than " + std::to_string(max_beats) + " beats";
  if (addr % 32) error = "address not 32-byte aligned";
  if (addr % 4096 + 32ull * (len + 1) > 4096) error = "burst crosses a 4 KiB boundary";
  if (!error.empty()) {
    fail(std::string(channel) + " " + error, "",
         "", std::string("addr ") + hex(addr) + " len " + std::to_string(len) + " size " + std::to_string(size) +
                 " burst " + std::to_string(burst) + " cache " + std::to_string(cache));
  }
}

AddrBeat addr_beat(const Port& p, bool read) {
  AddrBeat a;
  a.addr = read ? *p.araddr : *p.awaddr;
  a.len = read ? *p.arlen : *p.awlen;
  a.size = read ? *p.arsize : *p.awsize;
  a.burst = read ? *p.arburst : *p.awburst;
  a.cache = read ? *p.arcache : *p.awcache;
  a.prot = read ? *p.arprot : *p.awprot;
  return a;
}

DataBeat data_beat(const Port& p) {
  DataBeat d;
  for (int k = 0; k < 8; k++) d.data[k] = (*p.wdata)[k];
  d.strb = *p.wstrb;
  d.last = *p.wlast;
  return d;
}

// A beat left waiting at one edge must be on the pins unchanged at the next.
// Both edges are sampled after the inputs of the cycle are applied, so a
// registered and a combinational output are judged alike.
template <typename Beat>
void check_held(const char* channel, bool valid, const Beat& held, const Beat& now, uint64_t since,
                const std::string& stimulus) {
  if (valid && now == held) return;
  const std::string what = std::string(channel) +
                           (valid ? " payload changed while VALID high and READY low"
                                  : "VALID dropped before its handshake");
  fail(what, stimulus, "beat presented since cycle " + std::to_string(since) + ": " + held.text(),
       valid ? now.text() : std::string("VALID low"));
}

}  // namespace

std::string AddrBeat::text() const {
  char buf[128];
  std::snprintf(buf, sizeof buf, "addr 0x%llx len %u size %u burst %u cache %u prot %u",
                static_cast<unsigned long long>(addr), len, size, burst, cache, prot);
  return buf;
}

bool DataBeat::operator==(const DataBeat& o) const {
  return strb == o.strb && last == o.last && std::memcmp(data, o.data, sizeof data) == 0;
}

std::string DataBeat::text() const {
  std::string out = "data";
  char buf[16];
  for (int k = 7; k >= 0; k--) {
    std::snprintf(buf, sizeof buf, " %08x", data[k]);
    out += buf;
  }
  std::snprintf(buf, sizeof buf, "%08x", strb);
  return out + " strb " + buf + " last " + (last ? "1" : "0");
}

// Byte tracking

int64_t ByteSet::set(uint64_t beat_addr, uint32_t strb) {
  auto& page = pages_[beat_addr / 4096];
  const uint64_t offset = beat_addr % 4096;
  uint64_t& word = page[offset / 64];
  const uint64_t mask = uint64_t{strb} << (offset % 64);
  const uint64_t again = word & mask;
  word |= mask;
  if (!again) return -1;
  return static_cast<int64_t>(beat_addr - offset % 64 + __builtin_ctzll(again));
}

bool ByteSet::test(uint64_t addr) const {
  auto it = pages_.find(addr / 4096);
  if (it == pages_.end()) return false;
  return (it->second[addr % 4096 / 64] >> (addr % 64)) & 1;
}

bool ByteSet::full_line(uint64_t addr) const {
  auto it = pages_.find(addr / 4096);
  return it != pages_.end() && it->second[addr % 4096 / 64] == ~uint64_t{0};
}

// AXI4 read slave

void ReadSlave::reset() {
  bursts_.clear();
  r_valid_ = false;
  ar_wait_ = false;
  ready_ = false;
}

void ReadSlave::drive(uint64_t cycle) {
  if (!*port_.rst_n) {
    *port_.arready = 0;
    *port_.rvalid = 0;
    return;
  }
  ready_ = (timing_.fixed || chance(timing_.ready)) && !(hold_ar && hold_ar());
  if (!r_valid_ && !bursts_.empty()) {
    Burst& b = bursts_.front();
    const uint64_t addr = b.addr + 32ull * b.beats;
    if (b.due <= cycle && !(hold_r && hold_r(b, addr)) && (timing_.fixed || !chance(timing_.gap))) {
      uint8_t bytes[32];
      memory_.read(addr, bytes, 32);
      for (int k = 0; k < 8; k++) {
        (*port_.rdata)[k] = bytes[4 * k] | bytes[4 * k + 1] << 8 | bytes[4 * k + 2] << 16 |
                            static_cast<uint32_t>(bytes[4 * k + 3]) << 24;
      }
      r_resp_ = memory_.take_read_fault(addr);
      *port_.rresp = r_resp_;
      *port_.rlast = b.beats == b.len;
      r_addr_ = addr;
      r_valid_ = true;
    }
  }
  *port_.arready = ready_;
  *port_.rvalid = r_valid_;
}

void ReadSlave::sample(uint64_t cycle) {
  if (!*port_.rst_n) return;
  const bool arvalid = *port_.arvalid;
  const AddrBeat ar = addr_beat(port_, true);
  if (ar_wait_) check_held("AR", arvalid, ar_held_, ar, ar_since_, host ? host->running() : "");
  if (arvalid && ready_) {
    check_burst("AR", *port_.araddr, *port_.arlen, *port_.arsize, *port_.arburst, *port_.arcache, 8);
    if (*port_.arprot != 0) fail("ARPROT is not 3'b000");
    Burst b;
    b.addr = *port_.araddr;
    b.len = *port_.arlen;
    b.accepted = cycle;
    b.due = cycle + (latency        ? latency(b)
                     : timing_.fixed ? timing_.latency
                                     : std::uniform_int_distribution<unsigned>(timing_.min_latency,
                                                                               timing_.max_latency)(rng_));
    bursts_.push_back(b);
    if (bursts_.size() > 8) fail("more than 8 reads outstanding");
    if (watch_ar) watch_ar(b, cycle);
    max_outstanding = std::max(max_outstanding, bursts_.size());
  }
  if (arvalid && !ready_ && !ar_wait_) {
    ar_held_ = ar;
    ar_since_ = cycle;
  }
  ar_wait_ = arvalid && !ready_;

  if (r_valid_ && *port_.rready) {
    Burst& b = bursts_.front();
    if (watch_r) watch_r(b, r_addr_, r_resp_, cycle);
    b.beats++;
    beats++;
    if (b.beats == b.len + 1u) bursts_.pop_front();
    r_valid_ = false;
  }
}

// AXI4 write slave

void WriteSlave::reset() {
  bursts_.clear();
  beats = 0;
  announced = 0;
  b_valid_ = false;
  aw_wait_ = false;
  w_wait_ = false;
  aw_ready_ = false;
  w_ready_ = false;
}

void WriteSlave::drive(uint64_t cycle) {
  if (!*port_.rst_n) {
    *port_.awready = 0;
    *port_.wready = 0;
    *port_.bvalid = 0;
    return;
  }
  aw_ready_ = (timing_.fixed || chance(timing_.w_ready)) && !(hold_aw && hold_aw());
  w_ready_ = (timing_.fixed || chance(timing_.w_ready)) && !(hold_w && hold_w()) &&
             !(cycle >= w_hold_from_ && cycle < w_hold_end_);
  if (!b_valid_ && !bursts_.empty()) {
    const Burst& b = bursts_.front();
    if (b.beats == b.len + 1u && b.due <= cycle && cycle > b.last_beat && !(hold_b && hold_b()) &&
        !(hold_b_of && hold_b_of(b)) &&
        (timing_.fixed || !chance(timing_.gap))) {
      b_valid_ = true;
    }
  }
  *port_.awready = aw_ready_;
  *port_.wready = w_ready_;
  *port_.bvalid = b_valid_;
  *port_.bresp = b_valid_ ? bursts_.front().resp : 0;
}

void WriteSlave::sample(uint64_t cycle) {
  if (!*port_.rst_n) return;

  // AW
  const bool awvalid = *port_.awvalid;
  const AddrBeat aw = addr_beat(port_, false);
  if (aw_wait_) check_held("AW", awvalid, aw_held_, aw, aw_since_, host_.running());
  if (awvalid && aw_ready_) {
    check_burst("AW", *port_.awaddr, *port_.awlen, *port_.awsize, *port_.awburst, *port_.awcache, 16);
    Burst b;
    b.addr = *port_.awaddr;
    b.len = *port_.awlen;
    b.accepted = cycle;
    b.due = cycle + (timing_.fixed ? timing_.latency
                                   : std::uniform_int_distribution<unsigned>(timing_.b_min_latency,
                                                                             timing_.b_max_latency)(rng_));
    b.resp = bresp ? bresp(b) : 0;
    bursts_.push_back(b);
    announced += b.len + 1;
    max_outstanding = std::max(max_outstanding, bursts_.size());
    if (bursts_.size() > 32) fail("more than 32 writes outstanding");
    if (watch_aw) watch_aw(bursts_.back(), cycle);
    host_.on_burst(bursts_.back(), cycle);
  }
  if (awvalid && !aw_ready_ && !aw_wait_) {
    aw_held_ = aw;
    aw_since_ = cycle;
  }
  aw_wait_ = awvalid && !aw_ready_;

  // W
  const bool wvalid = *port_.wvalid;
  if (w_wait_) check_held("W", wvalid, w_held_, data_beat(port_), w_since_, host_.running());
  if (wvalid && w_ready_) {
    Burst* target = nullptr;
    for (Burst& b : bursts_) {
      if (b.beats < b.len + 1u) {
        target = &b;
        break;
      }
    }
    if (!target) fail("W beat with no accepted AW waiting for data");
    const bool last = *port_.wlast;
    if (last != (target->beats == target->len)) {
      fail("WLAST does not mark beat awlen", "", "WLAST " + std::to_string(target->beats == target->len),
           "WLAST " + std::to_string(last) + " on beat " + std::to_string(target->beats) + " of burst at " +
               hex(target->addr) + " len " + std::to_string(target->len));
    }
    uint32_t data[8];
    for (int k = 0; k < 8; k++) data[k] = (*port_.wdata)[k];
    if (watch_w) watch_w(target->addr + 32ull * target->beats, data, *port_.wstrb, cycle);
    host_.on_write(target->addr + 32ull * target->beats, data, *port_.wstrb, cycle);
    target->beats++;
    if (target->beats == target->len + 1u) target->last_beat = cycle;
    beats++;
  }
  if (wvalid && !w_ready_ && !w_wait_) {
    w_held_ = data_beat(port_);
    w_since_ = cycle;
  }
  w_wait_ = wvalid && !w_ready_;

  // B
  if (b_valid_ && *port_.bready) {
    const Burst b = bursts_.front();
    bursts_.pop_front();
    b_valid_ = false;
    if (watch_b) watch_b(b, cycle);
    host_.on_b(b, cycle);
  }
}

// AXI4-Lite master

void AxilMaster::reset() {
  active_ = false;
  aw_pending_ = w_pending_ = ar_pending_ = false;
  b_wait_ = r_wait_ = false;
}

void AxilMaster::start(const Access& access, uint64_t cycle) {
  access_ = access;
  result_ = Result();
  active_ = true;
  aw_pending_ = w_pending_ = access.write;
  ar_pending_ = access.read;
  b_done_ = r_done_ = false;
  started_ = cycle;
}

void AxilMaster::drive() {
  *port_.axil_awvalid = aw_pending_;
  *port_.axil_awaddr = static_cast<SData>(access_.waddr);
  *port_.axil_awprot = 0;
  *port_.axil_wvalid = w_pending_;
  *port_.axil_wdata = access_.wdata;
  *port_.axil_wstrb = access_.wstrb;
  *port_.axil_arvalid = ar_pending_;
  *port_.axil_araddr = static_cast<SData>(access_.raddr);
  *port_.axil_arprot = 0;
  b_ready_ = ready >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng_) < ready;
  r_ready_ = ready >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng_) < ready;
  *port_.axil_bready = b_ready_;
  *port_.axil_rready = r_ready_;
}

void AxilMaster::sample(uint64_t cycle) {
  if (!*port_.rst_n) return;
  const bool bvalid = *port_.axil_bvalid, rvalid = *port_.axil_rvalid;
  if (b_wait_ && (!bvalid || *port_.axil_bresp != b_resp_seen_)) {
    fail(bvalid ? "s_axil B payload changed while BVALID high and BREADY low" : "s_axil BVALID dropped before its handshake",
         "write " + hex(access_.waddr), "bresp " + std::to_string(b_resp_seen_),
         bvalid ? "bresp " + std::to_string(*port_.axil_bresp) : "BVALID low");
  }
  if (r_wait_ && (!rvalid || *port_.axil_rdata != r_data_seen_ || *port_.axil_rresp != r_resp_seen_)) {
    fail(rvalid ? "s_axil R payload changed while RVALID high and RREADY low" : "s_axil RVALID dropped before its handshake",
         "read " + hex(access_.raddr), "rdata " + hex(r_data_seen_) + " rresp " + std::to_string(r_resp_seen_),
         rvalid ? "rdata " + hex(*port_.axil_rdata) + " rresp " + std::to_string(*port_.axil_rresp) : "RVALID low");
  }
  const bool write_accepted = access_.write && !aw_pending_ && !w_pending_;
  const bool read_accepted = access_.read && !ar_pending_;
  if (bvalid && (!active_ || !write_accepted || b_done_)) fail("s_axil BVALID without an accepted write");
  if (rvalid && (!active_ || !read_accepted || r_done_)) fail("s_axil RVALID without an accepted read");
  if (!active_) return;

  if (aw_pending_ && *port_.axil_awready) {
    aw_pending_ = false;
    result_.aw_cycle = cycle;
  }
  if (w_pending_ && *port_.axil_wready) {
    w_pending_ = false;
    result_.w_cycle = cycle;
  }
  if (access_.write && !aw_pending_ && !w_pending_ && !result_.write_cycle) result_.write_cycle = cycle;
  if (bvalid && b_ready_) {
    b_done_ = true;
    result_.bresp = *port_.axil_bresp;
    result_.b_cycle = cycle;
  }
  b_wait_ = bvalid && !b_ready_;
  b_resp_seen_ = *port_.axil_bresp;

  if (ar_pending_ && *port_.axil_arready) {
    ar_pending_ = false;
    result_.ar_cycle = cycle;
  }
  if (rvalid && r_ready_) {
    r_done_ = true;
    result_.rresp = *port_.axil_rresp;
    result_.rdata = *port_.axil_rdata;
    result_.r_cycle = cycle;
    result_.irq_at_r = *port_.irq;
  }
  r_wait_ = rvalid && !r_ready_;
  r_data_seen_ = *port_.axil_rdata;
  r_resp_seen_ = *port_.axil_rresp;

  if ((!access_.write || b_done_) && (!access_.read || r_done_)) active_ = false;
  if (active_ && cycle - started_ > 2000) {
    fail("register access not completed in 2000 cycles", "",
         "", (access_.write ? "write " + hex(access_.waddr) : std::string()) +
                 (access_.read ? " read " + hex(access_.raddr) : std::string()));
  }
}

// Host

Host::Host(Harness& harness, int id) : model(harness.memory), h_(harness), id_(id) {
  model.instance_id = static_cast<uint8_t>(id);
  model.keccak_build = kKeccakBuild;
  model.ripemd_build = kRipemdBuild;
  model.logup_build = kLogupBuild;
}

void Host::configure(uint64_t dring_base, unsigned dring_log2, uint64_t cring_base, unsigned cring_log2) {
  rings = Rings();
  rings.dring_base = dring_base;
  rings.dring_log2 = dring_log2;
  rings.cring_base = cring_base;
  rings.cring_log2 = cring_log2;
  model_rings = rings;
  records_acked_ = consumed_ = 0;
  h_.write_reg(id_, kRegDringBaseLo, static_cast<uint32_t>(dring_base));
  h_.write_reg(id_, kRegDringBaseHi, static_cast<uint32_t>(dring_base >> 32));
  h_.write_reg(id_, kRegDringSize, dring_log2);
  h_.write_reg(id_, kRegCringBaseLo, static_cast<uint32_t>(cring_base));
  h_.write_reg(id_, kRegCringBaseHi, static_cast<uint32_t>(cring_base >> 32));
  h_.write_reg(id_, kRegCringSize, cring_log2);
  h_.write_reg(id_, kRegIrqEnable, 7);
}

void Host::enable(bool on) { h_.write_reg(id_, kRegCtrl, on ? uint32_t{kCtrlEnable} : 0u); }

void Host::post(const std::vector<Desc>& descs, const Injection& injection) {
  // Wait for room in the descriptor ring
  while (rings.pending() + descs.size() > rings.dring_size()) {
    h_.run(poll_interval);
    service();
    rings.dring_head = h_.read_reg(id_, kRegDringHead);
  }
  gw::post(h_.memory, rings, descs);
  model_rings.dring_tail = rings.dring_tail;
  Batch batch;
  while (model.next(model_rings, &batch, injection)) {
    Expected x;
    x.stimulus = batch.stimulus();
    x.injection = injection;
    x.batch = std::move(batch);
    pair_passes(x);
    expected.push_back(std::move(x));
  }
  prune_traces();
}

// Lists a good BabyBear trace pass, or finds the trace pass of a logUp pass
void Host::pair_passes(Expected& x) {
  const Batch& b = x.batch;
  if (b.status != kStatusOk) return;
  if (!b.config.logup) {
    if (keep_traces == 0 || b.config.field != kBabyBear) return;
    x.listed = std::make_shared<const Batch>(b);
    trace_passes.push_back(x.listed);
    return;
  }
  for (auto it = trace_passes.rbegin(); it != trace_passes.rend() && !x.trace_pass; ++it) {
    const Batch& t = **it;
    bool same = t.config.hash == b.config.hash && t.config.height == b.config.height &&
                t.entries.size() == b.entries.size();
    for (size_t m = 0; same && m < b.entries.size(); m++) {
      const Entry &e = t.entries[m], &f = b.entries[m];
      same = e.cont == f.cont && e.addr == f.addr && e.length == f.length && e.blocks == f.blocks &&
             e.chain_addr == f.chain_addr;
    }
    if (same) x.trace_pass = *it;
  }
}

void Host::release_trace(const Batch& batch) {
  const TraceGeometry g = batch.config.geometry();
  h_.memory.release(g.base, g.layout == kRowMajor ? uint64_t{kCells} * g.cb() * g.height : uint64_t{kCells} * g.stride);
}

void Host::prune_traces() {
  while (trace_passes.size() > keep_traces && trace_passes.front().use_count() == 1) {
    release_trace(*trace_passes.front());
    trace_passes.pop_front();
  }
}

void Host::doorbell() {
  const AxilMaster::Access a{true, false, kRegDringTail, rings.dring_tail, 0xf, 0};
  doorbell_cycle = h_.access(id_, a).write_cycle;
}

void Host::restart() {
  h_.write_reg(id_, kRegCtrl, kCtrlEnable | kCtrlRestart);
  model_rings.halted = false;
  Batch batch;
  while (model.next(model_rings, &batch)) {
    Expected x;
    x.stimulus = batch.stimulus();
    x.batch = std::move(batch);
    pair_passes(x);
    expected.push_back(std::move(x));
  }
}

void Host::on_reset() {
  model.table = {};
  expected.clear();
  done.clear();
  written_.clear();
  irq_due_.clear();
  records_acked_ = consumed_ = 0;
  rings = Rings();
  model_rings = Rings();
}

void Host::on_burst(const Burst& burst, uint64_t) {
  if (expected.empty()) fail("AW with no batch running", "", "", "AW at " + hex(burst.addr));
  Expected& x = expected.front();
  if (burst.addr == x.batch.record_addr && h_.writer(id_).outstanding() != 1) {
    fail("completion record issued before every B of the batch returned", x.stimulus, "no write outstanding",
         std::to_string(h_.writer(id_).outstanding() - 1) + " writes outstanding");
  }
}

void Host::on_write(uint64_t addr, const uint32_t* data, uint32_t strb, uint64_t cycle) {
  uint8_t bytes[32];
  for (int k = 0; k < 32; k++) bytes[k] = static_cast<uint8_t>(data[k / 4] >> (8 * (k % 4)));
  if (strb == 0) return;
  last_write_addr = addr;
  last_write_cycle = cycle;
  if (expected.empty()) fail("write with no batch running", "", "", "W beat at " + hex(addr) + " strobe " + hex(strb));
  Expected& x = expected.front();
  const std::vector<Region> regions = x.batch.regions();

  // Every run of enabled bytes must fall in one region of the running batch
  for (int k = 0; k < 32;) {
    if (!((strb >> k) & 1)) {
      k++;
      continue;
    }
    int end = k;
    while (end < 32 && ((strb >> end) & 1)) end++;
    bool inside = false;
    for (const Region& r : regions) inside = inside || r.contains(addr + k, end - k);
    for (const Region& r : foreign) {
      if (r.contains(addr + k, 1)) fail("write into another instance's region", x.stimulus, "", hex(addr + k));
    }
    if (!inside) {
      fail("write outside the running batch's regions", x.stimulus, x.batch.describe(),
           "W beat at " + hex(addr) + " strobe " + hex(strb) + " bytes " + std::to_string(k) + ".." +
               std::to_string(end - 1));
    }
    k = end;
  }

  // Every byte is written at most once, in a batch that fails as well
  const int64_t again = written_.set(addr, strb);
  const bool ok_expected = x.batch.status == kStatusOk;
  if (again >= 0) {
    fail("byte written twice in one batch", x.stimulus, x.batch.describe(), "byte " + hex(again));
  }
  if (addr == x.batch.record_addr) {
    if (strb != 0xffffffff) fail("completion record written with a partial strobe", x.stimulus, "", hex(strb));
    if (x.record_seen && ok_expected) fail("completion record written twice", x.stimulus);
    std::memcpy(x.record, data, 32);
    x.record_seen = true;
    x.record_cycle = cycle;
  } else {
    x.beats++;
  }
  for (int k = 0; k < 32; k++) {
    if ((strb >> k) & 1) h_.memory.write(addr + k, &bytes[k], 1);
  }
  if (addr == x.batch.record_addr && records_acked_ - consumed_ >= rings.cring_size()) {
    fail("completion record written into a full completion ring", x.stimulus, "",
         std::to_string(records_acked_ - consumed_) + " records not yet consumed");
  }
}

void Host::on_b(const Burst& burst, uint64_t cycle) {
  if (expected.empty()) fail("B with no batch running");
  Expected& x = expected.front();
  if (burst.addr == x.batch.record_addr && x.record_seen) {
    if (burst.resp != 0) {
      if (!x.injection.record_write_error) fail("unexpected error response on the completion record");
      // The ring halts and the same batch runs again after a restart
      std::printf("batch %zu: completion record B error injected at cycle %llu\n", checked,
                  static_cast<unsigned long long>(cycle));
      record_errors++;
      expected.pop_front();
      written_.clear();
      return;
    }
    verify(x, cycle);
    irq_due_.push_back({records_acked_, cycle, x.batch.irq_bits});
    records_acked_++;
    x.listed.reset();
    x.trace_pass.reset();
    x.batch.blocks.clear();
    x.batch.blocks.shrink_to_fit();
    done.push_back(std::move(x));
    expected.pop_front();
    written_.clear();
    return;
  }
  if (burst.resp != 0 && !x.error_injected) {
    // The first failing B fixes the error fields of the record
    x.error_injected = true;
    if (!x.injection.write_error) fail("B error injected without a write error expected", x.stimulus);
    // An earlier error of another kind keeps the record's fields
    if (x.batch.status != kStatusWriteError) return;
    x.batch.record[4] = (x.batch.record[4] & ~(3u << 24)) | uint32_t{burst.resp} << 24;
    x.batch.record[5] = static_cast<uint32_t>(burst.addr);
    x.batch.record[6] = static_cast<uint32_t>(burst.addr >> 32) & 0xffff;
  }
}

void Host::verify(Expected& x, uint64_t cycle) {
  const Batch& b = x.batch;
  if (!x.record_seen) fail("B of the completion record without its W beat", x.stimulus);
  for (int i = 0; i < 8; i++) {
    if ((x.record[i] ^ b.record[i]) & b.record_care[i]) {
      fail("completion record word " + std::to_string(i) + " differs", x.stimulus,
           record_text(b.record.data()) + " (" + b.describe() + ")", record_text(x.record));
    }
  }
  if (b.status == kStatusOk) {
    // Every byte of the regions written
    for (const Region& r : b.regions()) {
      for (uint32_t col = 0; col < r.columns; col++) {
        const uint64_t base = r.base + col * r.stride;
        for (uint64_t a = base; a < base + r.bytes; a++) {
          if (a % 64 == 0 && a + 64 <= base + r.bytes && written_.full_line(a)) {
            a += 63;
            continue;
          }
          if (!written_.test(a)) fail("byte of the batch's regions never written", x.stimulus, b.describe(), hex(a));
        }
      }
    }
    if (b.config.logup) {
      verify_logup(x);
    } else {
      const CheckReport report = check_trace(check_input(b, h_.memory));
      if (!report.ok) fail("constraint checker rejects the emitted trace", x.stimulus, "valid trace", report.message());
      if (report.recount != b.counts) fail("recounted multiplicities differ from the model", x.stimulus);
      const std::string image = compare_image(b, h_.memory);
      if (!image.empty()) fail("memory differs from the model", x.stimulus, "model image", image);
    }

    std::string digests = check_digests(b, h_.memory, &h_.memory);
    if (digests.empty() && b.config.keccak()) digests = check_keccak_slots(b, h_.memory);
    if (!digests.empty()) fail("digest differs from OpenSSL", x.stimulus, "OpenSSL " + hash_name(b.config.hash), digests);
  }
  const char* table = !b.config.logup || !b.checked ? "" : b.builds ? ", table built" : ", table kept";
  std::printf("batch %zu ok: %s%s, %llu W beats, record at cycle %llu\n", checked, b.describe().c_str(), table,
              static_cast<unsigned long long>(x.beats), static_cast<unsigned long long>(cycle));
  std::fflush(stdout);
  checked++;

  // The trace is checked, so its pages can go unless a logUp pass still
  // needs them
  if (b.checked && b.config.logup) {
    h_.memory.release(b.config.trace_base, 4ull * logup::helper_width(b.config.hash) * b.config.height);
  } else if (b.checked && !x.listed) {
    release_trace(b);
  }
}

// Helper rows, result slots and table side against the model's image, the
// two totals against each other and the model's, and the checker over the
// trace pass's rows and the helper rows
void Host::verify_logup(const Expected& x) {
  using namespace logup;
  const Batch& b = x.batch;
  const BatchConfig& c = b.config;
  if (!x.trace_pass) {
    fail("logUp pass without a checked trace pass of the same batch, so the constraint checker cannot run",
         x.stimulus, "a trace pass of the same hash, height and entries posted before", b.describe());
  }
  const Batch& trace = *x.trace_pass;
  if (trace.counts != b.counts) fail("test setup: the model counts the two passes differently", x.stimulus);
  const Ext alpha = ext(c.challenge[0], c.challenge[1], c.challenge[2], c.challenge[3]);

  const std::string image = compare_image(b, alpha, c.montgomery, h_.memory);
  if (!image.empty()) fail("logUp pass differs from the model", x.stimulus, "model image", image);

  auto read_ext = [&](uint64_t addr) {
    Ext e;
    for (int k = 0; k < kDegree; k++) {
      uint64_t v = 0;
      decode_cell(kBabyBear, c.montgomery, h_.memory.word(addr + 4 * k), &v);
      e.c[k] = static_cast<uint32_t>(v);
    }
    return e;
  };
  const unsigned width = helper_width(c.hash);
  const Ext z = read_ext(c.trace_base + 4ull * (uint64_t{width} * (c.height - 1) + width - kZCells));
  const Ext side = read_ext(c.mult_base + kSideBeatBytes * (kTableEntries - 1) + 16);
  Ext total;
  for (int i = 0; i < kTableEntries; i++) {
    total = add(total, scale(inverse(sub(alpha, ext(entry_key(i)))), static_cast<uint32_t>(b.counts[i] % kPrime)));
  }
  if (z != side || side != total) {
    fail("logUp totals differ", x.stimulus, "model total " + total.str(),
         "Z of the last row " + z.str() + ", S_823 " + side.str());
  }

  HelperInput in;
  in.memory = &h_.memory;
  in.helper_base = c.trace_base;
  in.side_base = c.mult_base;
  in.montgomery = c.montgomery;
  in.alpha = alpha;
  const CheckReport report = check(check_input(trace, h_.memory), in);
  if (!report.ok) fail("constraint checker rejects the logUp pass", x.stimulus, "valid helper rows", report.message());
  if (report.recount != b.counts) fail("recounted multiplicities differ from the model", x.stimulus);
}

// IRQ_STATUS must hold the DONE and ERROR bits of every completion already
// seen through CRING_TAIL when it was read. HALT is left out: after an
// unreadable batch-start the ring halts only once the re-read that follows the
// record has failed, so the tests check it through STATUS.HALTED.
void Host::check_irq(uint32_t status, const AxilMaster::Result& r) {
  if ((status & 7) && !r.irq_at_r) fail("irq low while IRQ_STATUS has an enabled bit", "", "irq high", hex(status));
  while (!irq_due_.empty() && irq_due_.front().record < consumed_) {
    const uint32_t bits = irq_due_.front().bits & 3u;
    if ((status & bits) != bits) fail("IRQ_STATUS misses the bits of a posted completion", "", hex(bits), hex(status));
    irq_due_.pop_front();
  }
}

void Host::service() {
  const uint32_t tail = h_.read_reg(id_, kRegCringTail);
  const uint32_t mask = 2 * rings.cring_size() - 1;
  if ((tail & ~mask) != 0) fail("CRING_TAIL has bits above the wrap bit", "", "", hex(tail));
  unsigned consumed = 0;
  while (rings.cring_head != tail && consumed < consume_limit) {
    const uint64_t addr = rings.cring_base + 32ull * (rings.cring_head & (rings.cring_size() - 1));
    const uint32_t phase = ((rings.cring_head >> rings.cring_log2) & 1) ^ 1;
    const uint32_t w7 = h_.memory.word(addr + 28);
    if ((w7 & 1) != phase) fail("completion record phase bit", "", std::to_string(phase), hex(w7));
    rings.cring_head = (rings.cring_head + 1) & mask;
    consumed++;
  }
  if (consumed) {
    const AxilMaster::Access a{true, false, kRegCringHead, rings.cring_head, 0xf, 0};
    h_.access(id_, a);
    consumed_ += consumed;
  }
  const AxilMaster::Result r = h_.access(id_, {false, true, 0, 0, 0xf, kRegIrqStatus});
  check_irq(r.rdata, r);
  if (r.rdata & 7) {
    const AxilMaster::Result c = h_.access(id_, {true, false, kRegIrqStatus, r.rdata & 7, 0xf, 0});
    // Completions posted before the clear landed may have lost their bits to it
    while (!irq_due_.empty() && irq_due_.front().cycle <= c.write_cycle) irq_due_.pop_front();
  }
}

void Host::drain(uint64_t limit_cycles) {
  const uint64_t end = h_.cycle + limit_cycles;
  while (!expected.empty() || rings.cring_head != model_rings.cring_tail) {
    if (h_.cycle > end) {
      std::string waiting = expected.empty() ? "records not yet seen through CRING_TAIL" : expected.front().batch.describe();
      if (!expected.empty()) {
        const uint32_t status = h_.read_reg(id_, kRegStatus);
        waiting += "; " + std::to_string(expected.front().beats) + " W beats of it so far, " +
                   std::to_string(h_.writer(id_).outstanding()) + " writes and " +
                   std::to_string(h_.reader(id_).outstanding()) + " reads outstanding, STATUS " + hex(status) +
                   ", DRING_HEAD " + hex(h_.read_reg(id_, kRegDringHead)) + ", last W beat with data at " +
                   hex(last_write_addr) + " in cycle " + std::to_string(last_write_cycle);
      }
      fail("batch not completed within " + std::to_string(limit_cycles) + " cycles",
           expected.empty() ? "" : expected.front().stimulus, "completion record", "waiting for " + waiting);
    }
    h_.run(poll_interval);
    service();
  }
}

// Harness

#define GW_BIND(P, X)                                \
  P.rst_n = &top_->X##_rst_n;                        \
  P.axil_awvalid = &top_->X##_s_axil_awvalid;        \
  P.axil_awready = &top_->X##_s_axil_awready;        \
  P.axil_awaddr = &top_->X##_s_axil_awaddr;          \
  P.axil_awprot = &top_->X##_s_axil_awprot;          \
  P.axil_wvalid = &top_->X##_s_axil_wvalid;          \
  P.axil_wready = &top_->X##_s_axil_wready;          \
  P.axil_wdata = &top_->X##_s_axil_wdata;            \
  P.axil_wstrb = &top_->X##_s_axil_wstrb;            \
  P.axil_bvalid = &top_->X##_s_axil_bvalid;          \
  P.axil_bready = &top_->X##_s_axil_bready;          \
  P.axil_bresp = &top_->X##_s_axil_bresp;            \
  P.axil_arvalid = &top_->X##_s_axil_arvalid;        \
  P.axil_arready = &top_->X##_s_axil_arready;        \
  P.axil_araddr = &top_->X##_s_axil_araddr;          \
  P.axil_arprot = &top_->X##_s_axil_arprot;          \
  P.axil_rvalid = &top_->X##_s_axil_rvalid;          \
  P.axil_rready = &top_->X##_s_axil_rready;          \
  P.axil_rdata = &top_->X##_s_axil_rdata;            \
  P.axil_rresp = &top_->X##_s_axil_rresp;            \
  P.arvalid = &top_->X##_m_axi_arvalid;              \
  P.arready = &top_->X##_m_axi_arready;              \
  P.araddr = &top_->X##_m_axi_araddr;                \
  P.arlen = &top_->X##_m_axi_arlen;                  \
  P.arsize = &top_->X##_m_axi_arsize;                \
  P.arburst = &top_->X##_m_axi_arburst;              \
  P.arcache = &top_->X##_m_axi_arcache;              \
  P.arprot = &top_->X##_m_axi_arprot;                \
  P.rvalid = &top_->X##_m_axi_rvalid;                \
  P.rready = &top_->X##_m_axi_rready;                \
  P.rdata = &top_->X##_m_axi_rdata;                  \
  P.rresp = &top_->X##_m_axi_rresp;                  \
  P.rlast = &top_->X##_m_axi_rlast;                  \
  P.awvalid = &top_->X##_m_axi_awvalid;              \
  P.awready = &top_->X##_m_axi_awready;              \
  P.awaddr = &top_->X##_m_axi_awaddr;                \
  P.awlen = &top_->X##_m_axi_awlen;                  \
  P.awsize = &top_->X##_m_axi_awsize;                \
  P.awburst = &top_->X##_m_axi_awburst;              \
  P.awcache = &top_->X##_m_axi_awcache;              \
  P.awprot = &top_->X##_m_axi_awprot;                \
  P.wvalid = &top_->X##_m_axi_wvalid;                \
  P.wready = &top_->X##_m_axi_wready;                \
  P.wdata = &top_->X##_m_axi_wdata;                  \
  P.wstrb = &top_->X##_m_axi_wstrb;                  \
  P.wlast = &top_->X##_m_axi_wlast;                  \
  P.bvalid = &top_->X##_m_axi_bvalid;                \
  P.bready = &top_->X##_m_axi_bready;                \
  P.bresp = &top_->X##_m_axi_bresp;                  \
  P.irq = &top_->X##_irq;

Harness::Harness(const std::string& test, uint64_t seed, int instances, const Timing& timing) : rng(seed) {
  g_test.name = test;
  g_test.seed = seed;
  g_test.cycle = 0;
  std::printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));
  context_ = std::make_unique<VerilatedContext>();
  context_->fatalOnError(false);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  context_->randReset(2);
  top_ = std::make_unique<Vgw_harness>(context_.get());
  for (int i = 0; i < instances; i++) {
    auto in = std::make_unique<Instance>();
    if (i == 0) {
      GW_BIND(in->port, i0)
    } else {
      GW_BIND(in->port, i1)
    }
    in->host = std::make_unique<Host>(*this, i);
    in->reader = std::make_unique<ReadSlave>(in->port, memory, timing, seed * 4 + 1 + 100 * i);
    in->reader->host = in->host.get();
    in->writer = std::make_unique<WriteSlave>(in->port, *in->host, timing, seed * 4 + 2 + 100 * i);
    in->axil = std::make_unique<AxilMaster>(in->port, seed * 4 + 3 + 100 * i);
    in->axil->ready = timing.fixed ? 1.0 : 0.7;
    *in->port.rst_n = 0;
    inst_.push_back(std::move(in));
  }
  top_->i1_rst_n = 0;
  top_->clk = 0;
  top_->eval();
}

Harness::~Harness() { top_->final(); }

void Harness::check_handshake_outputs(const Instance& in, const std::string& when) {
  const Port& p = in.port;
  const std::pair<const char*, bool> outputs[] = {
      {"s_axil_awready", *p.axil_awready != 0}, {"s_axil_wready", *p.axil_wready != 0},
      {"s_axil_bvalid", *p.axil_bvalid != 0},   {"s_axil_arready", *p.axil_arready != 0},
      {"s_axil_rvalid", *p.axil_rvalid != 0},   {"m_axi_arvalid", *p.arvalid != 0},
      {"m_axi_rready", *p.rready != 0},         {"m_axi_awvalid", *p.awvalid != 0},
      {"m_axi_wvalid", *p.wvalid != 0},         {"m_axi_bready", *p.bready != 0},
      {"irq", *p.irq != 0}};
  for (const auto& o : outputs) {
    if (o.second) fail(std::string(o.first) + " high " + when, "", "low", "high");
  }
}

void Harness::step() {
  for (auto& in : inst_) {
    in->reader->drive(cycle);
    in->writer->drive(cycle);
    in->axil->drive();
  }
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  for (size_t i = 0; i < inst_.size(); i++) {
    Instance& in = *inst_[i];
    if (!*in.port.rst_n) {
      // The outputs are flops, so they fall at the first edge in reset
      if (watch_reset) watch_reset(static_cast<int>(i), !in.was_reset);
      if (in.was_reset) check_handshake_outputs(in, "after the first edge in reset");
      continue;
    }
    if (in.was_reset) {
      in.released = cycle;
      check_handshake_outputs(in, "in the first cycle after reset");
    } else if (check_ready_always && (!*in.port.rready || !*in.port.bready)) {
      fail(std::string(*in.port.rready ? "m_axi_bready" : "m_axi_rready") + " low after the first cycle after reset",
           "", "high from cycle " + std::to_string(in.released + 1), "low");
    }
    in.reader->sample(cycle);
    in.writer->sample(cycle);
    in.axil->sample(cycle);
  }
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("assertion failed in the design (see the message above)");
  for (auto& in : inst_) in->was_reset = !*in->port.rst_n;
  cycle++;
  g_test.cycle = cycle;
  if (cycle > watchdog) fail("watchdog: test ran past " + std::to_string(watchdog) + " cycles");
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Harness::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t end = cycle + limit;
  while (!done()) {
    if (cycle >= end) fail("timed out waiting for " + what);
    step();
  }
}

void Harness::reset(int i, unsigned cycles) {
  Instance& in = *inst_[i];
  *in.port.rst_n = 0;
  in.reader->reset();
  in.writer->reset();
  in.axil->reset();
  in.host->on_reset();
  run(cycles);
  *in.port.rst_n = 1;
}

void Harness::reset_all(unsigned cycles) {
  for (auto& in : inst_) {
    *in->port.rst_n = 0;
    in->reader->reset();
    in->writer->reset();
    in->axil->reset();
    in->host->on_reset();
  }
  run(cycles);
  for (auto& in : inst_) *in->port.rst_n = 1;
}

void Harness::start_access(int i, const AxilMaster::Access& access) {
  AxilMaster& m = *inst_[i]->axil;
  while (m.busy()) step();
  m.start(access, cycle);
}

AxilMaster::Result Harness::access(int i, const AxilMaster::Access& access) {
  start_access(i, access);
  AxilMaster& m = *inst_[i]->axil;
  while (m.busy()) step();
  const AxilMaster::Result& r = m.result();
  if (access.write && r.bresp != 0) fail("register write answered with BRESP " + std::to_string(r.bresp), "", "OKAY", hex(access.waddr));
  if (access.read && r.rresp != 0) fail("register read answered with RRESP " + std::to_string(r.rresp), "", "OKAY", hex(access.raddr));
  return r;
}

uint32_t Harness::read_reg(int i, uint32_t addr) { return access(i, {false, true, 0, 0, 0xf, addr}).rdata; }

void Harness::write_reg(int i, uint32_t addr, uint32_t data, uint8_t strb) { access(i, {true, false, addr, data, strb, 0}); }

void Harness::pass(const std::string& summary) {
  std::printf("PASS %s seed=%llu cycles=%llu %s\n", g_test.name.c_str(), static_cast<unsigned long long>(g_test.seed),
              static_cast<unsigned long long>(cycle), summary.c_str());
  std::fflush(stdout);
}

}  // namespace gw
