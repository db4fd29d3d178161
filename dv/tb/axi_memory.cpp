#include <cstdio>

#include "tb.h"

// BEAT PACKING
static void put_beat(VlWide<16>& bus, const uint8_t* bytes) {
  for (int w = 0; w < 16; w++)
    bus[w] = uint32_t(bytes[4 * w]) | uint32_t(bytes[4 * w + 1]) << 8 | uint32_t(bytes[4 * w + 2]) << 16 |
             uint32_t(bytes[4 * w + 3]) << 24;
}

static void get_beat(const VlWide<16>& bus, uint8_t* bytes) {
  for (int w = 0; w < 16; w++)
    for (int b = 0; b < 4; b++) bytes[4 * w + b] = uint8_t(bus[w] >> (8 * b));
}

size_t AxiMemory::outstanding_reads() const {
  size_t count = 0;
  for (auto& [id, queue] : read_queues_) count += queue.size();
  return count;
}

// A burst being taken belongs to the oldest AW awaiting data, if there is one
size_t AxiMemory::outstanding_writes() const {
  size_t count = aw_pending_.size() + w_bursts_.size() + (aw_pending_.empty() && !w_current_.beats.empty());
  for (auto& [id, queue] : write_queues_) count += queue.size();
  return count;
}

bool AxiMemory::read_due() const {
  for (auto& [id, queue] : read_queues_)
    if (!queue.empty() && queue.front().ready_cycle <= sim_.cycle) return true;
  return false;
}

bool AxiMemory::response_due() const {
  for (auto& [id, queue] : write_queues_) {
    if (queue.empty() || queue.front().ready_cycle > sim_.cycle) continue;
    const WriteBurst& burst = queue.front();
    bool held = false;
    for (auto& hold : b_holds)
      held = held || (!hold.released && (hold.id < 0 || hold.id == burst.id) &&
                      hold.range.overlaps(burst.address, burst.address + 64ull * burst.beats));
    if (!held) return true;
  }
  return false;
}

std::string AxiMemory::write_state() const {
  static const char* const modes[] = {"WVALID", "its own first W beat", "a beat of its own burst taken"};
  auto* top = sim_.top.get();
  char text[512];
  if (!top->m_axi_awvalid) {
    snprintf(text, sizeof text, "AWVALID low, WVALID %d, %zu AWs awaiting W data, %zu W bursts ahead of their AW",
             int(top->m_axi_wvalid), aw_pending_.size(), w_bursts_.size());
    return text;
  }
  snprintf(text, sizeof text, "AW of ID %d at 0x%010llx presented since cycle %llu%s%s, WVALID %d",
           int(top->m_axi_awid), (unsigned long long)top->m_axi_awaddr, (unsigned long long)aw_since_,
           aw_gated_ ? " waiting for " : "", aw_gated_ ? modes[int(aw_mode_)] : "", int(top->m_axi_wvalid));
  return text;
}

std::string AxiMemory::in_flight() const {
  std::map<int, size_t> reads, writes;
  for (auto& [id, queue] : read_queues_)
    if (!queue.empty()) reads[id] = queue.size();
  for (auto& [id, queue] : write_queues_)
    if (!queue.empty()) writes[id] += queue.size();
  for (auto& burst : aw_pending_) writes[burst.id]++;
  auto list = [](const char* what, const std::map<int, size_t>& counts) {
    std::string text = std::string(what) + " (";
    for (auto [id, count] : counts)
      text += (text.back() == '(' ? "ID " : ", ID ") + std::to_string(id) + ": " + std::to_string(count);
    return text + ")";
  };
  std::string text = list("reads", reads) + ", " + list("writes", writes);
  size_t ahead = w_bursts_.size() + (aw_pending_.empty() && !w_current_.beats.empty());
  if (ahead) text += " and " + std::to_string(ahead) + " W burst" + (ahead > 1 ? "s" : "") + " ahead of its AW";
  return text;
}

// The memory is reset by the block's own synchronous rst_n, so in the first reset cycle it
// still offers the R beats and B responses that were due, and its state clears at the edge
// that ends that cycle.
void AxiMemory::clear() {
  read_queues_.clear();
  write_queues_.clear();
  aw_pending_.clear();
  w_bursts_.clear();
  w_current_ = WData();
  aw_gate_drawn_ = false;
  rvalid_ = bvalid_ = false;
}

