// Woodpecker-NoC reference model
#include <algorithm>
#include <cstdio>
#include <sstream>

#include "wp_harness.h"

namespace wp {

int severity(uint8_t resp) {
  switch (resp) {
    case kDecErr: return 3;
    case kSlvErr: return 2;
    case kOkay: return 1;
    default: return 0;
  }
}

uint8_t most_severe(uint8_t a, uint8_t b) { return severity(a) >= severity(b) ? a : b; }

const char* resp_name(uint8_t resp) {
  static const char* names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

// Bit access

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1) words[bit >> 5] |= mask;
    else words[bit >> 5] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}

static void put_bytes(uint32_t* words, int lsb, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; ++i) put_bits(words, lsb + 8 * i, 8, bytes[i]);
}

static void get_bytes(const uint32_t* words, int lsb, uint8_t* bytes, int count) {
  for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(get_bits(words, lsb + 8 * i, 8));
}

// Bundle layout: packed structs put their first field in the top bits

BundleLayout::BundleLayout(int id_width, int bytes) : id_w(id_width), data_bytes(bytes) {
  ax_w = id_w + 40 + 8 + 3 + 2 + 1 + 4 + 3 + 4;
  w_w = 8 * bytes + bytes + 1;
  b_w = id_w + 2;
  r_w = id_w + 8 * bytes + 2 + 1;

  req_r_ready = 0;
  req_ar = 1;
  req_ar_valid = req_ar + ax_w;
  req_b_ready = req_ar_valid + 1;
  req_wd = req_b_ready + 1;
  req_w_valid = req_wd + w_w;
  req_aw = req_w_valid + 1;
  req_aw_valid = req_aw + ax_w;
  req_w = req_aw_valid + 1;

  rsp_r = 0;
  rsp_r_valid = r_w;
  rsp_ar_ready = rsp_r_valid + 1;
  rsp_b = rsp_ar_ready + 1;
  rsp_b_valid = rsp_b + b_w;
  rsp_w_ready = rsp_b_valid + 1;
  rsp_aw_ready = rsp_w_ready + 1;
  rsp_w = rsp_aw_ready + 1;
}

void BundleLayout::put_ax(uint32_t* words, int lsb, const Ax& ax) const {
  put_bits(words, lsb + 0, 4, ax.qos);
  put_bits(words, lsb + 4, 3, ax.prot);
  put_bits(words, lsb + 7, 4, ax.cache);
  put_bits(words, lsb + 11, 1, ax.lock);
  put_bits(words, lsb + 12, 2, ax.burst);
  put_bits(words, lsb + 14, 3, ax.size);
  put_bits(words, lsb + 17, 8, ax.len);
  put_bits(words, lsb + 25, 40, ax.addr);
  put_bits(words, lsb + 65, id_w, ax.id);
}

Ax BundleLayout::get_ax(const uint32_t* words, int lsb) const {
  Ax ax;
  ax.qos = get_bits(words, lsb + 0, 4);
  ax.prot = get_bits(words, lsb + 4, 3);
  ax.cache = get_bits(words, lsb + 7, 4);
  ax.lock = get_bits(words, lsb + 11, 1);
  ax.burst = get_bits(words, lsb + 12, 2);
  ax.size = get_bits(words, lsb + 14, 3);
  ax.len = get_bits(words, lsb + 17, 8);
  ax.addr = get_bits(words, lsb + 25, 40);
  ax.id = get_bits(words, lsb + 65, id_w);
  return ax;
}

void BundleLayout::put_w(uint32_t* words, int lsb, const WBeat& w) const {
  put_bits(words, lsb, 1, w.last);
  put_bits(words, lsb + 1, data_bytes, w.strb);
  put_bytes(words, lsb + 1 + data_bytes, w.data, data_bytes);
}

WBeat BundleLayout::get_w(const uint32_t* words, int lsb) const {
  WBeat w;
  w.last = get_bits(words, lsb, 1);
  w.strb = get_bits(words, lsb + 1, data_bytes);
  get_bytes(words, lsb + 1 + data_bytes, w.data, data_bytes);
  return w;
}

void BundleLayout::put_b(uint32_t* words, int lsb, const BBeat& b) const {
  put_bits(words, lsb, 2, b.resp);
  put_bits(words, lsb + 2, id_w, b.id);
}

