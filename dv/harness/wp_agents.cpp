// Woodpecker-NoC AXI and APB agents
#include <algorithm>
#include <cstdio>
#include <sstream>

#include "wp_harness.h"

namespace wp {

static std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

static bool same_ax(const Ax& a, const Ax& b) {
  return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst &&
         a.lock == b.lock && a.cache == b.cache && a.prot == b.prot && a.qos == b.qos;
}

static bool same_w(const WBeat& a, const WBeat& b, uint32_t bytes) {
  return a.strb == b.strb && a.last == b.last && std::equal(a.data, a.data + bytes, b.data);
}

// A VALID that the block raised must stay high with the same payload until its handshake
template <typename Beat, typename Same>
static void check_held(Harness& h, std::unique_ptr<Beat>& waiting, bool valid, bool ready, const Beat& beat,
                       Same same, const std::string& what) {
  if (waiting && !valid) h.model->mismatch(what + " VALID fell before its handshake");
  else if (waiting && !same(*waiting, beat)) h.model->mismatch(what + " payload changed while VALID waited");
  if (valid && !ready) waiting = std::make_unique<Beat>(beat);
  else waiting.reset();
}

// Manager

Manager::Manager(Harness& harness, int node, PortRef port, uint64_t seed)
    : h_(harness), node_(node), port_(port), rng_(seed) {}

void Manager::push(const TxnP& txn) {
  if (txn->write) {
    aw_queue_.push_back(txn);
    w_queue_.push_back(txn);
  } else {
    ar_queue_.push_back(txn);
  }
}

void Manager::release_w() {
  for (auto& txn : w_queue_) txn->w_hold_beat = -1;
}

bool Manager::idle() const {
  return ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty() && outstanding_ == 0;
}

void Manager::tile_reset() {
  auto orphan = [&](const TxnP& txn) {
    txn->orphan = true;
    h_.model->abandon(txn, h_.tick);
  };
  for (auto& item : rd_out_)
    for (auto& txn : item.second) orphan(txn);
  for (auto& item : wr_out_)
    for (auto& txn : item.second) orphan(txn);
  for (auto& txn : w_queue_) txn->orphan = true;
  for (auto& txn : ar_queue_) txn->orphan = true;
  rd_out_.clear();
  wr_out_.clear();
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  r_current_.reset();
  outstanding_ = 0;
  ar_valid_ = aw_valid_ = w_valid_ = false;
}

std::string Manager::status() const {
  std::ostringstream out;
  out << "initiator " << node_ << ": " << ar_queue_.size() << " AR and " << aw_queue_.size()
      << " AW waiting, " << outstanding_ << " outstanding";
  if (!w_queue_.empty()) {
    out << ", W of write uid " << w_queue_.front()->uid << " at beat " << w_queue_.front()->w_sent
        << " of " << w_queue_.front()->ax.beats();
  }
  for (const auto& item : rd_out_) {
    if (!item.second.empty()) out << ", read ID " << hex(item.first) << " x" << item.second.size();
  }
  for (const auto& item : wr_out_) {
    if (!item.second.empty()) out << ", write ID " << hex(item.first) << " x" << item.second.size();
  }
  return out.str();
}

void Manager::sample() {
  const BundleLayout& layout = *port_.layout;
  const uint32_t* rsp = port_.rsp;
  int base = port_.rsp_lsb;
  bool aw_ready = get_bits(rsp, base + layout.rsp_aw_ready, 1);
  bool w_ready = get_bits(rsp, base + layout.rsp_w_ready, 1);
  bool b_valid = get_bits(rsp, base + layout.rsp_b_valid, 1);
  bool ar_ready = get_bits(rsp, base + layout.rsp_ar_ready, 1);
  bool r_valid = get_bits(rsp, base + layout.rsp_r_valid, 1);
  std::string where = "initiator port of node " + std::to_string(node_);

  // Check ports stay quiet in reset
  if (h_.port_in_reset(node_)) {
    if (h_.port_quiet_required(node_) && (aw_ready || w_ready || b_valid || ar_ready || r_valid)) {
      h_.model->mismatch(where + ": high while in reset:" + (aw_ready ? " AWREADY" : "") +
                         (w_ready ? " WREADY" : "") + (b_valid ? " BVALID" : "") +
                         (ar_ready ? " ARREADY" : "") + (r_valid ? " RVALID" : ""));
    }
    r_waiting_.reset();
    b_waiting_.reset();
    return;
  }
  uint32_t bytes = layout.data_bytes;
  ++port_cycles;
  ar_stalls += ar_valid_ && !ar_ready;
  aw_stalls += aw_valid_ && !aw_ready;
  w_stalls += w_valid_ && !w_ready;
  check_held(h_, r_waiting_, r_valid, r_ready_, layout.get_r(rsp, base + layout.rsp_r),
             [bytes](const RBeat& a, const RBeat& b) {
               return a.id == b.id && a.resp == b.resp && a.last == b.last && std::equal(a.data, a.data + bytes, b.data);
             },
             where + ": R");
  check_held(h_, b_waiting_, b_valid, b_ready_, layout.get_b(rsp, base + layout.rsp_b),
             [](const BBeat& a, const BBeat& b) { return a.id == b.id && a.resp == b.resp; }, where + ": B");

  // Address handshakes
  if (ar_valid_ && ar_ready) {
    TxnP txn = ar_queue_.front();
    ar_queue_.pop_front();
    txn->t_issue = h_.tick;
    txn->noc_issue = h_.noc_cycle;
    h_.model->issue(txn, h_.tick);
    rd_out_[txn->ax.id].push_back(txn);
    ++outstanding_;
    ar_valid_ = false;
  }
  if (aw_valid_ && aw_ready) {
    TxnP txn = aw_queue_.front();
    aw_queue_.pop_front();
    txn->t_issue = h_.tick;
    txn->noc_issue = h_.noc_cycle;
    h_.model->issue(txn, h_.tick);
    wr_out_[txn->ax.id].push_back(txn);
    ++outstanding_;
    aw_valid_ = false;
  }

  // Write data
  if (w_valid_ && w_ready) {
    TxnP txn = w_queue_.front();
    txn->t_w_beat.push_back(h_.tick);
    if (++txn->w_sent == txn->ax.beats()) w_queue_.pop_front();
    w_valid_ = false;
  }

  // Write response
  if (b_valid && b_ready_) {
    BBeat b = layout.get_b(rsp, base + layout.rsp_b);
    auto it = wr_out_.find(b.id);
    if (it == wr_out_.end() || it->second.empty()) {
      h_.model->mismatch(where + ": B for ID " + hex(b.id) + " with no write outstanding");
    } else {
      TxnP txn = it->second.front();
      it->second.pop_front();
      if (txn->w_sent != txn->ax.beats()) {
        h_.model->mismatch(where + ": B for ID " + hex(b.id) + " before its last W beat");
        txn->t_w_beat.resize(txn->ax.beats(), h_.tick);
      }
      txn->b = b;
      txn->t_done = h_.tick;
      txn->noc_done = h_.noc_cycle;
      txn->done = true;
      --outstanding_;
      h_.model->complete(txn, h_.tick);
      h_.record(txn);
    }
  }

  // Read data, never interleaved
  if (r_valid && r_ready_) {
    RBeat r = layout.get_r(rsp, base + layout.rsp_r);
    TxnP txn = r_current_;
    if (txn && txn->ax.id != r.id) {
      h_.model->mismatch(where + ": R beat of ID " + hex(r.id) + " interleaved into ID " +
                         hex(txn->ax.id));
      txn.reset();
    }
    if (!txn) {
      auto it = rd_out_.find(r.id);
      if (it == rd_out_.end() || it->second.empty()) {
        h_.model->mismatch(where + ": R beat for ID " + hex(r.id) + " with no read outstanding");
      } else {
        txn = it->second.front();
      }
    }
    if (txn) {
      if (txn->r.empty()) txn->t_r_first = h_.tick;
      txn->r.push_back(r);
      bool last_expected = txn->r.size() == txn->ax.beats();
      if (r.last != last_expected) {
        h_.model->mismatch(where + ": RLAST " + std::to_string(r.last) + " on beat " +
                           std::to_string(txn->r.size() - 1) + " of a " +
                           std::to_string(txn->ax.beats()) + "-beat read, ID " + hex(r.id));
      }
      if (r.last || last_expected) {
        rd_out_[r.id].pop_front();
        r_current_.reset();
        txn->t_done = h_.tick;
        txn->noc_done = h_.noc_cycle;
        txn->done = true;
        --outstanding_;
        h_.model->complete(txn, h_.tick);
        h_.record(txn);
      } else {
        r_current_ = txn;
      }
    }
  }
}

void Manager::drive() {
  const BundleLayout& layout = *port_.layout;
  uint32_t* req = port_.req;
  int base = port_.req_lsb;
  if (h_.port_in_reset(node_)) {
    ar_valid_ = aw_valid_ = w_valid_ = false;
    r_ready_ = b_ready_ = false;
  } else {
    if (generator) generator(*this);

    // Present the next address beats and hold them until accepted
    if (!ar_valid_ && !ar_queue_.empty() && ar_queue_.front()->earliest_tick <= h_.tick &&
        rng_.chance(p_valid)) {
      ar_valid_ = true;
    }
    if (!aw_valid_ && !aw_queue_.empty() && aw_queue_.front()->earliest_tick <= h_.tick &&
        rng_.chance(p_valid)) {
      aw_valid_ = true;
    }

    // W beats follow AW order, from the cycle their AW is presented
    if (!w_valid_ && !w_queue_.empty()) {
      TxnP txn = w_queue_.front();
      bool shown = txn->t_issue != kNever || (aw_valid_ && aw_queue_.front() == txn);
      bool held = txn->w_hold_beat >= 0 && static_cast<uint32_t>(txn->w_hold_beat) <= txn->w_sent;
      if (shown && !held && rng_.chance(p_valid)) w_valid_ = true;
    }
    r_ready_ = rng_.chance(p_r_ready);
    b_ready_ = rng_.chance(p_b_ready);
  }

  put_bits(req, base + layout.req_ar_valid, 1, ar_valid_);
  put_bits(req, base + layout.req_aw_valid, 1, aw_valid_);
  put_bits(req, base + layout.req_w_valid, 1, w_valid_);
  put_bits(req, base + layout.req_r_ready, 1, r_ready_);
  put_bits(req, base + layout.req_b_ready, 1, b_ready_);
  if (ar_valid_) layout.put_ax(req, base + layout.req_ar, ar_queue_.front()->ax);
  if (aw_valid_) layout.put_ax(req, base + layout.req_aw, aw_queue_.front()->ax);
  if (w_valid_) {
    const TxnP& txn = w_queue_.front();
    WBeat beat = txn->w[txn->w_sent];
    beat.last = txn->w_sent + 1 == txn->ax.beats();
    layout.put_w(req, base + layout.req_wd, beat);
  }
}

// Subordinate

Subordinate::Subordinate(Harness& harness, int node, PortRef port, uint64_t seed)
    : h_(harness), node_(node), port_(port), rng_(seed) {}

uint8_t Subordinate::mem_read(uint64_t addr) const {
  auto it = mem_.find(addr);
  return it == mem_.end() ? Model::initial_byte(addr) : it->second;
}

void Subordinate::tile_reset() {
  reads_.clear();
  writes_.clear();
  early_w_.clear();
  r_current_.reset();
  b_current_.reset();
  monitor_.clear();
  r_valid_ = b_valid_ = false;
  ar_ready_ = aw_ready_ = w_ready_ = false;
}

// Chunk rules seen at the target
void Subordinate::check_request(const Ax& ax, bool write) {
  std::string what = std::string(write ? "AW" : "AR") + " at target node " +
                     std::to_string(node_) + " id " + hex(ax.id) + " addr " + hex(ax.addr);
  int bytes = port_.layout->data_bytes;
  if (ax.beat_bytes() > static_cast<uint32_t>(bytes)) {
    h_.model->mismatch(what + ": size wider than the port");
  }
  if (ax.burst != kFixed && ax.beats() * ax.beat_bytes() > 128) {
    h_.model->mismatch(what + ": chunk larger than 128 bytes");
  }
  if (ax.burst == kIncr) {
    uint64_t last = beat_lanes(ax, ax.len, bytes).beat_addr;
    if ((last >> 12) != (ax.addr >> 12)) h_.model->mismatch(what + ": chunk crosses 4 KiB");
  }
  int source = static_cast<int>(ax.id >> 8);
  if (source >= h_.topo.nodes() || !h_.topo.has_initiator(source)) {
    h_.model->mismatch(what + ": ID does not name an initiator node");
  }
  if (h_.topo.decode(ax.addr) != node_) h_.model->mismatch(what + ": address of another target");
  if (ax.lock && h_.model->exclusives() == 0) {
    h_.model->mismatch(what + ": AxLOCK set with no exclusive access issued");
  }
}

void Subordinate::apply_write(const ReqP& req) {
  uint32_t bytes = port_.layout->data_bytes;
  if (error_pages.count(req->ax.addr >> 12)) {
    req->resp = kSlvErr;
    return;
  }
  uint64_t lo = req->ax.addr;
  uint64_t hi = lo + req->ax.beats() * req->ax.beat_bytes();
  if (req->ax.lock) {
    auto it = monitor_.find(req->ax.id);
    bool match = it != monitor_.end() && it->second.first == req->ax.addr &&
                 it->second.second == req->ax.beats() * req->ax.beat_bytes();
    if (!match) {
      req->resp = kOkay;
      return;
    }
    req->resp = kExOkay;
  }
  for (uint32_t beat = 0; beat < req->ax.beats(); ++beat) {
    Lanes lanes = beat_lanes(req->ax, beat, bytes);
    for (uint32_t lane = lanes.lower; lane <= lanes.upper; ++lane) {
      if ((req->w[beat].strb >> lane) & 1) mem_[lanes.bus_addr + lane] = req->w[beat].data[lane];
    }
  }
  for (auto it = monitor_.begin(); it != monitor_.end();) {
    uint64_t r_lo = it->second.first;
    uint64_t r_hi = r_lo + it->second.second;
    bool overlap = r_lo < hi && lo < r_hi;
    if (overlap && (it->first != req->ax.id || req->ax.lock)) it = monitor_.erase(it);
    else ++it;
  }
  ++writes_served;
}

std::string Subordinate::status() const {
  size_t waiting_w = 0;
  for (const auto& entry : writes_) waiting_w += !entry->w_done;
  std::ostringstream out;
  out << "target " << node_ << ": " << reads_.size() << " reads, " << writes_.size() << " writes ("
      << waiting_w << " waiting for W), " << early_w_.size() << " early W beats"
      << (stopped ? ", stopped" : "") << (hold_responses ? ", holding responses" : "");
  return out.str();
}

void Subordinate::sample() {
  ++now_;
  const BundleLayout& layout = *port_.layout;
  const uint32_t* req = port_.req;
  int base = port_.req_lsb;
  bool aw_valid = get_bits(req, base + layout.req_aw_valid, 1);
  bool w_valid = get_bits(req, base + layout.req_w_valid, 1);
  bool b_ready = get_bits(req, base + layout.req_b_ready, 1);
  bool ar_valid = get_bits(req, base + layout.req_ar_valid, 1);
  bool r_ready = get_bits(req, base + layout.req_r_ready, 1);
  std::string where = "target port of node " + std::to_string(node_);

  if (h_.port_in_reset(node_)) {
    if (h_.port_quiet_required(node_) && (aw_valid || w_valid || b_ready || ar_valid || r_ready)) {
      h_.model->mismatch(where + ": high while in reset:" + (aw_valid ? " AWVALID" : "") +
                         (w_valid ? " WVALID" : "") + (b_ready ? " BREADY" : "") +
                         (ar_valid ? " ARVALID" : "") + (r_ready ? " RREADY" : ""));
    }
    ar_waiting_.reset();
    aw_waiting_.reset();
    w_waiting_.reset();
    return;
  }
  uint32_t bytes = layout.data_bytes;
  if (record_port) {
    port_log.push_back({h_.tick, ar_valid, ar_ready_, aw_valid, aw_ready_, w_valid, w_ready_,
                        layout.get_ax(req, base + layout.req_ar), layout.get_ax(req, base + layout.req_aw),
                        layout.get_w(req, base + layout.req_wd)});
  }
  check_held(h_, ar_waiting_, ar_valid, ar_ready_, layout.get_ax(req, base + layout.req_ar), same_ax, where + ": AR");
  check_held(h_, aw_waiting_, aw_valid, aw_ready_, layout.get_ax(req, base + layout.req_aw), same_ax, where + ": AW");
  check_held(h_, w_waiting_, w_valid, w_ready_, layout.get_w(req, base + layout.req_wd),
             [bytes](const WBeat& a, const WBeat& b) { return same_w(a, b, bytes); }, where + ": W");

  // Requests
  auto latency = [&](const Ax& ax) {
    return latency_of ? latency_of(ax) : static_cast<uint32_t>(rng_.range(lat_min, lat_max));
  };
  if (ar_valid && ar_ready_) {
    Ax ax = layout.get_ax(req, base + layout.req_ar);
    check_request(ax, false);
    auto entry = std::make_shared<Req>();
    entry->ax = ax;
    entry->write = false;
    entry->ready_at = now_ + latency(ax);
    entry->taken_at = now_;
    entry->seq = ++seq_;
    reads_.push_back(entry);
    ++requests_taken;
    last_transfer_cycle = h_.noc_cycle;
    last_transfer_tick = h_.tick;
    if (ax.lock) monitor_[ax.id] = {ax.addr, ax.beats() * ax.beat_bytes()};
  }
  if (aw_valid && aw_ready_) {
    Ax ax = layout.get_ax(req, base + layout.req_aw);
    check_request(ax, true);
    auto entry = std::make_shared<Req>();
    entry->ax = ax;
    entry->write = true;
    entry->seq = ++seq_;
    writes_.push_back(entry);
    ++requests_taken;
    last_transfer_cycle = h_.noc_cycle;
    last_transfer_tick = h_.tick;
  }
  // W beats may lead their AW, so they queue until a write takes them
  if (w_valid && w_ready_) {
    early_w_.push_back(layout.get_w(req, base + layout.req_wd));
    if (w_interval) w_next_ = now_ + w_interval - 1;
    last_transfer_cycle = h_.noc_cycle;
    last_transfer_tick = h_.tick;
  }
  while (!early_w_.empty()) {
    ReqP target;
    for (auto& entry : writes_) {
      if (!entry->w_done) {
        target = entry;
        break;
      }
    }
    if (!target) break;
    WBeat w = early_w_.front();
    early_w_.pop_front();
    target->w.push_back(w);
    bool last_expected = target->w.size() == target->ax.beats();
    if (w.last != last_expected) h_.model->mismatch(where + ": WLAST on the wrong beat");
    if (last_expected || w.last) {
      target->w.resize(target->ax.beats());
      target->w_done = true;
      target->ready_at = now_ + latency(target->ax);
      target->taken_at = now_;
      apply_write(target);
    }
  }

  // Responses
  if (b_valid_ && !b_ready) {
    ++b_current_->held;
    ++b_held_cycles;
  }
  if (r_valid_ && !r_ready) {
    ++r_current_->held;
    ++r_held_cycles;
  }
  if (b_valid_ && b_ready) {
    longest_write_answer = std::max(longest_write_answer, now_ - b_current_->taken_at - b_current_->held);
    last_transfer_cycle = h_.noc_cycle;
    last_transfer_tick = h_.tick;
    writes_.erase(std::find(writes_.begin(), writes_.end(), b_current_));
    b_current_.reset();
    b_valid_ = false;
  }
  if (r_valid_ && r_ready) {
    last_transfer_cycle = h_.noc_cycle;
    last_transfer_tick = h_.tick;
    if (++r_beat_ == r_current_->ax.beats()) {
      longest_read_answer = std::max(longest_read_answer, now_ - r_current_->taken_at - r_current_->held);
      reads_.erase(std::find(reads_.begin(), reads_.end(), r_current_));
      r_current_.reset();
      ++reads_served;
    }
    r_valid_ = false;
  }
}

void Subordinate::drive() {
  const BundleLayout& layout = *port_.layout;
  uint32_t* rsp = port_.rsp;
  int base = port_.rsp_lsb;
  uint32_t bytes = layout.data_bytes;
  if (h_.port_in_reset(node_)) {
    tile_reset();
  } else {
    ar_ready_ = !stopped && rng_.chance(p_ready) && (max_reads == 0 || reads_.size() < max_reads);
    aw_ready_ = !stopped && rng_.chance(p_ready);
    w_ready_ = !stopped && rng_.chance(p_ready) && now_ >= w_next_;

    // Pick a read: highest AxQOS among ready heads of their IDs
    if (!r_current_ && !stopped && !hold_responses) {
      std::set<uint32_t> blocked;
      for (auto& entry : reads_) {
        bool head = !blocked.count(entry->ax.id);
        blocked.insert(entry->ax.id);
        if (!head || entry->ready_at > now_) continue;
        if (!r_current_ || (!oldest_first && entry->ax.qos > r_current_->ax.qos)) r_current_ = entry;
      }
      r_beat_ = 0;
    }
    if (r_current_ && !r_valid_ && !stopped && rng_.chance(p_valid)) r_valid_ = true;

    // Pick a write response the same way
    if (!b_current_ && !stopped && !hold_responses) {
      std::set<uint32_t> blocked;
      for (auto& entry : writes_) {
        bool head = !blocked.count(entry->ax.id);
        blocked.insert(entry->ax.id);
        if (!head || !entry->w_done || entry->ready_at > now_) continue;
        if (!b_current_ || (!oldest_first && entry->ax.qos > b_current_->ax.qos)) b_current_ = entry;
      }
    }
    if (b_current_ && !b_valid_ && !stopped && rng_.chance(p_valid)) b_valid_ = true;
  }

  put_bits(rsp, base + layout.rsp_ar_ready, 1, ar_ready_);
  put_bits(rsp, base + layout.rsp_aw_ready, 1, aw_ready_);
  put_bits(rsp, base + layout.rsp_w_ready, 1, w_ready_);
  put_bits(rsp, base + layout.rsp_r_valid, 1, r_valid_);
  put_bits(rsp, base + layout.rsp_b_valid, 1, b_valid_);
  if (r_valid_) {
    RBeat r;
    const Ax& ax = r_current_->ax;
    r.id = ax.id;
    r.last = r_beat_ == ax.len;
    bool error = error_pages.count(ax.addr >> 12) != 0;
    r.resp = error ? kSlvErr : (ax.lock ? kExOkay : kOkay);
    if (!error) {
      Lanes lanes = beat_lanes(ax, r_beat_, bytes);
      for (uint32_t lane = lanes.lower; lane <= lanes.upper; ++lane) {
        r.data[lane] = mem_read(lanes.bus_addr + lane);
      }
    }
    layout.put_r(rsp, base + layout.rsp_r, r);
  }
  if (b_valid_) {
    BBeat b;
    b.id = b_current_->ax.id;
    b.resp = b_current_->resp;
    layout.put_b(rsp, base + layout.rsp_b, b);
  }
}

// APB4 driver

void ApbDriver::sample() {
  const uint32_t* rsp = h_.apb_rsp_words();
  if (phase_ == 2 && get_bits(rsp, 33, 1)) {
    Op op = queue_.front();
    queue_.pop_front();
    phase_ = 0;
    if (op.done) op.done(static_cast<uint32_t>(get_bits(rsp, 1, 32)), get_bits(rsp, 0, 1));
  }
}

void ApbDriver::drive() {
  uint32_t* req = h_.apb_req_words();
  if (h_.noc_in_reset()) {
    queue_.clear();
    phase_ = 0;
  } else if (phase_ == 1) {
    phase_ = 2;
  } else if (phase_ == 0 && !queue_.empty()) {
    phase_ = 1;
  }
  const Op* op = queue_.empty() ? nullptr : &queue_.front();
  put_bits(req, 0, 4, op && op->write ? op->strb : 0);
  put_bits(req, 4, 32, op ? op->data : 0);
  put_bits(req, 36, 1, op && op->write);
  put_bits(req, 37, 1, phase_ == 2);
  put_bits(req, 38, 1, phase_ != 0);
  put_bits(req, 39, 3, 0);
  put_bits(req, 42, 16, op ? op->addr : 0);
}

}  // namespace wp