// ERRORS, TRAPS AND WINDOWS
uint8_t AxiMemory::inject(bool write, int id, uint64_t address, int beats) {
  for (auto& rule : errors) {
    if (rule.write != write || (rule.id >= 0 && rule.id != id)) continue;
    if (!rule.range.overlaps(address, address + 64ull * beats)) continue;
    rule.matched++;
    if (rule.matched <= rule.skip || (rule.count >= 0 && rule.hits >= rule.count)) continue;
    rule.hits++;
    if (on_error) on_error(rule, write, id, address, beats);
    return rule.resp;
  }
  return 0;
}

void AxiMemory::check_traps(bool write, int id, uint64_t lo, uint64_t hi) {
  for (auto& trap : traps) {
    if ((write ? !trap.writes : !trap.reads) || (trap.id >= 0 && trap.id != id)) continue;
    if (trap.range.overlaps(lo, hi))
      sim_.fail("%s of ID %d at 0x%010llx..0x%010llx touches %s", write ? "write" : "read", id,
                (unsigned long long)lo, (unsigned long long)hi, trap.what.c_str());
  }
}

void AxiMemory::check_windows(const WriteBurst& burst) {
  for (int beat = 0; beat < burst.beats; beat++) {
    uint64_t strobe = burst.strobe[beat];
    uint64_t base = burst.address + 64ull * beat;
    int k = 0;
    while (k < 64) {
      if (!(strobe >> k & 1)) {
        k++;
        continue;
      }
      int end = k;
      while (end < 64 && (strobe >> end & 1)) end++;
      uint64_t lo = base + k, hi = base + end;
      check_traps(true, burst.id, lo, hi);
      bool inside = false;
      for (auto& window : windows)
        if (window.id == burst.id && window.range.contains(lo, hi)) inside = true;
      if (!inside)
        sim_.fail("write of ID %d to bytes 0x%010llx..0x%010llx lies outside every buffer a posted job owns",
                  burst.id, (unsigned long long)lo, (unsigned long long)hi);
      k = end;
    }
  }
}

// B RESPONSE HOLDS
bool AxiMemory::b_held(const WriteBurst& burst) {
  bool held = false;
  for (auto& hold : b_holds) {
    if (hold.released || (hold.id >= 0 && hold.id != burst.id)) continue;
    if (!hold.range.overlaps(burst.address, burst.address + 64ull * burst.beats)) continue;
    if (hold.release && hold.release()) {
      hold.released = true;
      hold.release_cycle = sim_.cycle;
      continue;
    }
    hold.held++;
    held = true;
  }
  return held;
}

// WRITE ASSEMBLY
// W bursts pair with AWs in AW order, whichever of the two came first. A burst falls due for
// its B response only once both are in.
void AxiMemory::match_writes() {
  while (!aw_pending_.empty() && !w_bursts_.empty()) {
    WriteBurst burst = aw_pending_.front();
    WData beats = std::move(w_bursts_.front());
    aw_pending_.pop_front();
    w_bursts_.pop_front();
    if (int(beats.beats.size()) != burst.beats)
      sim_.fail("write burst at 0x%010llx has AWLEN+1 = %d but %zu W beats up to WLAST",
                (unsigned long long)burst.address, burst.beats, beats.beats.size());
    for (auto& [data, strobe] : beats.beats) {
      burst.data.push_back(data);
      burst.strobe.push_back(strobe);
    }
    check_windows(burst);
    burst.resp = inject(true, burst.id, burst.address, burst.beats);
    burst.ready_cycle = sim_.cycle + sim_.uniform(config.write_latency_min, config.write_latency_max);
    write_queues_[burst.id].push_back(std::move(burst));
  }
}

// AW WAITING FOR W
// A beat of the next AW's own burst has been taken. Bursts ahead of every AW are whole in
// w_bursts_, and a burst being taken is the next AW's own when no earlier AW awaits data.
bool AxiMemory::own_w_started() const {
  return !w_bursts_.empty() || (aw_pending_.empty() && !w_current_.beats.empty());
}

bool AxiMemory::aw_may_go() const {
  if (own_w_started()) return true;
  bool wvalid = sim_.top->m_axi_wvalid;
  switch (aw_mode_) {
    case AwWait::any_w:
      return wvalid;
    case AwWait::own_w:
      return wvalid && aw_pending_.empty();
    case AwWait::own_beat:
      break;
  }
  return false;
}

