#include <algorithm>

#include "cover.h"
#include "polar.h"

namespace {

constexpr size_t kReadSlots = 32;
constexpr size_t kCompletionWindow = 16;

// Peaks of read bursts and of completion writes outstanding on the bus, counted from the
// handshakes alone so that the tests do not lean on the design's own counters.
class BusPeaks : public Agent {
 public:
  BusPeaks(Sim& sim, const std::array<Range, 4>& completion_rings) : sim_(sim), rings_(completion_rings) {}

  void drive() override {}

  void sample() override {
    auto* top = sim_.top.get();
    if (sim_.in_reset) return;
    if (top->m_axi_arvalid && top->m_axi_arready) reads_by_id_[top->m_axi_arid & 7]++;
    if (top->m_axi_rvalid && top->m_axi_rready && top->m_axi_rlast) reads_by_id_[top->m_axi_rid & 7]--;
    size_t reads = 0;
    for (size_t count : reads_by_id_) reads += count;
    if (reads > read_peak) {
      read_peak = reads;
      peak_by_id = reads_by_id_;
      peak_cycle = sim_.cycle;
    }

    if (top->m_axi_awvalid && top->m_axi_awready && top->m_axi_awid == 0) {
      int ring = -1;
      for (int r = 0; r < 4; r++)
        if (rings_[r].overlaps(top->m_axi_awaddr, top->m_axi_awaddr + 64)) ring = r;
      completions_.push_back(ring);
      if (ring >= 0) {
        size_t open = size_t(std::count(completions_.begin(), completions_.end(), ring));
        completion_peak = std::max(completion_peak, open);
      }
    }
    if (top->m_axi_bvalid && top->m_axi_bready && top->m_axi_bid == 0 && !completions_.empty())
      completions_.pop_front();
  }

  void reset() override {
    reads_by_id_.fill(0);
    completions_.clear();
  }

  size_t read_peak = 0;
  std::array<size_t, 8> peak_by_id{};  // read bursts of each client at the peak
  uint64_t peak_cycle = 0;
  size_t completion_peak = 0;

 private:
  Sim& sim_;
  std::array<Range, 4> rings_;
  std::array<size_t, 8> reads_by_id_{};
  std::deque<int> completions_;
};

std::array<Range, 4> completion_rings(Env& env) {
  std::array<Range, 4> list;
  for (int r = 0; r < 4; r++) list[r] = env.rings[r]->cpl_ring();
  return list;
}

}  // namespace

// COMPLETION WINDOW
// Invalid descriptors complete within cycles of their fetch, so with B responses held for
// thousands of cycles the ring runs into its window of 16 open completion writes. One ring
// only, because rings sharing the 32 write entries of the DMA stay below 16 each.
void test_cpl_window(Env& env) {
  env.boot();
  env.setup_rings(6);
  env.axi.config.write_latency_min = 2500;
  env.axi.config.write_latency_max = 3000;
  env.axi.config.bvalid = 1.0;
  BusPeaks peaks(env.sim, completion_rings(env));
  env.sim.add(&peaks);

  std::vector<Job*> list;
  for (int i = 0; i < 80; i++) list.push_back(&env.add_invalid(3, uint16_t(0x7000 + i)));
  env.run_jobs(list, env.sim.watchdog);

  env.sim.note("at most %zu completion writes of one ring awaited B", peaks.completion_peak);
  if (peaks.completion_peak < kCompletionWindow)
    env.sim.fail("at most %zu completion writes of one ring were open, below the window of %zu",
                 peaks.completion_peak, kCompletionWindow);
  env.finish();
}

// READ SLOTS
// Every read client is busy at once under a read latency long enough that each one fills its
// share, while invalid polar encode jobs on a ring of four entries keep the fetcher reading.
void test_all_slots(Env& env) {
  start_case(env, 2);
  allow_ids(env, {kEncodeId, kPolarDecodeId}, {kEncodeId, kPolarDecodeId});
  load_encode_jobs(env);
  load_polar_jobs(env);
  env.axi.config = MemoryConfig{1500, 1600, 2, 20, 1.0, 1.0, 1.0, 1.0, 1.0, true, true};
  BusPeaks peaks(env.sim, completion_rings(env));
  env.sim.add(&peaks);

  std::array<std::vector<Job*>, 4> by_ring;
  for (auto& job : env.jobs) by_ring[job->ring].push_back(job.get());
  std::vector<Job*> list;
  std::array<size_t, 4> next{};
  for (bool more = true; more;) {
    more = false;
    for (int ring : {0, 1, 2}) {
      if (next[ring] < by_ring[ring].size()) list.push_back(by_ring[ring][next[ring]++]);
      more = more || next[ring] < by_ring[ring].size();
    }
    if (more)
      for (int k = 0; k < 3; k++) list.push_back(&env.add_invalid(3, uint16_t(0x7800 + list.size())));
  }
  env.run_jobs(list, env.sim.watchdog);

  const auto& by_id = peaks.peak_by_id;
  env.sim.note("at most %zu read bursts were outstanding, %zu, %zu, %zu, %zu and %zu of them for IDs 0 to 4, first "
               "at cycle %llu",
               peaks.read_peak, by_id[0], by_id[1], by_id[2], by_id[3], by_id[4],
               (unsigned long long)peaks.peak_cycle);
  if (peaks.read_peak < kReadSlots)
    env.sim.fail("at most %zu read bursts were outstanding, below the %zu read slots", peaks.read_peak, kReadSlots);
  env.finish();
}
