// Woodpecker-NoC top-level tests
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <numeric>

#include "wp_harness.h"
#include "wp_probe.h"

namespace wp {
namespace {

constexpr uint16_t kRegId = 0x0000;
constexpr uint16_t kRegBuild = 0x0004;
constexpr uint16_t kRegFwCtrl = 0x0008;
constexpr uint16_t kRegAging = 0x000C;
constexpr uint16_t kRegStallLimit = 0x0010;
constexpr uint16_t kRegIrqEnable = 0x0014;
constexpr uint16_t kRegDrainLo = 0x0020;
constexpr uint16_t kRegErrPendingLo = 0x0028;
constexpr uint16_t kRegFencedLo = 0x0030;

uint16_t node_reg(int node, uint16_t offset) { return static_cast<uint16_t>(0x1000 + node * 0x100 + offset); }
constexpr uint16_t kNodeTenant = 0x00;
constexpr uint16_t kNodeThreshold = 0x04;
constexpr uint16_t kNodeErrAddrLo = 0x10;
constexpr uint16_t kNodeErrAddrHi = 0x14;
constexpr uint16_t kNodeErrInfo = 0x18;
constexpr uint16_t kNodeErrCount = 0x1C;
constexpr uint16_t kNodeLatRate = 0x20;
constexpr uint16_t kNodeBulkRate = 0x30;
constexpr uint16_t kNodeLatCompleted = 0x40;
constexpr uint16_t kNodeBulkCompleted = 0x60;

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Traffic profiles
struct Traffic {
  double rate = 0.3;  // offered flits per node per network cycle
  bool aligned = false;
  std::string pattern = "uniform";
  size_t max_queue = 16;
  double read_share = 0.5;
  uint32_t qos_lo = 0;
  uint32_t qos_hi = 15;
  uint32_t id_pool = 4;
  double decode_errors = 0.0;
  double error_pages = 0.0;
  int fixed_target = -1;
  std::vector<int> targets;  // drawn from at random when not empty
  bool on = true;
};

int pattern_target(const Topology& topo, int node, const Traffic& traffic, Rng& rng) {
  if (traffic.fixed_target >= 0) return traffic.fixed_target;
  if (!traffic.targets.empty()) return traffic.targets[rng.range(0, traffic.targets.size() - 1)];
  int x = node % topo.mesh_x;
  int y = node / topo.mesh_x;
  if (traffic.pattern == "bit-complement") return (topo.mesh_y - 1 - y) * topo.mesh_x + (topo.mesh_x - 1 - x);
  if (traffic.pattern == "transpose" && topo.mesh_x == topo.mesh_y) return x * topo.mesh_x + y;
  if (traffic.pattern == "hotspot") return topo.kind_node(kHbm, 0);
  int target;
  do {
    target = static_cast<int>(rng.range(0, topo.nodes() - 1));
  } while (topo.kind[target] == kNone);
  return target;
}

uint64_t decode_error_addr(const Topology& topo, Rng& rng) {
  switch (rng.range(0, 2)) {
    case 0: return 0x6000000000ull + rng.range(0, 0xFFFF) * 64;
    case 1: return (static_cast<uint64_t>(topo.kind_count(kHbm)) << 33) + rng.range(0, 0xFFF) * 64;
    default:
      return 0x4000000000ull + (static_cast<uint64_t>(topo.kind_count(kCompute) + 1) << 24) +
             rng.range(0, 0xFFF) * 64;
  }
}

// One random burst: INCR, WRAP or FIXED, narrow or full width, aligned or not
TxnP random_txn(Harness& h, int node, const Traffic& traffic, Rng& rng) {
  const Topology& topo = h.topo;
  bool write = !rng.chance(traffic.read_share);
  uint32_t qos = static_cast<uint32_t>(rng.range(traffic.qos_lo, traffic.qos_hi));
  uint32_t id = static_cast<uint32_t>(rng.chance(0.9) ? rng.range(0, traffic.id_pool - 1) : rng.range(0, 255));
  int target = pattern_target(topo, node, traffic, rng);
  uint64_t base = topo.target_base(target);
  uint32_t max_size = topo.is_narrow(node) ? 3 : 5;
  if (traffic.aligned) {
    uint64_t addr = base + rng.range(0, 15) * 4096 + rng.range(0, 31) * 128;
    return h.make(node, write, addr, topo.is_narrow(node) ? 15 : 3, max_size, kIncr, id, qos, rng);
  }
  uint64_t page = rng.range(0, 3);
  if (rng.chance(traffic.error_pages)) page = 4;
  uint64_t addr = base + page * 4096;
  if (rng.chance(traffic.decode_errors)) addr = decode_error_addr(topo, rng) & ~0xFFFull;
  uint32_t size = static_cast<uint32_t>(rng.range(0, max_size));
  uint32_t bytes = 1u << size;
  uint32_t kind = static_cast<uint32_t>(rng.range(0, 9));
  uint32_t burst = kind < 6 ? kIncr : (kind < 8 ? kWrap : kFixed);
  uint32_t len = 0;
  uint64_t offset = rng.range(0, 4095) & ~static_cast<uint64_t>(bytes - 1);
  if (burst == kIncr) {
    uint32_t pick = static_cast<uint32_t>(rng.range(0, 99));
    len = pick < 70 ? rng.range(0, 7) : (pick < 95 ? rng.range(8, 31) : rng.range(32, 255));
    uint32_t max_beats = static_cast<uint32_t>((4096 - offset) / bytes);
    len = std::min(len, max_beats - 1);
    if (rng.chance(0.3)) offset += rng.range(0, bytes - 1);
  } else if (burst == kWrap) {
    static const uint32_t wrap_len[] = {1, 3, 7, 15};
    len = wrap_len[rng.range(0, 3)];
  } else {
    len = static_cast<uint32_t>(rng.range(0, 15));
    if (rng.chance(0.2)) offset += rng.range(0, bytes - 1);
  }
  TxnP txn = h.make(node, write, addr + offset, len, size, burst, id, qos, rng);
  if (write && rng.chance(0.2)) {
    for (auto& beat : txn->w) beat.strb &= static_cast<uint32_t>(rng.next());
  }
  return txn;
}

// Offer traffic at a rate in flits per node per network cycle
void start_traffic(Harness& h, int node, std::shared_ptr<Traffic> traffic) {
  Manager& manager = *h.managers[node];
  double tile_cycle = h.topo.has_cdc ? 1.5 : 1.0;
  auto average = std::make_shared<double>(traffic->aligned ? 6.0 : 5.0);
  manager.generator = [&h, traffic, tile_cycle, average](Manager& m) {
    if (!traffic->on || m.queued() >= traffic->max_queue) return;
    double p = traffic->rate * tile_cycle / *average;
    while (p > 0 && m.queued() < traffic->max_queue) {
      if (!m.rng().chance(std::min(p, 1.0))) break;
      TxnP txn = random_txn(h, m.node(), *traffic, m.rng());
      double flits = static_cast<double>(std::max<uint64_t>(h.model->flits_of(txn), 2));
      *average = 0.99 * *average + 0.01 * flits;
      m.push(txn);
      p -= 1.0;
    }
  };
}

void stop_traffic(Harness& h) {
  for (auto& manager : h.managers) {
    if (manager) manager->generator = nullptr;
  }
}

void backpressure(Harness& h, double level) {
  for (auto& manager : h.managers) {
    if (!manager) continue;
    manager->p_valid = 1.0 - level;
    manager->p_r_ready = 1.0 - level;
    manager->p_b_ready = 1.0 - level;
  }
  for (auto& sub : h.subordinates) {
    if (!sub) continue;
    sub->p_ready = 1.0 - level;
    sub->p_valid = 1.0 - level;
  }
}

int default_tenant(const Topology& topo, int node) {
  int ordinal = 0;
  for (int n = 0; n < node; ++n) ordinal += topo.has_initiator(n);
  return ordinal % 8;
}

void configure(Harness& h, bool open) {
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.topo.has_initiator(node)) h.set_tenant(node, default_tenant(h.topo, node));
  }
  if (open) h.fw_region(0, 0, 0xFFFFFFF, 0xFF, 0xFF);
}

// Reset, release, check identity and build, program tenants and the firewall
void bring_up(Harness& h, bool open = true) {
  h.run(10);
  for (int node = 0; node < h.topo.nodes(); ++node) h.set_tile_reset(node, false);
  h.set_noc_reset(false);
  uint32_t id = h.reg_read(kRegId);
  h.check(id == 0x57500100, "ID register reads " + hex(id));
  uint32_t build = h.reg_read(kRegBuild);
  uint32_t expected = (h.topo.mesh_x & 7) | ((h.topo.mesh_y & 7) << 3) | ((h.topo.hop_limit & 7) << 6) |
                      (h.topo.has_regulators << 9) | (h.topo.has_cdc << 10);
  h.check((build & 0x7FF) == expected, "BUILD register reads " + hex(build) + ", expected " + hex(expected));
  configure(h, open);
}

void report(Harness& h, uint64_t from, uint64_t to) {
  std::vector<uint64_t> flits(h.topo.nodes(), 0);
  std::vector<std::vector<uint64_t>> latency(2);
  uint64_t total = 0;
  for (const DoneRecord& record : h.done_log) {
    if (record.noc_done < from || record.noc_done >= to) continue;
    flits[record.node] += record.flits;
    total += record.flits;
    latency[record.tclass].push_back(record.latency);
  }
  std::printf("delivered flits per node (request and response packets of completed transactions):\n");
  for (int node = 0; node < h.topo.nodes(); ++node) {
    std::printf("  node %2d: %8llu%s", node, static_cast<unsigned long long>(flits[node]),
                node % 6 == 5 || node + 1 == h.topo.nodes() ? "\n" : "");
  }
  double cycles = static_cast<double>(std::max<uint64_t>(to - from, 1));
  std::printf("throughput: %.3f flits per node per cycle over %llu cycles\n",
              total / cycles / h.topo.nodes(), static_cast<unsigned long long>(to - from));
  static const char* names[] = {"latency", "bulk"};
  for (int tclass = 0; tclass < 2; ++tclass) {
    auto& list = latency[tclass];
    if (list.empty()) {
      std::printf("class %-7s: no transactions\n", names[tclass]);
      continue;
    }
    std::sort(list.begin(), list.end());
    double mean = std::accumulate(list.begin(), list.end(), 0.0) / list.size();
    uint64_t p99 = list[std::min(list.size() - 1, static_cast<size_t>(std::ceil(0.99 * list.size())) - 1)];
    std::printf("class %-7s: %zu transactions, mean latency %.1f, 99th percentile %llu cycles\n",
                names[tclass], list.size(), mean, static_cast<unsigned long long>(p99));
  }
}

double throughput(Harness& h, uint64_t from, uint64_t to) {
  uint64_t total = 0;
  for (const DoneRecord& record : h.done_log) {
    if (record.noc_done >= from && record.noc_done < to) total += record.flits;
  }
  return static_cast<double>(total) / static_cast<double>(to - from) / h.topo.nodes();
}

uint64_t p99_of(std::vector<uint64_t> list) {
  if (list.empty()) return 0;
  std::sort(list.begin(), list.end());
  return list[std::min(list.size() - 1, static_cast<size_t>(std::ceil(0.99 * list.size())) - 1)];
}

int first_compute(const Topology& topo) { return topo.kind_node(kCompute, 0); }

// Error log of one node
struct ErrLog {
  uint64_t addr;
  uint32_t info;
  uint32_t count;
  bool valid() const { return info >> 31; }
  uint32_t kind() const { return (info >> 12) & 7; }
  uint32_t tenant() const { return (info >> 8) & 7; }
  uint32_t id() const { return info & 0xFF; }
  bool overflow() const { return (info >> 30) & 1; }
};

ErrLog read_log(Harness& h, int node) {
  ErrLog log;
  log.addr = h.reg_read(node_reg(node, kNodeErrAddrLo)) |
             (static_cast<uint64_t>(h.reg_read(node_reg(node, kNodeErrAddrHi)) & 0xFF) << 32);
  log.info = h.reg_read(node_reg(node, kNodeErrInfo));
  log.count = h.reg_read(node_reg(node, kNodeErrCount)) & 0xFFFF;
  return log;
}

void clear_log(Harness& h, int node) { h.reg_write(node_reg(node, kNodeErrInfo), 0x80000000u); }

void expect_log(Harness& h, int node, uint32_t kind, uint32_t id, uint32_t count,
                const std::vector<uint64_t>& addrs) {
  ErrLog log = read_log(h, node);
  std::string where = "error log of node " + std::to_string(node) + ": ";
  h.check(log.valid(), where + "VALID not set");
  h.check(log.kind() == kind, where + "kind " + std::to_string(log.kind()) + ", expected " + std::to_string(kind));
  h.check(log.id() == id, where + "ID " + hex(log.id()) + ", expected " + hex(id));
  h.check(log.tenant() == static_cast<uint32_t>(h.model->tenant(node)), where + "tenant " + std::to_string(log.tenant()));
  h.check(log.count == count, where + "count " + std::to_string(log.count) + ", expected " + std::to_string(count));
  h.check(log.overflow() == (count > 1), where + "OVERFLOW " + std::to_string(log.overflow()));
  h.check(std::find(addrs.begin(), addrs.end(), log.addr) != addrs.end(), where + "address " + hex(log.addr));
  uint32_t pending = h.reg_read(kRegErrPendingLo);
  h.check((pending >> node) & 1, where + "ERR_PENDING bit not set");
}

void check_resp(Harness& h, const TxnP& txn, uint8_t resp, const std::string& what) {
  if (txn->write) {
    h.check(txn->b.resp == resp, what + ": B " + resp_name(txn->b.resp) + ", expected " + resp_name(resp));
    return;
  }
  for (size_t beat = 0; beat < txn->r.size(); ++beat) {
    if (txn->r[beat].resp != resp) {
      h.check(false, what + ": beat " + std::to_string(beat) + " " + resp_name(txn->r[beat].resp) +
                         ", expected " + resp_name(resp));
      return;
    }
  }
}

// Directed and random cases

void test_random_traffic(Harness& h) {
  bring_up(h);
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.subordinates[node]) continue;
    uint64_t page = (h.topo.target_base(node) >> 12) + 4;
    h.subordinates[node]->error_pages.insert(page);
    h.model->set_error_page(page);
    h.subordinates[node]->lat_min = 0;
    h.subordinates[node]->lat_max = 30;
  }
  backpressure(h, 0.3);
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 0.4;
  traffic->decode_errors = 0.03;
  traffic->error_pages = 0.03;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  uint64_t start = h.noc_cycle;
  uint64_t cycles = std::min<uint64_t>(h.opt.cycles, 8000);
  for (uint64_t done = 0; done < cycles; done += 2000) {
    h.run(2000);
    std::printf("random_traffic: cycle %llu, %zu transactions completed\n",
                static_cast<unsigned long long>(h.noc_cycle), h.done_log.size());
  }
  stop_traffic(h);
  h.wait_idle(20000);
  report(h, start, h.noc_cycle);
  h.check(h.done_log.size() > 200, "random_traffic completed only " + std::to_string(h.done_log.size()));
}

