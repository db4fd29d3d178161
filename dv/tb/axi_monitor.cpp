#include <algorithm>
#include <string>

#include "tb.h"

void AxiMonitor::reset() {
  ar_ = Channel();
  aw_ = Channel();
  w_pending_ = false;
  aw_lengths_.clear();
  w_counts_.clear();
  w_beats_ = 0;
  w_first_.clear();
  aw_taken_ = 0;
  w_begun_ = 0;
  harq_writes_.clear();
  aw_order_.clear();
  w_ended_ahead_ = 0;
  harq_read_log_.clear();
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
// A HARQ read may be neither presented nor accepted while a HARQ write lying in a region that
// overlaps the reading job's region, its own included, has been accepted on AW and awaits its
// B response. An AW accepted in the same cycle as the AR counts, because the memory may order
// the two either way. Readers are the combining jobs whose stored span holds the read, writers
// the write-back jobs whose new span holds the write (their whole regions when none does).
// Every job reads each beat of its stored span and writes each beat of its new span once, so
// a job already seen to move a beat of the burst is left out. A job whose write-back has been
// acknowledged can stay posted until the harness takes its completion, and it would otherwise
// be taken for the writer of a later job's burst on the same beats.
namespace {

bool in_span(const AxiMonitor::HarqRegion& region, const Range& burst, uint64_t bytes) {
  if (!region.range.contains(burst.lo, burst.hi)) return false;
  uint64_t offset = (burst.lo - region.range.lo) % region.stride;
  return offset + (burst.hi - burst.lo) <= bytes;
}

std::string job_list(const std::vector<std::pair<int, Range>>& jobs) {
  std::string text;
  for (auto& [owner, range] : jobs) text += (text.empty() ? "" : ",") + std::to_string(owner);
  return text;
}

}  // namespace

AxiMonitor::Owners AxiMonitor::owners(const Range& burst, bool write) const {
  Owners fresh, spanned, overlapping;
  for (auto& [owner, region] : harq_regions) {
    if (!(write ? region.writeback : region.combine)) continue;
    if (in_span(region, burst, write ? region.write_bytes : region.read_bytes)) {
      spanned.emplace_back(owner, region.range);
      auto& seen = write ? region.written_beats : region.read_beats;
      bool moved = false;
      for (uint64_t beat = burst.lo; beat < burst.hi; beat += 64) moved = moved || seen.count(beat);
      if (!moved) fresh.emplace_back(owner, region.range);
    } else if (region.range.overlaps(burst.lo, burst.hi)) {
      overlapping.emplace_back(owner, region.range);
    }
  }
  return !fresh.empty() ? fresh : !spanned.empty() ? spanned : overlapping;
}

// Only a burst that one job alone can own is booked to it
void AxiMonitor::mark(const Owners& owners, const Range& burst, bool write) {
  if (owners.size() != 1) return;
  auto region = harq_regions.find(owners[0].first);
  if (region == harq_regions.end()) return;
  auto& seen = write ? region->second.written_beats : region->second.read_beats;
  for (uint64_t beat = burst.lo; beat < burst.hi; beat += 64) seen.insert(beat);
}

void AxiMonitor::check_harq_read(uint64_t address, uint32_t len, bool first, bool accepted) {
  Range read{address, address + 64ull * (len + 1)};
  Owners readers = owners(read, false);
  if (readers.empty())
    sim_.fail("HARQ read at 0x%010llx..0x%010llx lies in no combining job's HARQ region", (unsigned long long)read.lo,
              (unsigned long long)read.hi);
  if (first) {
    harq_reads_checked++;
    if (!harq_writes_.empty()) harq_reads_while_writing++;
    harq_read_log_.push_back({read, readers, sim_.cycle, 0});
  }
  if (accepted && !harq_read_log_.empty()) harq_read_log_.back().accepted = sim_.cycle;

  const char* phase = accepted ? (first ? "presented and accepted" : "accepted") : "presented";
  uint64_t read_since = first ? sim_.cycle : ar_.since;
  auto check = [&](const HarqWrite& write, const char* state) {
    Owners writers = write.writers;
    if (writers.empty()) writers.emplace_back(-1, write.range);
    for (auto& [reader, reader_range] : readers)
      for (auto& [writer, writer_range] : writers)
        if (writer_range.overlaps(reader_range.lo, reader_range.hi))
          sim_.fail("HARQ read 0x%010llx..0x%010llx (reader job %s, region 0x%010llx..0x%010llx) %s while a HARQ "
                    "write 0x%010llx..0x%010llx (writer job %s, region 0x%010llx..0x%010llx) %s; AR presented at "
                    "cycle %llu, that AW presented at cycle %llu and accepted at cycle %llu",
                    (unsigned long long)read.lo, (unsigned long long)read.hi, job_list(readers).c_str(),
                    (unsigned long long)reader_range.lo, (unsigned long long)reader_range.hi, phase,
                    (unsigned long long)write.range.lo, (unsigned long long)write.range.hi, job_list(writers).c_str(),
                    (unsigned long long)writer_range.lo, (unsigned long long)writer_range.hi, state,
                    (unsigned long long)read_since, (unsigned long long)write.presented,
                    (unsigned long long)write.accepted);
  };
  for (auto& write : harq_writes_) check(write, "awaits its B response");
  auto* top = sim_.top.get();
  if (accepted && top->m_axi_awvalid && top->m_axi_awready && top->m_axi_awid == 1) {
    HarqWrite now{{top->m_axi_awaddr, top->m_axi_awaddr + 64ull * (top->m_axi_awlen + 1)},
                  aw_.pending ? aw_.since : sim_.cycle, sim_.cycle, {}};
    now.writers = owners(now.range, true);
    check(now, "is accepted in the same cycle");
  }
  if (accepted) mark(readers, read, false);
}

// A HARQ write whose first W beat was taken before its AW was in the memory system from that
// beat on, so the HARQ reads of overlapping regions presented or accepted since then are
// checked when its AW shows which write it was.
void AxiMonitor::check_harq_write_ahead(const Range& range, const Owners& writers_found, uint64_t first_beat) {
  Owners writers = writers_found;
  if (writers.empty()) writers.emplace_back(-1, range);
  for (auto& read : harq_read_log_) {
    if (read.accepted && read.accepted < first_beat) continue;
    for (auto& [reader, reader_range] : read.readers)
      for (auto& [writer, writer_range] : writers)
        if (writer_range.overlaps(reader_range.lo, reader_range.hi))
          sim_.fail("HARQ read 0x%010llx..0x%010llx (reader job %s) presented at cycle %llu and %s while a HARQ "
                    "write 0x%010llx..0x%010llx (writer job %s) had its first W beat taken at cycle %llu, ahead of "
                    "its AW",
                    (unsigned long long)read.range.lo, (unsigned long long)read.range.hi,
                    job_list(read.readers).c_str(), (unsigned long long)read.presented,
                    read.accepted ? ("accepted at cycle " + std::to_string(read.accepted)).c_str() : "still pending",
                    (unsigned long long)range.lo, (unsigned long long)range.hi, job_list(writers).c_str(),
                    (unsigned long long)first_beat);
  }
}

void AxiMonitor::sample() {
  auto* top = sim_.top.get();
  // The memory still offers R beats and B responses in the first reset cycle
  if (sim_.in_reset) {
    if (top->m_axi_arvalid || top->m_axi_awvalid || top->m_axi_wvalid)
      sim_.fail("memory port VALID asserted while rst_n is low (ARVALID %d, AWVALID %d, WVALID %d)",
                int(top->m_axi_arvalid), int(top->m_axi_awvalid), int(top->m_axi_wvalid));
    if (top->m_axi_rvalid && top->m_axi_rready)
      sim_.fail("R beat of ID %d taken while rst_n is low", int(top->m_axi_rid));
    if (top->m_axi_bvalid && top->m_axi_bready)
      sim_.fail("B response of ID %d taken while rst_n is low", int(top->m_axi_bid));
    return;
  }
  if (!top->m_axi_rready || !top->m_axi_bready) sim_.fail("RREADY or BREADY low outside reset");

  // AR
  if (top->m_axi_arvalid) {
    check_request("AR", ar_, top->m_axi_araddr, top->m_axi_arid, top->m_axi_arlen, top->m_axi_arsize,
                  top->m_axi_arburst, false);
    bool first = !ar_.pending, accepted = top->m_axi_arready;
    if (top->m_axi_arid == 2 && (first || accepted))
      check_harq_read(top->m_axi_araddr, top->m_axi_arlen, first, accepted);
  } else if (ar_.pending) {
    sim_.fail("ARVALID dropped before ARREADY");
  }
  if (top->m_axi_arvalid && top->m_axi_arready && on_read)
    on_read(int(top->m_axi_arid), top->m_axi_araddr, int(top->m_axi_arlen) + 1);
  if (top->m_axi_arvalid && !ar_.pending) ar_.since = sim_.cycle;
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
      uint64_t first_beat = 0;
      if (w_begun_ > aw_taken_) {
        first_beat = w_first_.front();
        w_first_.pop_front();
      }
      aw_taken_++;
      aw_lengths_.push_back(top->m_axi_awlen + 1);
      aw_order_.push_back({int(top->m_axi_awid), range, w_ended_ahead_ > 0});
      if (w_ended_ahead_) w_ended_ahead_--;
      if (top->m_axi_awid == 1) {
        harq_writes_.push_back({range, aw_.pending ? aw_.since : sim_.cycle, sim_.cycle, owners(range, true)});
        if (first_beat) check_harq_write_ahead(range, harq_writes_.back().writers, first_beat);
        mark(harq_writes_.back().writers, range, true);
      }
    }
  } else if (aw_.pending) {
    sim_.fail("AWVALID dropped before AWREADY");
  }
  if (top->m_axi_awvalid && !aw_.pending) aw_.since = sim_.cycle;
  aw_.pending = top->m_axi_awvalid && !top->m_axi_awready;
  aw_.address = top->m_axi_awaddr;
  aw_.id = top->m_axi_awid;
  aw_.len = top->m_axi_awlen;
  aw_.size = top->m_axi_awsize;
  aw_.burst = top->m_axi_awburst;

  // W, paired with AWs in AW order whether it comes before or after them
  if (top->m_axi_wvalid) {
    if (w_pending_) {
      bool same = w_strobe_hold_ == top->m_axi_wstrb && w_last_hold_ == bool(top->m_axi_wlast);
      for (int w = 0; w < 16; w++) same = same && w_data_hold_[w] == top->m_axi_wdata[w];
      if (!same) sim_.fail("W beat changed while WVALID was high and WREADY low");
    }
    if (top->m_axi_wready) {
      if (w_beats_ == 0) {
        if (w_begun_ >= aw_taken_) w_first_.push_back(sim_.cycle);
        w_begun_++;
      }
      w_beats_++;
      if (top->m_axi_wlast) {
        w_counts_.push_back(w_beats_);
        w_beats_ = 0;
        auto open = std::find_if(aw_order_.begin(), aw_order_.end(), [](const AwEntry& entry) { return !entry.written; });
        if (open != aw_order_.end())
          open->written = true;
        else
          w_ended_ahead_++;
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
  if (w_beats_ > 16) sim_.fail("W burst runs past 16 beats without WLAST");
  uint64_t oldest = w_first_.empty() ? ~0ull : w_first_.front();
  while (!harq_read_log_.empty() && harq_read_log_.front().accepted && harq_read_log_.front().accepted < oldest)
    harq_read_log_.pop_front();

  // B
  if (top->m_axi_bvalid && top->m_axi_bready) {
    int id = top->m_axi_bid;
    auto it = std::find_if(aw_order_.begin(), aw_order_.end(), [id](auto& entry) { return entry.id == id; });
    if (it == aw_order_.end()) sim_.fail("B response for ID %d with no write outstanding", id);
    if (!it->written) sim_.fail("B response for ID %d before the last W beat of its burst", id);
    if (id == 1) {
      auto hw = std::find_if(harq_writes_.begin(), harq_writes_.end(),
                             [&](const HarqWrite& entry) { return entry.range.lo == it->range.lo; });
      if (hw != harq_writes_.end()) harq_writes_.erase(hw);
    }
    aw_order_.erase(it);
  }
}
