#include <algorithm>
#include <cstdio>
#include <map>
#include <string>

#include "dispatch.h"
#include "sfec_regs.h"

namespace {

const char* close_name(GroupReason reason) {
  switch (reason) {
    case GroupReason::full:
      return "full";
    case GroupReason::incompatible:
      return "incompatible";
    case GroupReason::hold:
      return "hold";
  }
  return "unknown";
}

}  // namespace

// BLOCKS A GROUP
double report_groups(Env& env, uint64_t since, uint64_t blocks) {
  const char* name = env.sim.test_name.c_str();
  size_t groups = 0;
  uint64_t segments = 0;
  std::map<GroupReason, size_t> reasons;
  for (const GroupClose& close : group_closes) {
    if (close.cycle < since) continue;
    groups++;
    segments += uint64_t(close.segments);
    reasons[close.reason]++;
  }
  if (groups == 0) env.sim.fail("the group probe reported no group close; the build lacks dv/tb/sfec_probe_group.sv");
  double per_group = double(segments) / double(groups);
  printf("%s %zu groups, %.2f blocks a group (%zu full, %zu closed by an incompatible block, %zu by the hold)\n", name,
         groups, per_group, reasons[GroupReason::full], reasons[GroupReason::incompatible], reasons[GroupReason::hold]);
  if (segments != blocks)
    env.sim.fail("the groups closed in the timed run hold %llu segments for %llu blocks", (unsigned long long)segments,
                 (unsigned long long)blocks);
  return per_group;
}

namespace {

// LLR ARRIVAL
// Cycle in which the last beat of each job's LLR buffer was taken on the memory port. Read
// bursts of one ID return in order, so R beats of ID 1 are matched to the oldest open burst.
class LlrArrival : public Agent {
 public:
  explicit LlrArrival(Sim& sim) : sim_(sim) {}

  void watch(const Job& job) {
    Watch entry;
    entry.range = {job.key("llr_addr"), job.key("llr_addr") + job.key("g")};
    for (uint64_t beat = entry.range.lo & ~63ull; beat < entry.range.hi; beat += 64) entry.missing.insert(beat);
    jobs_[job.id] = entry;
  }

  // 0 until every beat of the job's buffer is in
  uint64_t data_in(const Job& job) const {
    auto it = jobs_.find(job.id);
    return it == jobs_.end() || !it->second.missing.empty() ? 0 : it->second.last;
  }

  void drive() override {}

  void sample() override {
    auto* top = sim_.top.get();
    if (sim_.in_reset) return;
    if (top->m_axi_arvalid && top->m_axi_arready && top->m_axi_arid == 1)
      bursts_.push_back({uint64_t(top->m_axi_araddr), int(top->m_axi_arlen) + 1, 0});
    if (top->m_axi_rvalid && top->m_axi_rready && top->m_axi_rid == 1) {
      if (bursts_.empty()) sim_.fail("R beat of ID 1 without an open read burst");
      Burst& burst = bursts_.front();
      uint64_t beat = burst.address + 64ull * burst.sent;
      for (auto& [id, entry] : jobs_)
        if (entry.missing.erase(beat)) entry.last = sim_.cycle;
      if (++burst.sent == burst.beats) bursts_.pop_front();
    }
  }

  void reset() override { bursts_.clear(); }

 private:
  struct Burst {
    uint64_t address;
    int beats;
    int sent;
  };
  struct Watch {
    Range range;
    std::set<uint64_t> missing;
    uint64_t last = 0;
  };
  Sim& sim_;
  std::deque<Burst> bursts_;
  std::map<int, Watch> jobs_;
};

// HOLD BEFORE AN IDLE CLOSE
// The interface specification (Global registers) closes a group that is not full on an idle
// engine after a hold of 16 cycles. If the last llr beat of its last block is taken in cycle
// t, the group closes in the first cycle from t + 17 on in which the engine is idle and no
// block starts. Without the hold it would close from t + 1 on.
constexpr uint32_t kHoldCycles = 16;
constexpr uint32_t kHoldWait = kHoldCycles + 1;

constexpr uint64_t kIdleCycles = 2000;  // after every earlier job completed, for wait=idle
constexpr uint64_t kWaitLimit = 200000;

struct Group {
  std::string name;
  std::vector<Job*> jobs;
  GroupReason reason = GroupReason::full;
};

GroupReason reason_of(Env& env, const Job& job) {
  auto it = job.keys.find("close");
  if (it == job.keys.end()) env.sim.fail("job %s has no close field", job.name.c_str());
  for (GroupReason reason : {GroupReason::full, GroupReason::incompatible, GroupReason::hold})
    if (it->second == close_name(reason)) return reason;
  env.sim.fail("job %s: unknown close field %s", job.name.c_str(), it->second.c_str());
}

}  // namespace