void test_decode_error_order(Harness& h) {
  bring_up(h);
  int node = first_compute(h.topo);
  int hbm = h.topo.kind_node(kHbm, 0);
  Rng rng(h.opt.seed);
  h.subordinates[hbm]->latency_of = [](const Ax&) { return 150u; };
  uint64_t hbm_base = h.topo.target_base(hbm);
  uint64_t bad = 0x6000001000ull;
  std::vector<TxnP> reads = {
      h.make(node, false, hbm_base + 0x1000, 3, 5, kIncr, 5, 0, rng),
      h.make(node, false, bad, 7, 5, kIncr, 5, 0, rng),
      h.make(node, false, hbm_base + 0x1100, 1, 5, kIncr, 5, 0, rng),
      h.make(node, false, bad + 0x40, 15, 2, kIncr, 5, 0, rng),
      h.make(node, false, hbm_base + 0x1200, 0, 5, kIncr, 5, 0, rng),
  };
  for (auto& txn : reads) h.send(txn);
  h.wait_done(reads, 5000, "same-ID reads with decode errors");
  for (size_t i = 1; i < reads.size(); ++i) {
    h.check(reads[i]->t_r_first > reads[i - 1]->t_done,
            "read " + std::to_string(i) + " returned before read " + std::to_string(i - 1) + " of the same ID");
  }
  check_resp(h, reads[1], kDecErr, "decode-error read");
  check_resp(h, reads[3], kDecErr, "narrow decode-error read");
  std::vector<TxnP> writes = {
      h.make(node, true, hbm_base + 0x1000, 3, 5, kIncr, 5, 0, rng),
      h.make(node, true, bad + 0x80, 5, 5, kIncr, 5, 0, rng),
      h.make(node, true, hbm_base + 0x1080, 0, 5, kIncr, 5, 0, rng),
  };
  for (auto& txn : writes) h.send(txn);
  h.wait_done(writes, 5000, "same-ID writes with a decode error");
  for (size_t i = 1; i < writes.size(); ++i) {
    h.check(writes[i]->t_done > writes[i - 1]->t_done, "B " + std::to_string(i) + " overtook its predecessor");
  }
  check_resp(h, writes[1], kDecErr, "decode-error write");
  expect_log(h, node, 1, 5, 3, {bad});
  h.check(h.irq(), "irq_error low with an error logged");
  clear_log(h, node);
  ErrLog log = read_log(h, node);
  h.check(!log.valid() && log.count == 0, "error log not cleared by writing VALID");
  h.run(5);
  h.check(!h.irq(), "irq_error high after the log was cleared");
}

void test_firewall_write_midburst(Harness& h) {
  bring_up(h, false);
  int node = first_compute(h.topo);
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t base = h.topo.target_base(hbm);
  Rng rng(h.opt.seed);
  h.fw_region(0, base >> 12, (base >> 12) + 0xFF, 0xFF, 0xFF);
  TxnP write = h.make(node, true, base + 0x2000, 7, 5, kIncr, 0x21, 0, rng);
  write->w_hold_beat = 4;
  h.send(write);
  h.run_until([&] { return write->w_sent == 4; }, 2000, "first chunk of W beats");
  h.run(300);
  h.fw_mask(0, 0xFF, 0x00);
  h.managers[node]->release_w();
  h.wait_done({write}, 3000, "write revoked between chunks");
  check_resp(h, write, kSlvErr, "write revoked between chunks");
  h.fw_mask(0, 0xFF, 0xFF);
  TxnP read = h.make(node, false, base + 0x2000, 7, 5, kIncr, 0x22, 0, rng);
  h.send(read);
  h.wait_done({read}, 3000, "read back");
  for (uint32_t beat = 0; beat < 8 && read->r.size() == 8; ++beat) {
    for (uint32_t lane = 0; lane < 32; ++lane) {
      uint8_t expected = beat < 4 ? write->w[beat].data[lane] : Model::initial_byte(base + 0x2000 + beat * 32 + lane);
      if (read->r[beat].data[lane] != expected) {
        h.check(false, "byte " + std::to_string(beat * 32 + lane) + " after the revoked write: " +
                           (beat < 4 ? "first chunk not written" : "second chunk written"));
        beat = 8;
        break;
      }
    }
  }
  expect_log(h, node, 4, 0x21, 1, {base + 0x2000, base + 0x2080});
}

void test_firewall_write_wstall(Harness& h) {
  bring_up(h, false);
  int node = first_compute(h.topo);
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t base = h.topo.target_base(hbm);
  Rng rng(h.opt.seed);
  h.fw_region(0, base >> 12, (base >> 12) + 0xFF, 0xFF, 0xFF);
  TxnP write = h.make(node, true, base + 0x3000, 3, 5, kIncr, 0x31, 0, rng);
  write->w_hold_beat = 0;
  h.send(write);
  h.run_until([&] { return write->t_issue != kNever; }, 2000, "AW of the stalled write");
  h.run(100);
  h.fw_mask(0, 0xFF, 0x00);
  h.managers[node]->release_w();
  h.wait_done({write}, 3000, "write revoked while W stalled");
  check_resp(h, write, kSlvErr, "write revoked while W stalled");
  h.fw_mask(0, 0xFF, 0xFF);
  TxnP read = h.make(node, false, base + 0x3000, 3, 5, kIncr, 0x32, 0, rng);
  h.send(read);
  h.wait_done({read}, 3000, "read back");
  expect_log(h, node, 4, 0x31, 1, {base + 0x3000});
}

void test_firewall_read_held(Harness& h) {
  bring_up(h, false);
  int node = first_compute(h.topo);
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t base = h.topo.target_base(hbm);
  Rng rng(h.opt.seed);
  h.fw_region(0, base >> 12, (base >> 12) + 0xFF, 0xFF, 0xFF);

  // Drain bit follows a packet in flight across a region write
  h.subordinates[hbm]->latency_of = [base](const Ax& ax) { return (ax.addr >> 12) == (base >> 12) + 5 ? 300u : 2u; };
  TxnP slow = h.make(node, false, base + 0x5000, 0, 5, kIncr, 0x40, 0, rng);
  h.send(slow);
  h.run_until([&] { return slow->t_issue != kNever; }, 2000, "AR of the slow read");
  h.run(30);
  h.fw_region(3, 0, 0, 0, 0, false);
  uint32_t drain = h.reg_read(kRegDrainLo);
  h.check((drain >> node) & 1, "DRAIN bit clear with a read in flight across a region write");
  h.check(!slow->done, "slow read finished before the drain check");
  h.wait_done({slow}, 3000, "slow read");
  h.run(50);
  drain = h.reg_read(kRegDrainLo);
  h.check(((drain >> node) & 1) == 0, "DRAIN bit still set after the read completed");

  // A latency-class read waits behind a bulk read of its ID, then meets the new regions
  TxnP bulk = h.make(node, false, base + 0x5040, 0, 5, kIncr, 0x47, 0, rng);
  h.send(bulk);
  h.run_until([&] { return bulk->t_issue != kNever; }, 2000, "AR of the slow bulk read");
  TxnP read = h.make(node, false, base + 0x7000, 1, 5, kIncr, 0x47, 15, rng);
  h.send(read);
  h.run(100);
  h.check(!read->done, "latency read finished while a bulk read of its ID was live");
  h.fw_mask(0, 0x00, 0xFF);
  h.wait_done({bulk, read}, 3000, "held read after the region change");
  check_resp(h, bulk, kOkay, "bulk read injected before the region change");
  check_resp(h, read, kSlvErr, "read held across the region change");
  expect_log(h, node, 3, 0x47, 1, {base + 0x7000});
}

void test_exclusive_pairs(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  int node = first_compute(h.topo);
  int host = h.topo.kind_node(kHost, 0);
  int periph = h.topo.kind_node(kPeriph, 0);
  uint64_t hbm = h.topo.target_base(h.topo.kind_node(kHbm, 0));
  auto exclusive = [&](int from, bool write, uint64_t addr, uint32_t len, uint32_t size, uint32_t id) {
    TxnP txn = h.make(from, write, addr, len, size, kIncr, id, 0, rng);
    txn->ax.lock = true;
    h.send(txn);
    h.wait_done({txn}, 3000, "exclusive access");
    return txn;
  };

  // Pair that succeeds
  TxnP read = exclusive(node, false, hbm + 0x8000, 1, 5, 3);
  check_resp(h, read, kExOkay, "exclusive read");
  TxnP write = exclusive(node, true, hbm + 0x8000, 1, 5, 3);
  check_resp(h, write, kExOkay, "exclusive write after its read");

  // Pair broken by another initiator's write
  read = exclusive(node, false, hbm + 0x8000, 1, 5, 3);
  TxnP other = h.make(host, true, hbm + 0x8000, 0, 5, kIncr, 3, 0, rng);
  h.send(other);
  h.wait_done({other}, 3000, "intervening write");
  write = exclusive(node, true, hbm + 0x8000, 1, 5, 3);
  check_resp(h, write, kOkay, "exclusive write after another write");
  TxnP check = h.make(node, false, hbm + 0x8000, 1, 5, kIncr, 4, 0, rng);
  h.send(check);
  h.wait_done({check}, 3000, "read back");

  // Narrow initiator and narrow target
  read = exclusive(periph, false, hbm + 0x9000, 3, 3, 6);
  write = exclusive(periph, true, hbm + 0x9000, 3, 3, 6);
  check_resp(h, write, kExOkay, "narrow initiator exclusive write");
  uint64_t narrow = h.topo.target_base(periph);
  read = exclusive(node, false, narrow + 0x100, 0, 5, 7);
  check_resp(h, read, kExOkay, "exclusive read of a narrow target");
  write = exclusive(node, true, narrow + 0x100, 0, 5, 7);
  check_resp(h, write, kExOkay, "exclusive write of a narrow target");
}

// Reads queued during reset are presented in the first cycle the port is out of reset
std::vector<TxnP> first_cycle_accesses(Harness& h, Rng& rng) {
  std::vector<TxnP> txns;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.managers[node]) continue;
    uint64_t addr = h.topo.target_base(h.topo.kind_node(kHbm, 0)) + 0xA000 + node * 0x100;
    TxnP read = h.make(node, false, addr, 1, h.topo.is_narrow(node) ? 3 : 5, kIncr, 1, 0, rng);
    h.managers[node]->p_valid = 1.0;
    h.send(read);
    txns.push_back(read);
  }
  return txns;
}

void run_traffic(Harness& h, uint64_t cycles, double rate) {
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = rate;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  h.run(cycles);
  stop_traffic(h);
}

void test_reset_noc_idle(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  run_traffic(h, 1000, 0.2);
  h.wait_idle(20000);
  h.set_noc_reset(true);
  h.run(20);
  std::vector<TxnP> first = first_cycle_accesses(h, rng);
  h.run(5);
  h.set_noc_reset(false);
  h.wait_done(first, 5000, "first accesses after the network reset");
  for (auto& txn : first) check_resp(h, txn, kSlvErr, "access before the firewall was programmed");
  h.check(h.reg_read(kRegFwCtrl) == 1, "FW_CTRL not back to its reset value");
  configure(h, true);
  backpressure(h, 0.2);
  run_traffic(h, 2000, 0.3);
  h.wait_idle(20000);
}

void test_reset_noc_tiles_traffic(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  backpressure(h, 0.2);
  run_traffic(h, 1500, 0.4);
  h.set_noc_reset(true);
  for (int node = 0; node < h.topo.nodes(); ++node) h.set_tile_reset(node, true);
  h.run(20);
  std::vector<TxnP> first = first_cycle_accesses(h, rng);
  for (int node = 0; node < h.topo.nodes(); ++node) h.set_tile_reset(node, false);
  h.set_noc_reset(false);
  h.wait_done(first, 5000, "first accesses after the resets");
  for (auto& txn : first) check_resp(h, txn, kSlvErr, "access before the firewall was programmed");
  configure(h, true);
  run_traffic(h, 2000, 0.4);
  h.wait_idle(20000);
}

void test_reset_tile_initiator(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  int node = first_compute(h.topo);
  backpressure(h, 0.2);
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 0.4;
  for (int n = 0; n < h.topo.nodes(); ++n) {
    if (h.managers[n]) start_traffic(h, n, traffic);
  }
  h.run(1500);
  h.check(h.managers[node]->outstanding() > 0, "no request outstanding at the reset initiator");
  h.managers[node]->generator = nullptr;
  h.set_tile_reset(node, true);
  h.run(20);
  uint64_t hbm = h.topo.target_base(h.topo.kind_node(kHbm, 0));
  std::vector<TxnP> first;
  for (uint32_t id = 0; id < 4; ++id) {
    first.push_back(h.make(node, false, hbm + 0x100 * id, 3, 5, kIncr, id, 0, rng));
    first.push_back(h.make(node, true, hbm + 0xB000 + 0x100 * id, 1, 5, kIncr, id, 0, rng));
  }
  h.managers[node]->p_valid = 1.0;
  for (auto& txn : first) h.send(txn);
  h.set_tile_reset(node, false);
  h.wait_done(first, 5000, "first accesses after the initiator reset");
  for (auto& txn : first) check_resp(h, txn, kOkay, "access after the initiator reset");
  start_traffic(h, node, traffic);
  h.run(1500);
  stop_traffic(h);
  h.wait_idle(20000);
}

void test_reset_tile_target(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  int hbm = h.topo.kind_node(kHbm, 0);
  h.subordinates[hbm]->lat_min = 20;
  h.subordinates[hbm]->lat_max = 80;
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 0.4;
  traffic->fixed_target = hbm;
  for (int n = 0; n < h.topo.nodes(); ++n) {
    if (h.managers[n]) start_traffic(h, n, traffic);
  }
  h.run(1500);
  h.set_tile_reset(hbm, true);
  h.run(30);
  std::vector<TxnP> during;
  int node = first_compute(h.topo);
  during.push_back(h.make(node, false, h.topo.target_base(hbm) + 0xC000, 1, 5, kIncr, 0x60, 0, rng));
  h.send(during.back());
  h.wait_done(during, 3000, "read to a target in reset");
  check_resp(h, during.back(), kSlvErr, "read to a target in reset");
  h.set_tile_reset(hbm, false);
  h.run(1500);
  stop_traffic(h);
  h.wait_idle(20000);
  h.subordinates[hbm]->lat_min = 0;
  h.subordinates[hbm]->lat_max = 4;
  TxnP after = h.make(node, false, h.topo.target_base(hbm) + 0xC000, 1, 5, kIncr, 0x61, 0, rng);
  h.send(after);
  h.wait_done({after}, 3000, "read after the target reset");
  check_resp(h, after, kOkay, "read after the target reset");
}

// Drop each node's tile reset between two network edges under traffic. Until the next edge the
// node's interfaces must see neither the reset nor any change of the tile's handshakes.
void test_reset_tile_edge(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  backpressure(h, 0.2);
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 0.4;
  for (int n = 0; n < h.topo.nodes(); ++n) {
    if (h.managers[n]) start_traffic(h, n, traffic);
  }
  h.run(1000);
  int dropped = 0;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.topo.kind[node] == kNone) continue;
    if (h.managers[node]) h.managers[node]->generator = nullptr;

    // Stop a quarter, half or three quarters of a network cycle after an edge
    uint64_t phase = 3 * rng.range(1, 3);
    while (h.tick % 12 != phase) h.step();
    auto before = h.tile_gate_state(node);
    h.drop_tile_reset_pin(node);
    auto after = h.tile_gate_state(node);
    h.check(!before.empty() && before.size() == after.size(),
            "node " + std::to_string(node) + ": interface signals not found");
    for (size_t i = 0; i < before.size() && i < after.size(); ++i) {
      h.check(before[i].second == after[i].second,
              "node " + std::to_string(node) + ": " + before[i].first +
                  " changed with the tile reset input before the next network edge");
    }
    std::printf("reset_tile_edge: node %d reset %llu ticks after an edge, %zu signals watched\n", node,
                static_cast<unsigned long long>(phase), before.size());
    ++dropped;

    // Finish the reset as usual, then bring the tile back under traffic
    h.set_tile_reset(node, true);
    h.run(30);
    h.set_tile_reset(node, false);
    h.run(200);
    if (h.managers[node]) start_traffic(h, node, traffic);
    h.run(300);
  }
  h.check(dropped > 0, "no node with an interface");
  stop_traffic(h);
  h.wait_idle(20000);
}