// CHANNEL DRIVE
void AxiMemory::drive() {
  auto* top = sim_.top.get();
  if (pin) pin(config);

  // Whether an AW waits for W is drawn when it is first presented
  if (!aw_gate_drawn_ && top->m_axi_awvalid && !sim_.in_reset) {
    aw_gated_ = config.aw_wait > 0 && sim_.chance(config.aw_wait);
    if (aw_gated_ && !config.aw_wait_modes.empty())
      aw_mode_ = config.aw_wait_modes[sim_.uniform(0, config.aw_wait_modes.size() - 1)];
    aw_gate_drawn_ = true;
    aw_since_ = sim_.cycle;
  }
  arready_ = sim_.chance(config.arready);
  awready_ = sim_.chance(config.awready);
  wready_ = sim_.chance(config.wready);

  // WVALID is read before the clock edge, so it must not depend on AWREADY
  bool gated = aw_gate_drawn_ && aw_gated_;
  aw_gate_w_ = false;
  if (gated && !aw_may_go()) {
    order.aw_waited_cycles++;
    awready_ = false;
  } else if (gated && !own_w_started()) {
    aw_gate_w_ = true;
  }

  if (!rvalid_ && sim_.chance(config.rvalid)) {
    std::vector<int> ready;
    for (auto& [id, queue] : read_queues_)
      if (!queue.empty() && queue.front().ready_cycle <= sim_.cycle) ready.push_back(id);
    if (!ready.empty()) {
      bool keep = !config.interleave && read_queues_[r_id_].size() && read_queues_[r_id_].front().sent > 0;
      if (!keep) {
        if (config.interleave) {
          r_id_ = ready[sim_.uniform(0, ready.size() - 1)];
        } else {
          uint64_t oldest = ~0ull;
          for (int id : ready)
            if (read_queues_[id].front().ready_cycle < oldest) oldest = read_queues_[id].front().ready_cycle, r_id_ = id;
        }
      }
      rvalid_ = true;
    }
  }
  top->m_axi_rvalid = rvalid_;
  if (rvalid_) {
    ReadBurst& burst = read_queues_[r_id_].front();
    put_beat(top->m_axi_rdata, burst.data.data() + 64 * burst.sent);
    top->m_axi_rid = burst.id;
    top->m_axi_rresp = burst.resp;
    top->m_axi_rlast = burst.sent == burst.beats - 1;
  } else {
    for (int w = 0; w < 16; w++) top->m_axi_rdata[w] = uint32_t(sim_.rng());
    top->m_axi_rid = uint32_t(sim_.rng()) & 0xF;
    top->m_axi_rresp = uint32_t(sim_.rng()) & 3;
    top->m_axi_rlast = uint32_t(sim_.rng()) & 1;
  }

  if (!bvalid_ && sim_.chance(config.bvalid)) {
    std::vector<int> ready;
    for (auto& [id, queue] : write_queues_)
      if (!queue.empty() && queue.front().ready_cycle <= sim_.cycle && !b_held(queue.front())) ready.push_back(id);
    if (!ready.empty()) {
      if (config.reorder) {
        b_id_ = ready[sim_.uniform(0, ready.size() - 1)];
      } else {
        uint64_t oldest = ~0ull;
        for (int id : ready)
          if (write_queues_[id].front().ready_cycle < oldest) oldest = write_queues_[id].front().ready_cycle, b_id_ = id;
      }
      bvalid_ = true;
    }
  }
  top->m_axi_bvalid = bvalid_;
  top->m_axi_bid = bvalid_ ? write_queues_[b_id_].front().id : uint32_t(sim_.rng()) & 0xF;
  top->m_axi_bresp = bvalid_ ? write_queues_[b_id_].front().resp : uint32_t(sim_.rng()) & 3;

  top->m_axi_arready = arready_;
  top->m_axi_awready = awready_;
  top->m_axi_wready = wready_;
}

