#include <algorithm>
#include <fstream>

#include "env.h"
#include "polar.h"
#include "sfec_regs.h"

// CASE START
void start_case(Env& env, int size_log2, unsigned kinds) {
  env.boot();
  env.setup_rings(size_log2);
  env.load_case(env.case_dir);
  if (kinds & kEncodeJobs) {
    allow_ids(env, {kEncodeId}, {kEncodeId, kPolarEncodeWriteId});
    load_encode_jobs(env);
  }
  if (kinds & kPolarJobs) {
    allow_ids(env, {kPolarDecodeId}, {kPolarDecodeId});
    load_polar_jobs(env);
  }
}

// Every job of the case, run to the end
void run_case(Env& env, unsigned kinds, bool hostile) {
  start_case(env, 4, kinds);
  if (hostile) env.set_memory_hostile();
  env.run(env.sim.watchdog);
  env.finish();
}

void allow_ids(Env& env, std::initializer_list<int> read_ids, std::initializer_list<int> write_ids) {
  auto add = [](std::vector<int>& ids, int id) {
    if (std::find(ids.begin(), ids.end(), id) == ids.end()) ids.push_back(id);
  };
  for (int id : read_ids) add(env.monitor.read_ids, id);
  for (int id : write_ids) add(env.monitor.write_ids, id);
}

// JOBS
std::vector<Job*> all_jobs(Env& env) {
  std::vector<Job*> list;
  for (auto& job : env.jobs) list.push_back(job.get());
  return list;
}

// Copies a job so that it can be posted again, for instance after a reset.
Job& repost_copy(Env& env, const Job& job) {
  auto copy = std::make_unique<Job>();
  copy->id = int(env.jobs.size());
  copy->name = job.name + "_again";
  copy->ring = job.ring;
  copy->desc = job.desc;
  copy->keys = job.keys;
  copy->trap = job.trap;
  copy->encode = job.encode;
  copy->polar = job.polar;
  copy->expect_ok = job.expect_ok;
  // A polar job's expected status follows from its descriptor alone, so the copy keeps it
  if (job.polar) copy->expect_status = job.expect_status;
  env.jobs.push_back(std::move(copy));
  return *env.jobs.back();
}

// After a reset, the jobs of the list still to run: those never posted and a copy of each
// one in flight. The shadow memory takes what the jobs in flight wrote as it stands, and the
// rings are set up afresh.
std::vector<Job*> repost_after_reset(Env& env, const std::vector<Job*>& list) {
  std::vector<Job*> next;
  for (Job* job : list) {
    if (job->posted && !job->done) {
      for (auto& range : job->write_ranges) env.shadow.copy_from(env.memory, range.lo, range.hi - range.lo);
      job->done = true;
      next.push_back(&repost_copy(env, *job));
    } else if (!job->posted) {
      next.push_back(job);
    }
  }
  env.abandon_in_flight();
  env.setup_rings(4);
  return next;
}

// RESETS
// A reset followed by one register access, a read of ID or a write of IRQ_ENABLE. The
// access is presented in the first cycle after rst_n rises, or when held from the first
// reset cycle on, and must be served normally. irq must be low once the reset has ended.
void reset_and_access(Env& env, int cycles, bool write, bool held) {
  auto present = [&env, write] {
    env.regs.no_gaps_once = true;
    if (write)
      env.regs.start_write(SFEC_IRQ_ENABLE, 0x5, 0xF);
    else
      env.regs.start_read(SFEC_ID);
  };
  env.sim.apply_reset(cycles, held ? std::function<void()>(present) : std::function<void()>());
  if (env.sim.top->irq) env.sim.fail("irq is 0x%x in the first cycle after reset", unsigned(env.sim.top->irq));
  if (held)
    env.regs.no_gaps_once = true;
  else
    present();
  env.sim.wait_until([&] { return !env.regs.busy(); }, 100,
                     write ? "the first write after reset" : "the first access after reset");
  if (!write && (env.regs.last_rdata != SFEC_ID_VALUE || env.regs.last_rresp != 0))
    env.sim.fail("first read after reset returned 0x%08x, response %d", env.regs.last_rdata, env.regs.last_rresp);
  if (write && (env.regs.last_bresp != 0 || env.regs.read(SFEC_IRQ_ENABLE) != 0x5))
    env.sim.fail("first write after reset was not served (response %d, IRQ_ENABLE 0x%x)", env.regs.last_bresp,
                 env.regs.last_rdata);
}

std::array<uint8_t, 64> desc_bytes(const std::array<uint32_t, 16>& words) {
  std::array<uint8_t, 64> raw;
  for (int w = 0; w < 16; w++)
    for (int b = 0; b < 4; b++) raw[4 * w + b] = uint8_t(words[w] >> (8 * b));
  return raw;
}

std::vector<uint8_t> read_case_file(Env& env, const std::string& name) {
  std::ifstream in(env.case_dir + "/" + name, std::ios::binary);
  if (!in) env.sim.fail("cannot read %s/%s", env.case_dir.c_str(), name.c_str());
  return std::vector<uint8_t>((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
}

// INJECTED ERRORS
void add_error(Env& env, bool write, int id, Range range, int owner, int skip, uint8_t resp) {
  ErrorRule rule;
  rule.write = write;
  rule.id = id;
  rule.range = range;
  rule.owner = owner;
  rule.skip = skip;
  rule.resp = resp;
  env.axi.errors.push_back(rule);
}

void require_hit(Env& env) {
  for (auto& rule : env.axi.errors)
    if (rule.hits == 0) env.sim.fail("an injected error never matched a transaction; the test did not exercise it");
}

// Runs the case with an error response, charged to the victim, on the bursts of one ID
// within the range. The victim must fail and the other jobs must be unaffected.
void run_with_error(Env& env, Job& victim, bool write, int id, Range range, int skip, uint8_t resp) {
  victim.expect_status = SFEC_STATUS_AXI_ERROR;
  add_error(env, write, id, range, victim.id, skip, resp);
  env.run(env.sim.watchdog);
  require_hit(env);
  env.finish();
}

// TEST TABLES
bool run_entry(Env& env, const std::vector<TestEntry>& table, const std::string& name) {
  for (auto& entry : table)
    if (name == entry.name) {
      env.sim.watchdog = entry.watchdog;
      entry.run(env);
      return true;
    }
  return false;
}