BBeat BundleLayout::get_b(const uint32_t* words, int lsb) const {
  BBeat b;
  b.resp = get_bits(words, lsb, 2);
  b.id = get_bits(words, lsb + 2, id_w);
  return b;
}

void BundleLayout::put_r(uint32_t* words, int lsb, const RBeat& r) const {
  put_bits(words, lsb, 1, r.last);
  put_bits(words, lsb + 1, 2, r.resp);
  put_bytes(words, lsb + 3, r.data, data_bytes);
  put_bits(words, lsb + 3 + 8 * data_bytes, id_w, r.id);
}

RBeat BundleLayout::get_r(const uint32_t* words, int lsb) const {
  RBeat r;
  r.last = get_bits(words, lsb, 1);
  r.resp = get_bits(words, lsb + 1, 2);
  get_bytes(words, lsb + 3, r.data, data_bytes);
  r.id = get_bits(words, lsb + 3 + 8 * data_bytes, id_w);
  return r;
}

// Beat addresses and byte lanes, as AXI4 defines them

Lanes beat_lanes(const Ax& ax, uint32_t beat, uint32_t data_bytes) {
  uint64_t bytes = ax.beat_bytes();
  uint64_t aligned = ax.addr & ~(bytes - 1);
  uint64_t addr = ax.addr;
  if (ax.burst == kIncr) {
    addr = beat == 0 ? ax.addr : aligned + beat * bytes;
  } else if (ax.burst == kWrap) {
    uint64_t container = bytes * ax.beats();
    uint64_t boundary = ax.addr & ~(container - 1);
    addr = boundary + ((ax.addr - boundary) + beat * bytes) % container;
  }
  Lanes lanes;
  lanes.beat_addr = addr;
  lanes.bus_addr = addr & ~static_cast<uint64_t>(data_bytes - 1);
  lanes.lower = static_cast<uint32_t>(addr - lanes.bus_addr);
  lanes.upper = static_cast<uint32_t>((addr & ~(bytes - 1)) - lanes.bus_addr + bytes - 1);
  return lanes;
}

// Chunks: INCR split at 128-byte windows, long WRAP split in wrap order,
// FIXED in groups of four beats, exclusive accesses whole

std::vector<Chunk> split_chunks(const Ax& ax, uint32_t data_bytes) {
  std::vector<Chunk> chunks;
  uint64_t bytes = ax.beat_bytes();
  uint64_t container = bytes * ax.beats();
  auto window_flits = [](uint64_t first, uint64_t last) {
    return static_cast<uint32_t>((last >> 5) - (first >> 5) + 1);
  };
  if (ax.burst == kFixed) {
    for (uint32_t beat = 0; beat < ax.beats(); beat += 4) {
      uint32_t count = std::min<uint32_t>(4, ax.beats() - beat);
      chunks.push_back({beat, count, ax.addr, count});
    }
    return chunks;
  }
  if (ax.burst == kWrap && (container <= 128 || ax.lock)) {
    uint64_t boundary = ax.addr & ~(container - 1);
    chunks.push_back({0, ax.beats(), ax.addr, window_flits(boundary, boundary + container - 1)});
    return chunks;
  }
  uint32_t beat = 0;
  while (beat < ax.beats()) {
    Lanes first = beat_lanes(ax, beat, data_bytes);
    uint64_t window = first.beat_addr >> 7;
    uint32_t count = 1;
    while (beat + count < ax.beats() &&
           (ax.lock || (beat_lanes(ax, beat + count, data_bytes).beat_addr >> 7) == window)) {
      ++count;
    }
    Lanes last = beat_lanes(ax, beat + count - 1, data_bytes);
    uint64_t last_byte = (last.beat_addr & ~(bytes - 1)) + bytes - 1;
    chunks.push_back({beat, count, first.beat_addr, window_flits(first.beat_addr, last_byte)});
    beat += count;
  }
  return chunks;
}

// Topology