void test_target_fence(Harness& h) {
  bring_up(h);
  h.reg_write(kRegStallLimit, 300);
  int hbm = h.topo.kind_node(kHbm, 0);
  int periph = h.topo.kind_node(kPeriph, 0);
  int host = h.topo.kind_node(kHost, 0);
  auto victim = std::make_shared<Traffic>();
  victim->rate = 0.2;
  victim->fixed_target = hbm;
  auto other = std::make_shared<Traffic>();
  other->rate = 0.2;
  other->fixed_target = periph;
  start_traffic(h, periph, victim);
  start_traffic(h, host, other);
  h.run(1000);

  // Stop the subordinate and wait for the fence
  h.subordinates[hbm]->stopped = true;
  h.model->disrupt_begin(hbm, h.tick);
  uint64_t stop_cycle = h.noc_cycle;
  bool fenced = h.run_until(
      [&] {
        if (h.noc_cycle % 50) return false;
        return ((h.reg_read(kRegFencedLo) >> hbm) & 1) != 0;
      },
      5000, "fence of the stopped target");
  std::printf("target_fence: fenced %llu cycles after the subordinate stopped\n",
              static_cast<unsigned long long>(h.noc_cycle - stop_cycle));
  h.check(fenced && h.irq(), "irq_error low while a target is fenced");
  size_t before = h.done_log.size();
  uint64_t from = h.noc_cycle;
  h.run(2000);
  uint64_t host_done = 0;
  uint64_t fenced_done = 0;
  for (size_t i = before; i < h.done_log.size(); ++i) {
    host_done += h.done_log[i].node == host;
    fenced_done += h.done_log[i].node == periph;
  }
  std::printf("target_fence: %llu host and %llu fenced-target transactions completed in %llu cycles\n",
              static_cast<unsigned long long>(host_done), static_cast<unsigned long long>(fenced_done),
              static_cast<unsigned long long>(h.noc_cycle - from));
  h.check(host_done > 20, "other tenant's traffic stalled during the fence");
  h.check(fenced_done > 5, "requests to the fenced target not answered");

  // Recover: reset the subordinate, clear the fence
  h.managers[periph]->generator = nullptr;
  h.wait_node_idle(periph, 5000);
  h.set_tile_reset(hbm, true);
  h.run(10);
  h.subordinates[hbm]->stopped = false;
  h.set_tile_reset(hbm, false);
  h.run(20);
  h.reg_write(kRegFencedLo, 1u << hbm);
  h.model->disrupt_end(hbm, h.tick);
  h.check(((h.reg_read(kRegFencedLo) >> hbm) & 1) == 0, "FENCED bit not cleared by writing 1");
  h.run(5);
  h.check(!h.irq(), "irq_error high after the fence was cleared");
  start_traffic(h, periph, victim);
  h.run(1500);
  stop_traffic(h);
  h.wait_idle(20000);
}

// Check the regulator registers, zero at reset and read back, or zero without regulators
void check_regulator_registers(Harness& h, int node) {
  static const uint16_t offsets[] = {0x20, 0x24, 0x28, 0x30, 0x34, 0x38};
  static const uint32_t values[] = {0xBEEF, 0xABCDE, 0x0ABC0003, 0x1234, 0x54321, 0x05A50002};
  for (int i = 0; i < 6; ++i) {
    uint16_t addr = node_reg(node, offsets[i]);
    uint32_t value = h.reg_read(addr);
    h.check(value == 0, "regulator register " + hex(addr) + " reads " + hex(value) + " after reset");
    h.reg_write(addr, values[i]);
    value = h.reg_read(addr);
    uint32_t expected = h.topo.has_regulators ? values[i] : 0;
    h.check(value == expected, "regulator register " + hex(addr) + " reads " + hex(value) + " after writing " +
                                   hex(values[i]) + ", expected " + hex(expected));
  }
  for (int i = 5; i >= 0; --i) h.reg_write(node_reg(node, offsets[i]), 0);
}

void test_registers(Harness& h) {
  bring_up(h);
  bool err = false;
  h.check(h.reg_read(kRegAging) == (32u | (128u << 16)), "AGING reset value");
  h.check(h.reg_read(kRegStallLimit) == 4096, "STALL_LIMIT reset value");
  h.check(h.reg_read(kRegIrqEnable) == 3, "IRQ_ENABLE reset value");
  h.check(h.reg_read(kRegFwCtrl) == 1, "FW_CTRL reset value");
  uint32_t value = h.reg_read(0x0040, &err);
  h.check(err && value == 0, "unlisted address not answered with PSLVERR and zero data");
  h.reg_write(0x0044, 0x1234, 0xF, &err);
  h.check(err, "write to an unlisted address not answered with PSLVERR");
  h.reg_write(kRegId, 0);
  h.check(h.reg_read(kRegId) == 0x57500100, "write to ID changed it");
  h.reg_write(kRegAging, 0xFFFFFFFF, 0x1);
  value = h.reg_read(kRegAging);
  h.check(value == (0xFFu | (128u << 16)), "PSTRB byte write of AGING gives " + hex(value));
  h.reg_write(kRegAging, 32u | (128u << 16));
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.topo.has_initiator(node)) {
      h.check(h.reg_read(node_reg(node, kNodeThreshold)) == 8, "CLASS_THRESHOLD reset value of node " + std::to_string(node));
      check_regulator_registers(h, node);
    } else {
      h.reg_write(node_reg(node, kNodeTenant), 5);
      h.check(h.reg_read(node_reg(node, kNodeTenant)) == 0, "node without initiator keeps a TENANT write");
      h.reg_write(node_reg(node, kNodeLatRate), 0x100);
      h.check(h.reg_read(node_reg(node, kNodeLatRate)) == 0, "node without initiator keeps a LAT_RATE write");
    }
  }

  // Traffic with decode errors, then counters against the model. The initiators take every
  // response at once, so the port latency exceeds the block's own figure only by the crossing.
  backpressure(h, 0.2);
  for (auto& manager : h.managers) {
    if (!manager) continue;
    manager->p_r_ready = 1.0;
    manager->p_b_ready = 1.0;
  }
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 0.3;
  traffic->decode_errors = 0.05;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  h.run(3000);
  stop_traffic(h);
  h.wait_idle(20000);
  h.run(20);
  bool any_error = false;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.managers[node]) continue;
    std::string name = "node " + std::to_string(node) + " ";
    for (int tclass = 0; tclass < 2; ++tclass) {
      uint16_t base = tclass == 0 ? kNodeLatCompleted : kNodeBulkCompleted;
      uint32_t completed = h.reg_read(node_reg(node, base));
      uint64_t sum = h.reg_read(node_reg(node, base + 4)) |
                     (static_cast<uint64_t>(h.reg_read(node_reg(node, base + 8)) & 0xFFFF) << 32);
      uint32_t max = h.reg_read(node_reg(node, base + 12));
      uint64_t expected = h.model->completed(node, tclass);
      h.check(completed == expected, name + (tclass ? "BULK" : "LAT") + "_COMPLETED " + std::to_string(completed) +
                                         ", model " + std::to_string(expected));
      uint64_t port_sum = 0;
      uint64_t port_max = 0;
      for (const DoneRecord& record : h.done_log) {
        if (record.node != node || record.tclass != tclass) continue;
        port_sum += record.latency;
        port_max = std::max(port_max, record.latency);
      }
      // The block counts from its side of the clock crossing, so its figures never exceed the port's
      if (expected) {
        h.check(sum <= port_sum + 2 * expected && sum >= expected,
                name + "latency sum " + std::to_string(sum) + " against " + std::to_string(port_sum) + " at the port");
        h.check(max <= port_max + 2 && max * expected >= sum,
                name + "latency max " + std::to_string(max) + " against " + std::to_string(port_max) + " at the port");
      }
    }
    uint32_t count = h.reg_read(node_reg(node, kNodeErrCount)) & 0xFFFF;
    uint64_t expected = std::min<uint64_t>(h.model->errors_logged(node), 0xFFFF);
    h.check(count == expected, name + "ERR_COUNT " + std::to_string(count) + ", model " + std::to_string(expected));
    any_error |= expected > 0;
  }
  h.check(h.irq() == any_error, "irq_error does not follow the error logs");
  h.reg_write(kRegIrqEnable, 0x2);
  h.run(3);
  h.check(!h.irq(), "irq_error high with ERROR_LOG interrupts disabled");
  h.reg_write(kRegIrqEnable, 0x3);
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.managers[node]) continue;
    clear_log(h, node);
    h.reg_write(node_reg(node, kNodeLatCompleted), 0);
    h.check(h.reg_read(node_reg(node, kNodeLatCompleted)) == 0, "LAT_COMPLETED not cleared by a write");
    h.check(h.reg_read(node_reg(node, kNodeLatCompleted + 12)) == 0, "LAT_LATENCY_MAX not cleared with the count");
  }
  h.check(h.reg_read(kRegErrPendingLo) == 0, "ERR_PENDING set after every log was cleared");
  h.run(3);
  h.check(!h.irq(), "irq_error high after every log was cleared");
}

// Read and write tables fill to 64 and 32 transactions of two chunks each
void test_outstanding_limits(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  int node = first_compute(h.topo);
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t base = h.topo.target_base(hbm);
  Subordinate& sub = *h.subordinates[hbm];
  sub.hold_responses = true;
  sub.p_ready = 1.0;
  h.managers[node]->p_valid = 1.0;
  // Behind full tables the port queues two more of each, and the crossing FIFO four more
  const uint32_t spare = h.topo.has_cdc ? 6 : 2;
  std::vector<TxnP> reads;
  for (uint32_t i = 0; i < 64 + spare + 1; ++i) {
    reads.push_back(h.make(node, false, base + 0x10000 + i * 0x100, 7, 5, kIncr, i % 16, 0, rng));
    h.send(reads.back());
  }
  h.run_until([&] { return reads[63]->t_issue != kNever; }, 2000, "64 reads accepted");
  h.run(200);
  h.check(reads[64 + spare]->t_issue == kNever, "a read beyond the table and its queues was accepted");
  std::vector<TxnP> writes;
  for (uint32_t i = 0; i < 32 + spare + 1; ++i) {
    writes.push_back(h.make(node, true, base + 0x20000 + i * 0x100, 7, 5, kIncr, i % 16, 0, rng));
    h.send(writes.back());
  }
  h.run_until([&] { return writes[31]->t_issue != kNever; }, 3000, "32 writes accepted");
  h.run(200);
  h.check(writes[32 + spare]->t_issue == kNever, "a write beyond the table and its queues was accepted");
  sub.hold_responses = false;
  h.wait_done(reads, 20000, "every read of 256 bytes");
  h.wait_done(writes, 20000, "every write of 256 bytes");
}

void test_same_id_reverse(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  if (h.topo.kind_count(kHbm) < 2) {
    h.check(false, "same_id_reverse_hbm needs two HBM ports");
    return;
  }
  int hbm0 = h.topo.kind_node(kHbm, 0);
  int hbm1 = h.topo.kind_node(kHbm, 1);
  int node = first_compute(h.topo);
  h.subordinates[hbm0]->latency_of = [](const Ax&) { return 300u; };
  h.subordinates[hbm1]->latency_of = [](const Ax&) { return 1u; };
  uint64_t base0 = h.topo.target_base(hbm0);
  uint64_t base1 = h.topo.target_base(hbm1);
  std::vector<TxnP> reads = {
      h.make(node, false, base0 + 0x1000, 3, 5, kIncr, 9, 0, rng),
      h.make(node, false, base1 + 0x1000, 3, 5, kIncr, 9, 0, rng),
      h.make(node, false, base0 + 0x1040, 7, 5, kIncr, 9, 0, rng),
      h.make(node, false, base1 + 0x1F00, 15, 4, kIncr, 9, 0, rng),
  };
  std::vector<TxnP> writes = {
      h.make(node, true, base0 + 0x3000, 3, 5, kIncr, 9, 0, rng),
      h.make(node, true, base1 + 0x3000, 3, 5, kIncr, 9, 0, rng),
  };
  for (auto& txn : reads) h.send(txn);
  for (auto& txn : writes) h.send(txn);
  h.wait_done(reads, 10000, "same-ID reads across two HBM ports");
  h.wait_done(writes, 10000, "same-ID writes across two HBM ports");
  for (size_t i = 1; i < reads.size(); ++i) {
    h.check(reads[i]->t_r_first > reads[i - 1]->t_done, "read " + std::to_string(i) + " returned before read " +
                                                            std::to_string(i - 1) + " of the same ID");
  }
  h.check(writes[1]->t_done > writes[0]->t_done, "B of the fast port overtook the slow port's B");
  h.check(h.subordinates[hbm1]->reads_served >= 2 && h.subordinates[hbm0]->reads_served >= 2,
          "subordinates did not serve both reads");
}

// Synthetic traffic of the command line and the saturation figure
void run_pattern(Harness& h, double rate, uint64_t warmup, uint64_t cycles, const std::string& pattern) {
  bring_up(h);
  for (auto& sub : h.subordinates) {
    if (!sub) continue;
    sub->lat_min = 0;
    sub->lat_max = 4;
    sub->p_ready = 1.0;
    sub->p_valid = 1.0;
  }
  for (auto& manager : h.managers) {
    if (!manager) continue;
    manager->p_valid = 1.0;
    manager->p_r_ready = 1.0;
    manager->p_b_ready = 1.0;
  }
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = rate;
  traffic->aligned = true;
  traffic->pattern = pattern;
  traffic->id_pool = 16;
  traffic->max_queue = 64;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  h.run(warmup);
  uint64_t from = h.noc_cycle;
  for (uint64_t done = 0; done < cycles; done += 1000) {
    h.run(std::min<uint64_t>(1000, cycles - done));
    std::printf("traffic: cycle %llu, %zu transactions completed\n", static_cast<unsigned long long>(h.noc_cycle),
                h.done_log.size());
  }
  uint64_t to = h.noc_cycle;
  stop_traffic(h);
  h.wait_idle(50000);
  report(h, from, to);
  std::printf("delivered: %.3f flits per node per cycle at %.2f offered per initiator\n", throughput(h, from, to),
              rate);
}

void test_figure_uniform(Harness& h) {
  uint64_t warmup = 500;
  uint64_t cycles = std::min<uint64_t>(h.opt.cycles, 3000);
  bring_up(h);
  for (auto& sub : h.subordinates) {
    if (!sub) continue;
    sub->lat_min = 0;
    sub->lat_max = 4;
    sub->p_ready = 1.0;
    sub->p_valid = 1.0;
  }
  for (auto& manager : h.managers) {
    if (!manager) continue;
    manager->p_valid = 1.0;
    manager->p_r_ready = 1.0;
    manager->p_b_ready = 1.0;
  }
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 1.0;
  traffic->aligned = true;
  traffic->id_pool = 16;
  traffic->max_queue = 64;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  h.run(warmup);
  uint64_t from = h.noc_cycle;
  bool probing = h.start_probe();
  h.check(probing, "throughput probe not available: " + h.probe->error());
  for (uint64_t done = 0; done < cycles; done += 500) {
    h.run(500);
    std::printf("figure_uniform: cycle %llu, %zu transactions completed\n",
                static_cast<unsigned long long>(h.noc_cycle), h.done_log.size());
  }
  uint64_t to = h.noc_cycle;
  h.report_probe();
  stop_traffic(h);
  h.wait_idle(50000);
  report(h, from, to);
  double figure = throughput(h, from, to);
  bool default_build = h.topo.hop_limit > 1;
  std::printf("FIGURE uniform_saturation_throughput: %.3f flits/node/cycle (target at least 0.35%s)\n", figure,
              default_build ? "" : " in the default build");
  if (default_build) h.check(figure >= 0.35, "uniform saturation throughput below 0.35");
}

// Regulators

// Bounded stream of aligned transactions from one initiator in one class
struct Stream {
  int target = 0;
  double write_share = 0.0;
  uint32_t qos = 0;
  uint32_t id_base = 0;
  uint32_t bytes = 128;
  size_t cap = 8;  // queued and outstanding
  bool on = true;
  std::vector<TxnP> live;
};
using StreamP = std::shared_ptr<Stream>;

void start_streams(Harness& h, int node, std::vector<StreamP> streams) {
  h.managers[node]->generator = [&h, streams](Manager& m) {
    for (const StreamP& stream : streams) {
      auto& live = stream->live;
      live.erase(std::remove_if(live.begin(), live.end(), [](const TxnP& t) { return t->done || t->orphan; }),
                 live.end());
      while (stream->on && live.size() < stream->cap) {
        uint32_t size = h.topo.is_narrow(m.node()) ? 3 : 5;
        uint32_t len = stream->bytes / (1u << size) - 1;
        uint64_t addr = h.topo.target_base(stream->target) + m.rng().range(0, 15) * 4096 + m.rng().range(0, 31) * 128;
        bool write = m.rng().chance(stream->write_share);
        uint32_t id = stream->id_base + static_cast<uint32_t>(m.rng().range(0, 3));
        TxnP txn = h.make(m.node(), write, addr, len, size, kIncr, id, stream->qos, m.rng());
        m.push(txn);
        live.push_back(txn);
      }
    }
  };
}

