// Verilator harness of gw_top: AXI memory models, register driver and host
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgw_harness.h"
#include "checker.h"
#include "keccak.h"
#include "logup.h"
#include "memory.h"
#include "model.h"
#include "stimulus.h"
#include "verilated.h"

#ifndef GW_KECCAK_BUILD
#define GW_KECCAK_BUILD 0
#endif
#ifndef GW_RIPEMD_BUILD
#define GW_RIPEMD_BUILD 0
#endif
#ifndef GW_LOGUP_BUILD
#define GW_LOGUP_BUILD 0
#endif

namespace gw {

// The harness build's KECCAK, RIPEMD and LOGUP parameters
constexpr bool kKeccakBuild = GW_KECCAK_BUILD;
constexpr bool kRipemdBuild = GW_RIPEMD_BUILD;
constexpr bool kLogupBuild = GW_LOGUP_BUILD;

// ID register value of an instance of this build
constexpr uint32_t expected_id(int instance) {
  return 0x67571208u | uint32_t{kLogupBuild} << 6 | uint32_t{kRipemdBuild} << 5 | uint32_t{kKeccakBuild} << 4 |
         static_cast<uint32_t>(instance);
}

std::string hash_name(int hash);

// Register offsets
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegStatus = 0x008,
  kRegDringBaseLo = 0x010,
  kRegDringBaseHi = 0x014,
  kRegDringSize = 0x018,
  kRegDringHead = 0x01c,
  kRegDringTail = 0x020,
  kRegCringBaseLo = 0x030,
  kRegCringBaseHi = 0x034,
  kRegCringSize = 0x038,
  kRegCringHead = 0x03c,
  kRegCringTail = 0x040,
  kRegIrqStatus = 0x050,
  kRegIrqEnable = 0x054,
  kRegErrLog = 0x060,
  kRegErrAddrLo = 0x064,
  kRegErrAddrHi = 0x068,
  kRegCntBatches = 0x070,
  kRegCntErrors = 0x074,
  kRegCntBlocks = 0x078,
  kRegCntBeats = 0x07c,
};

enum Ctrl : uint32_t { kCtrlEnable = 1, kCtrlAbort = 2, kCtrlRestart = 4 };

// Test identity for every failure message
struct TestInfo {
  std::string name;
  uint64_t seed = 0;
  uint64_t cycle = 0;
};
extern TestInfo g_test;

// Prints seed, stimulus, expected and seen, then exits with failure
[[noreturn]] void fail(const std::string& what, const std::string& stimulus = "", const std::string& expected = "",
                       const std::string& seen = "");
std::string hex(uint64_t v);

// Pointers to one instance's ports of the Verilated top
struct Port {
  CData* rst_n;
  CData *axil_awvalid, *axil_awready, *axil_awprot, *axil_wvalid, *axil_wready, *axil_wstrb;
  SData* axil_awaddr;
  IData* axil_wdata;
  CData *axil_bvalid, *axil_bready, *axil_bresp;
  CData *axil_arvalid, *axil_arready, *axil_arprot, *axil_rvalid, *axil_rready, *axil_rresp;
  SData* axil_araddr;
  IData* axil_rdata;
  CData *arvalid, *arready, *arlen, *arsize, *arburst, *arcache, *arprot;
  QData* araddr;
  CData *rvalid, *rready, *rresp, *rlast;
  VlWide<8>* rdata;
  CData *awvalid, *awready, *awlen, *awsize, *awburst, *awcache, *awprot;
  QData* awaddr;
  CData *wvalid, *wready, *wlast;
  VlWide<8>* wdata;
  IData* wstrb;
  CData *bvalid, *bready, *bresp;
  CData* irq;
};

// Memory model behaviour. Fixed mode answers the first R beat and the B
// exactly latency cycles after the address handshake, with every ready high.
struct Timing {
  bool fixed = false;
  unsigned latency = 64;
  unsigned min_latency = 1;  // AR to first R beat
  unsigned max_latency = 120;
  unsigned b_min_latency = 1;  // AW to B
  unsigned b_max_latency = 120;
  double ready = 0.75;    // chance that ARREADY is high in a cycle
  double w_ready = 0.75;  // the same for AWREADY and WREADY
  double gap = 0.2;       // chance of an idle cycle before an R beat or a B
};

