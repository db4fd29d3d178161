#include <numeric>
#include <string>

#include "write_order.h"
#include "sfec_regs.h"

namespace {

// A job that stops at its first write has no completion long before this
constexpr uint64_t kStallLimit = 20000;

// AWREADY comes seldom, so that W offered beside its AW is mostly taken first
constexpr double kAwReady = 0.4;

// Completion records, HARQ write-back, decoded payload, coded bits, polar decode and polar
// encode results
constexpr int kWriteIds[] = {0, 1, 2, kEncodeId, kPolarDecodeId, kPolarEncodeWriteId};

struct Round {
  const char* suffix;
  AwWait mode;
  const char* alone;  // job run by itself before the others
};

bool ends_with(const std::string& name, const char* suffix) {
  std::string tail = suffix;
  return name.size() >= tail.size() && name.compare(name.size() - tail.size(), tail.size(), tail) == 0;
}

uint64_t total(const std::array<uint64_t, 16>& counts) { return std::accumulate(counts.begin(), counts.end(), 0ull); }

}  // namespace

// AWREADY waits for W on every write, so a master that holds W back until its AW is taken
// stops at its first write. Each round runs a job of every ring with one of the memory's ways
// of waiting and must show that W went ahead of AW.
void test_aw_waits_w(Env& env) {
  start_case(env, 4, kEncodeJobs | kPolarJobs);
  env.axi.config.aw_wait = 1.0;
  env.axi.config.awready = kAwReady;
  env.stall_limit = kStallLimit;

  Job& bad = env.job("bad_c");
  uint64_t llr = bad.key("llr_addr");
  add_error(env, false, kPolarDecodeId, {llr, llr + bad.key("e")}, bad.id, int(bad.key("err_skip")), 2);
  bad.expect_status = SFEC_STATUS_AXI_ERROR;

  const Round rounds[] = {
      {"_a", AwWait::any_w, "penc_a"},
      {"_b", AwWait::own_w, nullptr},
      {"_c", AwWait::own_beat, "bad_c"},
  };
  for (const Round& round : rounds) {
    env.axi.config.aw_wait_modes = {round.mode};
    WriteOrderCounts before = env.axi.order;
    std::vector<Job*> alone, rest;
    for (auto& job : env.jobs) {
      if (!ends_with(job->name, round.suffix)) continue;
      (round.alone && job->name == round.alone ? alone : rest).push_back(job.get());
    }
    if (round.alone && alone.empty()) env.sim.fail("the case has no job %s", round.alone);
    if (!alone.empty()) env.run_jobs(alone, env.sim.watchdog);
    env.run_jobs(rest, env.sim.watchdog);

    // Evidence that W went ahead of AW
    const WriteOrderCounts& after = env.axi.order;
    uint64_t writes = total(after.aw_by_id) - total(before.aw_by_id);
    uint64_t waited = after.aw_waited - before.aw_waited;
    uint64_t waited_cycles = after.aw_waited_cycles - before.aw_waited_cycles;
    uint64_t beats_ahead = after.w_beats_ahead - before.w_beats_ahead;
    uint64_t cycles_ahead = after.w_cycles_ahead - before.w_cycles_ahead;
    env.sim.note("round %s: %llu write bursts, %llu of them waited for W over %llu cycles, %llu W beats taken ahead "
                 "of their AW, %llu cycles with WVALID high ahead of its AW",
                 round.suffix + 1, (unsigned long long)writes, (unsigned long long)waited,
                 (unsigned long long)waited_cycles, (unsigned long long)beats_ahead, (unsigned long long)cycles_ahead);
    if (waited != writes)
      env.sim.fail("round %s: %llu of %llu write bursts waited for W, the round needs all of them", round.suffix + 1,
                   (unsigned long long)waited, (unsigned long long)writes);
    for (int id : kWriteIds)
      if (after.aw_by_id[id] == before.aw_by_id[id])
        env.sim.fail("round %s: no write of ID %d, so that client's first write was not tried", round.suffix + 1, id);
    if (cycles_ahead == 0)
      env.sim.fail("round %s: WVALID was never high ahead of its AW", round.suffix + 1);
    if (round.mode == AwWait::own_beat && beats_ahead < writes)
      env.sim.fail("round %s: %llu W beats ahead of their AW for %llu bursts that each wait for one",
                   round.suffix + 1, (unsigned long long)beats_ahead, (unsigned long long)writes);
  }
  require_hit(env);
  env.finish();
}