// Bytes per network cycle completed at one initiator in one class
double class_rate(Harness& h, int node, int tclass, uint64_t from, uint64_t to) {
  uint64_t bytes = 0;
  for (const DoneRecord& record : h.done_log) {
    if (record.node == node && record.tclass == tclass && record.noc_done >= from && record.noc_done < to) {
      bytes += record.bytes;
    }
  }
  return static_cast<double>(bytes) / static_cast<double>(to - from);
}

RegSetting regulator(uint32_t rate, uint32_t depth, bool enable = true, bool soft = false, uint32_t escalate = 0) {
  RegSetting setting;
  setting.rate = rate;
  setting.depth = depth;
  setting.enable = enable;
  setting.soft = soft;
  setting.escalate = escalate;
  return setting;
}

// Limit mode, a setting rewritten in mid-traffic, RATE 0, soft mode and disable, on one initiator
void test_regulator_modes(Harness& h) {
  bring_up(h);
  const Topology& topo = h.topo;
  int node = first_compute(topo);
  int hbm = topo.kind_node(kHbm, 0);
  int host = topo.kind_node(kHost, 0);
  bool regulated = topo.has_regulators;
  backpressure(h, 0.2);
  for (auto& sub : h.subordinates) {
    if (!sub) continue;
    sub->lat_min = 0;
    sub->lat_max = 8;
  }
  auto bulk = std::make_shared<Stream>();
  bulk->target = hbm;
  bulk->write_share = 0.5;
  bulk->cap = 12;
  auto latency = std::make_shared<Stream>();
  latency->target = host;
  latency->qos = 15;
  latency->id_base = 8;
  latency->bytes = 64;
  latency->cap = 4;
  start_streams(h, node, {bulk, latency});

  // Run one phase and measure both classes after the change-over
  struct Rates {
    double bulk;
    double latency;
    uint64_t from;
    uint64_t to;
  };
  auto phase = [&](const char* name, uint64_t cycles) {
    uint64_t start = h.noc_cycle;
    h.run(cycles);
    Rates rates{0, 0, start + 500, h.noc_cycle};
    rates.bulk = class_rate(h, node, 1, rates.from, rates.to);
    rates.latency = class_rate(h, node, 0, rates.from, rates.to);
    std::printf("regulator_modes: %-8s to cycle %llu, bulk %.2f and latency %.2f bytes per cycle\n", name,
                static_cast<unsigned long long>(h.noc_cycle), rates.bulk, rates.latency);
    return rates;
  };
  auto at_least = [&](double measured, double expected, const std::string& what) {
    h.check(measured >= 0.8 * expected,
            what + ": " + std::to_string(measured) + " bytes per cycle, expected at least 80% of " +
                                            std::to_string(expected));
  };

  Rates unlimited = phase("free", 2500);
  h.check(unlimited.bulk > 12.0, "unregulated bulk stream too slow to test the regulator");

  // Set limit mode, bulk at 4 bytes per cycle and latency at 2 with a DEPTH of 0
  h.set_regulator(node, 1, regulator(64, 512));
  h.set_regulator(node, 0, regulator(32, 0));
  Rates limit = phase("limit", 2500);
  at_least(limit.bulk, regulated ? std::min(4.0, unlimited.bulk) : unlimited.bulk, "bulk class in limit mode");
  double latency_limit = regulated ? std::min(2.0, unlimited.latency) : unlimited.latency;
  at_least(limit.latency, latency_limit, "latency class with DEPTH 0");
  uint32_t rate = h.reg_read(node_reg(node, kNodeBulkRate));
  uint32_t depth = h.reg_read(node_reg(node, kNodeBulkRate + 4));
  uint32_t ctrl = h.reg_read(node_reg(node, kNodeBulkRate + 8));
  bool read_back = regulated ? rate == 64 && depth == 512 && ctrl == 1 : rate == 0 && depth == 0 && ctrl == 0;
  h.check(read_back, "BULK_RATE, BULK_DEPTH, BULK_CTRL read " + hex(rate) + " " + hex(depth) + " " + hex(ctrl));

  // Rewrite the bulk setting in mid-traffic, faster and with a smaller DEPTH
  h.set_regulator(node, 1, regulator(160, 128));
  Rates rewrite = phase("rewrite", 2500);
  at_least(rewrite.bulk, regulated ? std::min(10.0, unlimited.bulk) : unlimited.bulk, "bulk class after the rewrite");

  // RATE 0 holds the bulk class once its balance falls below zero, and the latency class goes on
  h.set_regulator(node, 1, regulator(0, 128));
  uint64_t held_from = h.noc_cycle + 1000;
  uint32_t stall_before = h.reg_read(node_reg(node, kNodeBulkCompleted + 0x10));
  Rates zero = phase("rate 0", 2500);
  uint32_t stalled = h.reg_read(node_reg(node, kNodeBulkCompleted + 0x10)) - stall_before;
  double late_bulk = class_rate(h, node, 1, held_from, h.noc_cycle);
  std::printf("regulator_modes: BULK_STALL rose by %u cycles at RATE 0\n", stalled);
  if (regulated) {
    h.check(late_bulk == 0.0,
            "bulk class still completing " + std::to_string(late_bulk) + " bytes per cycle at RATE 0");
    h.check(stalled >= 1500,
            "BULK_STALL rose by only " + std::to_string(stalled) + " cycles while RATE 0 held the class");
  } else {
    at_least(zero.bulk, unlimited.bulk, "bulk class without regulators");
  }
  at_least(zero.latency, latency_limit, "latency class beside a held bulk class");

  // Soft mode and a disabled bucket never hold a packet
  h.set_regulator(node, 1, regulator(0, 128, true, true));
  Rates soft = phase("soft", 2500);
  at_least(soft.bulk, unlimited.bulk, "bulk class in soft mode");
  h.set_regulator(node, 1, regulator(0, 128, false));
  Rates off = phase("disabled", 2500);
  at_least(off.bulk, unlimited.bulk, "bulk class with the bucket disabled");
  bulk->on = false;
  latency->on = false;
  h.wait_idle(20000);
}

// Network reset in mid-traffic with regulators on, first-cycle accesses, buckets full at enable
void test_regulator_reset(Harness& h) {
  bring_up(h);
  const Topology& topo = h.topo;
  Rng rng(h.opt.seed);
  int node = first_compute(topo);
  int hbm = topo.kind_node(kHbm, 0);
  int host = topo.kind_node(kHost, 0);
  backpressure(h, 0.2);
  std::vector<StreamP> streams;
  for (int n = 0; n < topo.nodes(); ++n) {
    if (!h.managers[n]) continue;
    h.set_regulator(n, 1, regulator(64, 256, true, false, 8));
    h.set_regulator(n, 0, regulator(48, 128));
    auto bulk = std::make_shared<Stream>();
    bulk->target = hbm;
    bulk->write_share = 0.5;
    auto latency = std::make_shared<Stream>();
    latency->target = host;
    latency->qos = 15;
    latency->id_base = 8;
    latency->cap = 2;
    streams.push_back(bulk);
    streams.push_back(latency);
    start_streams(h, n, {bulk, latency});
  }
  h.run(1500);
  std::printf("regulator_reset: %zu transactions completed before the reset\n", h.done_log.size());

  // Reset the network with every tile in mid-traffic
  for (auto& stream : streams) stream->on = false;
  h.set_noc_reset(true);
  for (int n = 0; n < topo.nodes(); ++n) h.set_tile_reset(n, true);
  h.run(20);
  std::vector<TxnP> first = first_cycle_accesses(h, rng);
  for (int n = 0; n < topo.nodes(); ++n) h.set_tile_reset(n, false);
  h.set_noc_reset(false);

  // Read every regulator register from the first network cycle after the reset
  static const uint16_t offsets[] = {0x20, 0x24, 0x28, 0x30, 0x34, 0x38};
  int answered = 0;
  int total = 0;
  for (int n = 0; n < topo.nodes(); ++n) {
    if (!h.managers[n]) continue;
    for (uint16_t offset : offsets) {
      uint16_t addr = node_reg(n, offset);
      ++total;
      h.apb->push({false, addr, 0, 0, [&h, &answered, addr](uint32_t data, bool err) {
                     ++answered;
                     h.check(!err && data == 0, "regulator register " + hex(addr) + " reads " + hex(data) +
                                                    (err ? " with PSLVERR" : "") + " after the network reset");
                   }});
    }
  }
  h.run_until([&] { return answered == total; }, 2000, "regulator register reads after the reset");
  h.wait_done(first, 5000, "first accesses after the resets");
  for (auto& txn : first) check_resp(h, txn, kSlvErr, "access before the firewall was programmed");
  configure(h, true);

  // ENABLE from 0 to 1 fills the bucket to DEPTH, so 2 KiB leave at once before the 1 byte per cycle rate
  h.set_regulator(node, 1, regulator(16, 2048));
  uint64_t enabled = h.noc_cycle;
  auto bulk = std::make_shared<Stream>();
  bulk->target = hbm;
  bulk->cap = 16;
  start_streams(h, node, {bulk});
  h.run(400);
  double burst = class_rate(h, node, 1, enabled, h.noc_cycle) * (h.noc_cycle - enabled);
  std::printf("regulator_reset: %.0f bytes completed in the 400 cycles after ENABLE\n", burst);
  h.check(burst >= 1536,
          "only " + std::to_string(burst) + " bytes in the 400 cycles after ENABLE, a full bucket holds 2048");
  uint64_t steady = h.noc_cycle + 1000;
  h.run(3000);
  double rate = class_rate(h, node, 1, steady, h.noc_cycle);
  std::printf("regulator_reset: %.2f bytes per cycle after the bucket emptied\n", rate);
  h.check(rate >= 0.8, "bulk class below 80% of RATE 16 after the reset: " + std::to_string(rate));
  bulk->on = false;
  h.wait_idle(20000);
}

// Two same-ID writes to one address reach a stalled target with rising urgency. The target
// must still issue them in AW order, so a later read sees the second write's data.
void test_regulator_same_id_order(Harness& h) {
  bring_up(h);
  const Topology& topo = h.topo;
  Rng rng(h.opt.seed);
  int node = first_compute(topo);
  int hbm = topo.kind_node(kHbm, 0);
  uint64_t base = topo.target_base(hbm);
  Subordinate& sub = *h.subordinates[hbm];
  h.set_regulator(node, 1, regulator(16, 256, true, false, 1000));

  // Stop the target, then empty the bucket with a 256-byte write of another ID
  sub.stopped = true;
  TxnP spend = h.make(node, true, base + 0x6000, 7, 5, kIncr, 5, 0, rng);
  h.send(spend);
  h.run(40);

  // First write leaves below DEPTH/2 (urgency 1), the second after the bucket refilled (urgency 2)
  TxnP first = h.make(node, true, base + 0x7000, 1, 5, kIncr, 3, 0, rng);
  h.send(first);
  h.run(300);
  TxnP second = h.make(node, true, base + 0x7000, 1, 5, kIncr, 3, 0, rng);
  h.send(second);
  h.run(150);
  h.check(!first->done && !second->done, "writes completed while the target was stopped");
  sub.stopped = false;
  h.wait_done({spend, first, second}, 3000, "writes to the stalled target");
  h.check(second->t_done > first->t_done, "B of the second same-ID write came first");
  TxnP read = h.make(node, false, base + 0x7000, 1, 5, kIncr, 6, 0, rng);
  h.send(read);
  h.wait_done({read}, 3000, "read of the twice-written address");
  bool newest = read->r.size() == 2;
  for (uint32_t beat = 0; beat < 2 && newest; ++beat) {
    newest = std::equal(second->w[beat].data, second->w[beat].data + 32, read->r[beat].data);
  }
  h.check(newest, "read after two same-ID writes does not return the second write's data");
}

// Hotspot load, with the bulk RATE of compute initiator i taken from rates[i % 3]
struct HotspotMix {
  uint32_t rates[3];
  uint32_t depth;
  uint32_t escalate;
  size_t outstanding;
  uint32_t latency_min;  // tile cycles
  uint32_t latency_max;
  double manager_ready;
  uint64_t warmup;  // network cycles
};

// Rates 22:15:8 that sum to 22.5 bytes per cycle, just above the port
const HotspotMix kHotspotMix = {{22, 15, 8}, 256, 32, 24, 2, 10, 0.9, 500};

// Rates 9:18:27 that sum to 1.27 times the port, with every initiator always ready
const HotspotMix kHotspotOversubscribed = {{9, 18, 27}, 1024, 32, 16, 8, 8, 1.0, 500};

// Rates 7:15:22 that sum to 22 bytes per cycle, under the load of the oversubscribed mix
const HotspotMix kHotspotNearPort = {{7, 15, 22}, 1024, 32, 16, 8, 8, 1.0, 1000};

double hotspot(Harness& h, uint64_t cycles, const HotspotMix& mix, const char* label) {
  bring_up(h, false);
  const Topology& topo = h.topo;
  if (h.opt.hbm_port < 0 || h.opt.hbm_port >= topo.kind_count(kHbm)) {
    h.check(false, std::string(label) + " names HBM port " + std::to_string(h.opt.hbm_port) + " of " +
                       std::to_string(topo.kind_count(kHbm)));
    return 1.0;
  }
  int hbm = topo.kind_node(kHbm, h.opt.hbm_port);
  std::vector<int> computes;
  for (int node = 0; node < topo.nodes(); ++node) {
    if (topo.kind[node] == kCompute) computes.push_back(node);
  }
  if (computes.size() != 24 || !topo.has_regulators) {
    h.check(false, std::string(label) + " needs the 24 compute tiles and the regulators of the default 6x6 build");
    return 1.0;
  }
  std::vector<uint32_t> rate(topo.nodes(), 0);
  uint64_t rate_sum = 0;
  for (size_t i = 0; i < computes.size(); ++i) {
    int node = computes[i];
    rate[node] = mix.rates[i % 3];
    rate_sum += rate[node];
    h.set_tenant(node, 1 + static_cast<int>(i % 3));
    h.set_regulator(node, 1, regulator(rate[node], mix.depth, true, false, mix.escalate));
  }
  h.fw_region(0, 0, 0xFFFFFFF, 0xFF, 0xFF);
  Subordinate& sub = *h.subordinates[hbm];
  sub.lat_min = mix.latency_min;
  sub.lat_max = mix.latency_max;
  sub.p_ready = 1.0;
  sub.p_valid = 1.0;
  for (int node : computes) {
    Manager& manager = *h.managers[node];
    manager.p_valid = mix.manager_ready;
    manager.p_r_ready = mix.manager_ready;
    auto stream = std::make_shared<Stream>();
    stream->target = hbm;
    stream->cap = mix.outstanding;
    start_streams(h, node, {stream});
  }
  double port_rate = 32.0 * (topo.has_cdc ? 2.0 / 3.0 : 1.0);
  std::printf("%s: 24 initiators read HBM node %d, rates sum to %llu bytes per 16 cycles (%.2f per cycle, "
              "%.2f times a port data rate of %.2f), DEPTH %u, escalation time %u\n",
              label, hbm, static_cast<unsigned long long>(rate_sum), rate_sum / 16.0, rate_sum / 16.0 / port_rate,
              port_rate, mix.depth, mix.escalate);
  std::printf("%s: %zu reads of 128 bytes queued or outstanding per initiator, answered in %u to %u tile cycles\n",
              label, mix.outstanding, mix.latency_min, mix.latency_max);

  // Warm up, then count bytes
  std::printf("%s: %llu cycles of warm-up\n", label, static_cast<unsigned long long>(mix.warmup));
  h.run(mix.warmup);
  uint64_t from = h.noc_cycle;
  for (uint64_t done = 0; done < cycles; done += 2000) {
    h.run(std::min<uint64_t>(2000, cycles - done));
    std::printf("%s: cycle %llu, %zu transactions completed\n", label, static_cast<unsigned long long>(h.noc_cycle),
                h.done_log.size());
  }
  uint64_t to = h.noc_cycle;
  std::vector<uint64_t> bytes(topo.nodes(), 0);
  uint64_t total = 0;
  for (const DoneRecord& record : h.done_log) {
    if (record.noc_done < from || record.noc_done >= to || topo.kind[record.node] != kCompute) continue;
    bytes[record.node] += record.bytes;
    total += record.bytes;
  }
  std::printf("%s: %llu bytes in %llu cycles (%.1f per cycle), port at %.1f%% of its data rate\n", label,
              static_cast<unsigned long long>(total), static_cast<unsigned long long>(to - from),
              static_cast<double>(total) / (to - from), 100.0 * total / (to - from) / port_rate);
  std::printf("  node tenant RATE    bytes  share  configured  error\n");
  double worst = 0.0;
  for (int node : computes) {
    double share = total ? static_cast<double>(bytes[node]) / total : 0.0;
    double configured = static_cast<double>(rate[node]) / rate_sum;
    double error = std::fabs(share / configured - 1.0);
    worst = std::max(worst, error);
    std::printf("  %4d %6d %4u %8llu %5.2f%% %9.2f%% %5.1f%%\n", node, h.model->tenant(node), rate[node],
                static_cast<unsigned long long>(bytes[node]), 100.0 * share, 100.0 * configured, 100.0 * error);
  }
  for (auto& manager : h.managers) {
    if (manager) manager->generator = nullptr;
  }
  for (int node : computes) h.set_regulator(node, 1, regulator(0, 0, false));
  h.wait_idle(100000);
  return worst;
}