// Address channel payload as the slave sees it at a clock edge
struct AddrBeat {
  uint64_t addr = 0;
  uint8_t len = 0, size = 0, burst = 0, cache = 0, prot = 0;
  bool operator==(const AddrBeat& o) const {
    return addr == o.addr && len == o.len && size == o.size && burst == o.burst && cache == o.cache &&
           prot == o.prot;
  }
  std::string text() const;
};

// W payload as the slave sees it at a clock edge
struct DataBeat {
  uint32_t data[8] = {};
  uint32_t strb = 0;
  bool last = false;
  bool operator==(const DataBeat& o) const;
  std::string text() const;
};

struct Burst {
  uint64_t addr = 0;
  unsigned len = 0;
  uint64_t accepted = 0;
  uint64_t due = 0;
  unsigned beats = 0;
  uint64_t last_beat = 0;
  uint8_t resp = 0;
};

class Host;

// AXI4 read slave over the shared memory
class ReadSlave {
 public:
  ReadSlave(Port& port, Memory& memory, const Timing& timing, uint64_t seed)
      : port_(port), memory_(memory), timing_(timing), rng_(seed) {}
  void drive(uint64_t cycle);
  void sample(uint64_t cycle);
  void reset();
  size_t outstanding() const { return bursts_.size(); }
  const std::deque<Burst>& pending() const { return bursts_; }
  size_t max_outstanding = 0;
  uint64_t beats = 0;
  // Observer of every AR handshake
  std::function<void(const Burst&, uint64_t cycle)> watch_ar;
  // Observer of every R handshake, with the beat address and response
  std::function<void(const Burst&, uint64_t addr, uint8_t resp, uint64_t cycle)> watch_r;
  // Holds back the next R beat, given its burst and address, while true
  std::function<bool(const Burst&, uint64_t addr)> hold_r;
  // Cycles from AR to the first R beat of a burst, in place of the timing
  std::function<unsigned(const Burst&)> latency;
  // Holds ARREADY low while true
  std::function<bool()> hold_ar;
  // ARVALID was high and ARREADY low at the last edge
  bool ar_waiting() const { return ar_wait_; }
  // Host whose running batch failure messages name
  const Host* host = nullptr;

 private:
  Port& port_;
  Memory& memory_;
  Timing timing_;
  std::mt19937_64 rng_;
  std::deque<Burst> bursts_;
  bool ready_ = false;
  bool r_valid_ = false;
  uint64_t r_addr_ = 0;
  uint8_t r_resp_ = 0;
  bool ar_wait_ = false;
  uint64_t ar_since_ = 0;
  AddrBeat ar_held_;
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
};

// AXI4 write slave over the shared memory. Every W beat and every B is
// reported to the host of the instance.
class WriteSlave {
 public:
  WriteSlave(Port& port, Host& host, const Timing& timing, uint64_t seed)
      : port_(port), host_(host), timing_(timing), rng_(seed) {}
  void drive(uint64_t cycle);
  void sample(uint64_t cycle);
  void reset();
  size_t outstanding() const { return bursts_.size(); }
  size_t max_outstanding = 0;
  uint64_t beats = 0;
  // Response for the B of a burst, chosen when the burst is accepted
  std::function<uint8_t(const Burst&)> bresp;
  // Holds B back while true, so AWs pile up
  std::function<bool()> hold_b;
  // Holds back the B of the burst given while true
  std::function<bool(const Burst&)> hold_b_of;
  // Observer of every B handshake
  std::function<void(const Burst&, uint64_t cycle)> watch_b;
  // Hold AWREADY or WREADY low while true
  std::function<bool()> hold_aw;
  std::function<bool()> hold_w;
  // Holds WREADY low for cycles [from, from + cycles)
  void hold_w_window(uint64_t from, uint64_t cycles) {
    w_hold_from_ = from;
    w_hold_end_ = from + cycles;
  }
  // VALID was high and READY low at the last edge
  bool aw_waiting() const { return aw_wait_; }
  bool w_waiting() const { return w_wait_; }
  // Beats announced by accepted AWs, awlen + 1 each
  uint64_t announced = 0;
  // Observers of every AW and W handshake, called before the host sees them
  std::function<void(const Burst&, uint64_t cycle)> watch_aw;
  std::function<void(uint64_t addr, const uint32_t* data, uint32_t strb, uint64_t cycle)> watch_w;