void Topology::build(int x, int y) {
  mesh_x = x;
  mesh_y = y;
  kind.assign(x * y, kNone);
  if (x == 6 && y == 6) {
    for (int row = 0; row < 6; ++row) {
      for (int col = 0; col < 6; ++col) {
        int node = row * 6 + col;
        if (col >= 1 && col <= 4) kind[node] = kCompute;
        else if (row >= 1 && row <= 4) kind[node] = kHbm;
        else if (col == 0 && row == 0) kind[node] = kHost;
        else kind[node] = kPeriph;
      }
    }
  } else if (x == 2 && y == 2) {
    kind = {kHost, kHbm, kCompute, kPeriph};
  } else {
    kind.assign(x * y, kCompute);
  }
}

bool Topology::has_initiator(int node) const {
  return kind[node] == kCompute || kind[node] == kHost || kind[node] == kPeriph;
}

int Topology::kind_index(int node) const {
  int index = 0;
  for (int n = 0; n < node; ++n) index += kind[n] == kind[node];
  return index;
}

int Topology::kind_node(Kind k, int index) const {
  for (int n = 0; n < nodes(); ++n) {
    if (kind[n] == k && index-- == 0) return n;
  }
  return -1;
}

int Topology::kind_count(Kind k) const { return static_cast<int>(std::count(kind.begin(), kind.end(), k)); }

int Topology::ini_index(int node) const {
  int index = 0;
  for (int n = 0; n < node; ++n) {
    if (is_narrow(node)) index += kind[n] == kPeriph;
    else index += kind[n] == kCompute || kind[n] == kHost;
  }
  return index;
}

int Topology::tgt_index(int node) const {
  int index = 0;
  for (int n = 0; n < node; ++n) {
    if (is_narrow(node)) index += kind[n] == kPeriph;
    else index += kind[n] == kCompute || kind[n] == kHost || kind[n] == kHbm;
  }
  return index;
}

int Topology::ini_wide_count() const { return kind_count(kCompute) + kind_count(kHost); }
int Topology::ini_narrow_count() const { return kind_count(kPeriph); }
int Topology::tgt_wide_count() const { return kind_count(kCompute) + kind_count(kHost) + kind_count(kHbm); }
int Topology::tgt_narrow_count() const { return kind_count(kPeriph); }

int Topology::decode(uint64_t addr) const {
  addr &= (1ull << 40) - 1;
  if (addr >> 39) return kind_node(kHost, 0);
  uint64_t top = addr >> 36;
  if (top == 0x0) {
    int index = static_cast<int>((addr >> 33) & 7);
    return index < kind_count(kHbm) ? kind_node(kHbm, index) : -1;
  }
  if (top == 0x4 || top == 0x5) {
    int index = static_cast<int>((addr >> 24) & 0xFFF);
    Kind k = top == 0x4 ? kCompute : kPeriph;
    return index < kind_count(k) ? kind_node(k, index) : -1;
  }
  return -1;
}

uint64_t Topology::target_base(int node) const {
  switch (kind[node]) {
    case kHbm: return static_cast<uint64_t>(kind_index(node)) << 33;
    case kCompute: return 0x4000000000ull + (static_cast<uint64_t>(kind_index(node)) << 24);
    case kPeriph: return 0x5000000000ull + (static_cast<uint64_t>(kind_index(node)) << 24);
    case kHost: return 0x8000000000ull;
    default: return 0;
  }
}

// Firewall

bool FwState::allows(uint64_t page, int tenant, bool write) const {
  if (!enable) return true;
  for (const FwRegion& r : region) {
    if (!r.enable || page < r.base || page > r.limit) continue;
    uint8_t mask = write ? r.write_mask : r.read_mask;
    if ((mask >> tenant) & 1) return true;
  }
  return false;
}

// Model

Model::Model(const Topology& topo)
    : topo_(topo),
      tenant_(topo.nodes(), 0),
      threshold_(topo.nodes(), 8),
      completed_(topo.nodes(), std::vector<uint64_t>(2, 0)),
      errors_(topo.nodes(), 0),
      regulators_(topo.nodes(), std::vector<std::vector<std::pair<uint64_t, RegSetting>>>(2)),
      injected_(topo.nodes(), std::vector<std::vector<Injected>>(2)) {
  fw_history_.push_back({0, FwState()});
  for (auto& node : regulators_) {
    for (auto& history : node) history.push_back({0, RegSetting()});
  }
}

uint8_t Model::initial_byte(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x ^ (x >> 17));
}

