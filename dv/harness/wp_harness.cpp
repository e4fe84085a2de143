// Woodpecker-NoC harness kernel
#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vwp_noc.h"
#include "verilated.h"
#include "verilated_syms.h"
#include "wp_harness.h"
#include "wp_probe.h"

#ifndef WP_MESH_X
#define WP_MESH_X 6
#endif
#ifndef WP_MESH_Y
#define WP_MESH_Y 6
#endif
#ifndef WP_HOP_LIMIT
#define WP_HOP_LIMIT 4
#endif
#ifndef WP_HAS_REGULATORS
#define WP_HAS_REGULATORS 1
#endif
#ifndef WP_HAS_CDC
#define WP_HAS_CDC 1
#endif

namespace wp {

template <std::size_t N>
static uint32_t* words(VlWide<N>& wide) {
  return wide.data();
}
static uint32_t* words(QData& value) { return reinterpret_cast<uint32_t*>(&value); }

template <typename T>
static int port_bits(const T& port) {
  return static_cast<int>(sizeof(port) * 8);
}

Harness::Harness(const Options& options, int argc, char** argv) : opt(options) {
  topo.build(WP_MESH_X, WP_MESH_Y);
  topo.hop_limit = WP_HOP_LIMIT;
  topo.has_regulators = WP_HAS_REGULATORS;
  topo.has_cdc = WP_HAS_CDC;
  model = std::make_unique<Model>(topo);
  model->set_inject_bound(200 * noc_period_);

  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  top_ = new Vwp_noc{context_};
  apb = std::make_unique<ApbDriver>(*this);

  // Port layouts and their element positions
  layouts_.push_back(std::make_unique<BundleLayout>(8, 32));
  layouts_.push_back(std::make_unique<BundleLayout>(8, 8));
  layouts_.push_back(std::make_unique<BundleLayout>(14, 32));
  layouts_.push_back(std::make_unique<BundleLayout>(14, 8));
  const BundleLayout& ini256 = *layouts_[0];
  const BundleLayout& ini64 = *layouts_[1];
  const BundleLayout& tgt256 = *layouts_[2];
  const BundleLayout& tgt64 = *layouts_[3];
  bool sizes_ok = port_bits(top_->ini_wide_req) >= ini256.req_w * topo.ini_wide_count() &&
                  port_bits(top_->ini_narrow_rsp) >= ini64.rsp_w * topo.ini_narrow_count() &&
                  port_bits(top_->tgt_wide_req) >= tgt256.req_w * topo.tgt_wide_count() &&
                  port_bits(top_->tgt_narrow_rsp) >= tgt64.rsp_w * topo.tgt_narrow_count();
  if (!sizes_ok) {
    std::printf("harness: port widths do not match the interface specification\n");
    std::exit(2);
  }

  Rng rng(opt.seed * 7919 + 17);
  managers.resize(topo.nodes());
  subordinates.resize(topo.nodes());
  tile_reset_.assign(topo.nodes(), true);
  tile_level_.assign(topo.nodes(), false);
  for (int node = 0; node < topo.nodes(); ++node) {
    tile_offset_.push_back(3 * rng.range(0, 5));
    bool narrow = topo.is_narrow(node);
    if (topo.has_initiator(node)) {
      PortRef port;
      port.layout = narrow ? &ini64 : &ini256;
      port.req = narrow ? words(top_->ini_narrow_req) : words(top_->ini_wide_req);
      port.rsp = narrow ? words(top_->ini_narrow_rsp) : words(top_->ini_wide_rsp);
      port.req_lsb = topo.ini_index(node) * port.layout->req_w;
      port.rsp_lsb = topo.ini_index(node) * port.layout->rsp_w;
      managers[node] = std::make_unique<Manager>(*this, node, port, rng.next());
    }
    if (topo.kind[node] != kNone) {
      PortRef port;
      port.layout = narrow ? &tgt64 : &tgt256;
      port.req = narrow ? words(top_->tgt_narrow_req) : words(top_->tgt_wide_req);
      port.rsp = narrow ? words(top_->tgt_narrow_rsp) : words(top_->tgt_wide_rsp);
      port.req_lsb = topo.tgt_index(node) * port.layout->req_w;
      port.rsp_lsb = topo.tgt_index(node) * port.layout->rsp_w;
      subordinates[node] = std::make_unique<Subordinate>(*this, node, port, rng.next());
    }
  }

  // Start with every reset asserted. Flops behind a reset synchronizer that starts at 0 see no
  // falling edge in simulation and reset at the first clock edge, so the port checks in reset
  // begin at the third network cycle.
  top_->clk_noc = 0;
  top_->tile_clk = 0;
  top_->rst_noc_n = 1;
  top_->tile_rst_n = ~0ull;
  eval();
  top_->rst_noc_n = 0;
  top_->tile_rst_n = 0;
  std::memset(words(top_->ini_wide_req), 0, sizeof(top_->ini_wide_req));
  std::memset(words(top_->ini_narrow_req), 0, sizeof(top_->ini_narrow_req));
  std::memset(words(top_->tgt_wide_rsp), 0, sizeof(top_->tgt_wide_rsp));
  std::memset(words(top_->tgt_narrow_rsp), 0, sizeof(top_->tgt_narrow_rsp));
  top_->apb_req = 0;
  eval();
}

Harness::~Harness() {
  probe.reset();
  top_->final();
  delete top_;
  delete context_;
}

uint32_t* Harness::apb_req_words() { return words(top_->apb_req); }
const uint32_t* Harness::apb_rsp_words() { return words(top_->apb_rsp); }
bool Harness::irq() const { return top_->irq_error; }

void Harness::eval() {
  context_->time(tick);
  top_->eval();
  if (context_->gotFinish()) {
    model->mismatch("simulation stopped by $finish or a failed assertion at cycle " +
                    std::to_string(noc_cycle));
    context_->gotFinish(false);
  }
}

// Start counting router and node state from this cycle on
bool Harness::start_probe() {
  if (!probe) probe = std::make_unique<Probe>(context_, topo);
  probe->clear();
  for (auto& manager : managers) {
    if (manager) manager->port_cycles = manager->ar_stalls = manager->aw_stalls = manager->w_stalls = 0;
  }
  probe_on = probe->ready();
  return probe_on;
}

// Stop counting and print what the probe saw, with the stalls at the initiator ports
void Harness::report_probe() {
  probe_on = false;
  if (!probe) return;
  probe->print();
  uint64_t cycles = 0, ar = 0, aw = 0, w = 0;
  for (auto& manager : managers) {
    if (!manager) continue;
    cycles += manager->port_cycles;
    ar += manager->ar_stalls;
    aw += manager->aw_stalls;
    w += manager->w_stalls;
  }
  double total = cycles ? static_cast<double>(cycles) : 1.0;
  std::printf("probe: initiator ports, percent of tile cycles held back: AR %.1f%%, AW %.1f%%, W %.1f%%\n",
              100.0 * ar / total, 100.0 * aw / total, 100.0 * w / total);
}

bool Harness::level(uint64_t t, uint64_t period, uint64_t offset) const {
  return ((t + period - offset) % period) < period / 2;
}

// One step of 3 ticks: network period 12, tile period 18 (2:3)
void Harness::step() {
  tick += 3;
  bool noc = level(tick, noc_period_, 0);
  bool noc_rise = noc && !noc_level_;
  static std::vector<int> rising;
  rising.clear();
  uint64_t clk_bits = 0;
  for (int node = 0; node < topo.nodes(); ++node) {
    bool tile = topo.has_cdc ? level(tick, tile_period_, tile_offset_[node]) : noc;
    if (tile && !tile_level_[node]) rising.push_back(node);
    tile_level_[node] = tile;
    if (tile) clk_bits |= 1ull << node;
  }

  // Sample handshakes before the edge
  for (int node : rising) {
    if (managers[node]) managers[node]->sample();
    if (subordinates[node]) subordinates[node]->sample();
  }
  if (noc_rise) apb->sample();
  if (noc_rise && probe_on) probe->sample();

  top_->clk_noc = noc;
  top_->tile_clk = clk_bits;
  noc_level_ = noc;
  eval();
  if (noc_rise) ++noc_cycle;

  // Drive the next cycle's inputs after the edge
  for (int node : rising) {
    if (managers[node]) managers[node]->drive();
    if (subordinates[node]) subordinates[node]->drive();
  }
  if (noc_rise) apb->drive();
  if (noc_rise || !rising.empty()) eval();
}

void Harness::run(uint64_t cycles) {
  uint64_t end = noc_cycle + cycles;
  while (noc_cycle < end) step();
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t max_cycles,
                        const std::string& what) {
  uint64_t end = noc_cycle + max_cycles;
  while (!done()) {
    if (noc_cycle >= end) {
      model->mismatch("watchdog: " + what + " not done within " + std::to_string(max_cycles) +
                      " cycles (cycle " + std::to_string(noc_cycle) + ")");
      for (auto& manager : managers) {
        if (manager && !manager->idle()) std::printf("  %s\n", manager->status().c_str());
      }
      for (auto& sub : subordinates) {
        if (sub) std::printf("  %s\n", sub->status().c_str());
      }
      return false;
    }
    step();
  }
  return true;
}

// A port's outputs fall at once in its own reset, and within five port cycles of a reset of
// the other side of its crossing. The power-on reset is exempt for two cycles because flops
// behind a synchronizer that starts at 0 see no falling edge and reset at the first clock edge.
bool Harness::port_quiet_required(int node) const {
  if (noc_cycle < 3) return false;
  if (tile_reset_[node]) return true;
  if (!noc_reset_) return false;
  uint64_t port_period = topo.has_cdc ? tile_period_ : noc_period_;
  return !topo.has_cdc || tick > noc_reset_tick_ + 6 * port_period;
}

void Harness::set_noc_reset(bool asserted) {
  noc_reset_ = asserted;
  if (asserted) noc_reset_tick_ = tick;
  top_->rst_noc_n = !asserted;
  if (asserted) {
    model->network_reset(tick, noc_cycle);
    fw_shadow_ = FwState();
  }
  eval();
}

void Harness::set_tile_reset(int node, bool asserted) {
  tile_reset_[node] = asserted;
  uint64_t bits = 0;
  for (int n = 0; n < topo.nodes(); ++n) {
    if (!tile_reset_[n]) bits |= 1ull << n;
  }
  top_->tile_rst_n = bits;
  if (asserted) {
    if (managers[node]) managers[node]->tile_reset();
    if (subordinates[node]) subordinates[node]->tile_reset();
    model->disrupt_begin(node, tick);
  } else {
    model->disrupt_end(node, tick);
  }
  eval();
}

// Drive one tile reset input low and evaluate, leaving the agents as they are, so that only
// the design can react before the next edge
void Harness::drop_tile_reset_pin(int node) {
  top_->tile_rst_n &= ~(1ull << node);
  eval();
}

// Signals through which the interfaces of a node see its tile's reset and handshakes
std::vector<std::pair<std::string, std::vector<uint8_t>>> Harness::tile_gate_state(int node) {
  static const std::vector<std::pair<std::string, std::vector<std::string>>> kWatched = {
      {"g_init.u_ni_init", {"tile_rst_sync_n", "tile_ni_axi_req"}},
      {"g_targ.u_ni_targ", {"tile_rst_sync_n", "tile_ni_axi_rsp"}},
      {"g_dwc.u_dwc", {"rst_ini_n", "rst_tgt_n"}},
  };
  std::vector<std::pair<std::string, std::vector<uint8_t>>> state;
  std::string base = "TOP.wp_noc.g_node[" + std::to_string(node) + "].u_node.";
  bool narrow = topo.is_narrow(node);
  for (const auto& unit : kWatched) {
    if (unit.first == "g_init.u_ni_init" && !topo.has_initiator(node)) continue;
    if (unit.first == "g_dwc.u_dwc" && !narrow) continue;
    std::string scope_name = base + unit.first;
    const VerilatedScope* scope = context_->scopeFind(scope_name.c_str());
    if (!scope) {
      model->mismatch("no scope " + scope_name);
      continue;
    }
    for (const auto& name : unit.second) {
      const VerilatedVar* var = scope->varFind(name.c_str());
      if (!var) {
        model->mismatch("no signal " + scope_name + "." + name);
        continue;
      }
      const uint8_t* data = static_cast<const uint8_t*>(var->datap());
      std::vector<uint8_t> bytes(data, data + (var->entBits() + 7) / 8);
      state.emplace_back(unit.first + "." + name, std::move(bytes));
    }
  }
  return state;
}

// Registers

uint32_t Harness::reg_read(uint16_t addr, bool* slverr) {
  bool done = false;
  uint32_t value = 0;
  apb->push({false, addr, 0, 0, [&](uint32_t data, bool err) {
               value = data;
               done = true;
               if (slverr) *slverr = err;
             }});
  run_until([&] { return done; }, 2000, "APB read of " + std::to_string(addr));
  return value;
}

void Harness::reg_write(uint16_t addr, uint32_t data, uint8_t strb, bool* slverr) {
  bool done = false;
  apb->push({true, addr, data, strb, [&](uint32_t, bool err) {
               done = true;
               if (slverr) *slverr = err;
             }});
  run_until([&] { return done; }, 2000, "APB write of " + std::to_string(addr));
}

void Harness::fw_region(int region, uint64_t base_page, uint64_t limit_page, uint8_t read_mask,
                        uint8_t write_mask, bool enable) {
  uint16_t base = static_cast<uint16_t>(0x100 + region * 0x10);
  FwRegion& shadow = fw_shadow_.region[region];
  reg_write(base + 0x0, static_cast<uint32_t>(base_page));
  shadow.base = base_page;
  model->fw_write(tick, fw_shadow_);
  reg_write(base + 0x4, static_cast<uint32_t>(limit_page));
  shadow.limit = limit_page;
  model->fw_write(tick, fw_shadow_);
  reg_write(base + 0xC, read_mask | (write_mask << 8));
  shadow.read_mask = read_mask;
  shadow.write_mask = write_mask;
  model->fw_write(tick, fw_shadow_);
  reg_write(base + 0x8, enable);
  shadow.enable = enable;
  model->fw_write(tick, fw_shadow_);
}

void Harness::fw_mask(int region, uint8_t read_mask, uint8_t write_mask) {
  reg_write(static_cast<uint16_t>(0x10C + region * 0x10), read_mask | (write_mask << 8));
  fw_shadow_.region[region].read_mask = read_mask;
  fw_shadow_.region[region].write_mask = write_mask;
  model->fw_write(tick, fw_shadow_);
}

void Harness::fw_enable(bool enable) {
  reg_write(0x0008, enable);
  fw_shadow_.enable = enable;
  model->fw_write(tick, fw_shadow_);
}

void Harness::set_tenant(int node, int tenant) {
  reg_write(static_cast<uint16_t>(0x1000 + node * 0x100), tenant);
  model->set_tenant(node, tenant);
}

void Harness::set_threshold(int node, uint32_t threshold) {
  reg_write(static_cast<uint16_t>(0x1004 + node * 0x100), threshold);
  model->set_threshold(node, threshold);
}

// Write RATE, DEPTH, then CTRL of one class, each a setting in force from its write
void Harness::set_regulator(int node, int tclass, const RegSetting& setting) {
  uint16_t base = static_cast<uint16_t>(0x1000 + node * 0x100 + (tclass == 0 ? 0x20 : 0x30));
  RegSetting now = model->regulator(node, tclass);
  auto apply = [&] {
    if (topo.has_regulators) model->regulator_write(node, tclass, noc_cycle, now);
  };
  reg_write(base + 0x0, setting.rate);
  now.rate = setting.rate;
  apply();
  reg_write(base + 0x4, setting.depth);
  now.depth = setting.depth;
  apply();
  reg_write(base + 0x8, static_cast<uint32_t>(setting.enable) | (static_cast<uint32_t>(setting.soft) << 1) |
                            (setting.escalate << 16));
  now = setting;
  apply();
}

// Transactions

TxnP Harness::make(int node, bool write, uint64_t addr, uint32_t len, uint32_t size,
                   uint32_t burst, uint32_t id, uint32_t qos, Rng& rng) {
  auto txn = std::make_shared<Txn>();
  txn->uid = next_uid++;
  txn->node = node;
  txn->write = write;
  txn->ax.id = id;
  txn->ax.addr = addr;
  txn->ax.len = len;
  txn->ax.size = size;
  txn->ax.burst = burst;
  txn->ax.qos = qos;
  txn->ax.cache = 0x2;
  txn->tclass = model->class_of(node, qos);
  if (write) {
    uint32_t bytes = topo.is_narrow(node) ? 8 : 32;
    txn->w.resize(txn->ax.beats());
    for (uint32_t beat = 0; beat < txn->ax.beats(); ++beat) {
      Lanes lanes = beat_lanes(txn->ax, beat, bytes);
      for (uint32_t lane = 0; lane < bytes; ++lane) txn->w[beat].data[lane] = rng.next() & 0xFF;
      for (uint32_t lane = lanes.lower; lane <= lanes.upper; ++lane) txn->w[beat].strb |= 1u << lane;
    }
  }
  return txn;
}

void Harness::send(const TxnP& txn) { managers[txn->node]->push(txn); }

bool Harness::wait_done(const std::vector<TxnP>& txns, uint64_t max_cycles,
                        const std::string& what) {
  return run_until(
      [&] {
        return std::all_of(txns.begin(), txns.end(), [](const TxnP& t) { return t->done; });
      },
      max_cycles, what);
}

bool Harness::wait_idle(uint64_t max_cycles) {
  return run_until(
      [&] {
        for (auto& manager : managers) {
          if (manager && !manager->idle()) return false;
        }
        return true;
      },
      max_cycles, "all initiators idle");
}

bool Harness::wait_node_idle(int node, uint64_t max_cycles) {
  return run_until([&] { return managers[node]->idle(); }, max_cycles,
                   "initiator of node " + std::to_string(node) + " idle");
}

void Harness::record(const TxnP& txn) {
  done_log.push_back({txn->node, txn->tclass, txn->write, txn->noc_done - txn->noc_issue,
                      model->flits_of(txn), txn->noc_issue, txn->noc_done, model->bytes_of(txn)});
}

void Harness::check(bool condition, const std::string& text) {
  if (!condition) model->mismatch(text);
}

}  // namespace wp