 private:
  Port& port_;
  Host& host_;
  Timing timing_;
  std::mt19937_64 rng_;
  std::deque<Burst> bursts_;
  bool aw_ready_ = false, w_ready_ = false, b_valid_ = false;
  bool aw_wait_ = false, w_wait_ = false;
  uint64_t aw_since_ = 0, w_since_ = 0;
  uint64_t w_hold_from_ = 0, w_hold_end_ = 0;
  AddrBeat aw_held_;
  DataBeat w_held_;
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
};

// AXI4-Lite master, one access at a time, optionally a write and a read
// issued in the same cycle
class AxilMaster {
 public:
  struct Access {
    bool write = false;
    bool read = false;
    uint32_t waddr = 0, wdata = 0;
    uint8_t wstrb = 0xf;
    uint32_t raddr = 0;
  };
  struct Result {
    uint8_t bresp = 0, rresp = 0;
    uint32_t rdata = 0;
    uint64_t write_cycle = 0;  // cycle of the later of the AW and W handshakes
    uint64_t aw_cycle = 0, w_cycle = 0, b_cycle = 0, ar_cycle = 0, r_cycle = 0;
    bool irq_at_r = false;
  };

  explicit AxilMaster(Port& port, uint64_t seed) : port_(port), rng_(seed) {}
  void start(const Access& access, uint64_t cycle);
  bool busy() const { return active_; }
  const Result& result() const { return result_; }
  void drive();
  void sample(uint64_t cycle);
  void reset();
  double ready = 1.0;

 private:
  Port& port_;
  std::mt19937_64 rng_;
  Access access_;
  Result result_;
  bool active_ = false;
  bool aw_pending_ = false, w_pending_ = false, ar_pending_ = false;
  bool b_done_ = false, r_done_ = false;
  bool b_ready_ = false, r_ready_ = false;
  bool b_wait_ = false, r_wait_ = false;
  uint8_t b_resp_seen_ = 0;
  uint8_t r_resp_seen_ = 0;
  uint32_t r_data_seen_ = 0;
  uint64_t started_ = 0;
};

// A batch the model expects, with what the harness saw of it
struct Expected {
  Batch batch;
  Injection injection;
  std::string stimulus;
  bool record_seen = false;
  uint32_t record[8] = {};
  uint64_t record_cycle = 0;
  uint64_t beats = 0;
  bool error_injected = false;
  // A trace pass that later logUp passes may be checked against, and for a
  // logUp pass the trace pass of the same batch
  std::shared_ptr<const Batch> listed;
  std::shared_ptr<const Batch> trace_pass;
};

// Write tracking bitmap over the 48-bit space
class ByteSet {
 public:
  // Sets the bits of a beat; returns the first byte already set, or -1
  int64_t set(uint64_t beat_addr, uint32_t strb);
  bool test(uint64_t addr) const;
  // True when all 64 bytes of the 64-byte aligned line at addr are set
  bool full_line(uint64_t addr) const;
  void clear() { pages_.clear(); }

 private:
  std::unordered_map<uint64_t, std::array<uint64_t, 64>> pages_;
};

class Harness;

// Host software of one instance: rings, doorbell, polling and the check of
// every batch when its completion record is acknowledged
class Host {
 public:
  Host(Harness& harness, int id);

  void configure(uint64_t dring_base, unsigned dring_log2, uint64_t cring_base, unsigned cring_log2);
  void enable(bool on = true);
  // Writes descriptors at the ring tail and lets the model run every batch
  // they complete. The doorbell is separate.
  void post(const std::vector<Desc>& descs, const Injection& injection = {});
  void doorbell();
  // Reads CRING_TAIL, consumes new records and checks IRQ_STATUS
  void service();
  // Services the rings until every expected batch has been checked
  void drain(uint64_t limit_cycles);
  // The instance and its port were reset: batches in flight are dropped
  void on_reset();
  void restart();
  // The test cleared IRQ_STATUS itself, so posted bits up to this cycle may be gone
  void irq_cleared(uint64_t cycle) {
    while (!irq_due_.empty() && irq_due_.front().cycle <= cycle) irq_due_.pop_front();
  }