// Stop a run that has clearly failed rather than spend the time budget on it
void Model::mismatch(const std::string& text) {
  if (mismatches_.size() < 200) std::printf("MISMATCH %s\n", text.c_str());
  mismatches_.push_back(text);
  if (mismatches_.size() >= 2000) {
    std::printf("harness: %zu mismatches, run stopped\n", mismatches_.size());
    std::fflush(stdout);
    std::exit(1);
  }
}

std::string Model::describe(const TxnP& txn) const {
  std::ostringstream out;
  out << (txn->write ? "write" : "read") << " node " << txn->node << " id 0x" << std::hex
      << txn->ax.id << " addr 0x" << txn->ax.addr << std::dec << " len " << txn->ax.len
      << " size " << txn->ax.size << " burst " << txn->ax.burst << (txn->ax.lock ? " excl" : "")
      << " uid " << txn->uid << " cycles " << txn->noc_issue << "-" << txn->noc_done;
  return out.str();
}

void Model::fw_write(uint64_t tick, const FwState& state) { fw_history_.push_back({tick, state}); }

void Model::network_reset(uint64_t tick, uint64_t cycle) {
  fw_write(tick, FwState());
  std::fill(tenant_.begin(), tenant_.end(), 0);
  std::fill(threshold_.begin(), threshold_.end(), 8);
  monitor_.clear();
  for (int node = 0; node < topo_.nodes(); ++node) {
    for (int tclass = 0; tclass < 2; ++tclass) regulator_write(node, tclass, cycle, RegSetting());
  }
}

void Model::regulator_write(int node, int tclass, uint64_t cycle, const RegSetting& setting) {
  regulators_[node][tclass].push_back({cycle, setting});
}

// Regulator budgets. A packet enters the mesh between the AR or AW handshake and the
// response, so the bytes of the transactions that lie wholly inside a window certainly
// entered in it. In limit mode they must fit in DEPTH + RATE * W / 16 + 128 bytes.
// The budget of each window starts full at DEPTH and refills without the DEPTH cap,
// because the true injection times are not seen and a cap could charge a packet to a
// later window than the one it entered in.
struct Budget {
  int64_t balance;  // 1/16 byte
  int64_t rate;
  Budget(const RegSetting& setting) : balance(16 * static_cast<int64_t>(setting.depth)), rate(setting.rate) {}
  void refill(uint64_t cycles) { balance += rate * static_cast<int64_t>(cycles); }
  void spend(uint64_t bytes) { balance -= 16 * static_cast<int64_t>(bytes); }
  bool overdrawn() const { return balance < -16 * 128; }
};

void Model::check_budgets(uint64_t cycle) {
  // Settings reach the regulator a few cycles after the APB access
  const uint64_t settle = 8;
  static const char* names[] = {"latency", "bulk"};
  for (int node = 0; node < topo_.nodes(); ++node) {
    for (int tclass = 0; tclass < 2; ++tclass) {
      const auto& history = regulators_[node][tclass];
      std::vector<Injected> records = injected_[node][tclass];
      std::sort(records.begin(), records.end(),
                [](const Injected& a, const Injected& b) { return a.done < b.done; });
      for (size_t period = 0; period < history.size(); ++period) {
        const RegSetting& setting = history[period].second;
        if (!setting.limits()) continue;
        uint64_t from = history[period].first + settle;
        uint64_t to = period + 1 < history.size() ? history[period + 1].first : cycle;
        std::vector<Injected> inside;
        for (const Injected& record : records) {
          if (record.issue >= from && record.done < to && record.bytes) inside.push_back(record);
        }
        int reported = 0;
        std::set<uint64_t> starts;
        for (const Injected& record : inside) starts.insert(record.issue);
        for (uint64_t start : starts) {
          // Walk every window that opens at this handshake, in order of completion, and keep the worst
          Budget budget(setting);
          uint64_t now = start;
          uint64_t spent = 0;
          int64_t worst_balance = 0;
          uint64_t worst_spent = 0;
          uint64_t worst_window = 0;
          for (const Injected& record : inside) {
            if (record.issue < start) continue;
            budget.refill(record.done + 1 - now);
            now = record.done + 1;
            budget.spend(record.bytes);
            spent += record.bytes;
            ++budget_windows_;
            if (budget.overdrawn() && budget.balance < worst_balance) {
              worst_balance = budget.balance;
              worst_spent = spent;
              worst_window = record.done + 1 - start;
            }
          }
          if (worst_spent && reported++ < 20) {
            mismatch("regulator budget exceeded: node " + std::to_string(node) + " " + names[tclass] +
                     " class injected " + std::to_string(worst_spent) + " bytes in the " +
                     std::to_string(worst_window) + " cycles from " + std::to_string(start) + ", limit " +
                     std::to_string(setting.depth + setting.rate * worst_window / 16 + 128) + " (RATE " +
                     std::to_string(setting.rate) + ", DEPTH " + std::to_string(setting.depth) + ")");
          }
        }
        if (reported > 20) {
          mismatch("regulator budget: node " + std::to_string(node) + " " + names[tclass] + " class exceeded from " +
                   std::to_string(reported - 20) + " more window starts");
        }
      }
    }
  }
}

