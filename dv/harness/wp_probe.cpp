// Woodpecker-NoC throughput probe
#include "wp_probe.h"

#include <cstdio>

#include "verilated.h"
#include "verilated_syms.h"
#include "wp_harness.h"

namespace wp {
namespace {

constexpr int kPorts = 5;
constexpr int kDirs = 4;
constexpr int kVcs = 4;
constexpr int kLocal = 4;

// Packed widths of the router structs in wp_pkg
constexpr int kFrontW = 38;
constexpr int kCandW = 29;
constexpr int kSsrW = 17;
constexpr int kLinkW = 261;

// Field positions
constexpr int kPlanHops = 8;
constexpr int kPlanRoute = 11;
constexpr int kFrontPos = 33;
constexpr int kFrontHead = 36;
constexpr int kFrontValid = 37;
constexpr int kCandPos = 19;
constexpr int kCandVc = 21;
constexpr int kCandPort = 23;
constexpr int kCandValid = 28;
constexpr int kSsrHead = 10;
constexpr int kSsrVc = 11;

const char* const kPortNames[kPorts] = {"north", "east", "south", "west", "local"};
const char* const kOutcomeNames[kOutcomes] = {
    "granted, local flit",
    "granted, passing flit",
    "idle, no flit routed here",
    "idle, flits without credit or output VC",
    "idle, eligible bulk flits masked by a hint",
    "idle, eligible flits at inputs busy on another output",
    "idle, eligible flits but no candidate",
    "idle, candidate not the front flit",
    "idle, candidate without credit or token",
    "idle, candidate finds its output VC taken",
    "idle, qualified candidate lost the ranking",
};
const char* const kCutNames[kCutReasons] = {
    "local candidate won the link", "VC buffer not empty", "no credit or token",
    "output VC held", "aged head waits here", "other (nearer request, write pending)",
};

uint64_t bits(const uint8_t* data, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((data[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

bool bit(const uint8_t* data, int index) { return (data[index >> 3] >> (index & 7)) & 1; }

double share(double part, double whole) { return whole > 0 ? 100.0 * part / whole : 0.0; }

}  // namespace

Probe::Probe(VerilatedContext* context, const Topology& topo) : topo_(topo) {
  bool bypass = topo.hop_limit > 1;
  routers_.resize(topo.nodes());
  nodes_.resize(topo.nodes());
  for (int node = 0; node < topo.nodes(); ++node) {
    std::string base = "TOP.wp_noc.u_mesh.gen_node[" + std::to_string(node) + "].u_router";
    const VerilatedScope* scope = context->scopeFind(base.c_str());
    if (!scope) {
      ok_ = false;
      error_ = "no scope " + base;
      return;
    }
    RouterVars& router = routers_[node];
    int x = node % topo.mesh_x;
    int y = node / topo.mesh_x;
    router.linked = {y + 1 < topo.mesh_y, x + 1 < topo.mesh_x, y > 0, x > 0, true};
    router.cand = find(scope, "alloc_setup_cand", kPorts * kCandW);
    router.qualified = find(scope, "setup_qualified", kPorts);
    router.local_win = find(scope, "bypass_alloc_local_win_setup", kDirs);
    router.front = find(scope, "input_alloc_front_setup", kPorts * kVcs * kFrontW);
    router.eligible = find(scope, "setup_alloc_eligible_setup", kPorts * kVcs);
    router.aged = find(scope, "setup_alloc_aged_q", kPorts * kVcs);
    router.credit = find(scope, "credit_alloc_avail_setup", kPorts * kVcs);
    router.token = find(scope, "credit_alloc_token_setup", kDirs * kVcs);
    router.held = find(scope, "alloc_output_held_q", kPorts * kVcs);
    router.pass_credit = find(scope, "bypass_credit_spend_setup", kDirs * kVcs);
    router.pass_token = find(scope, "bypass_token_spend_setup", kDirs * kVcs);
    router.hint = find(scope, "bypass_alloc_hint_q", kDirs);
    router.aged_wait = find(scope, "setup_bypass_aged_wait_setup", kDirs * kVcs);
    router.out_flit = find(scope, "rtr_link_flit", kPorts * kLinkW);
    router.in_flit = find(scope, "link_rtr_flit", kPorts * kLinkW);
    router.bypass = bypass;
    if (bypass) {
      std::string name = base + ".gen_bypass.u_bypass";
      const VerilatedScope* inner = context->scopeFind(name.c_str());
      if (!inner) {
        ok_ = false;
        error_ = "no scope " + name;
        return;
      }
      router.cut = find(inner, "expect_cut", kDirs);
      router.pass = find(inner, "expect_pass", kDirs);
      router.request = find(inner, "expect_request", kDirs * kSsrW);
    }
    if (topo.kind[node] == kNone) continue;
    std::string node_base = "TOP.wp_noc.g_node[" + std::to_string(node) + "].u_node.g_local";
    const VerilatedScope* inject = context->scopeFind((node_base + ".u_inject").c_str());
    const VerilatedScope* eject = context->scopeFind((node_base + ".u_eject").c_str());
    if (!inject || !eject) {
      ok_ = false;
      error_ = "no scope " + node_base + ".u_inject or .u_eject";
      return;
    }
    NodeVars& vars = nodes_[node];
    vars.stream_valid = find(inject, "stream_valid", kVcs);
    vars.credit_available = find(inject, "credit_available", kVcs);
    vars.inject_grant = find(inject, "inject_grant", kVcs);
    vars.pop_valid = find(eject, "eject_pop_valid", kVcs);
    vars.pop_ready = find(eject, "eject_pop_ready", kVcs);
    vars.present = true;
  }
}

Probe::Var Probe::find(const VerilatedScope* scope, const char* name, uint32_t width) {
  Var var;
  const VerilatedVar* found = scope->varFind(name);
  if (!found) {
    ok_ = false;
    error_ = std::string("no signal ") + scope->name() + "." + name;
    return var;
  }
  if (found->entBits() != width) {
    ok_ = false;
    error_ = std::string("signal ") + scope->name() + "." + name + " has " + std::to_string(found->entBits()) +
             " bits, expected " + std::to_string(width);
    return var;
  }
  var.data = static_cast<const uint8_t*>(found->datap());
  var.bits = width;
  return var;
}

void Probe::clear() {
  cycles_ = 0;
  for (auto& row : outcome_) row.fill(0);
  for (auto& row : waited_) row.fill(0);
  link_out_.fill(0);
  link_in_.fill(0);
  passed_.fill(0);
  for (auto& row : cut_) row.fill(0);
  inject_demand_ = inject_sent_ = inject_no_credit_ = 0;
  eject_valid_ = eject_stall_request_ = eject_stall_response_ = 0;
}

void Probe::sample() {
  if (!ok_) return;
  ++cycles_;
  for (RouterVars& router : routers_) sample_router(router);
  for (const NodeVars& node : nodes_) {
    if (node.present) sample_node(node);
  }
}

void Probe::sample_router(RouterVars& router) {
  auto front_at = [&](int port, int vc, int field) { return (port * kVcs + vc) * kFrontW + field; };
  auto cand_at = [&](int out, int field) { return out * kCandW + field; };
  const uint8_t* front = router.front.data;
  const uint8_t* cand = router.cand.data;

  // Count link use in the traversal cycle
  for (int port = 0; port < kPorts; ++port) {
    link_out_[port] += bit(router.out_flit.data, port * kLinkW + kLinkW - 1);
    link_in_[port] += bit(router.in_flit.data, port * kLinkW + kLinkW - 1);
  }

  // Note the inputs that hold a candidate
  std::array<int, kPorts> cand_port{};
  for (int out = 0; out < kPorts; ++out) {
    cand_port[out] = -1;
    if (!bit(cand, cand_at(out, kCandValid))) continue;
    uint64_t mask = bits(cand, cand_at(out, kCandPort), kPorts);
    for (int port = 0; port < kPorts; ++port) {
      if (mask >> port & 1) cand_port[out] = port;
    }
  }

  // Classify the setup outcome of every output
  for (int out = 0; out < kPorts; ++out) {
    if (!router.linked[out]) continue;
    bool qualified = bit(router.qualified.data, out);
    bool mesh = out < kDirs;
    bool local_win = !mesh || !router.bypass || bit(router.local_win.data, out);
    bool pass_grant = false;
    if (mesh && router.bypass) {
      for (int vc = 0; vc < kVcs; ++vc) {
        pass_grant = pass_grant || bit(router.pass_credit.data, out * kVcs + vc) ||
                     bit(router.pass_token.data, out * kVcs + vc);
      }
    }

    // Look for flits routed here, eligible ones, and eligible ones at an input without another candidate
    bool demand = false, eligible = false, unmasked = false, free_input = false;
    for (int port = 0; port < kPorts; ++port) {
      bool busy = false;
      for (int other = 0; other < kPorts; ++other) busy = busy || (other != out && cand_port[other] == port);
      for (int vc = 0; vc < kVcs; ++vc) {
        if (!bit(front, front_at(port, vc, kFrontValid)) || !bit(front, front_at(port, vc, kPlanRoute + out))) {
          continue;
        }
        demand = true;
        if (!bit(router.eligible.data, port * kVcs + vc)) continue;
        eligible = true;
        bool bulk = vc >= 2 && !bit(router.aged.data, port * kVcs + vc);
        if (!(mesh && router.hint_before[out] && bulk)) unmasked = true;
        if (!busy && cand_port[out] != port) free_input = true;
      }
    }

    Outcome outcome;
    if (qualified && local_win) {
      outcome = kGrantLocal;
    } else if (pass_grant) {
      outcome = kGrantPass;
    } else if (qualified) {
      outcome = kIdleLostRanking;
    } else if (cand_port[out] >= 0) {
      int port = cand_port[out];
      int vc = static_cast<int>(bits(cand, cand_at(out, kCandVc), 2));
      bool at_front = bit(front, front_at(port, vc, kFrontValid)) &&
                      bits(front, front_at(port, vc, kFrontPos), 2) == bits(cand, cand_at(out, kCandPos), 2);
      bool resource = bit(router.credit.data, out * kVcs + vc);
      if (mesh && bits(cand, cand_at(out, kPlanHops), 3) > 1) {
        resource = resource || bit(router.token.data, out * kVcs + vc);
      }
      outcome = !at_front ? kIdleNotFront : (!resource ? kIdleNoCredit : kIdleVcBusy);
    } else if (!demand) {
      outcome = kIdleNoFlit;
    } else if (!eligible) {
      outcome = kIdleBlocked;
    } else if (!unmasked) {
      outcome = kIdleHint;
    } else if (!free_input) {
      outcome = kIdleInputBusy;
    } else {
      outcome = kIdleNoCandidate;
    }
    ++outcome_[out][outcome];
    if (free_input && outcome > kGrantPass) ++waited_[out][outcome];
  }

  // Find why passing requests were cut short
  if (router.bypass) {
    for (int in = 0; in < kDirs; ++in) {
      int out = (in + 2) % kDirs;
      if (bit(router.pass.data, in)) ++passed_[in];
      if (!bit(router.cut.data, in)) continue;
      int vc = static_cast<int>(bits(router.request.data, in * kSsrW + kSsrVc, 2));
      bool head = bit(router.request.data, in * kSsrW + kSsrHead);
      bool held = bit(router.held.data, out * kVcs + vc);
      CutReason reason = kCutOther;
      if (bit(router.qualified.data, out) && bit(router.local_win.data, out)) {
        reason = kCutLocal;
      } else if (bit(front, front_at(in, vc, kFrontValid))) {
        reason = kCutBuffer;
      } else if (!bit(router.credit.data, out * kVcs + vc) && !bit(router.token.data, out * kVcs + vc)) {
        reason = kCutResource;
      } else if (head ? held : !held) {
        reason = kCutVcHeld;
      } else if (head && bit(router.aged_wait.data, out * kVcs + vc)) {
        reason = kCutAged;
      }
      ++cut_[in][reason];
    }
    for (int dir = 0; dir < kDirs; ++dir) router.hint_before[dir] = bit(router.hint.data, dir);
  }
}

void Probe::sample_node(const NodeVars& node) {
  bool demand = bits(node.stream_valid.data, 0, kVcs) != 0;
  bool sent = bits(node.inject_grant.data, 0, kVcs) != 0;
  inject_demand_ += demand;
  inject_sent_ += sent;
  inject_no_credit_ += demand && !sent;
  uint64_t stalled = bits(node.pop_valid.data, 0, kVcs) & ~bits(node.pop_ready.data, 0, kVcs);
  eject_valid_ += bits(node.pop_valid.data, 0, kVcs) != 0;
  eject_stall_request_ += (stalled & 0x5) != 0;
  eject_stall_response_ += (stalled & 0xA) != 0;
}

void Probe::print() const {
  if (!ok_) {
    std::printf("probe: not available (%s)\n", error_.c_str());
    return;
  }
  double cycles = static_cast<double>(cycles_ ? cycles_ : 1);
  int horizontal = (topo_.mesh_x - 1) * topo_.mesh_y;
  int vertical = topo_.mesh_x * (topo_.mesh_y - 1);
  int links[kPorts] = {vertical, horizontal, vertical, horizontal, topo_.nodes()};
  std::printf("probe: %llu cycles, link use in flits per link per cycle (outputs, and inputs for local)\n",
              static_cast<unsigned long long>(cycles_));
  for (int port = 0; port < kPorts; ++port) {
    std::printf("probe:   %-5s out %.3f", kPortNames[port], link_out_[port] / cycles / links[port]);
    if (port == kLocal) std::printf(", in (injection) %.3f", link_in_[port] / cycles / links[port]);
    std::printf("\n");
  }
  std::printf("probe: setup outcome per output link, percent of its cycles, and in brackets the part in which\n"
              "probe: an eligible flit for it waited at an input without a candidate\n");
  std::printf("probe:   %-54s %15s %15s %15s %15s %15s\n", "", "north", "east", "south", "west", "local");
  for (int outcome = 0; outcome < kOutcomes; ++outcome) {
    std::printf("probe:   %-54s", kOutcomeNames[outcome]);
    for (int port = 0; port < kPorts; ++port) {
      double total = 0;
      for (uint64_t count : outcome_[port]) total += count;
      std::printf(" %6.2f%% (%5.2f)", share(outcome_[port][outcome], total), share(waited_[port][outcome], total));
    }
    std::printf("\n");
  }
  if (topo_.hop_limit > 1) {
    std::printf("probe: passing requests per input, passed and cut short by reason (counts)\n");
    std::printf("probe:   %-54s %7s %7s %7s %7s\n", "", "north", "east", "south", "west");
    std::printf("probe:   %-54s", "passed");
    for (int in = 0; in < kDirs; ++in) std::printf(" %7llu", static_cast<unsigned long long>(passed_[in]));
    std::printf("\n");
    for (int reason = 0; reason < kCutReasons; ++reason) {
      std::printf("probe:   cut short, %-43s", kCutNames[reason]);
      for (int in = 0; in < kDirs; ++in) {
        std::printf(" %7llu", static_cast<unsigned long long>(cut_[in][reason]));
      }
      std::printf("\n");
    }
  }
  int present = 0;
  for (const NodeVars& node : nodes_) present += node.present;
  double node_cycles = cycles * (present ? present : 1);
  std::printf("probe: node interfaces, percent of node cycles: injection demand %.1f%%, sent %.1f%%, "
              "stalled without router credit %.1f%%\n",
              share(inject_demand_, node_cycles), share(inject_sent_, node_cycles),
              share(inject_no_credit_, node_cycles));
  std::printf("probe: ejection buffers holding a flit %.1f%%, stalled by the target interface %.1f%%, "
              "by the initiator interface %.1f%%\n",
              share(eject_valid_, node_cycles), share(eject_stall_request_, node_cycles),
              share(eject_stall_response_, node_cycles));
}

}  // namespace wp
