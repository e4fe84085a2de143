// Woodpecker-NoC top-level harness
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace wp {

constexpr uint64_t kNever = ~0ull;

// Response codes and their severity order
enum Resp : uint8_t { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };
enum Burst : uint8_t { kFixed = 0, kIncr = 1, kWrap = 2 };

int severity(uint8_t resp);
uint8_t most_severe(uint8_t a, uint8_t b);
const char* resp_name(uint8_t resp);

// Random source
class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t range(uint64_t lo, uint64_t hi) {  // inclusive
    return lo + next() % (hi - lo + 1);
  }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p; }

 private:
  std::mt19937_64 engine_;
};

// Bit access into Verilator port words
void put_bits(uint32_t* words, int lsb, int width, uint64_t value);
uint64_t get_bits(const uint32_t* words, int lsb, int width);

// AXI beats
struct Ax {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
  uint32_t size = 0;
  uint32_t burst = kIncr;
  bool lock = false;
  uint32_t cache = 0;
  uint32_t prot = 0;
  uint32_t qos = 0;
  uint32_t beats() const { return len + 1; }
  uint32_t beat_bytes() const { return 1u << size; }
};

struct WBeat {
  uint8_t data[32] = {};
  uint32_t strb = 0;
  bool last = false;
};

struct BBeat {
  uint32_t id = 0;
  uint8_t resp = 0;
};

struct RBeat {
  uint32_t id = 0;
  uint8_t data[32] = {};
  uint8_t resp = 0;
  bool last = false;
};

// Byte lanes of one beat on a bus of data_bytes
struct Lanes {
  uint64_t bus_addr;  // address of lane 0
  uint32_t lower;
  uint32_t upper;
  uint64_t beat_addr;
};
Lanes beat_lanes(const Ax& ax, uint32_t beat, uint32_t data_bytes);

// Field layout of one AXI bundle struct (request and response halves)
struct BundleLayout {
  int id_w = 0;
  int data_bytes = 0;
  int ax_w = 0, w_w = 0, b_w = 0, r_w = 0;
  int req_w = 0, rsp_w = 0;
  int req_aw_valid = 0, req_aw = 0, req_w_valid = 0, req_wd = 0, req_b_ready = 0;
  int req_ar_valid = 0, req_ar = 0, req_r_ready = 0;
  int rsp_aw_ready = 0, rsp_w_ready = 0, rsp_b_valid = 0, rsp_b = 0;
  int rsp_ar_ready = 0, rsp_r_valid = 0, rsp_r = 0;
  BundleLayout(int id_width, int bytes);

  void put_ax(uint32_t* words, int lsb, const Ax& ax) const;
  Ax get_ax(const uint32_t* words, int lsb) const;
  void put_w(uint32_t* words, int lsb, const WBeat& w) const;
  WBeat get_w(const uint32_t* words, int lsb) const;
  void put_b(uint32_t* words, int lsb, const BBeat& b) const;
  BBeat get_b(const uint32_t* words, int lsb) const;
  void put_r(uint32_t* words, int lsb, const RBeat& r) const;
  RBeat get_r(const uint32_t* words, int lsb) const;
};

// Node table and address map, from the interface specification
enum Kind { kNone = 0, kCompute = 1, kHbm = 2, kHost = 3, kPeriph = 4 };

struct Topology {
  int mesh_x = 6;
  int mesh_y = 6;
  int hop_limit = 4;
  bool has_regulators = true;
  bool has_cdc = true;
  std::vector<Kind> kind;
  int nodes() const { return mesh_x * mesh_y; }
  bool has_initiator(int node) const;
  bool is_narrow(int node) const { return kind[node] == kPeriph; }
  int kind_index(int node) const;  // index among nodes of its kind
  int kind_node(Kind k, int index) const;
  int kind_count(Kind k) const;
  int ini_index(int node) const;  // index in ini_wide or ini_narrow
  int tgt_index(int node) const;  // index in tgt_wide or tgt_narrow
  int ini_wide_count() const;
  int ini_narrow_count() const;
  int tgt_wide_count() const;
  int tgt_narrow_count() const;
  int decode(uint64_t addr) const;  // target node, or -1
  uint64_t target_base(int node) const;
  void build(int x, int y);
};

