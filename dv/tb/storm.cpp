#include <algorithm>
#include <cstdio>
#include <string>

#include "env.h"
#include "sfec_regs.h"
#include "storm.h"

namespace {

// RINGS OF THE TEST
constexpr std::array<int, 4> kWeights = {3, 0, 7, 15};
constexpr std::array<int, 2> kStormed = {3, 1};                // ring written in each storm
constexpr std::array<size_t, 4> kFirstStorm = {3, 3, 3, 10};  // jobs of each ring posted for the first storm
constexpr int kBacklog = 12;                                   // invalid descriptors on each other ring
constexpr uint64_t kRaiseMin = 50;                             // cycles between raises of the stormed DESC_PROD
constexpr uint64_t kRaiseMax = 300;

// FETCH BOUND
// The interface specification (Registers, Arbitration) makes a ring eligible for fetch when
// it is enabled, not halted, has DESC_CONS != DESC_PROD, obeys the completion-slot rule and
// its pipeline has queue space. Queue space is not seen at the ports, so the watch takes a
// ring as eligible only while every descriptor it fetched has its completion record
// acknowledged, and takes a DESC_PROD value from the response of its write. Weighted round
// robin then gives every other ring k at most one turn of max(1, w_k) descriptors before the
// eligible ring, after the turn under way, so the other rings fetch at most
// 2 * sum(max(1, w_k)) descriptors in between (22 before ring 3, 50 before ring 1).
//
// The specification gives a fetch no cycle figure, so while a ring is eligible some fetch
// must be accepted on the memory port within kFetchCycles. That is nearly three times the
// memory model's slowest read return, 32 slots of 16 beats drained at 80% RVALID (about 640
// cycles) after 60 cycles of latency. A ring is therefore fetched within
// (2 * sum(max(1, w_k)) + 1) * kFetchCycles cycles, 46,000 for ring 3 and 102,000 for ring 1.
// A job's processing has no cycle figure either. Each storm lasts until every posted job has
// its completion record acknowledged, so a ring that starves or a job that never completes
// ends the run at the test's cycle watchdog.
constexpr uint64_t kFetchCycles = 2000;

int turn(int weight) { return std::max(weight, 1); }

uint64_t others_bound(int ring) {
  uint64_t sum = 0;
  for (int k = 0; k < 4; k++)
    if (k != ring) sum += turn(kWeights[k]);
  return 2 * sum;
}

// DESCRIPTOR FETCH WATCH
// Counts the descriptors of every ring fetched on the memory port and checks each burst
// against the ring's indices. While active it holds every eligible ring to the bound above.
class FetchWatch : public Agent {
 public:
  explicit FetchWatch(Env& env) : env_(env) {}
  void drive() override {}
  void sample() override;
  void begin();
  std::string describe() const;

  bool active = false;
  std::array<uint16_t, 4> prod{};     // DESC_PROD in effect
  std::array<uint16_t, 4> fetched{};  // descriptors whose fetch was accepted
  std::array<uint64_t, 4> longest_wait{};
  std::array<uint64_t, 4> most_others{};  // descriptors of other rings fetched in one wait
  uint64_t longest_stall = 0;

 private:
  void fetch(uint64_t address, int beats);
  bool eligible(int ring) const;