// Run one hotspot mix for at most 20,000 cycles, print its figure and check the 10% target
void check_hotspot(Harness& h, const HotspotMix& mix, const char* label, const char* figure, const char* failure) {
  double worst = hotspot(h, std::min<uint64_t>(h.opt.cycles, 20000), mix, label);
  std::printf("FIGURE %s: %.1f%% worst deviation from the configured share (target at most 10%%)\n", figure,
              100.0 * worst);
  h.check(worst <= 0.10, failure);
}

void test_figure_hotspot(Harness& h) {
  check_hotspot(h, kHotspotMix, "figure_hotspot", "hotspot_share_error",
                "an initiator's hotspot share is more than 10% from its configured share");
}

void test_figure_hotspot_no_escalation(Harness& h) {
  HotspotMix mix = kHotspotMix;
  mix.escalate = 0;
  check_hotspot(h, mix, "figure_hotspot_no_escalation", "hotspot_share_error_no_escalation",
                "without escalation an initiator's hotspot share is more than 10% from its configured share");
}

void test_figure_hotspot_oversubscribed(Harness& h) {
  check_hotspot(h, kHotspotOversubscribed, "figure_hotspot_oversubscribed", "hotspot_share_error_oversubscribed",
                "with rates above the port's data rate an initiator's hotspot share is more than 10% from its "
                "configured share");
}

void test_figure_hotspot_near_port(Harness& h) {
  check_hotspot(h, kHotspotNearPort, "figure_hotspot_near_port", "hotspot_share_error_near_port",
                "with rates just above the port's data rate an initiator's hotspot share is more than 10% from "
                "its configured share");
}

// Terms of the slow-target bound, in network cycles beyond B's unloaded worst
struct SlowTargetBound {
  uint64_t moving = 0;
  uint64_t wait = 0;
  uint32_t packet_flits = 0;
  uint64_t per_packet = 0;
  uint64_t packets = 0;
  uint32_t trip = 0;
  uint64_t response = 0;
  uint64_t total = 0;
};

SlowTargetBound slow_target_bound(const Topology& topo, uint32_t stall_limit, uint32_t bulk_threshold,
                                  uint32_t w_interval, size_t b_in_flight) {
  // Chunk, path, claim and fence figures
  const uint64_t write_beats = 128 / 32;
  const uint64_t path_packets = 4;
  const uint64_t claim_limit = 4;
  const uint64_t window_loss = topo.hop_limit > 1 ? 43 : 21;
  const uint64_t fence_delay = 3;
  double beat_cycles = w_interval * (topo.has_cdc ? 1.5 : 1.0);
  SlowTargetBound bound;

  // Grow the progress count of one wait until the wait it allows holds no more B responses
  uint64_t responses = 1;
  for (;;) {
    bound.moving = write_beats + 2 + responses;
    bound.wait = stall_limit + 2 * bound.moving;
    uint64_t fit = static_cast<uint64_t>(std::ceil(bound.wait / (write_beats * beat_cycles))) + 1;
    if (fit <= responses) break;
    responses = fit;
  }

  // Add up the packets of A ahead, each of which can trip the fence, and the response path
  bound.packet_flits = static_cast<uint32_t>(1 + write_beats);
  bound.trip = static_cast<uint32_t>(1 + fence_delay);
  bound.per_packet = bound.wait + bound.trip + bound.packet_flits;
  bound.packets = path_packets + b_in_flight * (bulk_threshold + 2 + claim_limit);
  bound.response = bulk_threshold + 1 + (claim_limit + 1) * (bulk_threshold + window_loss);
  bound.total = bound.packets * bound.per_packet + bound.response;
  return bound;
}

// Slow target, where A streams writes to its own tile, whose subordinate takes one W beat per 100
// tile cycles, while B sends bulk requests along the same links and VC to the HBM port beyond it
void test_slow_target(Harness& h) {
  bring_up(h, false);
  const Topology& topo = h.topo;
  auto at = [&](int x, int y) { return y * topo.mesh_x + x; };
  if (topo.mesh_x != 6 || topo.mesh_y != 6) {
    h.check(false, "slow_target needs the 6x6 mesh");
    return;
  }
  const int a = at(1, 2);
  const int tile = at(4, 2);
  const int b = at(2, 2);
  const int hbm = at(5, 2);

  // A write takes 600 network cycles at the slow subordinate, twice the stall limit, while
  // its W beats come every 150, so only the intake condition can fence it
  const uint32_t stall_limit = 300;
  const uint32_t w_interval = 100;
  const size_t b_in_flight = 4;

  // Figure limit, four packets of A at the stall limit each and 256 cycles of drain
  const uint32_t limit_packets = 4;
  const uint32_t limit_drain = 256;

  h.set_tenant(a, 1);
  h.set_tenant(b, 2);
  h.fw_region(0, 0, 0xFFFFFFF, 0xFF, 0xFF);
  h.reg_write(kRegStallLimit, stall_limit);
  auto from_b = std::make_shared<Stream>();
  from_b->target = hbm;
  from_b->write_share = 0.5;
  from_b->cap = b_in_flight;
  start_streams(h, b, {from_b});

  // Figures of B's transactions issued in a window
  struct Figures {
    uint64_t count = 0;
    uint64_t max = 0;
    uint64_t p99 = 0;
    double rate = 0.0;
  };
  auto figures = [&](uint64_t from, uint64_t to) {
    Figures f;
    std::vector<uint64_t> latencies;
    uint64_t bytes = 0;
    for (const DoneRecord& record : h.done_log) {
      if (record.node != b || record.noc_issue < from || record.noc_issue >= to) continue;
      latencies.push_back(record.latency);
      f.max = std::max(f.max, record.latency);
      if (record.noc_done < to) bytes += record.bytes;
    }
    f.count = latencies.size();
    f.p99 = p99_of(latencies);
    f.rate = static_cast<double>(bytes) / static_cast<double>(to - from);
    return f;
  };

  h.run(500);
  uint64_t from = h.noc_cycle;
  h.run(2500);
  Figures unloaded = figures(from, h.noc_cycle);
  std::printf("slow_target: B alone, %llu transactions, max %llu and p99 %llu cycles, %.2f bytes per cycle\n",
              static_cast<unsigned long long>(unloaded.count), static_cast<unsigned long long>(unloaded.max),
              static_cast<unsigned long long>(unloaded.p99), unloaded.rate);

  // A's stream starts, and the target may be fenced from now on
  h.subordinates[tile]->w_interval = w_interval;
  h.model->disrupt_begin(tile, h.tick, false);
  auto from_a = std::make_shared<Stream>();
  from_a->target = tile;
  from_a->write_share = 1.0;
  from_a->cap = 32;
  start_streams(h, a, {from_a});
  from = h.noc_cycle;
  int fences = 0;
  bool healthy_fenced = false;
  uint64_t fenced_at = 0;
  bool was_fenced = false;
  while (h.noc_cycle < from + 6000) {
    h.run(100);
    uint32_t fenced_bits = h.reg_read(kRegFencedLo);
    bool fenced = (fenced_bits >> tile) & 1;
    healthy_fenced |= (fenced_bits >> hbm) & 1;
    if (fenced && !was_fenced) {
      ++fences;
      fenced_at = h.noc_cycle;
      std::printf("slow_target: target %d fenced by cycle %llu of A's stream\n", tile,
                  static_cast<unsigned long long>(h.noc_cycle - from));
    }
    was_fenced = fenced;

    // Clear each fence 500 cycles after it is seen, so the intake condition acts again
    if (fenced && h.noc_cycle >= fenced_at + 500) {
      h.reg_write(kRegFencedLo, 1u << tile);
      was_fenced = false;
    }
  }

  // Stop both streams and let B's last requests finish before its figures are taken, then
  // speed up the subordinate so that A's writes drain quickly
  uint64_t to = h.noc_cycle;
  from_a->on = false;
  from_b->on = false;
  std::vector<TxnP> last_of_b = from_b->live;
  h.wait_done(last_of_b, 20000, "B's requests issued beside the slow target");
  h.subordinates[tile]->w_interval = 0;
  h.wait_idle(40000);
  h.reg_write(kRegFencedLo, 1u << tile);
  h.model->disrupt_end(tile, h.tick);
  Figures loaded = figures(from, to);

  SlowTargetBound derived = slow_target_bound(topo, stall_limit, (h.reg_read(kRegAging) >> 16) & 0x3FF, w_interval,
                                              b_in_flight);
  uint64_t limit = unloaded.max + limit_packets * stall_limit + limit_drain;
  uint64_t bound = unloaded.max + derived.total;
  std::printf("slow_target: B beside A, %llu transactions, max %llu and p99 %llu cycles, %.2f bytes per cycle\n",
              static_cast<unsigned long long>(loaded.count), static_cast<unsigned long long>(loaded.max),
              static_cast<unsigned long long>(loaded.p99), loaded.rate);
  std::printf("slow_target: derived bound, %llu cycles alone plus %llu packets of A ahead at %llu cycles each "
              "(intake wait %llu with %llu cycles of progress, %u for a trip of the fence, %u flits), "
              "%llu on the response path\n",
              static_cast<unsigned long long>(unloaded.max), static_cast<unsigned long long>(derived.packets),
              static_cast<unsigned long long>(derived.per_packet), static_cast<unsigned long long>(derived.wait),
              static_cast<unsigned long long>(derived.moving), derived.trip, derived.packet_flits,
              static_cast<unsigned long long>(derived.response));
  std::printf("FIGURE slow_target_b_latency_max: %llu cycles beside a slow target, %llu alone "
              "(limit %llu, derived bound %llu, STALL_LIMIT %u)\n",
              static_cast<unsigned long long>(loaded.max), static_cast<unsigned long long>(unloaded.max),
              static_cast<unsigned long long>(limit), static_cast<unsigned long long>(bound), stall_limit);
  std::printf("FIGURE slow_target_b_p99: %llu cycles beside a slow target, %llu alone\n",
              static_cast<unsigned long long>(loaded.p99), static_cast<unsigned long long>(unloaded.p99));
  std::printf("FIGURE slow_target_b_throughput: %.2f bytes per cycle beside a slow target, %.2f alone\n", loaded.rate,
              unloaded.rate);
  std::printf("FIGURE slow_target_fences: %d in 6000 cycles\n", fences);
  h.check(!healthy_fenced, "the HBM target was fenced because requests reached it late");
  h.check(loaded.max <= limit, "a request of B took " + std::to_string(loaded.max) +
                                   " cycles beside the slow target, beyond the limit of " + std::to_string(limit));
}

// Aggressor, where one tenant saturates bulk traffic to an HBM port and another reads in the
// latency class. With regulators, every bulk aggressor has its own share of the port and a third
// tenant sends latency-class reads and writes to the same port as fast as its bucket lets it.
void aggressor(Harness& h, bool regulated) {
  bring_up(h, false);
  const Topology& topo = h.topo;
  int hbm = topo.kind_node(kHbm, 0);
  int victim = -1;
  for (int node = 0; node < topo.nodes() && victim < 0; ++node) {
    if (topo.kind[node] == kCompute && node / topo.mesh_x == hbm / topo.mesh_x && node % topo.mesh_x >= 2) victim = node;
  }
  if (victim < 0) victim = first_compute(topo);
  int latency_aggressor = -1;
  if (regulated) {
    if (!topo.has_regulators) {
      h.check(false, "figure_aggressor_regulated needs the regulators of the default build");
      return;
    }
    for (int node = victim + 1; node < topo.nodes() && latency_aggressor < 0; ++node) {
      if (topo.kind[node] == kCompute) latency_aggressor = node;
    }
  }
  for (int node = 0; node < topo.nodes(); ++node) {
    if (topo.has_initiator(node)) h.set_tenant(node, node == victim ? 2 : (node == latency_aggressor ? 3 : 1));
  }
  h.fw_region(0, 0, 0xFFFFFFF, 0x0E, 0x0E);
  for (auto& sub : h.subordinates) {
    if (!sub) continue;
    sub->lat_min = 2;
    sub->lat_max = 2;
    sub->p_ready = 1.0;
    sub->p_valid = 1.0;
  }
  std::vector<int> bulk_aggressors;
  for (int node = 0; node < topo.nodes(); ++node) {
    if (h.managers[node] && node != victim && node != latency_aggressor && topo.kind[node] == kCompute) {
      bulk_aggressors.push_back(node);
    }
  }

  // Bulk rates sum to just over the port's data rate, the latency aggressor gets 2 bytes per cycle
  if (regulated) {
    double port_rate = 32.0 * (topo.has_cdc ? 2.0 / 3.0 : 1.0);
    uint32_t share = static_cast<uint32_t>(std::ceil(1.05 * 16.0 * port_rate / bulk_aggressors.size()));
    for (int node : bulk_aggressors) h.set_regulator(node, 1, regulator(share, 256, true, false, 32));
    h.set_regulator(latency_aggressor, 0, regulator(32, 128, true, false, 32));
    h.set_regulator(victim, 0, regulator(256, 1024, true, false, 32));
    std::printf("aggressor: %zu bulk aggressors at RATE %u, latency aggressor node %d at RATE 32\n",
                bulk_aggressors.size(), share, latency_aggressor);
  }
  Rng rng(h.opt.seed);
  uint64_t base = topo.target_base(hbm);
  std::vector<uint64_t> latencies;
  Manager& manager = *h.managers[victim];
  manager.p_valid = 1.0;
  manager.p_r_ready = 1.0;
  auto victim_phase = [&](uint64_t count) {
    latencies.clear();
    for (uint64_t i = 0; i < count; ++i) {
      TxnP read = h.make(victim, false, base + 0x10000 + (i % 64) * 64, 1, 5, kIncr, i % 4, 15, rng);
      h.send(read);
      if (!h.wait_done({read}, 5000, "victim read")) return;
      latencies.push_back(read->noc_done - read->noc_issue);
      h.run(rng.range(5, 20));
    }
  };
  victim_phase(100);
  uint64_t unloaded = p99_of(latencies);
  auto aggressor = std::make_shared<Traffic>();
  aggressor->rate = 1.0;
  aggressor->aligned = true;
  aggressor->qos_lo = 0;
  aggressor->qos_hi = 3;
  aggressor->id_pool = 16;
  aggressor->max_queue = 64;
  aggressor->fixed_target = hbm;
  // With regulators the aggressors keep 16 transactions each in flight, enough to saturate the
  // port, so the queue that drains at the end stays short
  for (int node : bulk_aggressors) {
    if (!regulated) {
      start_traffic(h, node, aggressor);
      continue;
    }
    auto stream = std::make_shared<Stream>();
    stream->target = hbm;
    stream->write_share = 0.5;
    stream->cap = 16;
    start_streams(h, node, {stream});
  }
  auto urgent = std::make_shared<Traffic>(*aggressor);
  urgent->qos_lo = 8;
  urgent->qos_hi = 15;
  if (latency_aggressor >= 0) start_traffic(h, latency_aggressor, urgent);
  h.run(500);
  uint64_t started = h.noc_cycle;
  victim_phase(100);
  uint64_t loaded = p99_of(latencies);
  uint64_t ended = h.noc_cycle;
  stop_traffic(h);
  h.wait_idle(100000);
  std::printf("aggressor: victim node %d, HBM node %d, unloaded p99 %llu, loaded p99 %llu cycles\n", victim, hbm,
              static_cast<unsigned long long>(unloaded), static_cast<unsigned long long>(loaded));
  if (latency_aggressor >= 0) {
    std::printf("aggressor: latency aggressor completed %.2f bytes per cycle while the victim read\n",
                class_rate(h, latency_aggressor, 0, started, ended));
  }
  report(h, 0, h.noc_cycle);
  int64_t delta = static_cast<int64_t>(loaded) - static_cast<int64_t>(unloaded);
  bool default_build = h.topo.hop_limit > 1;
  std::printf("FIGURE isolation_p99_delta%s: %lld cycles (target at most 16%s)\n", regulated ? "_regulated" : "",
              static_cast<long long>(delta), default_build ? "" : " in the default build");
  if (default_build) h.check(delta <= 16, "victim 99th percentile rose by more than 16 cycles");
}