void Model::disrupt_begin(int node, uint64_t tick, bool certain) {
  disrupt_[node].push_back({tick, kNever, certain});
}

void Model::disrupt_end(int node, uint64_t tick) {
  auto& spans = disrupt_[node];
  for (auto it = spans.rbegin(); it != spans.rend(); ++it) {
    if (it->to == kNever) {
      it->to = tick;
      return;
    }
  }
}

Verdict Model::fw_verdict(uint64_t lo, uint64_t hi, uint64_t page, int tenant, bool write) const {
  bool any_pass = false;
  bool any_fail = false;
  for (size_t i = 0; i < fw_history_.size(); ++i) {
    uint64_t start = fw_history_[i].first;
    uint64_t end = i + 1 < fw_history_.size() ? fw_history_[i + 1].first : kNever;
    if (end <= lo || start > hi) continue;
    if (fw_history_[i].second.allows(page, tenant, write)) any_pass = true;
    else any_fail = true;
  }
  if (any_pass && any_fail) return kMaybe;
  return any_fail ? kNo : kYes;
}

Verdict Model::target_verdict(int node, uint64_t lo, uint64_t hi) const {
  auto it = disrupt_.find(node);
  if (it == disrupt_.end()) return kYes;
  Verdict verdict = kYes;
  for (const auto& span : it->second) {
    if (hi < span.from || lo > span.to) continue;
    if (span.certain && lo >= span.from && hi <= span.to) return kNo;
    verdict = kMaybe;
  }
  return verdict;
}

void Model::issue(const TxnP& txn, uint64_t tick) {
  Live live;
  exclusives_ += txn->ax.lock;
  live.txn = txn;
  int target = topo_.decode(txn->ax.addr);
  if (txn->write && target >= 0) {
    uint32_t bytes = topo_.is_narrow(txn->node) ? 8 : 32;
    uint64_t stream = (static_cast<uint64_t>(txn->node) << 32) | (txn->ax.id << 8) | target;
    for (uint32_t beat = 0; beat < txn->ax.beats(); ++beat) {
      uint64_t seq = ++seq_;
      Lanes lanes = beat_lanes(txn->ax, beat, bytes);
      for (uint32_t lane = lanes.lower; lane <= lanes.upper; ++lane) {
        if (!((txn->w[beat].strb >> lane) & 1)) continue;
        uint64_t addr = lanes.bus_addr + lane;
        memory_[addr].push_back({txn->w[beat].data[lane], tick, kNever, false, false, stream, seq});
        live.bytes.push_back(addr);
      }
    }
  }
  live_[txn->uid] = live;
}