  void on_write(uint64_t addr, const uint32_t* data, uint32_t strb, uint64_t cycle);
  void on_burst(const Burst& burst, uint64_t cycle);
  void on_b(const Burst& burst, uint64_t cycle);

  bool idle() const { return expected.empty(); }
  // Stimulus of the batch the instance is running, for failure messages
  std::string running() const { return expected.empty() ? std::string() : expected.front().stimulus; }
  size_t checked = 0;
  size_t record_errors = 0;
  std::deque<Expected> expected;
  std::vector<Expected> done;  // checked batches, without their blocks
  Rings rings;                 // as the host sees them
  Rings model_rings;           // as the model advances them
  Model model;
  uint64_t doorbell_cycle = 0;
  uint64_t last_write_addr = 0;  // last W beat with data, for hang reports
  uint64_t last_write_cycle = 0;
  uint64_t poll_interval = 64;
  unsigned consume_limit = ~0u;
  // Regions of other instances: writes there are always wrong
  std::vector<Region> foreign;

  // Trace passes that a logUp pass posted later is checked against, newest
  // last. A logUp pass is paired with the newest one of the same hash,
  // height and entries. Their traces stay in memory while they are listed,
  // and past keep_traces the oldest one that no batch still waiting needs is
  // dropped. With keep_traces 0 a trace is dropped once it is checked.
  std::deque<std::shared_ptr<const Batch>> trace_passes;
  size_t keep_traces = kLogupBuild ? 4 : 0;

 private:
  void verify(Expected& x, uint64_t cycle);
  void verify_logup(const Expected& x);
  void pair_passes(Expected& x);
  void release_trace(const Batch& batch);
  void prune_traces();
  void check_irq(uint32_t status, const AxilMaster::Result& r);

  Harness& h_;
  int id_;
  ByteSet written_;
  uint64_t records_acked_ = 0;  // records whose B returned OKAY
  uint64_t consumed_ = 0;       // records handed back through CRING_HEAD
  // IRQ bits each posted record must leave in IRQ_STATUS
  struct IrqDue {
    uint64_t record;
    uint64_t cycle;
    uint32_t bits;
  };
  std::deque<IrqDue> irq_due_;
};

class Harness {
 public:
  Harness(const std::string& test, uint64_t seed, int instances, const Timing& timing);
  ~Harness();

  int instances() const { return static_cast<int>(inst_.size()); }
  Host& host(int i) { return *inst_[i]->host; }
  ReadSlave& reader(int i) { return *inst_[i]->reader; }
  WriteSlave& writer(int i) { return *inst_[i]->writer; }
  Port& port(int i) { return inst_[i]->port; }
  AxilMaster& axil(int i) { return *inst_[i]->axil; }

  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  // Holds rst_n low with the instance's memory port reset alongside
  void reset(int i, unsigned cycles);
  void reset_all(unsigned cycles);

  AxilMaster::Result access(int i, const AxilMaster::Access& access);
  uint32_t read_reg(int i, uint32_t addr);
  void write_reg(int i, uint32_t addr, uint32_t data, uint8_t strb = 0xf);
  // Starts an access without waiting; the next access() waits for it
  void start_access(int i, const AxilMaster::Access& access);

  void pass(const std::string& summary);

  Memory memory;
  uint64_t cycle = 0;
  uint64_t watchdog = 2000000;
  // Called in every cycle an instance spends in reset, before the edge that
  // ends the cycle; first marks the cycle before the first edge in reset
  std::function<void(int i, bool first)> watch_reset;
  // Requires RREADY and BREADY high from the second cycle after reset on
  bool check_ready_always = false;
  std::mt19937_64 rng;

 private:
  struct Instance {
    Port port;
    std::unique_ptr<Host> host;
    std::unique_ptr<ReadSlave> reader;
    std::unique_ptr<WriteSlave> writer;
    std::unique_ptr<AxilMaster> axil;
    bool was_reset = false;  // rst_n low at the previous edge
    uint64_t released = 0;   // first cycle after the last reset
  };
  void check_handshake_outputs(const Instance& in, const std::string& when);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgw_harness> top_;
  std::vector<std::unique_ptr<Instance>> inst_;
};

}  // namespace gw