// One AXI transaction seen at an initiator port
struct Txn {
  uint64_t uid = 0;
  int node = 0;
  bool write = false;
  Ax ax;
  std::vector<WBeat> w;
  int tclass = 1;  // 0 latency, 1 bulk
  // Manager progress
  uint32_t w_sent = 0;
  int w_hold_beat = -1;
  uint64_t earliest_tick = 0;
  // Times in ticks and network cycles
  uint64_t t_issue = kNever;
  uint64_t t_done = kNever;
  uint64_t noc_issue = 0;
  uint64_t noc_done = 0;
  std::vector<uint64_t> t_w_beat;
  uint64_t t_r_first = kNever;
  // Responses
  std::vector<RBeat> r;
  BBeat b;
  bool done = false;
  bool orphan = false;
  // Scoreboard handle
  int model_ref = -1;
};
using TxnP = std::shared_ptr<Txn>;

// Chunk of a burst as the target receives it
struct Chunk {
  uint32_t first_beat;
  uint32_t beats;
  uint64_t addr;  // address of its first beat
  uint32_t data_flits;
};
std::vector<Chunk> split_chunks(const Ax& ax, uint32_t data_bytes);

// Firewall state as programmed
struct FwRegion {
  bool enable = false;
  uint64_t base = 0;
  uint64_t limit = 0;
  uint8_t read_mask = 0;
  uint8_t write_mask = 0;
};
struct FwState {
  bool enable = true;
  FwRegion region[16];
  bool allows(uint64_t page, int tenant, bool write) const;
};

// Outcome of one chunk as the model predicts it
enum Verdict { kYes, kNo, kMaybe };

// Regulator settings of one initiator and class, as written
struct RegSetting {
  uint32_t rate = 0;  // bytes per 16 network cycles
  uint32_t depth = 0;
  bool enable = false;
  bool soft = false;
  uint32_t escalate = 0;
  bool limits() const { return enable && !soft; }
};

// Reference model: memory contents, ordering, address map, firewall, errors, resets
class Model {
 public:
  explicit Model(const Topology& topo);

  // Configuration as written through the register block
  void set_tenant(int node, int tenant) { tenant_[node] = tenant; }
  int tenant(int node) const { return tenant_[node]; }
  void set_threshold(int node, uint32_t threshold) { threshold_[node] = threshold; }
  int class_of(int node, uint32_t qos) const { return qos >= threshold_[node] ? 0 : 1; }
  void fw_write(uint64_t tick, const FwState& state);
  const FwState& fw_now() const { return fw_history_.back().second; }
  void network_reset(uint64_t tick, uint64_t cycle);

  // Regulator settings in force from a network cycle on
  void regulator_write(int node, int tclass, uint64_t cycle, const RegSetting& setting);
  const RegSetting& regulator(int node, int tclass) const { return regulators_[node][tclass].back().second; }
  void check_budgets(uint64_t cycle);
  uint64_t budget_windows() const { return budget_windows_; }

  // Target disruptions (tile reset, fence, stopped subordinate)
  void disrupt_begin(int node, uint64_t tick, bool certain = true);
  void disrupt_end(int node, uint64_t tick);
  void set_error_page(uint64_t page) { error_pages_.insert(page); }

  // Transaction lifecycle
  void issue(const TxnP& txn, uint64_t tick);
  void complete(const TxnP& txn, uint64_t tick);
  void abandon(const TxnP& txn, uint64_t tick);
  void set_inject_bound(uint64_t ticks) { inject_bound_ = ticks; }