// Allowed response codes per chunk, and the firewall verdict per chunk
std::vector<std::set<uint8_t>> Model::chunk_codes(const TxnP& txn, uint64_t tick, int target,
                                                  std::vector<Verdict>& fw_ok, bool& decerr) {
  uint32_t bytes = topo_.is_narrow(txn->node) ? 8 : 32;
  std::vector<Chunk> chunks = split_chunks(txn->ax, bytes);
  std::vector<std::set<uint8_t>> codes(chunks.size());
  fw_ok.assign(chunks.size(), kYes);
  decerr = target < 0;
  for (size_t c = 0; c < chunks.size(); ++c) {
    if (decerr) {
      codes[c] = {kDecErr};
      continue;
    }
    uint64_t lo = txn->t_issue;
    if (txn->write) lo = std::max(lo, txn->t_w_beat[chunks[c].first_beat + chunks[c].beats - 1]);
    uint64_t hi = inject_bound_ ? std::min(tick, lo + inject_bound_) : tick;
    Verdict fw = fw_verdict(lo, hi, chunks[c].addr >> 12, tenant_[txn->node], txn->write);
    fw_ok[c] = fw;
    if (fw != kYes) codes[c].insert(kSlvErr);
    if (fw == kNo) continue;
    Verdict alive = target_verdict(target, txn->t_issue, tick);
    if (alive != kYes) codes[c].insert(kSlvErr);
    if (alive == kNo) continue;
    if (error_pages_.count(chunks[c].addr >> 12)) {
      codes[c].insert(kSlvErr);
      continue;
    }
    if (!txn->ax.lock) {
      codes[c].insert(kOkay);
    } else if (!txn->write) {
      codes[c].insert(kExOkay);
    } else {
      uint32_t tid = (txn->node << 8) | txn->ax.id;
      auto& monitor = monitor_[target];
      auto it = monitor.find(tid);
      bool match = it != monitor.end() && it->second.addr == txn->ax.addr &&
                   it->second.bytes == txn->ax.beats() * txn->ax.beat_bytes();
      codes[c].insert(match ? kExOkay : kOkay);
    }
  }
  return codes;
}

std::vector<uint8_t> Model::candidates(uint64_t addr, uint64_t t_read, uint64_t t_done) const {
  std::vector<uint8_t> values;
  auto it = memory_.find(addr);
  static const std::vector<Entry> empty;
  const std::vector<Entry>& entries = it == memory_.end() ? empty : it->second;
  auto dominated = [&](const Entry& e, bool initial) {
    for (const Entry& z : entries) {
      if (!z.definite || z.t_complete >= t_read) continue;
      if (initial || z.t_issue > e.t_complete) return true;
      if (z.stream == e.stream && z.seq > e.seq) return true;
    }
    return false;
  };
  Entry initial{initial_byte(addr), 0, 0, true, false, 0, 0};
  if (!dominated(initial, true)) values.push_back(initial.value);
  for (const Entry& e : entries) {
    if (e.dropped || e.t_issue >= t_done) continue;
    if (!dominated(e, false)) values.push_back(e.value);
  }
  return values;
}

uint64_t Model::oldest_live_read() const {
  uint64_t oldest = kNever;
  for (const auto& item : live_) {
    if (!item.second.txn->write) oldest = std::min(oldest, item.second.txn->t_issue);
  }
  return oldest;
}

void Model::prune(uint64_t addr) {
  auto it = memory_.find(addr);
  if (it == memory_.end()) return;
  uint64_t horizon = oldest_live_read();
  std::vector<Entry>& entries = it->second;
  std::vector<Entry> kept;
  for (const Entry& e : entries) {
    if (e.dropped) continue;
    bool dead = false;
    for (const Entry& z : entries) {
      if (!z.definite || z.t_complete >= horizon || &z == &e) continue;
      if (z.t_issue > e.t_complete || (z.stream == e.stream && z.seq > e.seq)) {
        dead = true;
        break;
      }
    }
    if (!dead) kept.push_back(e);
  }
  entries.swap(kept);
}

