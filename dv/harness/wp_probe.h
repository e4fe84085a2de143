// Woodpecker-NoC throughput probe
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

class VerilatedContext;
class VerilatedScope;

namespace wp {

struct Topology;

// Outcome of one output in one setup cycle
enum Outcome {
  kGrantLocal,
  kGrantPass,
  kIdleNoFlit,
  kIdleBlocked,
  kIdleHint,
  kIdleInputBusy,
  kIdleNoCandidate,
  kIdleNotFront,
  kIdleNoCredit,
  kIdleVcBusy,
  kIdleLostRanking,
  kOutcomes
};

// Reason a passing request was cut short
enum CutReason { kCutLocal, kCutBuffer, kCutResource, kCutVcHeld, kCutAged, kCutOther, kCutReasons };

// Router and node state sampled in every network cycle
class Probe {
 public:
  Probe(VerilatedContext* context, const Topology& topo);
  bool ready() const { return ok_; }
  const std::string& error() const { return error_; }
  void clear();
  void sample();
  void print() const;

 private:
  struct Var {
    const uint8_t* data = nullptr;
    uint32_t bits = 0;
  };
  struct RouterVars {
    Var cand, qualified, local_win, front, eligible, aged, credit, token, held;
    Var pass_credit, pass_token, hint, aged_wait, out_flit, in_flit;
    Var cut, pass, request;
    bool bypass = false;
    std::array<bool, 5> linked{};
    std::array<bool, 4> hint_before{};
  };
  struct NodeVars {
    Var stream_valid, credit_available, inject_grant, pop_valid, pop_ready;
    bool present = false;
  };

  Var find(const VerilatedScope* scope, const char* name, uint32_t bits);
  void sample_router(RouterVars& router);
  void sample_node(const NodeVars& node);

  const Topology& topo_;
  bool ok_ = true;
  std::string error_;
  std::vector<RouterVars> routers_;
  std::vector<NodeVars> nodes_;
  uint64_t cycles_ = 0;
  std::array<std::array<uint64_t, kOutcomes>, 5> outcome_{};
  std::array<std::array<uint64_t, kOutcomes>, 5> waited_{};
  std::array<uint64_t, 5> link_out_{};
  std::array<uint64_t, 5> link_in_{};
  std::array<uint64_t, 4> passed_{};
  std::array<std::array<uint64_t, kCutReasons>, 4> cut_{};
  uint64_t inject_demand_ = 0, inject_sent_ = 0, inject_no_credit_ = 0;
  uint64_t eject_valid_ = 0, eject_stall_request_ = 0, eject_stall_response_ = 0;
};

}  // namespace wp