  // Expected figures
  uint64_t completed(int node, int tclass) const { return completed_[node][tclass]; }
  uint64_t exclusives() const { return exclusives_; }
  uint64_t errors_logged(int node) const { return errors_[node]; }
  std::vector<std::string>& mismatches() { return mismatches_; }
  void mismatch(const std::string& text);
  uint64_t flits_of(const TxnP& txn) const;
  uint64_t bytes_of(const TxnP& txn) const;
  static uint8_t initial_byte(uint64_t addr);

 private:
  struct Entry {
    uint8_t value;
    uint64_t t_issue;
    uint64_t t_complete;  // kNever while pending
    bool definite;        // known to have been written
    bool dropped;         // known not to have been written
    uint64_t stream;      // initiator, ID and target: writes in AW order
    uint64_t seq;
  };
  struct Resv {
    uint64_t addr;
    uint32_t bytes;
  };
  struct Live {
    TxnP txn;
    std::vector<uint64_t> bytes;  // byte addresses written, for writes
  };
  struct Span {
    uint64_t from;
    uint64_t to;
    bool certain;  // the target refuses every request, not only some
  };
  struct Injected {
    uint64_t issue;  // network cycles
    uint64_t done;
    uint64_t bytes;
  };

  std::vector<std::set<uint8_t>> chunk_codes(const TxnP& txn, uint64_t tick, int target,
                                             std::vector<Verdict>& fw_ok, bool& decerr);
  Verdict fw_verdict(uint64_t lo, uint64_t hi, uint64_t page, int tenant, bool write) const;
  Verdict target_verdict(int node, uint64_t lo, uint64_t hi) const;
  void check_read(const TxnP& txn, uint64_t tick, int target);
  void finish_write(const TxnP& txn, uint64_t tick, int target);
  std::vector<uint8_t> candidates(uint64_t addr, uint64_t t_read, uint64_t t_done) const;
  void prune(uint64_t addr);
  uint64_t oldest_live_read() const;
  std::string describe(const TxnP& txn) const;

  const Topology& topo_;
  std::vector<int> tenant_;
  std::vector<uint32_t> threshold_;
  std::vector<std::pair<uint64_t, FwState>> fw_history_;
  std::map<int, std::vector<Span>> disrupt_;
  std::set<uint64_t> error_pages_;
  std::unordered_map<uint64_t, std::vector<Entry>> memory_;
  std::map<int, std::map<uint32_t, Resv>> monitor_;
  std::map<uint64_t, Live> live_;
  std::vector<std::vector<uint64_t>> completed_;
  std::vector<uint64_t> errors_;
  std::vector<std::string> mismatches_;
  std::vector<std::vector<std::vector<std::pair<uint64_t, RegSetting>>>> regulators_;
  std::vector<std::vector<std::vector<Injected>>> injected_;
  uint64_t budget_windows_ = 0;
  uint64_t seq_ = 0;
  uint64_t inject_bound_ = 0;
  uint64_t exclusives_ = 0;
};

// Statistics of one completed transaction
struct DoneRecord {
  int node;
  int tclass;
  bool write;
  uint64_t latency;  // network cycles, handshake to last response beat
  uint64_t flits;
  uint64_t noc_issue;
  uint64_t noc_done;
  uint64_t bytes;  // bytes the regulator spends
};

// Port words of one array element
struct PortRef {
  uint32_t* req = nullptr;
  uint32_t* rsp = nullptr;
  int req_lsb = 0;
  int rsp_lsb = 0;
  const BundleLayout* layout = nullptr;
};

class Harness;
class Probe;

// AXI manager model at an initiator port
class Manager {
 public:
  Manager(Harness& harness, int node, PortRef port, uint64_t seed);
  void sample();
  void drive();
  void push(const TxnP& txn);
  void tile_reset();
  bool idle() const;
  size_t queued() const { return ar_queue_.size() + aw_queue_.size(); }
  size_t outstanding() const { return outstanding_; }
  std::string status() const;
  void release_w();

  double p_valid = 0.9;
  uint64_t port_cycles = 0;
  uint64_t ar_stalls = 0, aw_stalls = 0, w_stalls = 0;
  double p_r_ready = 0.8;
  double p_b_ready = 0.8;
  std::function<void(Manager&)> generator;
  std::vector<TxnP> finished;
  int node() const { return node_; }
  Rng& rng() { return rng_; }