void Model::check_read(const TxnP& txn, uint64_t tick, int target) {
  uint32_t bytes = topo_.is_narrow(txn->node) ? 8 : 32;
  std::vector<Verdict> fw_ok;
  bool decerr = false;
  std::vector<std::set<uint8_t>> codes = chunk_codes(txn, tick, target, fw_ok, decerr);
  std::vector<Chunk> chunks = split_chunks(txn->ax, bytes);
  if (txn->r.size() != txn->ax.beats()) {
    mismatch(describe(txn) + ": " + std::to_string(txn->r.size()) + " beats returned");
    return;
  }
  bool logged = decerr;
  bool exclusive_ok = true;
  int bad_bytes = 0;
  std::string first_bad;
  for (size_t c = 0; c < chunks.size(); ++c) {
    if (fw_ok[c] == kNo) logged = true;
    for (uint32_t beat = chunks[c].first_beat; beat < chunks[c].first_beat + chunks[c].beats;
         ++beat) {
      const RBeat& r = txn->r[beat];
      if (!codes[c].count(r.resp)) {
        std::string allowed;
        for (uint8_t code : codes[c]) allowed += std::string(resp_name(code)) + " ";
        mismatch(describe(txn) + ": beat " + std::to_string(beat) + " resp " +
                 resp_name(r.resp) + ", expected " + allowed);
      }
      if (r.resp != kExOkay) exclusive_ok = false;
      Lanes lanes = beat_lanes(txn->ax, beat, bytes);
      for (uint32_t lane = 0; lane < bytes; ++lane) {
        bool in_beat = lane >= lanes.lower && lane <= lanes.upper;
        bool ok;
        if (!in_beat || r.resp == kSlvErr || r.resp == kDecErr) {
          ok = r.data[lane] == 0;
        } else {
          std::vector<uint8_t> values = candidates(lanes.bus_addr + lane, txn->t_issue, tick);
          ok = std::find(values.begin(), values.end(), r.data[lane]) != values.end();
        }
        if (!ok && bad_bytes++ == 0) {
          std::ostringstream out;
          out << "beat " << beat << " lane " << lane << " addr 0x" << std::hex
              << lanes.bus_addr + lane << " data 0x" << int(r.data[lane]);
          first_bad = out.str();
        }
      }
    }
  }
  if (bad_bytes) {
    mismatch(describe(txn) + ": " + std::to_string(bad_bytes) + " data bytes wrong, first " +
             first_bad);
  }
  if (logged) ++errors_[txn->node];
  if (txn->ax.lock && exclusive_ok && target >= 0) {
    uint32_t tid = (txn->node << 8) | txn->ax.id;
    monitor_[target][tid] = {txn->ax.addr, txn->ax.beats() * txn->ax.beat_bytes()};
  }
}