void test_figure_aggressor(Harness& h) { aggressor(h, false); }
void test_figure_aggressor_regulated(Harness& h) { aggressor(h, true); }

// DRAIN bits of every node across a region write, initiators or not
void test_drain_status(Harness& h) {
  bring_up(h);
  Rng rng(h.opt.seed);
  const uint64_t node_mask = h.topo.nodes() >= 64 ? ~uint64_t{0} : (uint64_t{1} << h.topo.nodes()) - 1;
  auto read_drain = [&h, node_mask]() {
    uint64_t low = h.reg_read(kRegDrainLo);
    uint64_t high = h.reg_read(kRegDrainLo + 4);
    return (low | (high << 32)) & node_mask;
  };

  // Check the status with nothing in flight
  h.run(50);
  uint64_t drain = read_drain();
  h.check(drain == 0, "DRAIN bits " + hex(drain) + " set with nothing in flight after reset");

  // Hold one read of every initiator at the first HBM port, under background traffic
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t slow_page = (h.topo.target_base(hbm) >> 12) + 5;
  h.subordinates[hbm]->latency_of = [slow_page](const Ax& ax) { return (ax.addr >> 12) == slow_page ? 400u : 2u; };
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 0.2;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  std::vector<TxnP> slow;
  std::vector<int> slow_node;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.topo.has_initiator(node)) continue;
    uint32_t size = h.topo.is_narrow(node) ? 3 : 5;
    TxnP read = h.make(node, false, (slow_page << 12) + static_cast<uint64_t>(node) * 64, 0, size, kIncr,
                       0x60 + static_cast<uint32_t>(node), 0, rng);
    h.send(read);
    slow.push_back(read);
    slow_node.push_back(node);
  }
  h.run_until([&] { return std::all_of(slow.begin(), slow.end(), [](const TxnP& t) { return t->t_issue != kNever; }); },
              2000, "AR of every slow read");
  h.run(30);

  // Write a region register that changes no access, then read the bits
  h.fw_region(3, 0, 0, 0, 0, false);
  drain = read_drain();
  for (size_t i = 0; i < slow.size(); ++i) {
    int node = slow_node[i];
    h.check(!slow[i]->done, "slow read of node " + std::to_string(node) + " finished before the DRAIN check");
    h.check((drain >> node) & 1, "DRAIN bit of node " + std::to_string(node) +
                                     " clear with a read in flight across a region write, bits " + hex(drain));
  }

  // Finish everything, then every node must read 0
  h.wait_done(slow, 5000, "slow reads");
  stop_traffic(h);
  h.wait_idle(20000);
  h.run(50);
  drain = read_drain();
  for (int node = 0; node < h.topo.nodes(); ++node) {
    std::string kind = h.topo.has_initiator(node) ? "initiator" : "node without an initiator";
    h.check(((drain >> node) & 1) == 0,
            "DRAIN bit of " + kind + " " + std::to_string(node) + " set with every packet complete");
  }
  for (const TxnP& read : slow) check_resp(h, read, kOkay, "slow read across the region write");
}

// Stall limit 0 turns the fence off. A stopped HBM subordinate then holds its port and its intake
// for longer than the 20-bit fence counters can count, and the target must stay unfenced and
// complete every held request once the subordinate resumes.
void test_target_stall_no_fence(Harness& h) {
  constexpr uint64_t kCounterRange = uint64_t{1} << 20;
  constexpr uint64_t kStopCycles = kCounterRange + 30000;
  constexpr uint64_t kReportEvery = uint64_t{1} << 17;
  constexpr int kPerNode = 24;
  bring_up(h);
  h.reg_write(kRegStallLimit, 0);
  Rng rng(h.opt.seed);
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t base = h.topo.target_base(hbm);
  Subordinate& sub = *h.subordinates[hbm];

  // Stop the subordinate and queue 128-byte reads and writes from every initiator
  sub.stopped = true;
  std::vector<TxnP> held;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.managers[node]) continue;
    uint32_t size = h.topo.is_narrow(node) ? 3 : 5;
    uint32_t len = (128u >> size) - 1;
    for (int index = 0; index < kPerNode; ++index) {
      uint64_t addr = base + 0x20000 + static_cast<uint64_t>(node) * 0x4000 + index * 0x80;
      held.push_back(h.make(node, index % 3 == 2, addr, len, size, kIncr, index % 8, 0, rng));
      h.send(held.back());
    }
  }
  std::printf("target_stall_no_fence: %zu requests queued at the stopped HBM port of node %d\n",
              held.size(), hbm);

  // Hold the subordinate past the counter range, reading FENCED as it goes
  uint64_t stop_cycle = h.noc_cycle;
  while (h.noc_cycle < stop_cycle + kStopCycles) {
    h.run(kReportEvery);
    uint32_t fenced = h.reg_read(kRegFencedLo);
    size_t done = std::count_if(held.begin(), held.end(), [](const TxnP& txn) { return txn->done; });
    std::printf("target_stall_no_fence: stopped for %llu cycles, FENCED 0x%x, %zu of %zu done\n",
                static_cast<unsigned long long>(h.noc_cycle - stop_cycle), fenced, done, held.size());
    h.check(((fenced >> hbm) & 1) == 0, "target fenced with a stall limit of 0");
    h.check(done == 0, "requests completed while the subordinate was stopped");
  }
  h.check(!h.irq(), "irq_error high with the fence off");

  // Resume and check that every held request completes normally
  sub.stopped = false;
  h.wait_done(held, 60000, "requests held at the stopped target");
  for (const TxnP& txn : held) check_resp(h, txn, kOkay, "request held at the stopped target");
  std::printf("target_stall_no_fence: all %zu requests completed after the subordinate resumed\n",
              held.size());
}

// A healthy HBM target under its own full-rate load, with the stall limit at the smallest value
// the specification allows for the memory model, must never be fenced. Stopping the subordinate
// afterwards must fence it within the limit.
void test_target_stall_full_rate(Harness& h) {
  constexpr uint64_t kLoadCycles = 20000;
  constexpr uint64_t kSampleEvery = 8;
  constexpr uint64_t kReportEvery = 4000;
  constexpr uint64_t kWidePhaseCycles = 10000;
  constexpr uint64_t kRateWindow = 500;
  constexpr size_t kReadsWaiting = 6;
  constexpr size_t kWritesWaiting = 2;
  constexpr uint64_t kWriteHeadBeats = 384;
  constexpr uint32_t kLatencyMax = 8;
  constexpr uint32_t kOpenReads = 4;
  constexpr uint64_t kLongestChunkBeats = 16;
  bring_up(h);
  int hbm = h.topo.kind_node(kHbm, 0);
  uint64_t base = h.topo.target_base(hbm);
  Subordinate& sub = *h.subordinates[hbm];

  // Set the memory model inside the rule and the limit above its minimum
  // The model takes one W beat in every port cycle (1.5 network cycles with clock crossing) and
  // holds back no beat. It keeps four reads open and serves them oldest first, at most 8 port
  // cycles after their turn, and a chunk is at most 16 beats (128 bytes from the 64-bit
  // initiator). Every answer therefore ends within 8 + 4 * 16 = 72 port cycles. The limit is
  // that plus 384 W-beat times, the wait behind the writes ahead of a head, which is more than
  // the specified minimum for a subordinate that refuses no beat. The longest answer is
  // measured and checked below.
  const double port_cycle = h.topo.has_cdc ? 1.5 : 1.0;
  const uint64_t answer_bound = static_cast<uint64_t>(std::ceil((kLatencyMax + kOpenReads * kLongestChunkBeats) * port_cycle));
  const uint64_t limit = static_cast<uint64_t>(std::ceil(kWriteHeadBeats * port_cycle)) + answer_bound;
  sub.lat_min = 2;
  sub.lat_max = kLatencyMax;
  sub.max_reads = kOpenReads;
  sub.oldest_first = true;
  sub.p_ready = 1.0;
  sub.p_valid = 1.0;
  sub.w_interval = 0;
  for (auto& manager : h.managers) {
    if (!manager) continue;
    manager->p_valid = 1.0;
    manager->p_r_ready = 1.0;
    manager->p_b_ready = 1.0;
  }
  h.reg_write(kRegStallLimit, static_cast<uint32_t>(limit));
  h.reg_write(kRegIrqEnable, 0x3);
  std::printf("target_stall_full_rate: stall limit %llu network cycles at HBM node %d\n",
              static_cast<unsigned long long>(limit), hbm);

  // Keep 256-byte reads and writes waiting at every initiator port
  // The 64-bit initiator's reads arrive as 16-beat chunks, which hold the R channel four times as
  // long for the same data, so it keeps only one read waiting.
  // The writes are full ones first, so that the responses are the bottleneck, and then 128-beat
  // narrow ones, which make the W beats the bottleneck.
  std::vector<TxnP> sent;
  uint64_t issued_chunks = 0;
  bool narrow_phase = false;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.managers[node]) continue;
    auto count = std::make_shared<uint32_t>(0);
    auto waiting = std::make_shared<std::vector<TxnP>>();
    h.managers[node]->generator = [&h, &sent, &issued_chunks, &narrow_phase, base, count, waiting](Manager& m) {
      bool narrow = h.topo.is_narrow(m.node());
      size_t reads = 0;
      size_t writes = 0;
      for (auto it = waiting->begin(); it != waiting->end();) {
        if ((*it)->t_issue != kNever) {
          issued_chunks += split_chunks((*it)->ax, narrow ? 8 : 32).size();
          it = waiting->erase(it);
          continue;
        }
        ((*it)->write ? writes : reads) += 1;
        ++it;
      }
      size_t reads_wanted = narrow ? 1 : kReadsWaiting;
      while (reads < reads_wanted || writes < kWritesWaiting) {
        bool write = reads >= reads_wanted;
        uint32_t index = (*count)++;
        uint64_t addr = base + 0x40000 + static_cast<uint64_t>(m.node()) * 0x10000 + (index % 256) * 0x100;
        uint32_t qos = static_cast<uint32_t>(m.rng().range(0, 15));
        TxnP txn;
        if (write && narrow_phase) {
          txn = h.make(m.node(), true, addr, 127, 0, kIncr, index % 4, qos, m.rng());
        } else {
          txn = h.make(m.node(), write, addr, narrow ? 31 : 7, narrow ? 3 : 5, kIncr, index % 4, qos, m.rng());
        }
        m.push(txn);
        sent.push_back(txn);
        waiting->push_back(txn);
        ++(write ? writes : reads);
      }
    };
  }

  // Load the target, tracking requests between the initiator ports and the subordinate
  uint64_t peak_queue = 0;
  size_t peak_outstanding = 0;
  auto sample_queue = [&] {
    uint64_t queue = issued_chunks > sub.requests_taken ? issued_chunks - sub.requests_taken : 0;
    peak_queue = std::max(peak_queue, queue);
    size_t outstanding = 0;
    for (auto& manager : h.managers) outstanding += manager ? manager->outstanding() : 0;
    peak_outstanding = std::max(peak_outstanding, outstanding);
  };
  size_t log_start = h.done_log.size();
  uint64_t load_start = h.noc_cycle;
  uint64_t next_report = load_start + kReportEvery;
  bool irq_seen = false;
  while (h.noc_cycle < load_start + kLoadCycles) {
    narrow_phase = h.noc_cycle - load_start >= kWidePhaseCycles;
    h.run(kSampleEvery);
    sample_queue();
    irq_seen |= h.irq();
    if (h.noc_cycle >= next_report) {
      next_report += kReportEvery;
      uint32_t fenced = h.reg_read(kRegFencedLo);
      std::printf("target_stall_full_rate: loaded for %llu cycles, %llu reads and %llu writes served, "
                  "FENCED 0x%x\n",
                  static_cast<unsigned long long>(h.noc_cycle - load_start),
                  static_cast<unsigned long long>(sub.reads_served),
                  static_cast<unsigned long long>(sub.writes_served), fenced);
      h.check(((fenced >> hbm) & 1) == 0, "healthy target fenced under its own load at the minimum stall limit");
    }
  }
  h.check(!irq_seen, "irq_error high under healthy load");

  // Report the load and check that it stayed inside the rule
  uint64_t load_end = h.noc_cycle;
  std::vector<uint64_t> window_flits((load_end - load_start) / kRateWindow + 1, 0);
  for (const TxnP& txn : sent) {
    if (!txn->done) continue;
    for (const Chunk& chunk : split_chunks(txn->ax, h.topo.is_narrow(txn->node) ? 8 : 32)) {
      window_flits[(txn->noc_done - load_start) / kRateWindow] += txn->write ? 1 : 1 + chunk.data_flits;
    }
  }
  uint64_t response_flits = std::accumulate(window_flits.begin(), window_flits.end(), uint64_t{0});
  uint64_t peak_window = *std::max_element(window_flits.begin(), window_flits.end());
  uint64_t longest_read = static_cast<uint64_t>(std::ceil(sub.longest_read_answer * port_cycle));
  uint64_t longest_write = static_cast<uint64_t>(std::ceil(sub.longest_write_answer * port_cycle));
  uint64_t longest = std::max(longest_read, longest_write);
  std::printf("target_stall_full_rate: peak queue %llu requests between the initiator ports and the "
              "subordinate, peak %zu outstanding at the initiator ports\n",
              static_cast<unsigned long long>(peak_queue), peak_outstanding);
  std::printf("target_stall_full_rate: the interface held back offered R beats for %llu and B for %llu "
              "port cycles\n",
              static_cast<unsigned long long>(sub.r_held_cycles), static_cast<unsigned long long>(sub.b_held_cycles));
  std::printf("target_stall_full_rate: %zu transactions done, response flits from the HBM node %.3f per "
              "cycle, %.3f in the busiest %llu cycles\n",
              h.done_log.size() - log_start, static_cast<double>(response_flits) / (load_end - load_start),
              static_cast<double>(peak_window) / kRateWindow, static_cast<unsigned long long>(kRateWindow));
  std::printf("target_stall_full_rate: longest answer %llu network cycles to a read and %llu to a write\n",
              static_cast<unsigned long long>(longest_read), static_cast<unsigned long long>(longest_write));
  h.check(longest <= answer_bound, "subordinate answered in " + std::to_string(longest) +
                                       " network cycles, beyond the " + std::to_string(answer_bound) +
                                       " that set the limit");
  size_t okay_checked = 0;
  for (const TxnP& txn : sent) {
    if (!txn->done) continue;
    check_resp(h, txn, kOkay, "transaction to the healthy target");
    ++okay_checked;
  }
  std::printf("target_stall_full_rate: %zu responses checked OKAY\n", okay_checked);

  // Stop the subordinate under load and wait for the fence
  sub.stopped = true;
  h.model->disrupt_begin(hbm, h.tick);
  uint64_t stop_cycle = h.noc_cycle;
  // Allow the specified delay from the trip of a count to irq_error, 6 cycles for the intake
  // count, and with clock crossing the 5 port cycles of the crossing
  uint64_t allowance = static_cast<uint64_t>(std::ceil((h.topo.has_cdc ? 5 : 0) * port_cycle)) + 6;
  bool fenced = h.run_until([&] { return h.irq(); }, limit + 2000, "fence of the stopped target");
  uint64_t fence_cycle = h.noc_cycle;
  uint64_t since_transfer = fence_cycle - sub.last_transfer_cycle;
  std::printf("target_stall_full_rate: fenced %llu cycles after the stop, %llu after the last transfer "
              "at the port (limit %llu, allowance %llu)\n",
              static_cast<unsigned long long>(fence_cycle - stop_cycle),
              static_cast<unsigned long long>(since_transfer), static_cast<unsigned long long>(limit),
              static_cast<unsigned long long>(allowance));
  if (fenced) {
    h.check(since_transfer <= limit + allowance,
            "stopped target fenced " + std::to_string(since_transfer) + " cycles after its last transfer, limit " +
                std::to_string(limit) + " plus " + std::to_string(allowance));
    h.check(((h.reg_read(kRegFencedLo) >> hbm) & 1) != 0, "FENCED bit of the stopped target clear");
  }

  // Drain: the fenced target answers what is left
  stop_traffic(h);
  h.wait_idle(20000);
  std::printf("target_stall_full_rate: %zu transactions done in all\n", h.done_log.size() - log_start);
}