// HANDSHAKES
void AxiMemory::sample() {
  auto* top = sim_.top.get();
  if (sim_.in_reset) {
    clear();
    return;
  }

  if (top->m_axi_arvalid && arready_) {
    ReadBurst burst;
    burst.id = top->m_axi_arid;
    burst.address = top->m_axi_araddr;
    burst.beats = int(top->m_axi_arlen) + 1;
    burst.ready_cycle = sim_.cycle + sim_.uniform(config.read_latency_min, config.read_latency_max);
    check_traps(false, burst.id, burst.address, burst.address + 64ull * burst.beats);
    for (int beat = 0; beat < burst.beats; beat++) {
      uint64_t lo = burst.address + 64ull * beat;
      bool inside = false;
      for (auto& window : read_windows)
        if (window.id == burst.id && window.range.overlaps(lo, lo + 64)) inside = true;
      if (!inside)
        sim_.fail("read of ID %d at beat 0x%010llx lies outside every buffer a posted job reads", burst.id,
                  (unsigned long long)lo);
    }
    burst.resp = inject(false, burst.id, burst.address, burst.beats);
    if (trace)
      sim_.note("AR ID %d 0x%010llx %d beats%s", burst.id, (unsigned long long)burst.address, burst.beats,
                burst.resp ? " answered with an error" : "");
    if (on_read_issue) on_read_issue(burst.id, burst.address, burst.beats);
    burst.data = mem_.bytes(burst.address, 64ull * burst.beats);
    if (burst.resp)
      for (auto& byte : burst.data) byte = uint8_t(sim_.rng());
    reads++;
    read_queues_[burst.id].push_back(std::move(burst));
  }

  if (top->m_axi_awvalid && awready_) {
    if (aw_gate_w_ && !top->m_axi_wvalid)
      sim_.fail("AWREADY was given for the WVALID seen before the clock edge, but WVALID fell with the memory's "
                "inputs; WVALID must not depend on AWREADY or WREADY");
    WriteBurst burst;
    burst.id = top->m_axi_awid;
    burst.address = top->m_axi_awaddr;
    burst.beats = int(top->m_axi_awlen) + 1;
    burst.issue_cycle = sim_.cycle;
    if (aw_pending_.empty() && !w_bursts_.empty()) burst.issue_cycle = w_bursts_.front().first_cycle;
    if (aw_pending_.empty() && w_bursts_.empty() && !w_current_.beats.empty()) burst.issue_cycle = w_current_.first_cycle;
    if (trace)
      sim_.note("AW ID %d 0x%010llx %d beats%s", burst.id, (unsigned long long)burst.address, burst.beats,
                burst.issue_cycle < sim_.cycle ? " after W" : "");
    if (on_write_issue) on_write_issue(burst.id, burst.address, burst.beats, burst.issue_cycle);
    writes++;
    order.aw_by_id[burst.id & 15]++;
    order.aw_waited += aw_gate_drawn_ && aw_gated_;
    aw_gate_drawn_ = false;
    aw_pending_.push_back(std::move(burst));
  }

  // W beats are taken ahead of their AW as well as after it
  if (top->m_axi_wvalid && aw_pending_.empty()) order.w_cycles_ahead++;
  if (top->m_axi_wvalid && wready_) {
    std::array<uint8_t, 64> data;
    get_beat(top->m_axi_wdata, data.data());
    if (w_current_.beats.empty()) w_current_.first_cycle = sim_.cycle;
    w_current_.beats.emplace_back(data, top->m_axi_wstrb);
    write_beats++;
    order.w_beats_ahead += aw_pending_.empty();
    if (w_current_.beats.size() > 16) sim_.fail("W burst of more than 16 beats without WLAST");
    if (top->m_axi_wlast) {
      w_bursts_.push_back(std::move(w_current_));
      w_current_ = WData();
    }
  }
  match_writes();

  if (rvalid_ && top->m_axi_rready) {
    ReadBurst& burst = read_queues_[r_id_].front();
    if (burst.sent == 0 && burst.resp && on_read_error) on_read_error(burst.id, burst.address);
    read_beats++;
    if (++burst.sent == burst.beats) read_queues_[r_id_].pop_front();
    rvalid_ = false;
  }

  if (bvalid_ && top->m_axi_bready) {
    WriteBurst burst = std::move(write_queues_[b_id_].front());
    write_queues_[b_id_].pop_front();
    bvalid_ = false;
    burst.done_cycle = sim_.cycle;
    if (trace)
      sim_.note("B ID %d 0x%010llx %d beats response %d", burst.id, (unsigned long long)burst.address, burst.beats,
                burst.resp);
    if (burst.resp == 0) {
      for (int beat = 0; beat < burst.beats; beat++)
        for (int k = 0; k < 64; k++)
          if (burst.strobe[beat] >> k & 1) mem_.write(burst.address + 64ull * beat + k, burst.data[beat][k]);
    }
    if (on_write_done) on_write_done(burst);
  }
}