// The case gives each job a group and the way that group must close. A job with wait=N is
// rung N cycles after every LLR beat of the jobs before it is in, one with wait=idle after
// they have all completed and kIdleCycles more, and any other job with the job before it.
// Only the groups the case names may close, in the order it names them, with as many
// segments as the case puts in them.
void test_dispatch_hold(Env& env) {
  start_case(env, 5);
  Sim& sim = env.sim;
  const char* name = sim.test_name.c_str();
  env.axi.config = MemoryConfig{100, 100, 20, 20, 1.0, 1.0, 1.0, 1.0, 1.0, false, false};
  LlrArrival arrival(sim);
  sim.add(&arrival);

  // Groups of the case
  std::vector<Group> groups;
  std::vector<Job*> list = all_jobs(env);
  if (list.empty()) sim.fail("the case has no job");
  for (Job* job : list) {
    auto it = job->keys.find("group");
    if (it == job->keys.end()) sim.fail("job %s has no group field", job->name.c_str());
    auto found = std::find_if(groups.begin(), groups.end(), [&](const Group& g) { return g.name == it->second; });
    if (found == groups.end()) {
      groups.push_back({it->second, {}, reason_of(env, *job)});
      found = groups.end() - 1;
    } else if (found->jobs.back() != list[job->id - 1]) {
      sim.fail("job %s joins group %s after a job of another group", job->name.c_str(), it->second.c_str());
    }
    if (reason_of(env, *job) != found->reason) sim.fail("the jobs of group %s name different closes", it->second.c_str());
    found->jobs.push_back(job);
    arrival.watch(*job);
  }

  // The case's groups follow the packing rule of the interface specification (Global
  // registers), and each scenario is in it
  auto plan = [&](const Job& job) { return sfec::plan_decode(desc_bytes(job.desc).data(), env.sizes); };
  auto capacity = [&](const sfec::JobPlan& p) {
    return 4 * p.z <= env.sizes.lanes ? 4 : 2 * p.z <= env.sizes.lanes ? 2 : 1;
  };
  auto compatible = [&](const Job& a, const Job& b) {
    sfec::JobPlan x = plan(a), y = plan(b);
    return x.bg == y.bg && x.z == y.z && x.desc.max_iter == y.desc.max_iter;
  };
  bool filled = false, short_hold = false, incompatible = false;
  for (size_t g = 0; g < groups.size(); g++) {
    const Group& group = groups[g];
    sfec::JobPlan first = plan(*group.jobs[0]);
    int most = capacity(first);
    int size = int(group.jobs.size());
    for (Job* job : group.jobs)
      if (plan(*job).c != 1 || !compatible(*job, *group.jobs[0]))
        sim.fail("job %s of group %s is not a single block with the graph, Z and iteration limit of the group",
                 job->name.c_str(), group.name.c_str());
    if (size > most) sim.fail("group %s has %d blocks, more than %d at Z = %u", group.name.c_str(), size, most, first.z);
    if (group.reason == GroupReason::full && size != most)
      sim.fail("group %s closes full with %d of %d blocks", group.name.c_str(), size, most);
    if (group.reason == GroupReason::incompatible &&
        (g + 1 == groups.size() || compatible(*groups[g + 1].jobs[0], *group.jobs[0]) ||
         groups[g + 1].jobs[0]->keys.count("wait")))
      sim.fail("group %s is not followed at once by a block of other parameters", group.name.c_str());
    filled = filled || (group.reason == GroupReason::full && most > 1);
    short_hold = short_hold || (group.reason == GroupReason::hold && size < most);
    incompatible = incompatible || group.reason == GroupReason::incompatible;
  }
  if (!filled || !short_hold || !incompatible)
    sim.fail("the case lacks a full packed group, a group closed by the hold with fewer blocks than it can take or a "
             "group closed by an incompatible block");

  // Doorbells at the times the case gives
  auto wait_until = [&](const std::function<bool()>& ready, bool service, const char* what) {
    uint64_t limit = sim.cycle + kWaitLimit;
    while (!ready()) {
      if (sim.cycle > limit) sim.fail("%s did not happen within %llu cycles", what, (unsigned long long)kWaitLimit);
      if (service)
        env.service_all();
      else
        sim.step();
    }
  };
  size_t next = 0;
  while (next < list.size()) {
    Job& first = *list[next];
    std::vector<Job*> earlier(list.begin(), list.begin() + next);
    std::string wait = first.keys.count("wait") ? first.keys.at("wait") : "";
    if (wait == "idle") {
      wait_until([&] { return std::all_of(earlier.begin(), earlier.end(), [](Job* job) { return job->done; }); }, true,
                 "the completion of the jobs before an idle wait");
      sim.run(kIdleCycles);
    } else if (!wait.empty()) {
      uint64_t gap = std::stoull(wait);
      wait_until([&] { return std::all_of(earlier.begin(), earlier.end(), [&](Job* job) { return arrival.data_in(*job); }); },
                 false, "the LLRs of the jobs before a wait");
      uint64_t in = 0;
      for (Job* job : earlier) in = std::max(in, arrival.data_in(*job));
      wait_until([&] { return sim.cycle >= in + gap; }, false, "the end of a wait");
    }
    do {
      if (!env.rings[0]->room()) sim.fail("ring 0 is full at job %s", list[next]->name.c_str());
      env.post(*list[next]);
      next++;
    } while (next < list.size() && !list[next]->keys.count("wait"));
    env.rings[0]->doorbell();
    for (size_t k = 0; k < next; k++)
      if (list[k]->rung_cycle == 0) list[k]->rung_cycle = sim.cycle;
  }
  wait_until([&] { return std::all_of(list.begin(), list.end(), [](Job* job) { return job->done; }); }, true,
             "the completion of every job");

  // Latency of the last block of each group
  std::vector<uint64_t> latency;
  for (const Group& group : groups) {
    const Job& last = *group.jobs.back();
    uint64_t in = arrival.data_in(last);
    if (in == 0 || last.record_cycle <= in)
      sim.fail("job %s: LLRs in at cycle %llu, completion record at cycle %llu", last.name.c_str(),
               (unsigned long long)in, (unsigned long long)last.record_cycle);
    latency.push_back(last.record_cycle - in);
    printf("%s group %s: %zu blocks, %s, last block %s completes %llu cycles after its LLRs are in\n", name,
           group.name.c_str(), group.jobs.size(), close_name(group.reason), last.name.c_str(),
           (unsigned long long)latency.back());
  }

  // Closes against the case
  for (const GroupClose& close : group_closes)
    sim.note("cycle %llu: engine %d bank %d closed with %d of %d segments at Z = %u, %u iterations (%s, %u cycles "
             "after its last block filled)",
             (unsigned long long)close.cycle, close.engine, close.bank, close.segments, close.capacity, close.z,
             close.max_iter, close_name(close.reason), close.wait);
  if (group_closes.empty()) sim.fail("the group probe reported no group close; the build lacks dv/tb/sfec_probe_group.sv");
  for (size_t g = 0; g < std::max(groups.size(), group_closes.size()); g++) {
    if (g >= group_closes.size())
      sim.fail("%zu groups closed, the case needs %zu; group %s never closed", group_closes.size(), groups.size(),
               groups[g].name.c_str());
    const GroupClose& close = group_closes[g];
    if (g >= groups.size())
      sim.fail("close %zu (%d segments, %s) in cycle %llu is one more than the %zu groups of the case", g, close.segments,
               close_name(close.reason), (unsigned long long)close.cycle, groups.size());
    const Group& group = groups[g];
    if (close.segments != int(group.jobs.size()) || close.reason != group.reason)
      sim.fail("close %zu in cycle %llu has %d segments and reason %s, group %s of the case needs %zu and %s", g,
               (unsigned long long)close.cycle, close.segments, close_name(close.reason), group.name.c_str(),
               group.jobs.size(), close_name(group.reason));
    sfec::JobPlan first = plan(*group.jobs[0]);
    if (close.z != first.z || close.max_iter != first.desc.max_iter || close.capacity != capacity(first))
      sim.fail("close %zu in cycle %llu is of a group at Z = %u, %u iterations, %d to a bank, group %s is at Z = %u, %u "
               "iterations, %d to a bank", g, (unsigned long long)close.cycle, close.z, close.max_iter, close.capacity,
               group.name.c_str(), first.z, first.desc.max_iter, capacity(first));
    // The blocks of other parameters come right behind the group, in its hold
    if (close.reason == GroupReason::incompatible && close.wait >= kHoldWait)
      sim.fail("group %s closed on a block of other parameters %u cycles after the last beat of its last block, "
               "after the hold had run out", group.name.c_str(), close.wait);
    // Every group of the case closed by the hold is on an idle engine, and no block follows it
    // within the hold
    if (close.reason == GroupReason::hold && close.wait != kHoldWait)
      sim.fail("group %s closed by the hold %u cycles after the last beat of its last block, not in the first cycle "
               "from %u on, in which its idle engine could take it", group.name.c_str(), close.wait, kHoldWait);
  }

  // A job with like=R is a group of one closed by the hold, and R a job of the same shape in
  // a group of one that closed without it, w cycles after R's last llr beat reached the
  // group. Without the hold R's group could have closed w - 1 cycles earlier, so the job may
  // complete at most w - 1 + 16 cycles later after its LLRs are in than R did.
  for (size_t g = 0; g < groups.size(); g++) {
    const Job& job = *groups[g].jobs.back();
    if (!job.keys.count("like")) continue;
    auto ref = std::find_if(groups.begin(), groups.end(), [&](const Group& other) {
      return other.jobs.back()->name == job.keys.at("like");
    });
    if (ref == groups.end() || ref->jobs.size() != 1 || ref->reason == GroupReason::hold ||
        groups[g].jobs.size() != 1 || groups[g].reason != GroupReason::hold || job.key("g") != ref->jobs[0]->key("g") ||
        job.key("tbs") != ref->jobs[0]->key("tbs") || job.key("iter") != ref->jobs[0]->key("iter"))
      sim.fail("job %s must be a group of one closed by the hold, and job %s a group of one of the same shape that "
               "closes without it", job.name.c_str(), job.keys.at("like").c_str());
    size_t r = size_t(ref - groups.begin());
    uint64_t bound = latency[r] - (group_closes[r].wait - 1) + kHoldCycles;
    printf("%s job %s completes %llu cycles after its LLRs are in, bound %llu: job %s took %llu with its group closed "
           "%u cycles after its last llr beat, plus the hold of %u cycles, less one\n",
           name, job.name.c_str(), (unsigned long long)latency[g], (unsigned long long)bound,
           ref->jobs[0]->name.c_str(), (unsigned long long)latency[r], group_closes[r].wait, kHoldCycles);
    if (latency[g] > bound)
      sim.fail("job %s completes %llu cycles after its LLRs are in, more than the hold of %u cycles after the %llu "
               "that job %s would take with its group closed at once",
               job.name.c_str(), (unsigned long long)latency[g], kHoldCycles,
               (unsigned long long)(latency[r] - (group_closes[r].wait - 1)), ref->jobs[0]->name.c_str());
  }
  if (!list.back()->keys.count("like"))
    sim.fail("the last job of the case has no like field, so the bound on the last block of the run is not checked");
  env.finish();
}
