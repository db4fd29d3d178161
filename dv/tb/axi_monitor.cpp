#include <algorithm>

#include "tb.h"

void AxiMonitor::reset() {
  ar_ = Channel();
  aw_ = Channel();
  w_pending_ = false;
  aw_lengths_.clear();
  w_counts_.clear();
  w_beats_ = 0;
  harq_writes_.clear();
  block_epoch_.clear();
  aw_order_.clear();
  ar_valid_before_ = false;
}

// REQUEST CHECKS
void AxiMonitor::check_request(const char* name, const Channel& held, uint64_t address, uint32_t id,
                               uint32_t len, uint32_t size, uint32_t burst, bool write) {
  if (held.pending && (held.address != address || held.id != id || held.len != len || held.size != size ||
                       held.burst != burst))
    sim_.fail("%s changed while VALID was high and READY low", name);
  auto& ids = write ? write_ids : read_ids;
  if (std::find(ids.begin(), ids.end(), int(id)) == ids.end()) sim_.fail("%s uses ID %u, which no client of this build owns", name, id);
  if (len > 15) sim_.fail("%s burst of %u beats is longer than 16", name, len + 1);
  if (size != 6) sim_.fail("%s size %u is not a full 64-byte beat", name, size);
  if (burst != 1) sim_.fail("%s burst type %u is not INCR", name, burst);
  if (address & 63) sim_.fail("%s address 0x%010llx is not beat aligned", name, (unsigned long long)address);
  if (address >> 40) sim_.fail("%s address 0x%llx is wider than 40 bits", name, (unsigned long long)address);
  uint64_t last = address + 64ull * (len + 1) - 1;
  if ((address >> 12) != (last >> 12))
    sim_.fail("%s burst 0x%010llx..0x%010llx crosses a 4 KB boundary", name, (unsigned long long)address,
              (unsigned long long)last);
}

// HARQ READ-AFTER-WRITE INTERLOCK
// A block's read starts at its stride base. From then on the block's own write-back may
// trail its later reads, so only writes issued before that first read, or writes to any
// other stride of an overlapping region, make a read illegal.
void AxiMonitor::check_harq_read(uint64_t address, uint32_t len) {
  Range read{address, address + 64ull * (len + 1)};
  std::vector<std::pair<int, HarqRegion>> touched;
  for (auto& [owner, region] : harq_regions)
    if (region.range.overlaps(read.lo, read.hi)) touched.emplace_back(owner, region);
  if (touched.empty())
    sim_.fail("HARQ read at 0x%010llx..0x%010llx lies in no posted job's HARQ region", (unsigned long long)read.lo,
              (unsigned long long)read.hi);
  harq_reads_checked++;
  if (!harq_writes_.empty()) harq_reads_while_writing++;

  const HarqRegion& home = touched.front().second;
  uint64_t base = home.range.lo + (address - home.range.lo) / home.stride * home.stride;
  Range block{base, base + home.stride};
  bool first = address == base;
  if (first) block_epoch_[base] = aw_sequence_;
  uint64_t epoch = block_epoch_.count(base) ? block_epoch_[base] : 0;

  auto check = [&](const Range& write, uint64_t sequence, const char* state) {
    bool own_block = block.overlaps(write.lo, write.hi) && !first && sequence >= epoch;
    if (own_block) return;
    for (auto& [owner, region] : touched)
      if (region.range.overlaps(write.lo, write.hi))
        sim_.fail("HARQ read 0x%010llx..0x%010llx issued while a HARQ write 0x%010llx..0x%010llx to the region "
                  "of job %d (0x%010llx..0x%010llx) is %s, and the write is not this block's own trailing write-back",
                  (unsigned long long)read.lo, (unsigned long long)read.hi, (unsigned long long)write.lo,
                  (unsigned long long)write.hi, owner, (unsigned long long)region.range.lo,
                  (unsigned long long)region.range.hi, state);
  };
  for (auto& [write, sequence] : harq_writes_) check(write, sequence, "awaiting its B response");
  if (aw_.pending && aw_.id == 1) check(Range{aw_.address, aw_.address + 64ull * (aw_.len + 1)}, aw_sequence_, "on AW");
}