  Env& env_;
  std::array<bool, 4> waiting_{};
  std::array<uint64_t, 4> since_{};
  std::array<uint64_t, 4> others_{};
  uint64_t stall_since_ = 0;
};

void FetchWatch::begin() {
  active = true;
  longest_wait.fill(0);
  most_others.fill(0);
  longest_stall = 0;
  waiting_.fill(false);
  stall_since_ = 0;
}

bool FetchWatch::eligible(int r) const {
  const RingDriver& ring = *env_.rings[r];
  if (env_.halted[r] || prod[r] == fetched[r]) return false;
  if (uint16_t(fetched[r] - ring.consumed()) >= ring.size()) return false;
  return ring.cpl_writes == fetched[r];
}

void FetchWatch::fetch(uint64_t address, int beats) {
  Sim& sim = env_.sim;
  for (int r = 0; r < 4; r++) {
    const RingDriver& ring = *env_.rings[r];
    if (!ring.desc_ring().overlaps(address, address + 64ull * beats)) continue;
    uint16_t first = fetched[r];
    if (address != ring.desc_slot(first))
      sim.fail("ring %d fetch of %d descriptors at 0x%010llx, expected index %u at 0x%010llx", r, beats,
               (unsigned long long)address, first, (unsigned long long)ring.desc_slot(first));
    if (beats > 16 || address + 64ull * beats > ring.desc_ring().hi)
      sim.fail("ring %d fetch of %d descriptors from index %u wraps the ring or exceeds 16", r, beats, first);
    if (uint16_t(ring.rung() - first) < beats)
      sim.fail("ring %d fetched %d descriptors from index %u, past DESC_PROD %u", r, beats, first, ring.rung());
    if (uint16_t(first + beats - 1 - ring.consumed()) >= ring.size())
      sim.fail("ring %d fetched index %u with CPL_CONS at %u", r, first + beats - 1, ring.consumed());
    fetched[r] = uint16_t(first + beats);
    if (waiting_[r]) {
      longest_wait[r] = std::max(longest_wait[r], sim.cycle - since_[r]);
      most_others[r] = std::max(most_others[r], others_[r]);
      waiting_[r] = false;
    }
    for (int k = 0; k < 4; k++)
      if (k != r && waiting_[k]) others_[k] += beats;
    stall_since_ = sim.cycle;
    return;
  }
}

void FetchWatch::sample() {
  Sim& sim = env_.sim;
  auto* top = sim.top.get();
  if (sim.in_reset) return;
  if (top->m_axi_arvalid && top->m_axi_arready && top->m_axi_arid == 0)
    fetch(top->m_axi_araddr, int(top->m_axi_arlen) + 1);
  if (!active) return;

  bool any = false;
  for (int r = 0; r < 4; r++) {
    if (!waiting_[r] && eligible(r)) {
      waiting_[r] = true;
      since_[r] = sim.cycle;
      others_[r] = 0;
    }
    if (!waiting_[r]) continue;
    any = true;
    if (others_[r] > others_bound(r))
      sim.fail("ring %d (weight %d) was eligible from cycle %llu while the other rings fetched %llu descriptors, "
               "more than the %llu of weighted round robin; %s",
               r, kWeights[r], (unsigned long long)since_[r], (unsigned long long)others_[r],
               (unsigned long long)others_bound(r), describe().c_str());
  }
  if (!any) {
    stall_since_ = 0;
    return;
  }
  if (!stall_since_) stall_since_ = sim.cycle;
  longest_stall = std::max(longest_stall, sim.cycle - stall_since_);
  if (sim.cycle - stall_since_ > kFetchCycles)
    sim.fail("no descriptor fetch since cycle %llu although a ring is eligible; %s", (unsigned long long)stall_since_,
             describe().c_str());
}

std::string FetchWatch::describe() const {
  std::string text;
  for (int r = 0; r < 4; r++) {
    const RingDriver& ring = *env_.rings[r];
    char line[256];
    snprintf(line, sizeof line,
             "%sring %d (weight %d): %u posted, DESC_PROD %u written and %u in effect, %u fetched, %u records "
             "acknowledged, CPL_CONS %u",
             r ? "; " : "", r, kWeights[r], ring.posted(), ring.rung(), prod[r], fetched[r], ring.cpl_writes,
             ring.consumed());
    text += line;
    if (waiting_[r]) text += ", eligible since cycle " + std::to_string(since_[r]);
  }
  return text;
}

// ONE STORM
// The jobs of the list are posted. The other rings are rung at once, and the stormed ring's
// DESC_PROD is raised one descriptor at a time while streamed writes rewrite its DESC_PROD and
// CPL_CONS with their values, until every job has its completion record acknowledged. Without
// the storm only the raises are written.
void run_storm(Env& env, FetchWatch& watch, int stormed, const std::vector<Job*>& list, bool storm) {
  Sim& sim = env.sim;
  RingDriver& target = *env.rings[stormed];
  for (Job* job : list) env.post(*job);
  for (int r = 0; r < 4; r++) {
    RingDriver& ring = *env.rings[r];
    if (r == stormed || ring.rung() == ring.posted()) continue;
    ring.record_doorbell(ring.posted());
    ring.write_reg(SFEC_RING_DESC_PROD, ring.posted());
    watch.prod[r] = ring.posted();
  }
  for (Job* job : list)
    if (job->ring != stormed) job->rung_cycle = sim.cycle;

  // Streamed writes
  const uint32_t prod_address = SFEC_RING_BASE(stormed) + SFEC_RING_DESC_PROD;
  const uint32_t cons_address = SFEC_RING_BASE(stormed) + SFEC_RING_CPL_CONS;
  uint64_t next_raise = sim.cycle, rewrites = 0;
  env.regs.stream_next = [&](uint32_t& address, uint32_t& data) {
    if (target.rung() != target.posted() && sim.cycle >= next_raise) {
      for (Job* job : list)
        if (job->ring == stormed && job->index == target.rung()) job->rung_cycle = sim.cycle;
      target.record_doorbell(uint16_t(target.rung() + 1));
      next_raise = sim.cycle + sim.uniform(kRaiseMin, kRaiseMax);
      address = prod_address;
      data = target.rung();
      return true;
    }
    if (!storm) return false;
    bool rewrite_prod = rewrites++ % 2 == 0;
    address = rewrite_prod ? prod_address : cons_address;
    data = rewrite_prod ? target.rung() : target.consumed();
    return true;
  };
  env.regs.stream_answered = [&](uint32_t address, uint32_t data) {
    if (address == prod_address) watch.prod[stormed] = uint16_t(data);
  };

  // Run until every record is acknowledged
  uint64_t start = sim.cycle, writes = env.regs.stream_writes;
  sim.note("ring %d %s from cycle %llu", stormed, storm ? "stormed" : "raised without a storm",
           (unsigned long long)start);
  watch.begin();
  auto acknowledged = [&] {
    for (auto& ring : env.rings)
      if (ring->cpl_writes != ring->posted()) return false;
    return true;
  };
  while (!acknowledged()) {
    if (sim.cycle + 1 == sim.watchdog) sim.note("%s", watch.describe().c_str());
    sim.step();
  }
  uint64_t length = sim.cycle - start;
  env.regs.stream_next = nullptr;
  sim.wait_until([&] { return !env.regs.stream_busy(); }, 100, "the responses of the last streamed writes");
  env.regs.stream_answered = nullptr;
  watch.active = false;
  writes = env.regs.stream_writes - writes;

  sim.note("ring %d: %llu writes in %llu cycles, %.2f cycles a write", stormed, (unsigned long long)writes,
           (unsigned long long)length, writes ? double(length) / double(writes) : 0.0);
  sim.note("longest fetch waits of rings 0 to 3: %llu, %llu, %llu and %llu cycles, with up to %llu, %llu, %llu and "
           "%llu descriptors of other rings (bounds %llu, %llu, %llu and %llu); longest time without a fetch while "
           "a ring was eligible %llu cycles (bound %llu)",
           (unsigned long long)watch.longest_wait[0], (unsigned long long)watch.longest_wait[1],
           (unsigned long long)watch.longest_wait[2], (unsigned long long)watch.longest_wait[3],
           (unsigned long long)watch.most_others[0], (unsigned long long)watch.most_others[1],
           (unsigned long long)watch.most_others[2], (unsigned long long)watch.most_others[3],
           (unsigned long long)others_bound(0), (unsigned long long)others_bound(1),
           (unsigned long long)others_bound(2), (unsigned long long)others_bound(3),
           (unsigned long long)watch.longest_stall, (unsigned long long)kFetchCycles);

  // Completions read and checked against the models in ring order
  while (std::any_of(list.begin(), list.end(), [](Job* job) { return !job->done; })) env.service_all();
  for (auto& ring : env.rings) ring->consume(uint16_t(ring->completed() - ring->consumed()));
}

}  // namespace