 private:
  Harness& h_;
  int node_;
  PortRef port_;
  Rng rng_;
  std::deque<TxnP> ar_queue_, aw_queue_, w_queue_;
  std::map<uint32_t, std::deque<TxnP>> rd_out_, wr_out_;
  TxnP r_current_;
  bool ar_valid_ = false, aw_valid_ = false, w_valid_ = false;
  bool r_ready_ = false, b_ready_ = false;
  std::unique_ptr<RBeat> r_waiting_;  // R beat shown and not taken
  std::unique_ptr<BBeat> b_waiting_;
  size_t outstanding_ = 0;
};

// Request channels at a target port, sampled at one tile clock edge
struct PortSample {
  uint64_t tick;
  bool ar_valid, ar_ready;
  bool aw_valid, aw_ready;
  bool w_valid, w_ready;
  Ax ar;
  Ax aw;
  WBeat w;
};

// AXI subordinate with memory at a target port
class Subordinate {
 public:
  Subordinate(Harness& harness, int node, PortRef port, uint64_t seed);
  void sample();
  void drive();
  void tile_reset();

  uint32_t lat_min = 2, lat_max = 20;  // tile cycles
  double p_ready = 0.8;
  double p_valid = 0.85;
  bool stopped = false;
  bool hold_responses = false;
  uint32_t w_interval = 0;  // tile cycles between accepted W beats, 0 for none
  std::set<uint64_t> error_pages;
  uint64_t reads_served = 0;
  uint64_t writes_served = 0;
  bool oldest_first = false;  // answer in arrival order instead of by AxQOS
  uint32_t max_reads = 0;     // reads open at once, 0 for no limit
  // Port activity
  // An answer runs from the AR, or the last W beat, to the last R beat or the B, in port cycles.
  // Cycles in which the interface held back a beat that was offered are not part of it.
  uint64_t requests_taken = 0;
  uint64_t last_transfer_cycle = 0;
  uint64_t last_transfer_tick = 0;
  bool record_port = false;
  std::vector<PortSample> port_log;
  uint64_t longest_read_answer = 0;
  uint64_t longest_write_answer = 0;
  uint64_t r_held_cycles = 0;
  uint64_t b_held_cycles = 0;
  std::function<uint32_t(const Ax&)> latency_of;  // overrides the random latency
  std::string status() const;

 private:
  struct Req {
    Ax ax;
    bool write;
    uint64_t ready_at = kNever;
    uint64_t taken_at = 0;
    uint64_t held = 0;
    uint64_t seq;
    std::vector<WBeat> w;
    bool w_done = false;
    uint8_t resp = kOkay;
  };
  using ReqP = std::shared_ptr<Req>;
  uint8_t mem_read(uint64_t addr) const;
  void check_request(const Ax& ax, bool write);
  void apply_write(const ReqP& req);

  Harness& h_;
  int node_;
  PortRef port_;
  Rng rng_;
  uint64_t now_ = 0;
  uint64_t w_next_ = 0;
  uint64_t seq_ = 0;
  std::unordered_map<uint64_t, uint8_t> mem_;
  std::map<uint32_t, std::pair<uint64_t, uint32_t>> monitor_;
  std::deque<ReqP> reads_;
  std::deque<ReqP> writes_;
  std::deque<WBeat> early_w_;
  ReqP r_current_;
  uint32_t r_beat_ = 0;
  ReqP b_current_;
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  bool r_valid_ = false, b_valid_ = false;
  std::unique_ptr<Ax> ar_waiting_;  // request beats shown and not taken
  std::unique_ptr<Ax> aw_waiting_;
  std::unique_ptr<WBeat> w_waiting_;
};