void Model::finish_write(const TxnP& txn, uint64_t tick, int target) {
  std::vector<Verdict> fw_ok;
  bool decerr = false;
  std::vector<std::set<uint8_t>> codes = chunk_codes(txn, tick, target, fw_ok, decerr);
  uint32_t bytes = topo_.is_narrow(txn->node) ? 8 : 32;
  std::vector<Chunk> chunks = split_chunks(txn->ax, bytes);

  // Enumerate B codes: a firewall failure stops the chunks after it
  std::set<std::pair<int, bool>> states = {{-1, false}};
  for (size_t c = 0; c < chunks.size(); ++c) {
    std::set<std::pair<int, bool>> next;
    for (const auto& state : states) {
      if (state.second) {
        next.insert(state);
        continue;
      }
      for (uint8_t code : codes[c]) {
        int merged = state.first < 0 ? code : most_severe(state.first, code);
        next.insert({merged, false});
      }
      if (fw_ok[c] != kYes) {
        int merged = state.first < 0 ? kSlvErr : most_severe(state.first, kSlvErr);
        next.insert({merged, true});
      }
    }
    states.swap(next);
  }
  std::set<uint8_t> allowed;
  for (const auto& state : states) allowed.insert(static_cast<uint8_t>(state.first));
  if (!allowed.count(txn->b.resp)) {
    std::string list;
    for (uint8_t code : allowed) list += std::string(resp_name(code)) + " ";
    mismatch(describe(txn) + ": B " + resp_name(txn->b.resp) + ", expected " + list);
  }

  // Decide which chunks were written
  std::vector<Verdict> written(chunks.size(), kNo);
  bool b_ok = txn->b.resp == kOkay || txn->b.resp == kExOkay;
  if (txn->ax.lock) {
    written[0] = txn->b.resp == kExOkay ? kYes : kNo;
  } else if (b_ok) {
    std::fill(written.begin(), written.end(), kYes);
  } else {
    bool maybe_stopped = false;
    for (size_t c = 0; c < chunks.size(); ++c) {
      bool can_ok = codes[c].count(kOkay) || codes[c].count(kExOkay);
      bool can_fail = codes[c].size() > 1 || !can_ok;
      if (!can_ok) written[c] = kNo;
      else written[c] = (can_fail || maybe_stopped) ? kMaybe : kYes;
      if (fw_ok[c] == kNo) break;
      if (fw_ok[c] == kMaybe) maybe_stopped = true;
    }
  }
  bool logged = decerr;
  for (size_t c = 0; c < chunks.size() && !decerr; ++c) {
    if (fw_ok[c] == kNo) {
      logged = true;
      break;
    }
  }
  if (logged) ++errors_[txn->node];

  // Resolve the memory entries of this write
  std::set<uint64_t> touched;
  for (size_t c = 0; c < chunks.size(); ++c) {
    for (uint32_t beat = chunks[c].first_beat; beat < chunks[c].first_beat + chunks[c].beats;
         ++beat) {
      Lanes lanes = beat_lanes(txn->ax, beat, bytes);
      for (uint32_t lane = lanes.lower; lane <= lanes.upper; ++lane) {
        if (!((txn->w[beat].strb >> lane) & 1)) continue;
        uint64_t addr = lanes.bus_addr + lane;
        auto it = memory_.find(addr);
        if (it == memory_.end()) continue;
        for (Entry& e : it->second) {
          if (e.t_issue != txn->t_issue || e.t_complete != kNever) continue;
          if (e.stream != ((static_cast<uint64_t>(txn->node) << 32) | (txn->ax.id << 8) | target))
            continue;
          e.t_complete = tick;
          e.definite = written[c] == kYes;
          e.dropped = written[c] == kNo;
        }
        touched.insert(addr);
      }
    }
  }

  // A successful write clears the exclusive reservations of other IDs on its bytes
  bool performed = std::find(written.begin(), written.end(), kNo) == written.end() &&
                   std::find(written.begin(), written.end(), kMaybe) == written.end();
  if (performed && target >= 0) {
    uint32_t tid = (txn->node << 8) | txn->ax.id;
    auto& monitor = monitor_[target];
    for (auto it = monitor.begin(); it != monitor.end();) {
      uint64_t lo = it->second.addr;
      uint64_t hi = lo + it->second.bytes;
      bool overlap = std::any_of(touched.begin(), touched.end(),
                                 [&](uint64_t a) { return a >= lo && a < hi; });
      if (overlap && (it->first != tid || txn->ax.lock)) it = monitor.erase(it);
      else ++it;
    }
  }
  live_.erase(txn->uid);
  for (uint64_t addr : touched) prune(addr);
}

void Model::complete(const TxnP& txn, uint64_t tick) {
  int target = topo_.decode(txn->ax.addr);
  if (txn->write) finish_write(txn, tick, target);
  else check_read(txn, tick, target);
  live_.erase(txn->uid);
  ++completed_[txn->node][txn->tclass];
  injected_[txn->node][txn->tclass].push_back({txn->noc_issue, txn->noc_done, bytes_of(txn)});
}

// An orphaned write may still land while the fabric drains
void Model::abandon(const TxnP& txn, uint64_t tick) {
  auto it = live_.find(txn->uid);
  if (it == live_.end()) return;
  for (uint64_t addr : it->second.bytes) {
    for (Entry& e : memory_[addr]) {
      if (e.t_issue == txn->t_issue && e.t_complete == kNever) e.t_complete = tick + 200000;
    }
  }
  live_.erase(it);
}

// Bytes the regulator spends, the sum of every chunk's (len + 1) << size. A transaction with
// an error response may have had chunks answered locally, so it counts nothing, which only
// loosens the budget check.
uint64_t Model::bytes_of(const TxnP& txn) const {
  if (txn->write) {
    if (txn->b.resp != kOkay && txn->b.resp != kExOkay) return 0;
  } else {
    for (const RBeat& r : txn->r) {
      if (r.resp != kOkay && r.resp != kExOkay) return 0;
    }
  }
  return static_cast<uint64_t>(txn->ax.beats()) << txn->ax.size;
}

uint64_t Model::flits_of(const TxnP& txn) const {
  if (topo_.decode(txn->ax.addr) < 0) return 0;
  uint64_t flits = 0;
  for (const Chunk& chunk : split_chunks(txn->ax, topo_.is_narrow(txn->node) ? 8 : 32)) {
    flits += 2 + chunk.data_flits;
  }
  return flits;
}

}  // namespace wp
