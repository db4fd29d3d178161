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

size_t AxiMemory::outstanding() const {
  size_t count = aw_pending_.size() + w_bursts_.size();
  for (auto& [id, queue] : read_queues_) count += queue.size();
  for (auto& [id, queue] : write_queues_) count += queue.size();
  return count;
}

void AxiMemory::reset() {
  read_queues_.clear();
  write_queues_.clear();
  aw_pending_.clear();
  w_bursts_.clear();
  w_current_.clear();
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
void AxiMemory::match_writes() {
  while (!aw_pending_.empty() && !w_bursts_.empty()) {
    WriteBurst burst = aw_pending_.front();
    auto beats = w_bursts_.front();
    aw_pending_.pop_front();
    w_bursts_.pop_front();
    if (int(beats.size()) != burst.beats)
      sim_.fail("write burst at 0x%010llx has AWLEN+1 = %d but %zu W beats up to WLAST",
                (unsigned long long)burst.address, burst.beats, beats.size());
    for (auto& [data, strobe] : beats) {
      burst.data.push_back(data);
      burst.strobe.push_back(strobe);
    }
    check_windows(burst);
    burst.resp = inject(true, burst.id, burst.address, burst.beats);
    burst.ready_cycle = sim_.cycle + sim_.uniform(config.write_latency_min, config.write_latency_max);
    write_queues_[burst.id].push_back(std::move(burst));
  }
}

// CHANNEL DRIVE
void AxiMemory::drive() {
  auto* top = sim_.top.get();
  if (pin) pin(config);
  arready_ = sim_.chance(config.arready);
  awready_ = sim_.chance(config.awready);
  wready_ = sim_.chance(config.wready);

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
  if (sim_.in_reset) return;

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
    WriteBurst burst;
    burst.id = top->m_axi_awid;
    burst.address = top->m_axi_awaddr;
    burst.beats = int(top->m_axi_awlen) + 1;
    if (trace) sim_.note("AW ID %d 0x%010llx %d beats", burst.id, (unsigned long long)burst.address, burst.beats);
    if (on_write_issue) on_write_issue(burst.id, burst.address, burst.beats);
    writes++;
    aw_pending_.push_back(std::move(burst));
  }

  if (top->m_axi_wvalid && wready_) {
    std::array<uint8_t, 64> data;
    get_beat(top->m_axi_wdata, data.data());
    w_current_.emplace_back(data, top->m_axi_wstrb);
    write_beats++;
    if (top->m_axi_wlast) {
      w_bursts_.push_back(std::move(w_current_));
      w_current_.clear();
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