// APB4 driver of the register block
class ApbDriver {
 public:
  explicit ApbDriver(Harness& harness) : h_(harness) {}
  struct Op {
    bool write;
    uint16_t addr;
    uint32_t data;
    uint8_t strb;
    std::function<void(uint32_t, bool)> done;
  };
  void push(const Op& op) { queue_.push_back(op); }
  void sample();
  void drive();
  bool idle() const { return queue_.empty() && phase_ == 0; }

 private:
  Harness& h_;
  std::deque<Op> queue_;
  int phase_ = 0;  // 0 idle, 1 setup, 2 access
};

}  // namespace wp

class Vwp_noc;
class VerilatedContext;

namespace wp {

struct Options {
  std::string test;
  std::string pattern = "uniform";
  std::string scenario;
  std::string victim_class = "latency";
  double rate = 0.30;
  uint64_t cycles = 20000;
  uint64_t seed = 1;
  int hbm_port = 0;
  int verbose = 0;
};

// Clocks, resets, agents and the device under test
class Harness {
 public:
  explicit Harness(const Options& options, int argc, char** argv);
  ~Harness();

  Topology topo;
  std::unique_ptr<Model> model;
  Options opt;
  uint64_t tick = 0;
  uint64_t noc_cycle = 0;
  std::vector<std::unique_ptr<Manager>> managers;
  std::vector<std::unique_ptr<Subordinate>> subordinates;
  std::unique_ptr<ApbDriver> apb;
  std::vector<DoneRecord> done_log;
  uint64_t next_uid = 1;
  std::unique_ptr<Probe> probe;
  bool probe_on = false;

  // Simulation control
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  bool start_probe();
  void report_probe();
  void set_noc_reset(bool asserted);
  void set_tile_reset(int node, bool asserted);
  void drop_tile_reset_pin(int node);
  std::vector<std::pair<std::string, std::vector<uint8_t>>> tile_gate_state(int node);
  bool noc_in_reset() const { return noc_reset_; }
  bool port_in_reset(int node) const { return noc_reset_ || tile_reset_[node]; }
  bool port_quiet_required(int node) const;
  bool irq() const;
  uint64_t noc_period() const { return noc_period_; }
  uint64_t port_period() const { return topo.has_cdc ? tile_period_ : noc_period_; }
  uint32_t* apb_req_words();
  const uint32_t* apb_rsp_words();

  // Register access, blocking
  uint32_t reg_read(uint16_t addr, bool* slverr = nullptr);
  void reg_write(uint16_t addr, uint32_t data, uint8_t strb = 0xF, bool* slverr = nullptr);
  void fw_region(int region, uint64_t base_page, uint64_t limit_page, uint8_t read_mask,
                 uint8_t write_mask, bool enable = true);
  void fw_mask(int region, uint8_t read_mask, uint8_t write_mask);
  void fw_enable(bool enable);
  void set_tenant(int node, int tenant);
  void set_threshold(int node, uint32_t threshold);
  void set_regulator(int node, int tclass, const RegSetting& setting);

  // Transactions
  TxnP make(int node, bool write, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
            uint32_t id, uint32_t qos, Rng& rng);
  void send(const TxnP& txn);
  bool wait_done(const std::vector<TxnP>& txns, uint64_t max_cycles, const std::string& what);
  bool wait_idle(uint64_t max_cycles);
  bool wait_node_idle(int node, uint64_t max_cycles);
  void record(const TxnP& txn);
  void check(bool condition, const std::string& text);
  int fails() const { return static_cast<int>(model->mismatches().size()); }

 private:
  bool level(uint64_t t, uint64_t period, uint64_t offset) const;
  void eval();

  VerilatedContext* context_ = nullptr;
  Vwp_noc* top_ = nullptr;
  std::vector<uint64_t> tile_offset_;
  uint64_t noc_period_ = 12;
  uint64_t tile_period_ = 18;
  bool noc_reset_ = true;
  uint64_t noc_reset_tick_ = 0;
  std::vector<bool> tile_reset_;
  bool noc_level_ = false;
  std::vector<bool> tile_level_;
  FwState fw_shadow_;
  std::vector<std::unique_ptr<BundleLayout>> layouts_;
};

}  // namespace wp