// Target fence cases

// Network cycles from the fence of a target to irq_error, the same for both counts
constexpr uint64_t kFenceToIrq = 3;
// Tile cycles that the fence may take to reach a subordinate port through its clock crossing, as
// the interface specification gives it under Target fence
constexpr uint64_t kPortFenceSyncCycles = 3;

const char* kind_name(Kind kind) {
  switch (kind) {
    case kCompute: return "compute";
    case kHbm: return "HBM";
    case kHost: return "host";
    case kPeriph: return "peripheral";
    default: return "empty";
  }
}

// Step until irq_error rises and return the tick of the network edge that raised it
uint64_t wait_irq(Harness& h, uint64_t max_cycles, const std::string& what) {
  uint64_t rise = kNever;
  h.run_until(
      [&] {
        if (h.irq()) rise = h.tick;
        return rise != kNever;
      },
      max_cycles, what);
  return rise;
}

// Step for a number of cycles, or until irq_error first rises, and keep the tick of that edge
void run_watch_irq(Harness& h, uint64_t cycles, uint64_t& first_irq) {
  uint64_t end = h.noc_cycle + cycles;
  while (h.noc_cycle < end) {
    h.step();
    if (first_irq == kNever && h.irq()) {
      first_irq = h.tick;
      return;
    }
  }
}

bool fenced_bit(Harness& h, int node) { return (h.reg_read(kRegFencedLo) >> node) & 1; }

struct PortAfterFence {
  bool ar_presented = false;
  bool aw_presented = false;
  bool w_presented = false;
  int ar = 0;
  int aw = 0;
  int w = 0;
  int w_strobed = 0;
};

// Check the request channels of a target port from its sample log against the fence. A
// transfer at an edge up to fence_tick + allowance is not fenced yet. After that edge an AR or AW
// handshake is allowed only for the one presented there, or for an AW whose first W beat had been
// presented ahead of it, and only the W beat presented there may keep its strobes. Over the whole
// log every W burst must match an AW in order.
PortAfterFence check_port_fence(Harness& h, int node, uint64_t fence_tick, uint64_t allowance) {
  const std::vector<PortSample>& log = h.subordinates[node]->port_log;
  std::string where = "target port of node " + std::to_string(node) + ": ";
  uint64_t edge = fence_tick + allowance;
  PortAfterFence after;

  // Print the handshakes around the fence with --verbose
  if (h.opt.verbose) {
    for (const PortSample& s : log) {
      if (s.tick + 8 * h.port_period() < fence_tick || s.tick > edge + 8 * h.port_period()) continue;
      std::printf("  tick %llu%s: AR %d%d AW %d%d W %d%d strb %s%s\n", static_cast<unsigned long long>(s.tick),
                  s.tick == fence_tick ? " fence" : (s.tick == edge ? " port" : ""), s.ar_valid, s.ar_ready,
                  s.aw_valid, s.aw_ready, s.w_valid, s.w_ready, hex(s.w.strb).c_str(), s.w.last ? " last" : "");
    }
    std::printf("  fence at tick %llu, at the port by tick %llu\n", static_cast<unsigned long long>(fence_tick),
                static_cast<unsigned long long>(edge));
  }

  // Replay the transfers before the fence reached the port
  size_t index = 0;
  int aw_before = 0;
  int w_bursts_started = 0;
  bool w_open = false;
  std::vector<uint32_t> aw_beats;
  std::vector<uint32_t> w_burst_beats;
  uint32_t w_beats_open = 0;
  WBeat presented_w;
  auto take_w = [&](const PortSample& s) {
    if (!w_open) ++w_bursts_started;
    w_open = !s.w.last;
    ++w_beats_open;
    if (s.w.last) {
      w_burst_beats.push_back(w_beats_open);
      w_beats_open = 0;
    }
  };
  for (; index < log.size() && log[index].tick <= edge; ++index) {
    const PortSample& s = log[index];
    if (s.aw_valid && s.aw_ready) {
      ++aw_before;
      aw_beats.push_back(s.aw.beats());
    }
    if (s.w_valid && s.w_ready) take_w(s);
    after.ar_presented = s.ar_valid && !s.ar_ready;
    after.aw_presented = s.aw_valid && !s.aw_ready;
    after.w_presented = s.w_valid && !s.w_ready;
    presented_w = s.w;
  }
  int w_bursts_shown = w_bursts_started + (after.w_presented && !w_open ? 1 : 0);
  int aw_allowed = std::max(after.aw_presented ? 1 : 0, w_bursts_shown - aw_before);
  int ar_allowed = after.ar_presented ? 1 : 0;

  // Check every transfer after it
  bool first_w = true;
  for (; index < log.size(); ++index) {
    const PortSample& s = log[index];
    if (s.ar_valid && s.ar_ready && ++after.ar > ar_allowed) {
      h.check(false, where + "AR at " + hex(s.ar.addr) + " ID " + hex(s.ar.id) + " issued after the fence");
    }
    if (s.aw_valid && s.aw_ready) {
      aw_beats.push_back(s.aw.beats());
      if (++after.aw > aw_allowed) {
        h.check(false, where + "AW at " + hex(s.aw.addr) + " ID " + hex(s.aw.id) + " issued after the fence");
      }
    }
    if (s.w_valid && s.w_ready) {
      ++after.w;
      bool kept = first_w && after.w_presented && s.w.strb == presented_w.strb &&
                  std::equal(s.w.data, s.w.data + 32, presented_w.data);
      if (s.w.strb) {
        ++after.w_strobed;
        h.check(kept, where + "W beat " + std::to_string(after.w) + " after the fence carries strobes " +
                          hex(s.w.strb));
      }
      first_w = false;
      take_w(s);
    }
  }

  // Check that the bursts are complete
  h.check(w_beats_open == 0, where + "W burst left open after " + std::to_string(w_beats_open) + " beats");
  h.check(w_burst_beats.size() == aw_beats.size(), where + std::to_string(aw_beats.size()) + " AW and " +
                                                       std::to_string(w_burst_beats.size()) + " W bursts");
  for (size_t burst = 0; burst < std::min(aw_beats.size(), w_burst_beats.size()); ++burst) {
    h.check(aw_beats[burst] == w_burst_beats[burst],
            where + "W burst " + std::to_string(burst) + " has " + std::to_string(w_burst_beats[burst]) +
                " beats for an AW of " + std::to_string(aw_beats[burst]));
  }
  return after;
}

constexpr int64_t kReleaseAfterAnswer = INT64_MIN;

// Hold one burst of 64 beats of 8 bytes at a stopped subordinate, release the subordinate and
// check what reached its port. The stopped case releases it once the fence has answered the
// burst, and returns the time from the first address at the port to the fence. A swept case
// releases it a number of network cycles from the fence expected from that time.
uint64_t discard_burst(Harness& h, int target, bool write, uint64_t offset, int64_t release,
                       uint64_t address_to_fence) {
  constexpr uint32_t kBeats = 64;
  constexpr uint32_t kId = 4;
  constexpr uint64_t kSettleCycles = 20;
  constexpr uint64_t kDrainCycles = 400;
  const bool stopped_case = release == kReleaseAfterAnswer;
  const uint64_t period = h.noc_period();
  int node = first_compute(h.topo);
  Subordinate& sub = *h.subordinates[target];
  Rng rng(h.opt.seed * 31 + target + h.noc_cycle);
  std::string what = std::string("fence_port_discard: ") + (write ? "write" : "read") + " at the " +
                     kind_name(h.topo.kind[target]) + " target of node " + std::to_string(target);
  if (!stopped_case) what += ", released " + std::to_string(release) + " cycles from the fence";
  h.check(!h.irq(), what + ": irq_error high before the case");

  // Stop the subordinate and send the burst
  sub.port_log.clear();
  sub.record_port = true;
  sub.stopped = true;
  sub.p_ready = 1.0;
  sub.p_valid = 1.0;
  sub.lat_min = 1;
  sub.lat_max = 2;
  h.model->disrupt_begin(target, h.tick, stopped_case);
  TxnP txn = h.make(node, write, h.topo.target_base(target) + offset, kBeats - 1, 3, kIncr, kId, 0, rng);
  h.send(txn);
  uint64_t address_tick = kNever;
  h.run_until(
      [&] {
        for (const PortSample& sample : sub.port_log) {
          if (sample.ar_valid || sample.aw_valid) address_tick = sample.tick;
          if (address_tick != kNever) break;
        }
        return address_tick != kNever;
      },
      1000, what + ": address at the port");
  uint64_t irq_tick = kNever;
  auto watch = [&] {
    if (irq_tick == kNever && h.irq()) irq_tick = h.tick;
  };

  // Wait for the fence and its answer, or for the release time
  if (stopped_case) {
    h.run_until([&] { watch(); return irq_tick != kNever; }, 2000, what + ": fence");
    h.run_until([&] { watch(); return txn->done; }, 2000, what + ": answer of the fenced burst");
    check_resp(h, txn, kSlvErr, what);
    h.run(kSettleCycles);
  } else if (address_tick != kNever) {
    int64_t release_tick = static_cast<int64_t>(address_tick + address_to_fence) + release * static_cast<int64_t>(period);
    h.run_until([&] { watch(); return static_cast<int64_t>(h.tick) >= release_tick; }, 2000, what + ": release");
  }

  // Release the subordinate and let it take everything
  sub.stopped = false;
  uint64_t end = h.noc_cycle + kDrainCycles;
  h.run_until([&] { watch(); return h.noc_cycle >= end; }, kDrainCycles + 1, what + ": drain");
  h.check(txn->done, what + ": burst not answered");
  h.check(h.managers[node]->idle(), what + ": initiator not idle");
  sub.record_port = false;
  if (irq_tick == kNever || address_tick == kNever) {
    h.model->disrupt_end(target, h.tick);
    std::printf("%s: not fenced, %s\n", what.c_str(),
                !txn->done ? "no answer" : resp_name(write ? txn->b.resp : txn->r.front().resp));
    return 0;
  }
  uint64_t fence_tick = irq_tick - kFenceToIrq * period;
  uint64_t allowance = h.topo.has_cdc ? kPortFenceSyncCycles * h.port_period() : 0;
  PortAfterFence after = check_port_fence(h, target, fence_tick, allowance);
  std::printf("%s: presented at the fence AR %d AW %d W %d, taken after it %d AR, %d AW, %d W beats "
              "(%d with strobes), %s\n",
              what.c_str(), after.ar_presented, after.aw_presented, after.w_presented, after.ar, after.aw,
              after.w, after.w_strobed, !txn->done ? "no answer" : resp_name(write ? txn->b.resp : txn->r.front().resp));

  // Check the stopped case exactly: the presented transfer completes and nothing else
  if (stopped_case) {
    h.check(after.ar_presented || after.aw_presented, what + ": no address presented when the fence was set");
    h.check(after.ar == (after.ar_presented ? 1 : 0) && after.aw == (after.aw_presented ? 1 : 0),
            what + ": the presented address did not complete alone");
  }

  // Clear the fence
  h.reg_write(kRegFencedLo, 1u << target);
  h.model->disrupt_end(target, h.tick);
  h.run(8);
  h.check(!fenced_bit(h, target), what + ": FENCED still set after the clear");
  h.check(!h.irq(), what + ": irq_error high after the clear");
  return fence_tick > address_tick ? fence_tick - address_tick : 0;
}

// A fence answers a stopped burst, and nothing it answered may reach the subordinate afterwards.
// The release of the subordinate is then swept across the fence.
void test_fence_port_discard(Harness& h) {
  constexpr uint32_t kLimit = 60;
  constexpr int64_t kSweepFrom = -5;
  constexpr int64_t kSweepTo = 6;
  bring_up(h);
  h.reg_write(kRegStallLimit, kLimit);
  h.reg_write(kRegIrqEnable, 0x3);
  for (auto& manager : h.managers) {
    if (!manager) continue;
    manager->p_valid = 1.0;
    manager->p_r_ready = 1.0;
    manager->p_b_ready = 1.0;
  }
  int hbm = h.topo.kind_node(kHbm, 0);
  int periph = h.topo.kind_node(kPeriph, 0);
  struct Burst {
    int target;
    bool write;
    uint64_t offset;
  };
  const Burst bursts[] = {{hbm, true, 0x3000}, {periph, false, 0x1000}, {periph, true, 0x2000}};

  // Run the stopped cases, then sweep the release
  std::vector<uint64_t> address_to_fence;
  for (const Burst& burst : bursts) {
    address_to_fence.push_back(discard_burst(h, burst.target, burst.write, burst.offset, kReleaseAfterAnswer, 0));
  }
  for (size_t index = 0; index < 3; ++index) {
    int fenced = 0;
    for (int64_t release = kSweepFrom; release <= kSweepTo; ++release) {
      const Burst& burst = bursts[index];
      fenced += discard_burst(h, burst.target, burst.write, burst.offset + 0x200, release, address_to_fence[index]) != 0;
    }
    h.check(fenced > 0, "fence_port_discard: no swept release of burst " + std::to_string(index) + " was fenced");
  }
  h.wait_idle(5000);
}

// Peripheral subordinates that take every beat at once must never be fenced under wide traffic
void test_fence_periph_wide_traffic(Harness& h) {
  constexpr uint32_t kLimit = 150;
  constexpr uint32_t kPerInitiator = 1000;
  constexpr size_t kOutstanding = 48;
  constexpr double kWriteShare = 0.3;
  constexpr double kLatencyShare = 0.7;
  constexpr uint64_t kReportEvery = 1000;
  bring_up(h);
  h.reg_write(kRegStallLimit, kLimit);
  h.reg_write(kRegIrqEnable, 0x3);

  // Set every peripheral subordinate to take each beat at once and answer one cycle later
  std::vector<int> periphs;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.topo.kind[node] != kPeriph) continue;
    periphs.push_back(node);
    Subordinate& sub = *h.subordinates[node];
    sub.p_ready = 1.0;
    sub.p_valid = 1.0;
    sub.lat_min = 0;
    sub.lat_max = 0;
    sub.w_interval = 0;
  }

  // Keep INCR bursts of one to four 32-byte beats in flight from every wide initiator
  // Two wide initiators keep 48 each, about as many as twelve initiators with eight each, so that
  // request heads wait at the intake behind a long run of work.
  std::vector<TxnP> sent;
  auto halt = std::make_shared<bool>(false);
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.managers[node] || h.topo.is_narrow(node)) continue;
    Manager& manager = *h.managers[node];
    manager.p_valid = 1.0;
    manager.p_r_ready = 1.0;
    manager.p_b_ready = 1.0;
    auto count = std::make_shared<uint32_t>(0);
    manager.generator = [&h, &sent, &periphs, count, halt](Manager& m) {
      while (!*halt && *count < kPerInitiator && m.queued() + m.outstanding() < kOutstanding) {
        Rng& rng = m.rng();
        int target = periphs[rng.range(0, periphs.size() - 1)];
        uint64_t addr = h.topo.target_base(target) + rng.range(0, 3) * 4096 + rng.range(0, 123) * 32;
        uint32_t len = static_cast<uint32_t>(rng.range(0, 3));
        uint32_t id = static_cast<uint32_t>(rng.range(0, 7));
        uint32_t qos = static_cast<uint32_t>(rng.chance(kLatencyShare) ? rng.range(8, 15) : rng.range(0, 7));
        TxnP txn = h.make(m.node(), rng.chance(kWriteShare), addr, len, 5, kIncr, id, qos, rng);
        m.push(txn);
        sent.push_back(txn);
        ++*count;
      }
    };
  }

  // Run the load, reading FENCED as it goes
  uint64_t first_irq = kNever;
  uint64_t start = h.noc_cycle;
  size_t total = 0;
  for (int node = 0; node < h.topo.nodes(); ++node) total += h.managers[node] && !h.topo.is_narrow(node) ? kPerInitiator : 0;
  bool finished = false;
  while (!finished && h.noc_cycle < start + 100000) {
    run_watch_irq(h, kReportEvery, first_irq);
    size_t done = std::count_if(sent.begin(), sent.end(), [](const TxnP& txn) { return txn->done; });

    // Stop the load at the first fence
    if (first_irq != kNever && !*halt) {
      h.check(false, "irq_error rose at cycle " + std::to_string(first_irq / h.noc_period()) + " after " +
                         std::to_string(done) + " transactions, load stopped");
      *halt = true;
    }
    uint32_t fenced = h.reg_read(kRegFencedLo);
    std::printf("fence_periph_wide_traffic: %llu cycles, %zu of %zu transactions done, FENCED 0x%x\n",
                static_cast<unsigned long long>(h.noc_cycle - start), done, sent.size(), fenced);
    for (int node : periphs) {
      h.check(((fenced >> node) & 1) == 0, "healthy peripheral target of node " + std::to_string(node) + " fenced");
    }
    finished = done == (*halt ? sent.size() : total);
  }
  h.check(finished, "wide traffic to the peripheral targets did not finish");

  // Check every response
  size_t errors = 0;
  for (const TxnP& txn : sent) {
    if (!txn->done) continue;
    bool error = txn->write ? txn->b.resp != kOkay
                            : std::any_of(txn->r.begin(), txn->r.end(), [](const RBeat& r) { return r.resp != kOkay; });
    errors += error;
  }
  h.check(errors == 0, std::to_string(errors) + " transactions to healthy peripheral targets failed");
  for (int node : periphs) {
    std::printf("fence_periph_wide_traffic: node %d served %llu reads and %llu writes\n", node,
                static_cast<unsigned long long>(h.subordinates[node]->reads_served),
                static_cast<unsigned long long>(h.subordinates[node]->writes_served));
  }
}

