#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>

#include "dispatch.h"
#include "env.h"
#include "sfec_regs.h"

namespace {

Range llr_range(Job& job) { return {job.key("llr_addr"), job.key("llr_addr") + job.key("g")}; }
Range harq_range(Job& job) {
  return {job.key("harq_addr"), job.key("harq_addr") + 64 * job.key("stride") * job.key("c")};
}

bool starts_with(const std::string& text, const char* prefix) { return text.rfind(prefix, 0) == 0; }

// Jobs named bad* get a HARQ write error and must fail, probe* and dep* must be HARQ_DEP.
void mark_jobs(Env& env) {
  for (auto& job : env.jobs) {
    if (starts_with(job->name, "bad")) {
      job->expect_status = SFEC_STATUS_AXI_ERROR;
      add_error(env, true, 1, harq_range(*job), job->id, int(job->key("err_skip")));
    }
    if (starts_with(job->name, "probe") || starts_with(job->name, "dep")) job->expect_status = SFEC_STATUS_HARQ_DEP;
  }
}

std::vector<Job*> jobs_between(Env& env, int first, int last) {
  std::vector<Job*> list;
  for (auto& job : env.jobs)
    if (job->id >= first && job->id < last) list.push_back(job.get());
  return list;
}

void check_sticky(Env& env, bool expected, const char* when) {
  bool flag = env.regs.read(SFEC_STATUS) & SFEC_STATUS_POISON;
  if (flag != env.harq.sticky())
    env.sim.fail("STATUS[4] is %d %s, the model's sticky flag is %d", flag, when, env.harq.sticky());
  if (flag != expected) env.sim.fail("STATUS[4] is %d %s, the test expects %d", flag, when, expected);
}

// POISON TABLE ORDER AND TRIMMING
// Each writer's HARQ write-back waits for its B responses until the failed job of its round
// has had its LLR error answered and a round-dependent delay has passed, so the failed job's
// poisoning is decided first. The delays span a release right behind the error to one long
// after the failed job's own release.
void test_ring_order(Env& env) {
  start_case(env);
  static constexpr uint64_t kDelays[] = {3000, 400, 40, 1500, 0};
  int rounds = 0;
  std::vector<uint64_t> error_seen(env.jobs.size(), 0);
  std::vector<uint64_t> first_ready(env.jobs.size(), 0);
  for (auto& job : env.jobs) {
    if (!starts_with(job->name, "writer")) continue;
    std::string round = job->name.substr(6);
    Job& bad = env.job("bad" + round);
    env.job("dep" + round).expect_status = SFEC_STATUS_HARQ_DEP;
    bad.expect_status = SFEC_STATUS_AXI_ERROR;
    add_error(env, false, 1, llr_range(bad), bad.id);

    BHold hold;
    hold.range = harq_range(*job);
    hold.id = 1;
    uint64_t delay = kDelays[rounds % 5];
    uint64_t* seen = &error_seen[bad.id];
    uint64_t* ready = &first_ready[bad.id];
    // The hold is asked only while one of its bursts is ready, so the first call marks one
    // held burst, and a release in a later cycle keeps it held for at least that cycle.
    hold.release = [&env, &bad, seen, ready, delay] {
      if (*ready == 0) *ready = env.sim.cycle;
      if (!bad.errors.llr_read) return false;
      if (*seen == 0) *seen = env.sim.cycle;
      return env.sim.cycle > *ready && env.sim.cycle >= *seen + delay;
    };
    env.axi.b_holds.push_back(hold);
    rounds++;
  }
  if (rounds == 0) env.sim.fail("the case has no writer job");

  env.run(env.sim.watchdog);
  require_hit(env);
  for (auto& hold : env.axi.b_holds) {
    Job* writer = nullptr;
    for (auto& job : env.jobs)
      if (starts_with(job->name, "writer") && harq_range(*job).lo == hold.range.lo) writer = job.get();
    Job& bad = env.job("bad" + writer->name.substr(6));
    if (hold.held == 0) env.sim.fail("no B response of job %s was held", writer->name.c_str());
    if (!hold.released) env.sim.fail("the hold on job %s was never released", writer->name.c_str());
    if (writer->done_cycle < hold.release_cycle || bad.done_cycle < hold.release_cycle)
      env.sim.fail("job %s or %s completed before the writer's B responses were let go", writer->name.c_str(),
                   bad.name.c_str());
    env.sim.note("B responses of job %s held for %llu ready cycles, let go %llu cycles after the hold saw the LLR "
                 "error of job %s",
                 writer->name.c_str(), (unsigned long long)hold.held,
                 (unsigned long long)(hold.release_cycle - error_seen[bad.id]), bad.name.c_str());
  }
  check_sticky(env, false, "at the end");
  env.finish();
}

void test_trim(Env& env) {
  start_case(env);
  mark_jobs(env);
  env.run(env.sim.watchdog);
  require_hit(env);
  check_sticky(env, false, "at the end");
  env.finish();
}

void test_split_sticky(Env& env) {
  start_case(env);
  mark_jobs(env);
  int split = env.job("split").id;
  int dep = env.job("dep").id;
  int clear = env.job("clear").id;

  env.run_jobs(jobs_between(env, 0, split), env.sim.watchdog);
  require_hit(env);
  if (env.harq.regions().size() != sfec::HarqState::kEntries)
    env.sim.fail("the model holds %zu poisoned entries where the test needs a full table", env.harq.regions().size());
  check_sticky(env, false, "with eight entries");

  env.run_jobs(jobs_between(env, split, dep), env.sim.watchdog);
  check_sticky(env, true, "after a split with the table full");

  env.run_jobs(jobs_between(env, dep, clear), env.sim.watchdog);
  env.regs.write(SFEC_HARQ_CTRL, 1);
  env.harq.clear();
  check_sticky(env, false, "after HARQ_CTRL[0]");

  env.run_jobs(jobs_between(env, clear, int(env.jobs.size())), env.sim.watchdog);
  check_sticky(env, false, "at the end");
  env.finish();
}

// The job named retx is rung right behind the clean TB that sets the sticky flag, so it may
// combine or fail. The job named dep follows a sync and must fail, and the job named clear is
// posted after HARQ_CTRL[0] and must combine.
void test_sticky_order(Env& env) {
  start_case(env);
  mark_jobs(env);
  Job& retx = env.job("retx");
  Job& clear = env.job("clear");

  env.run_jobs(jobs_between(env, 0, clear.id), env.sim.watchdog);
  require_hit(env);
  if (!retx.sticky_unordered)
    env.sim.fail("job retx was rung at cycle %llu, not before the completion record of the job that set the sticky "
                 "flag, or it overlaps that job's region; the test did not exercise the unordered check",
                 (unsigned long long)retx.rung_cycle);
  env.sim.note("job retx %s", retx.combined_unordered ? "combined" : "completed HARQ_DEP");
  check_sticky(env, true, "before HARQ_CTRL[0]");

  env.regs.write(SFEC_HARQ_CTRL, 1);
  env.harq.clear();
  check_sticky(env, false, "after HARQ_CTRL[0]");
  env.run_jobs(jobs_between(env, clear.id, int(env.jobs.size())), env.sim.watchdog);
  if (int(clear.record[0] >> 16 & 0xFF) == SFEC_STATUS_HARQ_DEP)
    env.sim.fail("job clear completed HARQ_DEP after HARQ_CTRL[0]");
  check_sticky(env, false, "at the end");
  env.finish();
}

// Each failing job's error rule is added just before it is posted, so that no earlier write
// to an overlapping region takes the error.
void test_table_random(Env& env) {
  start_case(env);
  std::vector<Job*> pending;
  for (auto& job : env.jobs) {
    if (!starts_with(job->name, "bad")) {
      pending.push_back(job.get());
      continue;
    }
    env.run_jobs(pending, env.sim.watchdog);
    pending.clear();
    job->expect_status = SFEC_STATUS_AXI_ERROR;
    add_error(env, true, 1, harq_range(*job), job->id);
    env.run_jobs({job.get()}, env.sim.watchdog);
  }
  env.run_jobs(pending, env.sim.watchdog);
  require_hit(env);
  check_sticky(env, env.harq.sticky(), "at the end");
  int dependent = 0;
  for (auto& job : env.jobs) dependent += int(job->record[0] >> 16 & 0xFF) == SFEC_STATUS_HARQ_DEP;
  env.sim.note("%d HARQ_DEP completions, %zu poisoned entries left, sticky flag %d", dependent,
               env.harq.regions().size(), env.harq.sticky());
  env.finish();
}

// TAG WRAP BEHIND A RELEASE
// Round r holds the B response of a clean write-back A until a chosen number of cycles after
// the descriptor read of J, a larger write-back over A's region, so that A releases close to
// the cycle in which J's first block is decided. J's upper bursts are then held while
// fourteen fillers make the job tags wrap and N, on A's region with A's tag, is decided.
// Every job must complete once J's bursts are let go.
void test_tag_wrap(Env& env) {
  start_case(env);
  env.axi.config = MemoryConfig{50, 50, 10, 10, 1.0, 1.0, 1.0, 1.0, 1.0, false, false};
  static constexpr uint64_t kFirstOffset = 110;
  static constexpr uint64_t kRoundCycles = 200000;

  int rounds = 0;
  for (;; rounds++) {
    std::string round = std::to_string(rounds);
    auto found = std::find_if(env.jobs.begin(), env.jobs.end(), [&](auto& job) { return job->name == "a" + round; });
    if (found == env.jobs.end()) break;
    Job& a = **found;
    Job& j = env.job("j" + round);
    Job& n = env.job("n" + round);
    std::vector<Job*> rest;
    for (auto& job : env.jobs)
      if (job->id > a.id && job->id <= n.id) rest.push_back(job.get());

    uint64_t j_fetch = 0, j_read = 0, n_read = 0;
    env.axi.on_read_issue = [&](int id, uint64_t address, int beats) {
      if (id == 0 && j_fetch == 0 && j.posted) {
        uint64_t slot = env.rings[0]->desc_slot(j.index);
        if (slot >= address && slot < address + 64ull * beats) j_fetch = env.sim.cycle;
      }
      if (id != 1) return;
      if (j_read == 0 && llr_range(j).overlaps(address, address + 64)) j_read = env.sim.cycle;
      if (n_read == 0 && llr_range(n).overlaps(address, address + 64)) n_read = env.sim.cycle;
    };
    uint64_t offset = kFirstOffset + rounds;
    BHold hold_a;
    hold_a.range = harq_range(a);
    hold_a.id = 1;
    hold_a.release = [&env, &j_fetch, offset] { return j_fetch != 0 && env.sim.cycle >= j_fetch + offset; };
    BHold hold_j;
    hold_j.range = {harq_range(a).hi, harq_range(j).hi};
    hold_j.id = 1;
    hold_j.release = [&env, &n_read] { return n_read != 0 && env.sim.cycle >= n_read + 2000; };
    size_t first_hold = env.axi.b_holds.size();
    env.axi.b_holds.push_back(hold_a);
    env.axi.b_holds.push_back(hold_j);

    env.post(a);
    env.rings[0]->doorbell();
    uint64_t limit = env.sim.cycle + kRoundCycles;
    while (env.axi.b_holds[first_hold].held == 0) {
      if (env.sim.cycle > limit) env.sim.fail("round %d: the write-back of job %s never reached B", rounds, a.name.c_str());
      env.sim.step();
    }
    env.run_jobs(rest, kRoundCycles);

    const BHold& held_j = env.axi.b_holds[first_hold + 1];
    if (held_j.held == 0 || !held_j.released)
      env.sim.fail("round %d: no B response of job %s was held and let go", rounds, j.name.c_str());
    env.sim.note("round %d: A's B let go %lld cycles after J's descriptor read, J's first LLR read %lld cycles after it",
                 rounds, (long long)(int64_t(env.axi.b_holds[first_hold].release_cycle) - int64_t(j_fetch)),
                 (long long)(int64_t(j_read) - int64_t(j_fetch)));
    env.axi.on_read_issue = nullptr;
  }
  if (rounds == 0) env.sim.fail("the case has no round");
  check_sticky(env, false, "at the end");
  env.finish();
}

// HARQ_CTRL[0] WITH JOBS IN FLIGHT
// Every job's record, payload and HARQ data is checked by Env against the table its combining
// check saw and the decisions taken after the clear. The test places the clear and requires
// the order it aims at, so that each round's outcome is fixed where the specification fixes it.
namespace clear_flight {

constexpr uint64_t kRoundCycles = 400000;
constexpr uint64_t kReleaseDelay = 300;

Range out_range(Job& job) { return {job.key("out_addr"), job.key("out_addr") + job.key("tbs") / 8}; }

int status(const Job& job) { return int(job.record[0] >> 16 & 0xFF); }

void fail_harq_write(Env& env, Job& job) {
  job.expect_status = SFEC_STATUS_AXI_ERROR;
  add_error(env, true, 1, harq_range(job), job.id);
}

void post(Env& env, std::initializer_list<const char*> names) {
  for (const char* name : names) env.post(env.job(name));
  env.rings[0]->doorbell();
}

void step_until(Env& env, const std::function<bool()>& ready, const char* what) {
  uint64_t limit = env.sim.cycle + kRoundCycles;
  while (!ready()) {
    if (env.sim.cycle > limit) env.sim.fail("%s did not happen within %llu cycles", what, (unsigned long long)kRoundCycles);
    env.sim.step();
  }
}

void wait_done(Env& env, std::initializer_list<const char*> names) {
  uint64_t limit = env.sim.cycle + kRoundCycles;
  auto pending = [&] {
    for (const char* name : names)
      if (!env.job(name).done) return true;
    return false;
  };
  while (pending()) {
    if (env.sim.cycle > limit) env.sim.fail("round jobs did not complete within %llu cycles", (unsigned long long)kRoundCycles);
    env.service_all();
  }
}

void run(Env& env, std::initializer_list<const char*> names) {
  std::vector<Job*> list;
  for (const char* name : names) list.push_back(&env.job(name));
  env.run_jobs(list, kRoundCycles);
}

size_t hold(Env& env, Range range, int id, const uint64_t& release_at) {
  BHold entry;
  entry.range = range;
  entry.id = id;
  entry.release = [&env, &release_at] { return env.sim.cycle >= release_at; };
  env.axi.b_holds.push_back(entry);
  return env.axi.b_holds.size() - 1;
}

void require_held(Env& env, size_t index, const char* what) {
  const BHold& entry = env.axi.b_holds[index];
  if (entry.held == 0 || !entry.released || entry.release_cycle <= env.clear_end())
    env.sim.fail("the B responses of %s were not held across the clear", what);
}

void require_order(Env& env, const Job& job, Job::ClearOrder check, Job::ClearOrder decision) {
  static const char* kNames[] = {"none", "before the clear", "after the clear", "not ordered"};
  if (check != Job::ClearNone && job.check_order != check)
    env.sim.fail("job %s: combining check %s, the test aims at %s", job.name.c_str(), kNames[job.check_order],
                 kNames[check]);
  if (decision != Job::ClearNone && job.decision_order != decision)
    env.sim.fail("job %s: poison decision %s, the test aims at %s", job.name.c_str(), kNames[job.decision_order],
                 kNames[decision]);
}

void require_status(Env& env, const char* name, bool dependent) {
  Job& job = env.job(name);
  if ((status(job) == SFEC_STATUS_HARQ_DEP) != dependent)
    env.sim.fail("job %s completed with status %d, the specification requires %s", name, status(job),
                 dependent ? "HARQ_DEP" : "a combined decode");
}

}  // namespace clear_flight

void test_clear_flight(Env& env) {
  using namespace clear_flight;
  start_case(env);
  env.regs.bready_high = true;
  uint64_t never = ~0ull;
  uint64_t release1 = never, release2 = never, release3 = never;

  // Round 1: a failing write-back on P1 holds its B response across the clear, so its
  // poisoning comes after it. j1 and l1 are posted after the clear.
  run(env, {"p1", "q1", "s1"});
  fail_harq_write(env, env.job("badp1"));
  fail_harq_write(env, env.job("badq1"));
  run(env, {"badp1", "badq1"});
  Job& w1 = env.job("w1");
  fail_harq_write(env, w1);
  size_t hold1 = hold(env, harq_range(w1), 1, release1);
  post(env, {"w1", "k1"});
  step_until(env, [&] { return env.axi.b_holds[hold1].held > 0; }, "the write-back of job w1");
  env.clear_poison_table();
  release1 = env.clear_end() + kReleaseDelay;
  run(env, {"j1", "l1"});
  wait_done(env, {"w1", "k1"});
  require_held(env, hold1, "job w1's write-back");
  require_order(env, w1, Job::ClearNone, Job::ClearAfter);
  require_status(env, "j1", true);
  require_status(env, "l1", false);
  require_status(env, "k1", false);

  // Round 2: the clear comes once k2 has read all its LLRs and v2's write-back is held, so
  // k2 and v2 decode. v2 is a clean write-back over the start of P2 with its responses held
  // until after the clear, so j2, fetched before the clear, is checked after it and must
  // combine. w2, a failing write-back on Q2, is held too.
  run(env, {"p2", "q2", "s2"});
  fail_harq_write(env, env.job("badp2"));
  run(env, {"badp2"});
  Job& v2 = env.job("v2");
  Job& j2 = env.job("j2");
  Job& k2 = env.job("k2");
  Job& w2 = env.job("w2");
  fail_harq_write(env, w2);
  size_t hold_v2 = hold(env, harq_range(v2), 1, release2);
  hold(env, harq_range(w2), 1, release2);
  uint64_t k2_llr_end = k2.key("llr_addr") + k2.key("g"), k2_last_read = 0, k2_payload = 0;
  env.axi.on_read_issue = [&](int id, uint64_t address, int beats) {
    if (id == 1 && address < k2_llr_end && address + 64ull * beats >= k2_llr_end) k2_last_read = env.sim.cycle;
  };
  auto done_before = env.axi.on_write_done;
  env.axi.on_write_done = [&, done_before](const WriteBurst& burst) {
    if (burst.id == 2 && out_range(k2).overlaps(burst.address, burst.address + 64ull * burst.beats) && !k2_payload)
      k2_payload = env.sim.cycle;
    done_before(burst);
  };
  post(env, {"k2", "v2", "j2", "w2"});
  step_until(env, [&] { return k2_last_read && env.sim.cycle >= k2_last_read + 200 && env.axi.b_holds[hold_v2].held > 0; },
             "the last LLR read of job k2 and the write-back of job v2");
  if (k2.done) env.sim.fail("job k2 completed before the clear; the round does not clear during decode");
  env.sim.note("clear %llu cycles after the last LLR read of job k2, %s", (unsigned long long)(env.sim.cycle - k2_last_read),
               k2_payload ? "after its first payload response" : "before any payload response of it");
  env.clear_poison_table();
  release2 = env.clear_end() + kReleaseDelay;
  wait_done(env, {"k2", "v2", "j2", "w2"});
  env.axi.on_read_issue = nullptr;
  env.axi.on_write_done = done_before;
  require_held(env, hold_v2, "job v2's write-back");
  run(env, {"j2b", "j2c"});
  require_order(env, v2, Job::ClearNone, Job::ClearAfter);
  require_order(env, j2, Job::ClearAfter, Job::ClearNone);
  require_order(env, w2, Job::ClearNone, Job::ClearAfter);
  require_status(env, "k2", false);
  require_status(env, "j2", false);
  require_status(env, "j2b", true);
  require_status(env, "j2c", false);

  // Round 3: x3 fails on Q3 and its HARQ write is answered before the clear, while the job
  // itself is still in flight. Its payload responses wait until after the clear, in case it
  // would otherwise complete first. w3 fails on P3 with its HARQ response held across the
  // clear, and k3 behind it must see that poisoning. m3 on Q3 may take either table.
  run(env, {"p3", "q3"});
  fail_harq_write(env, env.job("badp3"));
  fail_harq_write(env, env.job("badq3"));
  run(env, {"badp3", "badq3"});
  Job& x3 = env.job("x3");
  Job& w3 = env.job("w3");
  fail_harq_write(env, x3);
  hold(env, out_range(x3), 2, release3);
  uint64_t x3_ack = 0;
  env.axi.on_write_done = [&, done_before](const WriteBurst& burst) {
    if (burst.id == 1 && harq_range(x3).overlaps(burst.address, burst.address + 64ull * burst.beats)) x3_ack = env.sim.cycle;
    done_before(burst);
  };
  post(env, {"x3", "m3"});
  step_until(env, [&] { return x3_ack && env.sim.cycle >= x3_ack + 300; }, "the HARQ write response of job x3");
  fail_harq_write(env, w3);
  size_t hold3 = hold(env, harq_range(w3), 1, release3);
  post(env, {"w3", "k3"});
  step_until(env, [&] { return env.axi.b_holds[hold3].held > 0; }, "the write-back of job w3");
  if (x3.done) env.sim.fail("job x3 completed before the clear; its payload response was not held");
  env.regs.no_gaps_once = true;
  env.clear_poison_table();
  release3 = env.clear_end() + kReleaseDelay;
  wait_done(env, {"x3", "m3", "w3", "k3"});
  require_held(env, hold3, "job w3's write-back");
  env.axi.on_write_done = done_before;
  run(env, {"n3", "o3"});
  require_order(env, x3, Job::ClearNone, Job::ClearBefore);
  require_order(env, w3, Job::ClearNone, Job::ClearAfter);
  require_order(env, env.job("k3"), Job::ClearAfter, Job::ClearNone);
  require_status(env, "k3", true);
  require_status(env, "n3", false);
  require_status(env, "o3", true);
  env.sim.note("job m3 %s", status(env.job("m3")) == SFEC_STATUS_HARQ_DEP ? "completed HARQ_DEP" : "combined");

  // Round 4: x4 fails on Q4 with its payload response held, and the clear is accepted in
  // the first cycle after the latest one in which the specification lets its poisoning take
  // effect. The clear must remove that poisoning, so n4 combines. The write is presented as
  // many cycles ahead as the register port took to accept the clear of round 3, and its
  // response is taken as soon as it is offered, so that the clear's window ends early.
  uint64_t latency = env.clear_begin() - env.clear_presented();
  run(env, {"q4"});
  Job& x4 = env.job("x4");
  fail_harq_write(env, x4);
  uint64_t release4 = never;
  hold(env, out_range(x4), 2, release4);
  post(env, {"x4"});
  uint64_t x4_beats = x4.plan.c * ((x4.plan.new_span * 6ull + 511) / 512), x4_acked = 0, x4_ack = 0;
  env.axi.on_write_done = [&, done_before](const WriteBurst& burst) {
    if (burst.id == 1 && harq_range(x4).overlaps(burst.address, burst.address + 64ull * burst.beats)) {
      x4_acked += burst.beats;
      x4_ack = env.sim.cycle;
    }
    done_before(burst);
  };
  step_until(env, [&] { return x4_acked >= x4_beats; }, "the last HARQ write response of job x4");
  uint64_t bound = 0;
  step_until(env, [&] {
    bound = env.decision_bound(x4, x4_ack);
    return bound && env.sim.cycle + latency > bound;
  }, "the end of job x4's decision window");
  if (env.sim.cycle + latency != bound + 1)
    env.sim.fail("the register port takes %llu cycles to accept a write, too long to place the clear in cycle %llu",
                 (unsigned long long)latency, (unsigned long long)(bound + 1));
  if (x4.done) env.sim.fail("job x4 completed before the clear; its payload response was not held");
  env.regs.no_gaps_once = true;
  env.clear_poison_table();
  env.sim.note("job x4: last HARQ write response in cycle %llu, decision by cycle %llu, clear accepted in cycle %llu "
               "and answered in cycle %llu",
               (unsigned long long)x4_ack, (unsigned long long)bound, (unsigned long long)env.clear_begin(),
               (unsigned long long)env.clear_end());
  if (env.clear_begin() != bound + 1)
    env.sim.fail("HARQ_CTRL[0] was accepted in cycle %llu, not in cycle %llu right after job x4's decision bound",
                 (unsigned long long)env.clear_begin(), (unsigned long long)(bound + 1));
  release4 = env.clear_end() + kReleaseDelay;
  wait_done(env, {"x4"});
  env.axi.on_write_done = done_before;
  run(env, {"n4"});
  require_order(env, x4, Job::ClearNone, Job::ClearBefore);
  require_status(env, "n4", false);

  // Round 5: x5 fails on Q5 like x4, and the clear's response is taken in the first cycle in
  // which x5's poisoning may take effect. The poisoning comes after the clear or in its cycle,
  // so it stays and n5 is HARQ_DEP. The write is presented as early before that cycle as the
  // clear of round 4 took from presentation to response.
  uint64_t turnaround = env.clear_end() - env.clear_presented();
  run(env, {"q5"});
  Job& x5 = env.job("x5");
  fail_harq_write(env, x5);
  uint64_t release5 = never;
  hold(env, out_range(x5), 2, release5);
  post(env, {"x5"});
  uint64_t x5_beats = x5.plan.c * ((x5.plan.new_span * 6ull + 511) / 512), x5_acked = 0, x5_ack = 0;
  env.axi.on_write_done = [&, done_before](const WriteBurst& burst) {
    if (burst.id == 1 && harq_range(x5).overlaps(burst.address, burst.address + 64ull * burst.beats)) {
      x5_acked += burst.beats;
      x5_ack = env.sim.cycle;
    }
    done_before(burst);
  };
  step_until(env, [&] { return x5_acked >= x5_beats; }, "the last HARQ write response of job x5");
  uint64_t first = env.decision_start(x5, x5_ack);
  if (env.sim.cycle + turnaround > first)
    env.sim.fail("the register port takes %llu cycles to answer a write, too long to answer the clear in cycle %llu",
                 (unsigned long long)turnaround, (unsigned long long)first);
  step_until(env, [&] { return env.sim.cycle + turnaround == first; }, "the cycle to present the clear");
  if (x5.done) env.sim.fail("job x5 completed before the clear; its payload response was not held");
  env.regs.no_gaps_once = true;
  env.clear_poison_table();
  env.sim.note("job x5: last HARQ write response in cycle %llu, decision from cycle %llu, clear accepted in cycle "
               "%llu and answered in cycle %llu",
               (unsigned long long)x5_ack, (unsigned long long)first, (unsigned long long)env.clear_begin(),
               (unsigned long long)env.clear_end());
  if (env.clear_end() != first)
    env.sim.fail("HARQ_CTRL[0] was answered in cycle %llu, not in cycle %llu in which job x5's poisoning may first "
                 "take effect", (unsigned long long)env.clear_end(), (unsigned long long)first);
  release5 = env.clear_end() + kReleaseDelay;
  wait_done(env, {"x5"});
  env.axi.on_write_done = done_before;
  run(env, {"n5"});
  require_order(env, x5, Job::ClearNone, Job::ClearAfter);
  require_status(env, "n5", true);

  require_hit(env);
  check_sticky(env, false, "at the end");
  env.finish();
}

// PAYLOAD ERROR WHILE THE JOB'S HARQ WRITES AWAIT B
// In each round the held job's payload responses wait until every HARQ burst of its write-back
// is on the bus, and its HARQ responses wait until the payload error has been answered and the
// round's delay has passed. Every block passed the HARQ stage before any error was known, so
// none skips, and the decision, taken after the error, must neither poison the region nor stop
// a first transmission from clearing the entry it covers. The multi-block case puts the error
// on block 0's first payload burst, the one that makes later blocks skip when it comes early.
void payload_error_held(Env& env, uint32_t min_blocks) {
  start_case(env);
  static constexpr uint64_t kDelays[] = {200, 0};
  static constexpr uint8_t kResponses[] = {2, 3};  // SLVERR, DECERR
  static constexpr uint64_t kPayloadHoldLimit = 20000;
  struct Round {
    Job* job = nullptr;
    uint64_t delay = 0;
    uint64_t issued_beats = 0;
    std::vector<uint64_t> block_beats;
    uint64_t payload_held_since = 0;
    uint64_t error_cycle = 0;
    std::vector<uint64_t> blocks_at_error;
    bool outstanding_at_error = false;
    size_t harq_hold = 0;
  };
  std::array<Round, 2> rounds;
  auto out_range = [](Job& job) -> Range { return {job.key("out_addr"), job.key("out_addr") + job.key("tbs") / 8}; };
  auto block_write_beats = [](const Job& job) { return (job.plan.new_span * 6ull + 511) / 512; };
  auto write_back_beats = [block_write_beats](const Job& job) { return job.plan.c * block_write_beats(job); };
  auto status = [](const Job& job) { return int(job.record[0] >> 16 & 0xFF); };

  Job& poison = env.job("poison1");
  poison.expect_status = SFEC_STATUS_AXI_ERROR;
  add_error(env, true, 1, harq_range(poison), poison.id);
  env.job("dep1").expect_status = SFEC_STATUS_HARQ_DEP;

  for (size_t r = 0; r < rounds.size(); r++) {
    Round& round = rounds[r];
    round.job = &env.job("held" + std::to_string(r));
    round.delay = kDelays[r];
    round.job->expect_status = SFEC_STATUS_AXI_ERROR;
    round.block_beats.assign(round.job->key("c"), 0);
    Range errored = out_range(*round.job);
    if (min_blocks > 1) errored.hi = errored.lo + 1;
    add_error(env, true, 2, errored, round.job->id, 0, kResponses[r]);
  }

  // The holds of a round are placed once the earlier writers of its region have completed
  auto arm = [&env, out_range, write_back_beats](Round& round) {
    BHold payload;
    payload.range = out_range(*round.job);
    payload.id = 2;
    payload.release = [&env, &round, write_back_beats] {
      if (round.payload_held_since == 0) round.payload_held_since = env.sim.cycle;
      return round.issued_beats >= write_back_beats(*round.job) ||
             env.sim.cycle >= round.payload_held_since + kPayloadHoldLimit;
    };
    env.axi.b_holds.push_back(payload);

    BHold harq;
    harq.range = harq_range(*round.job);
    harq.id = 1;
    harq.release = [&env, &round] {
      return round.job->error_response != 0 && env.sim.cycle >= round.job->error_response + round.delay;
    };
    round.harq_hold = env.axi.b_holds.size();
    env.axi.b_holds.push_back(harq);
  };

  auto issue = env.axi.on_write_issue;
  env.axi.on_write_issue = [&rounds, issue](int id, uint64_t address, int beats, uint64_t issue_cycle) {
    for (Round& round : rounds) {
      Job& job = *round.job;
      if (id != 1 || !job.posted || job.done || !harq_range(job).overlaps(address, address + 64ull * beats)) continue;
      round.issued_beats += beats;
      uint64_t stride = 64 * job.key("stride");
      for (int beat = 0; beat < beats; beat++) {
        uint64_t block = (address + 64ull * beat - job.key("harq_addr")) / stride;
        if (block < round.block_beats.size()) round.block_beats[block]++;
      }
    }
    issue(id, address, beats, issue_cycle);
  };
  auto done = env.axi.on_write_done;
  env.axi.on_write_done = [&env, &rounds, done, out_range](const WriteBurst& burst) {
    done(burst);
    for (Round& round : rounds) {
      if (burst.id != 2 || !burst.resp || round.error_cycle) continue;
      if (!out_range(*round.job).overlaps(burst.address, burst.address + 64ull * burst.beats)) continue;
      round.error_cycle = env.sim.cycle;
      round.blocks_at_error = round.block_beats;
      round.outstanding_at_error = env.monitor.harq_write_outstanding(harq_range(*round.job));
    }
  };

  int first = rounds[0].job->id, second = rounds[1].job->id;
  env.run_jobs(jobs_between(env, 0, first), env.sim.watchdog);
  arm(rounds[0]);
  env.run_jobs(jobs_between(env, first, second), env.sim.watchdog);
  arm(rounds[1]);
  env.run_jobs(jobs_between(env, second, int(env.jobs.size())), env.sim.watchdog);
  require_hit(env);

  for (Round& round : rounds) {
    Job& job = *round.job;
    const char* name = job.name.c_str();
    const BHold& held = env.axi.b_holds[round.harq_hold];
    if (job.plan.c < min_blocks)
      env.sim.fail("job %s has %u code blocks, the case needs at least %u", name, job.plan.c, min_blocks);
    uint64_t beats = block_write_beats(job);
    for (size_t b = 0; b < round.blocks_at_error.size(); b++)
      if (round.blocks_at_error[b] < beats)
        env.sim.fail("block %zu of job %s had issued %llu of its %llu HARQ beats when the payload error was "
                     "answered; the case does not test an error behind a whole write-back",
                     b, name, (unsigned long long)round.blocks_at_error[b], (unsigned long long)beats);
    if (!round.outstanding_at_error || held.held == 0)
      env.sim.fail("no HARQ write of job %s was awaiting B when its payload error was answered", name);
    if (!held.released || held.release_cycle < round.error_cycle + round.delay)
      env.sim.fail("the HARQ responses of job %s were let go in cycle %llu, before the payload error of cycle %llu "
                   "and %llu cycles more",
                   name, (unsigned long long)held.release_cycle, (unsigned long long)round.error_cycle,
                   (unsigned long long)round.delay);
    if (job.errors.writeback_incomplete)
      env.sim.fail("job %s left part of its write-back unwritten or unacknowledged, although every block passed "
                   "the HARQ stage before the payload error", name);
    if (job.record_cycle <= job.last_harq_ack)
      env.sim.fail("job %s issued its completion record in cycle %llu, before the B response of its last HARQ write "
                   "in cycle %llu", name, (unsigned long long)job.record_cycle, (unsigned long long)job.last_harq_ack);
    env.sim.note("job %s: %u blocks, %llu HARQ beats on the bus, payload error answered in cycle %llu, HARQ "
                 "responses held %llu ready cycles and let go in cycle %llu, completion record in cycle %llu",
                 name, job.plan.c, (unsigned long long)round.issued_beats, (unsigned long long)round.error_cycle,
                 (unsigned long long)held.held, (unsigned long long)held.release_cycle,
                 (unsigned long long)job.record_cycle);
  }

  // Both held jobs leave their regions combinable, and the other process is untouched
  for (const char* name : {"next0", "next1", "side1", "side2"})
    if (status(env.job(name)) == SFEC_STATUS_HARQ_DEP)
      env.sim.fail("job %s completed HARQ_DEP, but no poisoning error came ahead of the decision on its region", name);
  for (auto& region : env.harq.regions())
    env.sim.fail("the model still holds a poisoned entry 0x%010llx..0x%010llx at the end",
                 (unsigned long long)region.begin, (unsigned long long)region.end);
  check_sticky(env, false, "at the end");
  env.finish();
}

void test_payload_error_held(Env& env) { payload_error_held(env, 1); }
void test_payload_error_multi(Env& env) { payload_error_held(env, 2); }

// THROUGHPUT OF RETRANSMISSIONS
// The first transmissions fill the soft buffers and are not timed. The counters are cleared
// before the retransmissions are posted. Packed runs also report the blocks a group from the
// group probe, and a run with a throughput target fails below it.
void retx_throughput(Env& env, bool packed, double target_gbps) {
  start_case(env, 5);
  env.set_memory_throughput();
  env.doorbell_batch = 32;
  std::vector<Job*> fill, timed;
  for (auto& job : env.jobs) (job->key("combine") ? timed : fill).push_back(job.get());
  if (fill.empty() || timed.empty()) env.sim.fail("the case needs first transmissions and combining jobs");
  env.run_jobs(fill, env.sim.watchdog);

  uint64_t blocks = 0;
  double info_bits = 0;
  for (Job* job : timed) {
    uint64_t count = job->key("c");
    uint64_t b = job->key("tbs") + (job->key("tbs") > 3824 ? 24 : 16);
    // Information bits of a block: K' less its CB CRC, or the TB size when C = 1
    info_bits += count > 1 ? double(b) : double(job->key("tbs"));
    blocks += count;
  }
  uint32_t decoded_before = env.regs.read(SFEC_BLOCKS_DECODED);

  // Window in which an engine can hold a block of the timed jobs
  uint64_t first_llr = 0, last_payload = 0;
  env.axi.on_read_issue = [&](int id, uint64_t, int) {
    if (id == 1 && first_llr == 0) first_llr = env.sim.cycle;
  };
  auto done_before = env.axi.on_write_done;
  env.axi.on_write_done = [&](const WriteBurst& burst) {
    if (burst.id == 2) last_payload = env.sim.cycle;
    done_before(burst);
  };

  env.regs.write(SFEC_PERF_CTRL, 1);
  uint64_t clear_cycle = env.sim.cycle;
  env.run_jobs(timed, env.sim.watchdog);
  uint32_t cycles = env.regs.read(SFEC_CYCLE_COUNT);
  uint32_t busy0 = env.regs.read(SFEC_ENGINE0_BUSY);
  uint32_t busy1 = env.regs.read(SFEC_ENGINE1_BUSY);
  uint32_t decoded = env.regs.read(SFEC_BLOCKS_DECODED);
  env.axi.on_read_issue = nullptr;
  env.axi.on_write_done = done_before;

  double gbps = info_bits * 333e6 / cycles / 1e9;
  double pct0 = 100.0 * busy0 / cycles, pct1 = 100.0 * busy1 / cycles;
  const char* name = env.sim.test_name.c_str();
  printf("%s %llu blocks after %u fill blocks, %u cycles, %.0f cycles per block\n", name, (unsigned long long)blocks,
         decoded_before, cycles, double(cycles) / blocks);
  if (target_gbps > 0)
    printf("%s decoded %.3f Gb/s at 333 MHz (target >= %.2f)\n", name, gbps, target_gbps);
  else
    printf("%s decoded %.3f Gb/s at 333 MHz\n", name, gbps);
  printf("%s engine 0 busy %.1f%%, engine 1 busy %.1f%% (target >= 85%% each)\n", name,
         pct0, pct1);
  if (decoded != blocks) env.sim.fail("BLOCKS_DECODED is %u after %llu blocks", decoded, (unsigned long long)blocks);
  if (packed) report_groups(env, clear_cycle, blocks);

  // An engine holds a block only after the block's first LLR read was issued and before the
  // last payload write was answered.
  if (first_llr == 0 || last_payload < first_llr) env.sim.fail("no LLR read or payload write in the timed run");
  uint64_t window = last_payload - std::max(first_llr, clear_cycle);
  printf("%s busy bound %llu cycles from the first LLR read to the last payload write\n", name,
         (unsigned long long)window);
  if (busy0 > window || busy1 > window)
    env.sim.fail("an engine counts %u busy cycles, more than the %llu cycles in which it can hold a block",
                 std::max(busy0, busy1), (unsigned long long)window);
  env.finish();
  if (!(pct0 >= 85.0 && pct1 >= 85.0)) {
    printf("FAIL %s: engine busy below 85%%\n", name);
    fflush(stdout);
    std::_Exit(1);
  }
  if (target_gbps > 0 && !(gbps >= target_gbps)) {
    printf("FAIL %s: decoded %.3f Gb/s, below the target of %.2f Gb/s\n", name, gbps, target_gbps);
    fflush(stdout);
    std::_Exit(1);
  }
}

void test_retx_throughput(Env& env) { retx_throughput(env, false, 0.0); }

// Release 1.0 decoded the Z = 96 run at 5.64 Gb/s
void test_z96_throughput(Env& env) { retx_throughput(env, true, 5.64); }
void test_z192_throughput(Env& env) { retx_throughput(env, true, 0.0); }

const std::vector<TestEntry> kHarqTests = {
    {"harq-ring-order", test_ring_order, 1000000},
    {"harq-trim", test_trim, 1000000},
    {"harq-trim-edges", test_trim, 1000000},
    {"harq-split-sticky", test_split_sticky, 1000000},
    {"harq-table-random", test_table_random, 1500000},
    {"harq-tag-wrap", test_tag_wrap, 8000000},
    {"harq-sticky-order", test_sticky_order, 1000000},
    {"harq-clear-flight", test_clear_flight, 2000000},
    {"harq-payload-error-held", test_payload_error_held, 400000},
    {"harq-payload-error-multi", test_payload_error_multi, 400000},
    {"throughput-retx1", test_retx_throughput, 1500000},
    {"throughput-z96", test_z96_throughput, 1500000},
    {"throughput-z192", test_z192_throughput, 1500000},
    {"throughput-combine", test_retx_throughput, 1500000},
};

}  // namespace

bool run_harq_test(Env& env, const std::string& name) { return run_entry(env, kHarqTests, name); }