void AxiMonitor::sample() {
  auto* top = sim_.top.get();
  if (sim_.in_reset) {
    if (!sim_.reset_settled()) return;
    if (top->m_axi_arvalid || top->m_axi_awvalid || top->m_axi_wvalid)
      sim_.fail("memory port VALID asserted while rst_n is low");
    return;
  }
  if (!top->m_axi_rready || !top->m_axi_bready) sim_.fail("RREADY or BREADY low outside reset");

  // AR
  if (top->m_axi_arvalid) {
    check_request("AR", ar_, top->m_axi_araddr, top->m_axi_arid, top->m_axi_arlen, top->m_axi_arsize,
                  top->m_axi_arburst, false);
    if (!ar_.pending && top->m_axi_arid == 2) check_harq_read(top->m_axi_araddr, top->m_axi_arlen);
  } else if (ar_.pending) {
    sim_.fail("ARVALID dropped before ARREADY");
  }
  ar_.pending = top->m_axi_arvalid && !top->m_axi_arready;
  ar_.address = top->m_axi_araddr;
  ar_.id = top->m_axi_arid;
  ar_.len = top->m_axi_arlen;
  ar_.size = top->m_axi_arsize;
  ar_.burst = top->m_axi_arburst;

  // AW
  if (top->m_axi_awvalid) {
    check_request("AW", aw_, top->m_axi_awaddr, top->m_axi_awid, top->m_axi_awlen, top->m_axi_awsize,
                  top->m_axi_awburst, true);
    if (top->m_axi_awready) {
      Range range{top->m_axi_awaddr, top->m_axi_awaddr + 64ull * (top->m_axi_awlen + 1)};
      aw_lengths_.push_back(top->m_axi_awlen + 1);
      aw_order_.emplace_back(top->m_axi_awid, range);
      if (top->m_axi_awid == 1) harq_writes_.emplace_back(range, aw_sequence_++);
    }
  } else if (aw_.pending) {
    sim_.fail("AWVALID dropped before AWREADY");
  }
  aw_.pending = top->m_axi_awvalid && !top->m_axi_awready;
  aw_.address = top->m_axi_awaddr;
  aw_.id = top->m_axi_awid;
  aw_.len = top->m_axi_awlen;
  aw_.size = top->m_axi_awsize;
  aw_.burst = top->m_axi_awburst;

  // W
  if (top->m_axi_wvalid) {
    if (w_pending_) {
      bool same = w_strobe_hold_ == top->m_axi_wstrb && w_last_hold_ == bool(top->m_axi_wlast);
      for (int w = 0; w < 16; w++) same = same && w_data_hold_[w] == top->m_axi_wdata[w];
      if (!same) sim_.fail("W beat changed while WVALID was high and WREADY low");
    }
    if (top->m_axi_wready) {
      w_beats_++;
      if (top->m_axi_wlast) {
        w_counts_.push_back(w_beats_);
        w_beats_ = 0;
      }
    }
  } else if (w_pending_) {
    sim_.fail("WVALID dropped before WREADY");
  }
  w_pending_ = top->m_axi_wvalid && !top->m_axi_wready;
  for (int w = 0; w < 16; w++) w_data_hold_[w] = top->m_axi_wdata[w];
  w_strobe_hold_ = top->m_axi_wstrb;
  w_last_hold_ = top->m_axi_wlast;
  while (!aw_lengths_.empty() && !w_counts_.empty()) {
    if (aw_lengths_.front() != w_counts_.front())
      sim_.fail("WLAST after %u beats for a burst of %u beats", w_counts_.front(), aw_lengths_.front());
    aw_lengths_.pop_front();
    w_counts_.pop_front();
  }
  if (!aw_lengths_.empty() && w_beats_ > aw_lengths_.front())
    sim_.fail("W burst runs past AWLEN+1 = %u beats without WLAST", aw_lengths_.front());

  // B
  if (top->m_axi_bvalid && top->m_axi_bready) {
    int id = top->m_axi_bid;
    auto it = std::find_if(aw_order_.begin(), aw_order_.end(), [id](auto& entry) { return entry.first == id; });
    if (it == aw_order_.end()) sim_.fail("B response for ID %d with no write outstanding", id);
    if (id == 1) {
      auto hw = std::find_if(harq_writes_.begin(), harq_writes_.end(),
                             [&](auto& entry) { return entry.first.lo == it->second.lo; });
      if (hw != harq_writes_.end()) harq_writes_.erase(hw);
    }
    aw_order_.erase(it);
  }
}