// Non-zero stall limits written over a limit of 0 in mid-traffic must not fence healthy targets
void test_fence_limit_from_zero(Harness& h) {
  constexpr int kWrites = 12;
  constexpr uint32_t kFirstLimit = 0xA5796;
  constexpr uint64_t kPhaseCycles = 400;
  bring_up(h);
  Rng rng(h.opt.seed * 131 + 7);
  h.reg_write(kRegStallLimit, 0);
  h.reg_write(kRegIrqEnable, 0x3);

  // Load every wide target with subordinates that answer within a few cycles
  // They refuse half of what is offered, so that request heads wait at the intakes. Each phase
  // is far shorter than the smallest limit written, so no count can reach it whatever the
  // subordinates do.
  auto traffic = std::make_shared<Traffic>();
  traffic->rate = 1.0;
  traffic->max_queue = 48;
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (!h.subordinates[node] || h.topo.is_narrow(node)) continue;
    traffic->targets.push_back(node);
    Subordinate& sub = *h.subordinates[node];
    sub.lat_min = 1;
    sub.lat_max = 6;
    sub.p_ready = 0.5;
    sub.p_valid = 0.7;
  }
  for (int node = 0; node < h.topo.nodes(); ++node) {
    if (h.managers[node]) start_traffic(h, node, traffic);
  }
  uint64_t first_irq = kNever;
  run_watch_irq(h, kPhaseCycles, first_irq);
  h.check(first_irq == kNever, "irq_error rose with STALL_LIMIT 0");

  // Write the limits, each followed by 0, and stop at the first fence
  for (int write = 0; write < kWrites && first_irq == kNever; ++write) {
    uint32_t limit = write == 0 ? kFirstLimit : static_cast<uint32_t>(rng.range(4096, 0xFFFFF));
    for (uint32_t value : {limit, 0u}) {
      h.reg_write(kRegStallLimit, value);
      uint64_t written = h.noc_cycle;
      run_watch_irq(h, kPhaseCycles, first_irq);
      if (first_irq != kNever) {
        h.check(false, "irq_error rose at cycle " + std::to_string(first_irq / h.noc_period()) + ", " +
                           std::to_string(first_irq / h.noc_period() - written) + " cycles after STALL_LIMIT was written with " +
                           hex(value));
      }
      uint32_t fenced = h.reg_read(kRegFencedLo);
      std::printf("fence_limit_from_zero: write %d, STALL_LIMIT 0x%x at cycle %llu, FENCED 0x%x%s\n", write + 1,
                  value, static_cast<unsigned long long>(written), fenced,
                  first_irq != kNever ? ", irq_error has risen" : "");
      h.check(fenced == 0, "target fenced after STALL_LIMIT was written with " + hex(value) + ", FENCED " + hex(fenced));
      if (first_irq != kNever) break;
    }
  }
  stop_traffic(h);
  h.wait_idle(30000);
  std::printf("fence_limit_from_zero: %zu transactions done\n", h.done_log.size());
}

// Sweep the FENCED clear across the trip of the no-progress count. After each trial the fence and
// its status must agree.
void test_fence_clear_race(Harness& h) {
  constexpr uint32_t kLimit = 40;
  constexpr int kSweep = 8;
  constexpr uint64_t kReadAfter = 40;
  constexpr uint64_t kTripToIrq = 5;
  bring_up(h);
  h.reg_write(kRegStallLimit, kLimit);
  h.reg_write(kRegIrqEnable, 0x3);
  int hbm = h.topo.kind_node(kHbm, 0);
  int node = first_compute(h.topo);
  Subordinate& sub = *h.subordinates[hbm];
  sub.lat_min = 1;
  sub.lat_max = 1;
  sub.p_ready = 1.0;
  sub.p_valid = 1.0;
  Manager& manager = *h.managers[node];
  manager.p_valid = 1.0;
  manager.p_r_ready = 1.0;
  manager.p_b_ready = 1.0;
  Rng rng(h.opt.seed * 17 + 3);
  const uint64_t period = h.noc_period();
  uint64_t trip_after_ar = 0;
  int trial = 0;
  int standing = 0;
  int held_served = 0;
  int held_answered = 0;

  // Hold one read until the count trips, clear FENCED at an offset from the trip, then release the
  // read. The first trial clears late and measures the trip.
  auto run_trial = [&](bool calibrate, int offset) {
    std::string what = "fence_clear_race: trial " + std::to_string(trial);
    uint64_t addr = h.topo.target_base(hbm) + 0x10000 + (trial % 64) * 0x40;
    ++trial;
    h.model->disrupt_begin(hbm, h.tick, false);
    sub.hold_responses = true;
    uint64_t taken = sub.requests_taken;
    TxnP held = h.make(node, false, addr, 1, 5, kIncr, 1, 0, rng);
    h.send(held);
    h.run_until([&] { return sub.requests_taken > taken; }, 500, what + ": AR at the subordinate");
    uint64_t ar_tick = sub.last_transfer_tick;

    // Place the clear
    uint64_t clear_tick = 0;
    bool cleared = false;
    ApbDriver::Op op{true, kRegFencedLo, 1u << hbm, 0xF, [&](uint32_t, bool) {
                       clear_tick = h.tick;
                       cleared = true;
                       sub.hold_responses = false;
                     }};
    int64_t relative = 0;
    if (calibrate) {
      uint64_t irq_tick = wait_irq(h, 2000, what + ": fence of the held read");
      trip_after_ar = irq_tick - kTripToIrq * period - ar_tick;
      h.run(10);
      h.apb->push(op);
      h.run_until([&] { return cleared; }, 200, what + ": clear");
      relative = static_cast<int64_t>(clear_tick) - static_cast<int64_t>(irq_tick - kTripToIrq * period);
    } else {
      // The write takes effect at the third network edge after it is queued
      uint64_t trip_tick = ar_tick + trip_after_ar;
      uint64_t target = static_cast<uint64_t>(static_cast<int64_t>(trip_tick) + offset * static_cast<int64_t>(period));
      h.run_until([&] { return h.tick % period == 0 && h.tick + 3 * period >= target; }, 500,
                  what + ": placing the clear");
      h.apb->push(op);
      h.run_until([&] { return cleared; }, 200, what + ": clear");
      relative = static_cast<int64_t>(clear_tick) - static_cast<int64_t>(trip_tick);
    }

    // Read the status, then send a new read
    h.run(kReadAfter);
    bool status = fenced_bit(h, hbm);
    bool irq = h.irq();
    uint64_t served = sub.reads_served;
    TxnP fresh = h.make(node, false, addr + 0x20, 0, 5, kIncr, 2, 0, rng);
    h.send(fresh);
    h.wait_done({held, fresh}, 2000, what + ": reads");
    bool fresh_served = sub.reads_served > served;
    if (!calibrate && !held->r.empty()) (held->r.front().resp == kOkay ? held_served : held_answered) += 1;
    const char* fresh_resp = fresh->r.empty() ? "none" : resp_name(fresh->r.front().resp);
    std::printf("%s: clear %+lld cycles from the trip, FENCED %d, irq_error %d, held read %s, new read %s%s\n",
                what.c_str(), static_cast<long long>(relative / static_cast<int64_t>(period)), status, irq,
                held->r.empty() ? "none" : resp_name(held->r.front().resp), fresh_resp,
                fresh_served ? " from the subordinate" : "");

    // Check that the status and the fence agree
    if (status) {
      ++standing;
      h.check(irq, what + ": FENCED 1 with irq_error low");
      h.check(!fresh_served, what + ": FENCED 1 but the new read reached the subordinate");
      check_resp(h, fresh, kSlvErr, what + ": new read while FENCED reads 1");
    } else {
      h.check(!irq, what + ": FENCED 0 with irq_error high");
      h.check(fresh_served, what + ": FENCED 0 but the new read did not reach the subordinate");
      check_resp(h, fresh, kOkay, what + ": new read while FENCED reads 0");
    }

    // End a standing fence before the next trial
    if (status || irq) {
      h.reg_write(kRegFencedLo, 1u << hbm);
      h.run(10);
    }
    h.model->disrupt_end(hbm, h.tick);
    h.check(!fenced_bit(h, hbm) && !h.irq(), what + ": fence not cleared after the trial");
    h.run(20);
  };

  run_trial(true, 0);
  std::printf("fence_clear_race: the count trips %llu network cycles after the AR at the port\n",
              static_cast<unsigned long long>(trip_after_ar / period));
  for (int offset = -kSweep; offset <= kSweep; ++offset) run_trial(false, offset);
  std::printf("fence_clear_race: %d trials, %d with FENCED reading 1 after the clear\n", trial, standing);

  // Check that the sweep crossed the trip
  h.check(held_served > 0 && held_answered > 0,
          "the sweep did not cross the trip: " + std::to_string(held_served) + " held reads served and " +
              std::to_string(held_answered) + " answered by the fence");
  h.wait_idle(5000);
}

struct Case {
  const char* name;
  void (*run)(Harness&);
};

const Case kCases[] = {
    {"random_traffic", test_random_traffic},
    {"decode_error_order", test_decode_error_order},
    {"firewall_write_midburst", test_firewall_write_midburst},
    {"firewall_write_wstall", test_firewall_write_wstall},
    {"firewall_read_held", test_firewall_read_held},
    {"exclusive_pairs", test_exclusive_pairs},
    {"reset_noc_idle", test_reset_noc_idle},
    {"reset_noc_tiles_traffic", test_reset_noc_tiles_traffic},
    {"reset_tile_initiator", test_reset_tile_initiator},
    {"reset_tile_target", test_reset_tile_target},
    {"reset_tile_edge", test_reset_tile_edge},
    {"target_fence", test_target_fence},
    {"registers", test_registers},
    {"outstanding_limits", test_outstanding_limits},
    {"same_id_reverse_hbm", test_same_id_reverse},
    {"figure_uniform", test_figure_uniform},
    {"figure_aggressor", test_figure_aggressor},
    {"regulator_modes", test_regulator_modes},
    {"regulator_reset", test_regulator_reset},
    {"regulator_same_id_order", test_regulator_same_id_order},
    {"figure_hotspot", test_figure_hotspot},
    {"figure_hotspot_no_escalation", test_figure_hotspot_no_escalation},
    {"figure_hotspot_oversubscribed", test_figure_hotspot_oversubscribed},
    {"figure_hotspot_near_port", test_figure_hotspot_near_port},
    {"figure_aggressor_regulated", test_figure_aggressor_regulated},
    {"slow_target", test_slow_target},
    {"drain_status", test_drain_status},
    {"target_stall_no_fence", test_target_stall_no_fence},
    {"target_stall_full_rate", test_target_stall_full_rate},
    {"fence_port_discard", test_fence_port_discard},
    {"fence_periph_wide_traffic", test_fence_periph_wide_traffic},
    {"fence_limit_from_zero", test_fence_limit_from_zero},
    {"fence_clear_race", test_fence_clear_race},
};

}  // namespace
}  // namespace wp

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  wp::Options opt;
  std::string size;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--test") opt.test = value();
    else if (arg == "--pattern") opt.pattern = value();
    else if (arg == "--rate") opt.rate = std::atof(value().c_str());
    else if (arg == "--cycles") opt.cycles = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--seed") opt.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--scenario") opt.scenario = value();
    else if (arg == "--victim-class") opt.victim_class = value();
    else if (arg == "--build-size") size = value();
    else if (arg == "--hbm-port") opt.hbm_port = std::atoi(value().c_str());
    else if (arg == "--verbose") opt.verbose = 1;
    else if (arg == "--list") {
      for (const auto& c : wp::kCases) std::printf("%s\n", c.name);
      return 0;
    } else if (arg.rfind("+", 0) != 0) {
      std::printf("usage: wp_harness [--test NAME | --pattern uniform|bit-complement|transpose|hotspot "
                  "--rate R --cycles N | --scenario aggressor --victim-class latency] [--seed N] "
                  "[--hbm-port N] [--build-size XxY] [--list]\n");
      return 2;
    }
  }
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+verilator+seed+", 0) == 0 && opt.seed == 1) opt.seed = std::strtoull(arg.c_str() + 16, nullptr, 0);
  }

  auto wall_start = std::chrono::steady_clock::now();
  wp::Harness h(opt, argc, argv);
  std::string expected_size = std::to_string(h.topo.mesh_x) + "x" + std::to_string(h.topo.mesh_y);
  if (!size.empty() && size != expected_size) {
    std::printf("this binary is the %s build, not %s\n", expected_size.c_str(), size.c_str());
    return 2;
  }
  std::string name;
  if (!opt.test.empty()) {
    name = opt.test;
    const wp::Case* found = nullptr;
    for (const auto& c : wp::kCases) {
      if (name == c.name) found = &c;
    }
    if (!found) {
      std::printf("unknown test %s\n", name.c_str());
      return 2;
    }
    std::printf("%s: %s build, seed %llu\n", name.c_str(), expected_size.c_str(),
                static_cast<unsigned long long>(opt.seed));
    found->run(h);
  } else if (opt.scenario == "aggressor") {
    name = "aggressor";
    if (opt.victim_class != "latency") {
      std::printf("only the latency victim class is defined\n");
      return 2;
    }
    wp::test_figure_aggressor(h);
  } else if (opt.pattern == "hotspot") {
    name = "pattern_hotspot";
    double worst = wp::hotspot(h, opt.cycles, wp::kHotspotMix, "hotspot");
    std::printf("hotspot: worst deviation from the configured share %.1f%%\n", 100.0 * worst);
  } else {
    name = "pattern_" + opt.pattern;
    wp::run_pattern(h, opt.rate, 500, opt.cycles, opt.pattern);
  }

  // Regulator budgets over the whole run
  h.model->check_budgets(h.noc_cycle);
  std::printf("regulator budget: %llu windows checked\n", static_cast<unsigned long long>(h.model->budget_windows()));
  int fails = h.fails();
  double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("%d scoreboard mismatches, %llu cycles, %.1f s wall time\n", fails,
              static_cast<unsigned long long>(h.noc_cycle), wall);
  std::printf("%s %s\n", fails ? "FAIL" : "PASS", name.c_str());
  return fails ? 1 : 0;
}