// DOORBELL STORM
// Short jobs on all four rings with unequal weights. Ring 3 (weight 15) and then ring 1
// (weight 0) take register writes back to back while every ring has work. +storm=0 runs the
// same jobs and raises without the rewrites.
void test_doorbell_storm(Env& env) {
  start_case(env, 5, kEncodeJobs | kPolarJobs);
  const char* option = env.sim.context->commandArgsPlusMatch("storm=");
  bool storm = !(option && std::string(option) == "+storm=0");
  for (int r = 0; r < 4; r++) {
    uint32_t ctrl = SFEC_RING_CTRL_ENABLE | SFEC_RING_CTRL_WEIGHT(kWeights[r]);
    env.rings[r]->write_reg(SFEC_RING_CTRL, ctrl);
    if (env.rings[r]->reg(SFEC_RING_CTRL) != ctrl)
      env.sim.fail("ring %d CTRL reads 0x%x, expected 0x%x", r, env.regs.last_rdata, ctrl);
  }
  FetchWatch watch(env);
  env.sim.add(&watch);

  std::array<std::vector<Job*>, 2> storms;
  std::array<size_t, 4> count{};
  for (auto& job : env.jobs) {
    int r = job->ring;
    storms[count[r]++ < kFirstStorm[r] ? 0 : 1].push_back(job.get());
  }
  for (int r = 0; r < 4; r++)
    if (count[r] <= kFirstStorm[r]) env.sim.fail("the case needs more than %zu jobs on ring %d", kFirstStorm[r], r);

  // Invalid descriptors behind the short jobs keep more than a queue of work on the other rings
  for (size_t s = 0; s < storms.size(); s++)
    for (int r = 1; r < 4; r++)
      for (int i = 0; i < kBacklog && r != kStormed[s]; i++)
        storms[s].push_back(&env.add_invalid(r, uint16_t(0x5000 + 0x100 * s + 0x10 * r + i)));

  for (size_t s = 0; s < storms.size(); s++) run_storm(env, watch, kStormed[s], storms[s], storm);
  for (int r = 0; r < 4; r++)
    if (watch.fetched[r] != env.rings[r]->rung())
      env.sim.fail("ring %d: %u descriptors fetched on the memory port for DESC_PROD %u", r, watch.fetched[r],
                   env.rings[r]->rung());
  env.finish();
}
