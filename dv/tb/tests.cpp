#include <algorithm>
#include <cstdio>
#include <cstring>

#include "env.h"
#include "cover.h"
#include "dispatch.h"
#include "encode.h"
#include "polar.h"
#include "sfec_regs.h"
#include "storm.h"
#include "write_order.h"

namespace {

uint32_t ring_reg(int ring, uint32_t offset) { return SFEC_RING_BASE(ring) + offset; }

// REGISTERS
struct RegReset {
  uint32_t offset;
  uint32_t value;
};

void check_reset_values(Env& env) {
  const RegReset global[] = {{SFEC_ID, SFEC_ID_VALUE}, {SFEC_STATUS, 0},       {SFEC_IRQ_ENABLE, 0},
                             {SFEC_IRQ_STATUS, 0},     {SFEC_ENGINE0_BUSY, 0}, {SFEC_ENGINE1_BUSY, 0},
                             {SFEC_BLOCKS_DECODED, 0}};
  for (auto& reg : global)
    if (env.regs.read(reg.offset) != reg.value)
      env.sim.fail("register 0x%03x reads 0x%08x after reset, expected 0x%08x", reg.offset, env.regs.last_rdata, reg.value);
  const RegReset ring[] = {{SFEC_RING_DESC_BASE_LO, 0}, {SFEC_RING_DESC_BASE_HI, 0}, {SFEC_RING_CPL_BASE_LO, 0},
                           {SFEC_RING_CPL_BASE_HI, 0},  {SFEC_RING_SIZE_LOG2, 1},    {SFEC_RING_CTRL, 0x100},
                           {SFEC_RING_STATUS, 0},       {SFEC_RING_DESC_PROD, 0},    {SFEC_RING_DESC_CONS, 0},
                           {SFEC_RING_CPL_PROD, 0},     {SFEC_RING_CPL_CONS, 0}};
  for (int r = 0; r < 4; r++)
    for (auto& reg : ring)
      if (env.regs.read(ring_reg(r, reg.offset)) != reg.value)
        env.sim.fail("ring %d register 0x%02x reads 0x%08x after reset, expected 0x%08x", r, reg.offset,
                     env.regs.last_rdata, reg.value);
  uint32_t cycles = env.regs.read(SFEC_CYCLE_COUNT);
  uint64_t since = env.sim.cycle - env.sim.reset_end;
  if (cycles == 0 || cycles > since) env.sim.fail("CYCLE_COUNT reads %u, %llu cycles after reset", cycles, (unsigned long long)since);
  if (env.sim.top->irq != 0) env.sim.fail("irq is 0x%x after reset", (unsigned)env.sim.top->irq);
}

void test_regs(Env& env) {
  env.boot();
  check_reset_values(env);
  AxiLite& regs = env.regs;
  Sim& sim = env.sim;

  // Read-write fields and their masks
  struct Field {
    uint32_t address, mask;
  };
  std::vector<Field> fields = {{SFEC_IRQ_ENABLE, 0xF}};
  for (int r = 0; r < 4; r++) {
    fields.push_back({ring_reg(r, SFEC_RING_DESC_BASE_LO), 0xFFFFFFC0});
    fields.push_back({ring_reg(r, SFEC_RING_DESC_BASE_HI), 0xFF});
    fields.push_back({ring_reg(r, SFEC_RING_CPL_BASE_LO), 0xFFFFFFC0});
    fields.push_back({ring_reg(r, SFEC_RING_CPL_BASE_HI), 0xFF});
    fields.push_back({ring_reg(r, SFEC_RING_CPL_CONS), 0xFFFF});
  }
  for (auto& field : fields)
    for (uint32_t pattern : {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, uint32_t(sim.rng()), 0u}) {
      uint8_t strobe = uint8_t(sim.uniform(0, 15));
      regs.write(field.address, pattern, strobe);
      if (regs.read(field.address) != (pattern & field.mask))
        sim.fail("register 0x%03x reads 0x%08x after writing 0x%08x with strobe 0x%x, expected 0x%08x", field.address,
                 regs.last_rdata, pattern, strobe, pattern & field.mask);
    }

  // SIZE_LOG2 takes 1 to 12 only; CTRL keeps enable and weight
  for (int r = 0; r < 4; r++) {
    uint32_t address = ring_reg(r, SFEC_RING_SIZE_LOG2);
    for (uint32_t value = 0; value < 16; value++) {
      uint32_t before = regs.read(address);
      regs.write(address, 0xFFFFFFF0u | value);
      uint32_t expect = value >= 1 && value <= 12 ? value : before;
      if (regs.read(address) != expect)
        sim.fail("ring %d SIZE_LOG2 reads %u after writing %u over %u", r, regs.last_rdata, value, before);
    }
    regs.write(ring_reg(r, SFEC_RING_CTRL), 0xFFFFFFFEu);
    if (regs.read(ring_reg(r, SFEC_RING_CTRL)) != 0xF00) sim.fail("ring %d CTRL reads 0x%x, expected 0xf00", r, regs.last_rdata);
    regs.write(ring_reg(r, SFEC_RING_CTRL), 0x100);
  }

  // Read-only registers ignore writes
  for (uint32_t address : {SFEC_ID, SFEC_STATUS, SFEC_IRQ_STATUS, SFEC_ENGINE0_BUSY, SFEC_ENGINE1_BUSY,
                           SFEC_BLOCKS_DECODED}) {
    uint32_t before = regs.read(address);
    regs.write(address, ~before, 0xF);
    if (regs.read(address) != before) sim.fail("read-only register 0x%03x changed to 0x%08x on a write", address, regs.last_rdata);
  }
  for (int r = 0; r < 4; r++)
    for (uint32_t offset : {SFEC_RING_STATUS, SFEC_RING_DESC_CONS, SFEC_RING_CPL_PROD}) {
      regs.write(ring_reg(r, offset), 0x1234);
      if (regs.read(ring_reg(r, offset)) != 0) sim.fail("ring %d read-only register 0x%02x changed on a write", r, offset);
    }
  regs.write(SFEC_CYCLE_COUNT, 0xF0000000u);
  if (regs.read(SFEC_CYCLE_COUNT) >= 0xF0000000u) sim.fail("CYCLE_COUNT took a written value");

  // Write-only registers answer OKAY
  for (uint32_t address : {SFEC_HARQ_CTRL, SFEC_PERF_CTRL, ring_reg(0, SFEC_RING_CMD), ring_reg(3, SFEC_RING_CMD)}) {
    uint8_t resp;
    uint32_t data = regs.read(address, &resp);
    if (resp != 0 || data != 0) sim.fail("read of write-only register 0x%03x answered %d with 0x%08x", address, resp, data);
  }

  // Address bits [1:0] are ignored
  for (uint32_t offset = 1; offset < 4; offset++)
    if (regs.read(SFEC_ID + offset) != SFEC_ID_VALUE) sim.fail("ID read at offset %u gives 0x%08x", offset, regs.last_rdata);
  regs.write(SFEC_IRQ_ENABLE + 3, 0x9);
  if (regs.read(SFEC_IRQ_ENABLE + 1) != 0x9) sim.fail("IRQ_ENABLE written at offset 3 reads 0x%x", regs.last_rdata);

  // Unmapped addresses
  uint32_t irq_enable = regs.read(SFEC_IRQ_ENABLE);
  for (uint32_t address : {0x028u, 0x02Cu, 0x040u, 0x0FCu, 0x130u, 0x13Cu, 0x1B4u, 0x200u, 0x204u, 0x7F0u, 0xFFCu}) {
    uint8_t resp;
    uint32_t data = regs.read(address, &resp);
    if (resp != 2 || data != 0) sim.fail("read of unmapped 0x%03x answered %d with 0x%08x, expected SLVERR and 0", address, resp, data);
    regs.write(address, 0xFFFFFFFF, 0xF, &resp);
    if (resp != 2) sim.fail("write of unmapped 0x%03x answered %d, expected SLVERR", address, resp);
  }
  if (regs.read(SFEC_IRQ_ENABLE) != irq_enable) sim.fail("an unmapped write changed IRQ_ENABLE");

  // Cycle counter and its clear
  uint64_t at = sim.cycle;
  uint32_t first = regs.read(SFEC_CYCLE_COUNT);
  sim.run(100);
  uint32_t second = regs.read(SFEC_CYCLE_COUNT);
  uint64_t elapsed = sim.cycle - at;
  if (second - first < 100 || second - first > elapsed + 2)
    sim.fail("CYCLE_COUNT advanced by %u over %llu cycles", second - first, (unsigned long long)elapsed);
  regs.write(SFEC_PERF_CTRL, 1);
  at = sim.cycle;
  uint32_t cleared = regs.read(SFEC_CYCLE_COUNT);
  if (cleared > sim.cycle - at + 2) sim.fail("CYCLE_COUNT reads %u just after PERF_CTRL[0]", cleared);

  // Base and size writes are ignored while a ring is enabled, and CMD[0] too
  RingDriver& ring = *env.rings[1];
  ring.setup(0x78'0001'0000ull, 0x79'0001'0000ull, 2, 1);
  for (int r = 0; r < 4; r++) env.axi.read_windows.push_back({env.rings[r]->desc_ring(), 0, -1});
  env.axi.windows.push_back({ring.cpl_ring(), 0, -1});
  regs.write(ring_reg(1, SFEC_RING_DESC_BASE_LO), 0x1000);
  regs.write(ring_reg(1, SFEC_RING_CPL_BASE_HI), 0x12);
  regs.write(ring_reg(1, SFEC_RING_SIZE_LOG2), 5);
  if (regs.read(ring_reg(1, SFEC_RING_DESC_BASE_LO)) != 0x00010000u || regs.read(ring_reg(1, SFEC_RING_CPL_BASE_HI)) != 0x79 ||
      regs.read(ring_reg(1, SFEC_RING_SIZE_LOG2)) != 2)
    sim.fail("ring base or size changed while the ring was enabled");
  regs.write(ring_reg(1, SFEC_RING_CPL_CONS), 0);

  // Interrupt condition and enable, with one completion on ring 1
  regs.write(SFEC_IRQ_ENABLE, 0);
  Job& job = env.add_invalid(1, 0xBEEF);
  env.post(job);
  ring.doorbell();
  sim.wait_until([&] { return regs.read(SFEC_IRQ_STATUS) & 2; }, 5000, "IRQ_STATUS[1]");
  if (sim.top->irq) sim.fail("irq 0x%x with IRQ_ENABLE clear", (unsigned)sim.top->irq);
  regs.write(SFEC_IRQ_ENABLE, 2);
  sim.run(3);
  if (sim.top->irq != 2) sim.fail("irq is 0x%x with ring 1 pending and enabled", (unsigned)sim.top->irq);
  if (regs.read(ring_reg(1, SFEC_RING_STATUS)) & SFEC_RING_STATUS_BUSY) sim.fail("ring 1 busy after its only job completed");
  ring.lazy_consume = false;
  for (auto& c : ring.service()) {
    uint32_t expect0 = 0xBEEFu | uint32_t(SFEC_STATUS_INVALID_PARAM) << 16;
    if (c.words[0] != expect0 || c.words[1] != 0) sim.fail("ring 1 completion words 0x%08x 0x%08x", c.words[0], c.words[1]);
  }
  sim.run(3);
  if (sim.top->irq != 0 || regs.read(SFEC_IRQ_STATUS) != 0) sim.fail("irq stays up after CPL_CONS caught up");

  // CMD[0] is ignored while enabled and zeroes the indices once disabled
  regs.write(ring_reg(1, SFEC_RING_CPL_CONS), 7);
  regs.write(ring_reg(1, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX);
  if (regs.read(ring_reg(1, SFEC_RING_CPL_CONS)) != 7) sim.fail("CMD[0] acted on an enabled ring");
  regs.write(ring_reg(1, SFEC_RING_CTRL), 0x100);
  regs.write(ring_reg(1, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX);
  for (uint32_t offset : {SFEC_RING_DESC_PROD, SFEC_RING_DESC_CONS, SFEC_RING_CPL_PROD, SFEC_RING_CPL_CONS})
    if (regs.read(ring_reg(1, offset)) != 0) sim.fail("ring 1 index 0x%02x not zeroed by CMD[0]", offset);
  env.rings[1]->restart();
  job.done = true;
  sim.note("register map, masks, SLVERR decoding, counters, interrupt and CMD rules checked");
  printf("PASS %s\n", sim.test_name.c_str());
}

// INVALID JOBS ON RINGS 1 TO 3
void test_rings_invalid(Env& env) {
  env.boot();
  env.setup_rings(2);
  std::vector<Job*> list;
  for (int i = 0; i < 60; i++) {
    int ring = 1 + int(env.sim.uniform(0, 2));
    list.push_back(&env.add_invalid(ring, uint16_t(env.sim.rng())));
  }
  env.use_irq = false;
  env.run_jobs(std::vector<Job*>(list.begin(), list.begin() + 30), 200000);
  env.use_irq = true;
  env.run_jobs(std::vector<Job*>(list.begin() + 30, list.end()), 200000);
  env.finish();
}

// LDPC DECODE CASES
void test_case(Env& env) { run_case(env, kDecodeJobs); }

void test_case_hostile(Env& env) { run_case(env, kDecodeJobs, true); }

void test_case_latency(Env& env) {
  start_case(env);
  env.axi.config.read_latency_min = 200;
  env.axi.config.read_latency_max = 220;
  env.run(env.sim.watchdog);
  env.finish();
}

// Interleaves invalid rings 1 to 3 traffic with ring 0 and keeps 200-cycle read latency.
void test_dr1(Env& env) {
  start_case(env, 5);
  env.axi.config.read_latency_min = 200;
  env.axi.config.read_latency_max = 230;
  std::vector<Job*> list;
  size_t decode_jobs = env.jobs.size();
  for (size_t i = 0; i < decode_jobs; i++) {
    list.push_back(env.jobs[i].get());
    for (int k = 0; k < 3; k++) list.push_back(&env.add_invalid(1 + k, uint16_t(i * 3 + k)));
  }
  env.run_jobs(list, env.sim.watchdog);
  env.finish();
}

void test_case_fast(Env& env) {
  start_case(env, 5);
  env.set_memory_fast();
  env.run(env.sim.watchdog);
  env.finish();
}

void test_early_term(Env& env) {
  start_case(env);
  env.set_memory_fast();
  for (auto& job : env.jobs) {
    env.run_jobs({job.get()}, 400000);
    env.sim.note("job %s: iter_max %u, iter_sum %u, status %u, %llu cycles from post to completion", job->name.c_str(),
                 job->record[2] >> 16 & 0x1F, job->record[3], job->record[0] >> 16 & 0xFF,
                 (unsigned long long)(job->done_cycle - job->post_cycle));
  }
  env.finish();
}

void test_rev2_span(Env& env) {
  start_case(env);
  env.run(env.sim.watchdog);
  for (size_t i = 1; i < env.jobs.size(); i++) {
    Job& prev = *env.jobs[i - 1];
    Job& next = *env.jobs[i];
    if (next.key("combine") && next.key("span") != (prev.record[4] & 0x7FFF))
      env.sim.fail("job %s was posted with the span %llu computed in software, the design reports %u for %s",
                   next.name.c_str(), (unsigned long long)next.key("span"), prev.record[4] & 0x7FFF, prev.name.c_str());
  }
  env.finish();
}

void test_own_read(Env& env) {
  start_case(env);
  env.axi.config.write_latency_min = 300;
  env.axi.config.write_latency_max = 700;
  env.axi.config.reorder = true;
  env.run(env.sim.watchdog);
  env.finish();
}

// INVALID PARAMETERS
void test_invalid(Env& env) {
  start_case(env);
  for (auto& job : env.jobs)
    if (job->trap) job->expect_status = SFEC_STATUS_INVALID_PARAM;
  env.run(env.sim.watchdog);
  env.finish();
}

// AXI ERRORS
void expect(Env& env, const char* name, int status) { env.job(name).expect_status = status; }

Range llr_range(Job& job) { return {job.key("llr_addr"), job.key("llr_addr") + job.key("g")}; }
Range out_range(Job& job) { return {job.key("out_addr"), job.key("out_addr") + job.key("tbs") / 8}; }
Range harq_range(Job& job) {
  return {job.key("harq_addr"), job.key("harq_addr") + 64 * job.key("stride") * job.key("c")};
}

void test_err_desc_fetch(Env& env) {
  start_case(env, 3);
  env.set_memory_fast();
  // Each descriptor goes out alone, so the failed burst holds exactly one slot.
  env.doorbell_batch = 1;
  std::vector<Job*> list;
  for (auto& job : env.jobs) list.push_back(job.get());
  Job& invalid_job = env.add_invalid(2, 0x77);
  list.push_back(&invalid_job);
  Job& victim = *list[2];
  add_error(env, false, 0, {env.rings[0]->desc_slot(2), env.rings[0]->desc_slot(2) + 64}, -1, 0, 3);
  add_error(env, false, 0, {env.rings[2]->desc_slot(0), env.rings[2]->desc_slot(0) + 64}, -1, 0, 2);
  for (Job* job : list) {
    env.run_jobs({job}, 400000);
    if (job == &victim && !job->fetch_error) env.sim.fail("the failed fetch did not hit job %s", job->name.c_str());
  }
  if (!invalid_job.fetch_error) env.sim.fail("the failed fetch on ring 2 did not hit its descriptor");
  require_hit(env);
  env.finish();
}

void test_err_llr_read(Env& env) {
  start_case(env);
  Job& victim = env.job("bad");
  run_with_error(env, victim, false, 1, llr_range(victim), int(victim.key("err_skip")), 2);
}

void test_err_payload_write(Env& env) {
  start_case(env);
  Job& victim = env.job("bad");
  run_with_error(env, victim, true, 2, out_range(victim), 0, 3);
}

// Error on job "bad", then a dependent retransmission, a clean first transmission and a
// combining one: AXI_ERROR, HARQ_DEP, OK, then a normal combine.
void poison_flow(Env& env, bool write, int id, int skip) {
  start_case(env);
  Job& victim = env.job("bad");
  Job& dependent = env.job("dep");
  expect(env, "bad", SFEC_STATUS_AXI_ERROR);
  expect(env, "dep", SFEC_STATUS_HARQ_DEP);
  std::vector<Job*> before, after;
  for (auto& job : env.jobs) (job->id < victim.id ? before : after).push_back(job.get());
  env.run_jobs(before, env.sim.watchdog);
  Range range = id == 1 && !write ? llr_range(victim) : harq_range(victim);
  add_error(env, write, id, range, victim.id, int(victim.key("err_skip", skip)));
  env.run_jobs(after, env.sim.watchdog);
  require_hit(env);
  if (!dependent.done) env.sim.fail("dependent job never ran");
  env.finish();
}

void test_poison_harq_write(Env& env) { poison_flow(env, true, 1, 1); }
void test_poison_llr_read(Env& env) { poison_flow(env, false, 1, 2); }
void test_poison_harq_read(Env& env) { poison_flow(env, false, 2, 1); }

void test_poison_sticky(Env& env) {
  start_case(env);
  for (auto& job : env.jobs)
    if (job->name.rfind("bad", 0) == 0) {
      job->expect_status = SFEC_STATUS_AXI_ERROR;
      add_error(env, true, 1, harq_range(*job), job->id);
    }
  expect(env, "dep", SFEC_STATUS_HARQ_DEP);
  int split = env.job("clear").id;
  std::vector<Job*> before, after;
  for (auto& job : env.jobs) (job->id < split ? before : after).push_back(job.get());
  env.run_jobs(before, env.sim.watchdog);
  if (!(env.regs.read(SFEC_STATUS) & SFEC_STATUS_POISON)) env.sim.fail("STATUS[4] is clear after nine poisoned regions");
  env.regs.write(SFEC_HARQ_CTRL, 1);
  env.harq.clear();
  if (env.regs.read(SFEC_STATUS) & SFEC_STATUS_POISON) env.sim.fail("STATUS[4] stays set after HARQ_CTRL[0]");
  env.run_jobs(after, env.sim.watchdog);
  require_hit(env);
  env.finish();
}

void test_late_payload_error(Env& env) {
  start_case(env);
  env.axi.config.write_latency_max = 20;
  Job& victim = env.job("bad");
  expect(env, "bad", SFEC_STATUS_AXI_ERROR);
  victim.harq_intact = true;
  add_error(env, true, 2, out_range(victim), victim.id, 0);
  auto charge = env.axi.on_error;
  Range region = harq_range(victim);
  env.axi.on_error = [&env, charge, region](const ErrorRule& rule, bool write, int id, uint64_t address, int beats) {
    if (env.monitor.harq_write_outstanding(region))
      env.sim.fail("the payload error came while a HARQ write was awaiting B; the case does not test a late error");
    charge(rule, write, id, address, beats);
  };
  env.run(env.sim.watchdog);
  require_hit(env);
  Job& next = env.job("next");
  uint32_t status = next.record[0] >> 16 & 0xFF;
  if (status == SFEC_STATUS_HARQ_DEP) env.sim.fail("a payload write error after the HARQ writes poisoned the region");
  env.finish();
}

// SLVERR on block 0's first payload write of an eight-block write-back job. Blocks that pass
// the HARQ stage after it skip their write-back, which poisons the region, so the combining
// retransmission behind it fails with HARQ_DEP until a first transmission clears the region.
void test_early_payload_error(Env& env) {
  start_case(env);
  Job& victim = env.job("bad");
  expect(env, "bad", SFEC_STATUS_AXI_ERROR);
  uint64_t out = victim.key("out_addr");
  add_error(env, true, 2, {out, out + 1}, victim.id, 0, 2);
  uint64_t error_cycle = 0, last_harq_write = 0;
  Range region = harq_range(victim);
  auto issue = env.axi.on_write_issue;
  auto done = env.axi.on_write_done;
  env.axi.on_write_issue = [&, issue, region](int id, uint64_t address, int beats, uint64_t issue_cycle) {
    if (id == 1 && region.overlaps(address, address + 64ull * beats) && !victim.done) last_harq_write = env.sim.cycle;
    issue(id, address, beats, issue_cycle);
  };
  env.axi.on_write_done = [&, done](const WriteBurst& burst) {
    if (burst.id == 2 && burst.resp && !error_cycle) error_cycle = env.sim.cycle;
    done(burst);
  };
  env.run(env.sim.watchdog);
  require_hit(env);

  uint32_t blocks_written = 0;
  for (auto& block : victim.harq_beats)
    blocks_written += std::all_of(block.begin(), block.end(), [](uint8_t s) { return s == Job::BeatOkay; });
  env.sim.note("payload error answered at cycle %llu, last HARQ write of job bad issued at cycle %llu, %u of %zu "
               "blocks wrote back",
               (unsigned long long)error_cycle, (unsigned long long)last_harq_write, blocks_written,
               victim.harq_beats.size());
  auto status = [](Job& job) { return job.record[0] >> 16 & 0xFF; };
  if (!victim.errors.writeback_incomplete)
    env.sim.fail("every block of job bad wrote back although its payload error was answered at cycle %llu; the case "
                 "does not test a skipped write-back",
                 (unsigned long long)error_cycle);
  if (status(env.job("dep")) != SFEC_STATUS_HARQ_DEP)
    env.sim.fail("job dep combined from a region whose write-back was cut short (status %u)", status(env.job("dep")));
  if (status(env.job("after")) == SFEC_STATUS_HARQ_DEP) env.sim.fail("the first transmission did not clear the region");
  env.finish();
}

void test_err_cpl_write(Env& env) {
  start_case(env, 3);
  env.set_memory_fast();
  std::vector<Job*> list = all_jobs(env);
  RingDriver& ring = *env.rings[0];
  add_error(env, true, 0, {ring.cpl_slot(2), ring.cpl_slot(2) + 64}, -1);
  env.run_jobs(std::vector<Job*>(list.begin(), list.begin() + 2), 400000);
  size_t next = 2;
  for (; next < 6; next++) env.post(*list[next]);
  ring.doorbell();
  env.sim.wait_until([&] { return env.halted[0]; }, 400000, "the failed completion write");
  env.sim.wait_until([&] { return env.regs.read(SFEC_STATUS) & 1; }, 2000, "STATUS[0] after the failed completion write");
  if (!(ring.reg(SFEC_RING_STATUS) & SFEC_RING_STATUS_ERROR)) env.sim.fail("RING_STATUS.error clear after the failed write");
  env.sim.run(3);
  if (!(env.sim.top->irq & 1)) env.sim.fail("irq[0] low while ring 0 has its error bit set");

  // CMD[1] clears the error bit but the ring stays halted
  for (; next < list.size() && ring.room(); next++) env.post(*list[next]);
  ring.doorbell();
  ring.write_reg(SFEC_RING_CMD, SFEC_RING_CMD_CLEAR_ERR);
  if ((env.regs.read(SFEC_STATUS) & 1) || (ring.reg(SFEC_RING_STATUS) & SFEC_RING_STATUS_ERROR))
    env.sim.fail("error bit stays set after CMD[1]");
  uint32_t fetched = ring.reg(SFEC_RING_DESC_CONS);
  env.sim.run(20000);
  if (ring.reg(SFEC_RING_DESC_CONS) != fetched) env.sim.fail("the halted ring fetched again after CMD[1] alone");
  if (ring.reg(SFEC_RING_CPL_PROD) != 2) env.sim.fail("CPL_PROD moved past the failed record to %u", env.regs.last_rdata);
  ring.consume(uint16_t(ring.completed() - ring.consumed()));
  env.sim.run(3);
  if (env.sim.top->irq & 1) env.sim.fail("irq[0] high with the error cleared and every completion consumed");

  // Recovery: disable, wait for busy to clear, CMD[0], enable
  ring.write_reg(SFEC_RING_CTRL, 0x100);
  env.sim.wait_until([&] { return !(ring.reg(SFEC_RING_STATUS) & SFEC_RING_STATUS_BUSY); }, 50000,
                     "RING_STATUS.busy to clear on the halted, disabled ring");
  ring.write_reg(SFEC_RING_CMD, SFEC_RING_CMD_RESET_IDX);
  for (uint32_t offset : {SFEC_RING_DESC_PROD, SFEC_RING_DESC_CONS, SFEC_RING_CPL_PROD, SFEC_RING_CPL_CONS})
    if (ring.reg(offset) != 0) env.sim.fail("ring 0 index 0x%02x not zeroed by CMD[0] after the halt", offset);
  env.drain(50000);
  for (size_t i = 2; i < list.size(); i++)
    if (list[i]->posted)
      for (auto& range : list[i]->write_ranges) env.shadow.copy_from(env.memory, range.lo, range.hi - range.lo);
  env.abandon_in_flight();
  std::vector<Job*> again;
  for (size_t i = 2; i < list.size(); i++) {
    if (list[i]->posted) list[i]->done = true;
    again.push_back(list[i]->posted ? &repost_copy(env, *list[i]) : list[i]);
  }
  ring.restart();
  ring.write_reg(SFEC_RING_CTRL, SFEC_RING_CTRL_ENABLE | SFEC_RING_CTRL_WEIGHT(1));
  env.halted[0] = false;
  env.run_jobs(again, 400000);
  env.finish();
}

// RESETS
void test_reset_alone(Env& env) {
  env.boot();
  check_reset_values(env);
  env.setup_rings(3);
  env.regs.write(SFEC_IRQ_ENABLE, 0xA);
  env.sim.run(env.sim.uniform(10, 200));
  env.sim.apply_reset(int(env.sim.uniform(1, 8)));
  check_reset_values(env);
  env.setup_rings(4);
  env.load_case(env.case_dir);
  env.run(env.sim.watchdog);
  env.finish();
}

void test_reset_first_access(Env& env) {
  env.boot();
  for (int round = 0; round < 4; round++) {
    // A request held through reset must wait for it and then be served at once.
    reset_and_access(env, int(env.sim.uniform(1, 6)), false, round & 1);
    reset_and_access(env, int(env.sim.uniform(1, 6)), true, false);
  }
  env.setup_rings(4);
  env.load_case(env.case_dir);
  env.run(env.sim.watchdog);
  env.finish();
}

void test_reset_mid(Env& env) {
  start_case(env);
  std::vector<Job*> list = all_jobs(env);
  for (int round = 0; round < 2; round++) {
    uint64_t when = env.sim.cycle + env.sim.uniform(3000, 9000);
    for (Job* job : list)
      if (!job->posted && env.rings[0]->room()) env.post(*job);
    env.rings[0]->doorbell();
    while (env.sim.cycle < when) env.service_all();
    size_t outstanding = env.axi.outstanding();
    env.sim.note("reset %d with %zu memory transactions outstanding", round, outstanding);
    env.sim.apply_reset(int(env.sim.uniform(1, 10)));
    check_reset_values(env);
    env.harq = sfec::HarqState();
    list = repost_after_reset(env, list);
  }
  env.run_jobs(list, env.sim.watchdog);
  env.finish();
}

// ONE-CYCLE RESETS
// What the ports showed at the last clock edge, and at the edge of the last reset cycle
struct PortState {
  bool arvalid = false, arready = false, awvalid = false, awready = false, wvalid = false, wready = false;
  bool rvalid = false, bvalid = false;
  unsigned arid = 0, awid = 0, rid = 0, bid = 0;
  bool lite_rvalid = false, lite_bvalid = false;
};

class PortWatch : public Agent {
 public:
  explicit PortWatch(Sim& sim) : sim_(sim) {}
  void drive() override {}
  void sample() override {
    auto* top = sim_.top.get();
    last.arvalid = top->m_axi_arvalid;
    last.arready = top->m_axi_arready;
    last.awvalid = top->m_axi_awvalid;
    last.awready = top->m_axi_awready;
    last.wvalid = top->m_axi_wvalid;
    last.wready = top->m_axi_wready;
    last.rvalid = top->m_axi_rvalid;
    last.bvalid = top->m_axi_bvalid;
    last.arid = top->m_axi_arid;
    last.awid = top->m_axi_awid;
    last.rid = top->m_axi_rid;
    last.bid = top->m_axi_bid;
    last.lite_rvalid = top->s_axil_rvalid;
    last.lite_bvalid = top->s_axil_bvalid;
    if (sim_.in_reset) in_reset = last;
  }

  PortState last;
  PortState in_reset;

 private:
  Sim& sim_;
};

enum class Landing { r_beat, w_beat, b_response };
enum class LiteHold { none, read_response, write_response };

// Resets of exactly one cycle while all four rings have jobs in flight. Each lands in a cycle
// in which memory reads and writes are outstanding and, by round, an R beat is offered, a W
// beat is held or a B response is offered, some rounds with a register response held over
// it. In the reset cycle the memory offers an R beat and a B response whenever one is due.
// After each reset the register port serves an access at once, the registers read their
// reset values and the jobs in flight are posted again.
void test_reset_one_cycle(Env& env) {
  Sim& sim = env.sim;
  start_case(env, 4, kEncodeJobs | kPolarJobs);
  PortWatch watch(sim);
  sim.add(&watch);

  // Each job of the case is posted again once its last copy has completed
  const std::vector<Job*> originals = all_jobs(env);
  std::vector<Job*> live = originals;
  std::map<const Job*, size_t> lineage;
  for (size_t i = 0; i < originals.size(); i++) lineage[originals[i]] = i;
  std::vector<uint32_t> checked(originals.size(), 0), copies(originals.size(), 0);
  env.on_complete = [&](Job& job) { checked[lineage.at(&job)]++; };
  auto replace = [&](size_t i, Job& copy) {
    copy.name = originals[i]->name + "_" + std::to_string(++copies[i]);
    lineage[&copy] = i;
    live[i] = &copy;
  };
  auto load = [&] {
    for (size_t i = 0; i < live.size(); i++)
      if (live[i]->done) replace(i, repost_copy(env, *originals[i]));
    for (Job* job : live)
      if (!job->posted && env.rings[job->ring]->room()) env.post(*job);
    for (auto& ring : env.rings) ring->doorbell();
  };

  // A ring works while a job of it has been fetched and its completion record is not issued
  auto working = [&](int ring) {
    for (Job* job : live)
      if (job->ring == ring && job->posted && !job->done && job->fetch_cycle && !job->record_cycle) return true;
    return false;
  };
  auto all_working = [&] {
    for (int r = 0; r < 4; r++)
      if (!working(r)) return false;
    return true;
  };

  static const char* const kLandings[] = {"an R beat offered", "a W beat held", "a B response offered"};
  static const char* const kHolds[] = {"no register response due", "a register read response held",
                                       "a register write response held"};
  const int kRounds = 12;
  const double ready = env.regs.ready_probability;
  for (int round = 0; round < kRounds; round++) {
    Landing landing = Landing(round % 3);
    LiteHold hold = LiteHold(round / 3 % 3);
    bool write_access = round % 4 >= 2, held_access = round % 2;

    auto moment = [&] {
      if (hold == LiteHold::read_response && !watch.last.lite_rvalid) return false;
      if (hold == LiteHold::write_response && !watch.last.lite_bvalid) return false;
      if (!env.axi.outstanding_reads() || !env.axi.outstanding_writes() || !all_working()) return false;
      if (landing == Landing::r_beat) return env.axi.read_due();
      if (landing == Landing::w_beat) return watch.last.wvalid && !watch.last.wready;
      return env.axi.response_due();
    };

    // Traffic on every ring, then the register response to hold, then the moment
    bool found = false;
    for (int attempt = 0; attempt < 40 && !found; attempt++) {
      uint64_t loaded = sim.cycle + sim.uniform(200, 12000), limit = loaded + 100000;
      while (sim.cycle < loaded || !all_working()) {
        if (sim.cycle > limit) sim.fail("round %d: the four rings were never at work together", round);
        load();
        env.service_all();
      }
      if (hold != LiteHold::none) {
        env.regs.ready_probability = 0.0;
        if (hold == LiteHold::read_response)
          env.regs.start_read(SFEC_CYCLE_COUNT);
        else
          env.regs.start_write(SFEC_IRQ_ENABLE, env.use_irq ? 0xF : 0, 0xF);
      }
      uint64_t until = sim.cycle + 2000;
      while (!(found = moment()) && sim.cycle < until) sim.step();
      if (!found) {
        env.regs.ready_probability = ready;
        sim.wait_until([&] { return !env.regs.busy(); }, 2000, "the held register access");
      }
    }
    if (!found)
      sim.fail("round %d: no cycle with %s and jobs at work on all four rings was found", round, kLandings[int(landing)]);

    // The moment
    PortState before = watch.last;
    std::string outstanding = env.axi.in_flight();
    uint64_t at = sim.cycle;
    std::string running;
    for (int r = 0; r < 4; r++) {
      std::string names;
      for (Job* job : live)
        if (job->ring == r && job->posted && !job->done) names += (names.empty() ? "" : " ") + job->name;
      running += (r ? ", ring " : " ring ") + std::to_string(r) + " (" + names + ")";
    }
    MemoryConfig timing = env.axi.config;
    env.axi.config.rvalid = env.axi.config.bvalid = 1.0;
    env.regs.ready_probability = ready;
    reset_and_access(env, 1, write_access, held_access);
    env.axi.config = timing;

    // What the reset cycle held
    const PortState& seen = watch.in_reset;
    bool reached = landing == Landing::r_beat   ? seen.rvalid
                   : landing == Landing::w_beat ? before.wvalid && !before.wready
                                                : seen.bvalid;
    if (!reached)
      sim.fail("round %d: the reset cycle at %llu did not have %s", round, (unsigned long long)at, kLandings[int(landing)]);
    std::string bus;
    auto add = [&bus](bool present, const std::string& what) {
      if (present) bus += (bus.empty() ? "" : ", ") + what;
    };
    add(seen.rvalid, "R beat of ID " + std::to_string(seen.rid) + " offered");
    add(seen.bvalid, "B response of ID " + std::to_string(seen.bid) + " offered");
    add(before.wvalid && !before.wready, "W beat held");
    add(before.arvalid && !before.arready, "AR of ID " + std::to_string(before.arid) + " held");
    add(before.awvalid && !before.awready, "AW of ID " + std::to_string(before.awid) + " held");
    sim.note("round %d: one-cycle reset at cycle %llu for %s; %s outstanding; in the reset cycle %s; %s, register %s "
             "%s; jobs in flight on%s",
             round, (unsigned long long)at, kLandings[int(landing)], outstanding.c_str(), bus.c_str(),
             kHolds[int(hold)], write_access ? "write" : "read",
             held_access ? "held through the reset" : "in the first cycle after it", running.c_str());

    if (write_access) env.regs.write(SFEC_IRQ_ENABLE, 0);
    check_reset_values(env);
    env.harq = sfec::HarqState();
    std::vector<bool> carried;
    for (Job* job : live) carried.push_back(!job->done);
    std::vector<Job*> next = repost_after_reset(env, live);
    size_t k = 0;
    for (size_t i = 0; i < live.size(); i++) {
      if (!carried[i]) continue;
      if (next[k] != live[i]) replace(i, *next[k]);
      k++;
    }
  }

  // Every job of the case completes once more, and each must have been checked at least once
  std::vector<Job*> rest;
  for (Job* job : live)
    if (!job->done) rest.push_back(job);
  env.run_jobs(rest, sim.watchdog);
  size_t abandoned = 0, completed = 0;
  for (auto& job : env.jobs) {
    abandoned += job->posted && job->done && !job->done_cycle;
    completed += job->done_cycle != 0;
  }
  for (size_t i = 0; i < originals.size(); i++)
    if (!checked[i]) sim.fail("job %s never completed after the resets", originals[i]->name.c_str());
  sim.note("%d one-cycle resets, %zu completions checked against the model, %zu jobs abandoned by a reset", kRounds,
           completed, abandoned);
  env.finish();
}

// RANDOM MIXES
void test_mix(Env& env, bool irq) {
  start_case(env, 3);
  env.set_memory_hostile();
  env.use_irq = irq;
  std::vector<Job*> list;
  size_t decode_jobs = env.jobs.size();
  for (size_t i = 0; i < decode_jobs; i++) {
    list.push_back(env.jobs[i].get());
    if (env.sim.chance(0.3)) list.push_back(&env.add_invalid(1 + int(env.sim.uniform(0, 2)), uint16_t(i)));
  }
  env.doorbell_batch = 1 + uint32_t(env.sim.uniform(0, 4));
  env.run_jobs(list, env.sim.watchdog);
  env.finish();
}

// Random jobs with SLVERR and DECERR on LLR reads, payload writes and descriptor fetches
void test_mix_errors(Env& env) {
  start_case(env, 3);
  env.set_memory_hostile();
  for (auto& job : env.jobs) {
    if (job->trap || !env.sim.chance(0.25)) continue;
    uint8_t resp = uint8_t(env.sim.uniform(2, 3));
    if (env.sim.chance(0.5))
      add_error(env, false, 1, llr_range(*job), job->id, int(env.sim.uniform(0, 1)), resp);
    else
      add_error(env, true, 2, out_range(*job), job->id, 0, resp);
  }
  uint16_t slot = uint16_t(env.sim.uniform(0, 7));
  add_error(env, false, 0, {env.rings[0]->desc_slot(slot), env.rings[0]->desc_slot(slot) + 64}, -1, 1, 2);
  std::vector<Job*> list;
  size_t decode_jobs = env.jobs.size();
  for (size_t i = 0; i < decode_jobs; i++) {
    list.push_back(env.jobs[i].get());
    if (env.sim.chance(0.2)) list.push_back(&env.add_invalid(3, uint16_t(i)));
  }
  env.run_jobs(list, env.sim.watchdog);
  int hits = 0;
  for (auto& rule : env.axi.errors) hits += rule.hits;
  if (hits < 3) env.sim.fail("only %d injected errors hit a transaction", hits);
  env.sim.note("%d error responses injected", hits);
  env.finish();
}

// DECODE SPANS
// The make target passes the cycle model's count for one block as "+span_model=BG ROWS
// ITERATIONS COUNT". Every job of the case must have that graph, row count and iteration limit,
// without early termination, and every decode must be one unpacked block of the case's Z
// whose span equals the count.
void check_decode_spans(Env& env) {
  Sim& sim = env.sim;
  const std::string arg = sim.context->commandArgsPlusMatch("span_model=");
  unsigned bg = 0, rows = 0, iterations = 0, model = 0;
  if (arg.empty() || std::sscanf(arg.c_str(), "+span_model=%u %u %u %u", &bg, &rows, &iterations, &model) != 4 ||
      !model || !iterations)
    sim.fail("no cycle-model count given, +span_model=BG ROWS ITERATIONS COUNT expected, got \"%s\"", arg.c_str());

  uint32_t blocks = 0, z = 0;
  for (auto& job : env.jobs) {
    const auto& p = job->plan;
    if (!p.valid || p.bg + 1 != bg || p.rows != rows || p.desc.max_iter != iterations || p.desc.early_term)
      sim.fail("job %s is not a BG%u decode of %u rows and %u iterations without early termination", job->name.c_str(),
               bg, rows, iterations);
    if (z && p.z != z) sim.fail("job %s has Z = %u, the case's other jobs %u", job->name.c_str(), p.z, z);
    z = p.z;
    blocks += p.c;
  }

  std::map<uint32_t, size_t> seen;
  size_t packed = 0, other_z = 0;
  for (const DecodeSpan& span : decode_spans) {
    seen[span.cycles]++;
    packed += !span.single;
    other_z += span.z != z;
  }
  std::string figures;
  for (auto [cycles, count] : seen) figures += " " + std::to_string(cycles) + " x" + std::to_string(count);
  sim.note("%zu decode spans for %u blocks, cycles and count:%s", decode_spans.size(), blocks,
           figures.empty() ? " none" : figures.c_str());
  if (packed) sim.fail("%zu decodes ran packed groups, every block should be unpacked at Z = %u", packed, z);
  if (other_z) sim.fail("%zu decodes ran at another Z than the case's %u", other_z, z);
  if (decode_spans.empty() || decode_spans.size() != blocks)
    sim.fail("%zu decode spans for %u blocks", decode_spans.size(), blocks);

  double mean = 0.0;
  for (const DecodeSpan& span : decode_spans) mean += span.cycles;
  mean /= double(decode_spans.size());
  printf("%s: %.1f engine cycles an iteration, model %.1f (%u cycles for BG%u, %u rows, %u iterations)\n",
         sim.test_name.c_str(), mean / iterations, double(model) / iterations, model, bg, rows, iterations);
  for (auto [cycles, count] : seen)
    if (cycles != model) sim.fail("%zu decode spans of %u cycles, the cycle model gives %u", count, cycles, model);
}

// Unpacked decodes of every row with early termination off
void test_decode_spans(Env& env) {
  start_case(env, 5);
  env.run(env.sim.watchdog);
  check_decode_spans(env);
  env.finish();
}

// THROUGHPUT
void test_throughput(Env& env) {
  start_case(env, 5);
  env.set_memory_throughput();
  env.doorbell_batch = 32;
  uint32_t blocks = 0;
  for (auto& job : env.jobs) blocks += uint32_t(job->key("c"));
  env.regs.write(SFEC_PERF_CTRL, 1);
  env.run(env.sim.watchdog);
  uint32_t cycles = env.regs.read(SFEC_CYCLE_COUNT);
  uint32_t busy0 = env.regs.read(SFEC_ENGINE0_BUSY);
  uint32_t busy1 = env.regs.read(SFEC_ENGINE1_BUSY);
  uint32_t decoded = env.regs.read(SFEC_BLOCKS_DECODED);
  // Each block carries K' - 24 = 8,424 information bits, as in the budget.
  double info_bits = 8424.0 * blocks;
  double gbps = info_bits * 333e6 / cycles / 1e9;
  double pct0 = 100.0 * busy0 / cycles, pct1 = 100.0 * busy1 / cycles;
  double per_block = double(busy0 + busy1) / blocks;
  uint32_t iterations = uint32_t(env.jobs[0]->key("iter"));
  printf("THROUGHPUT blocks %u decoded %u cycles %u\n", blocks, decoded, cycles);
  printf("THROUGHPUT decoded %.3f Gb/s at 333 MHz (target >= 4.0)\n", gbps);
  printf("THROUGHPUT engine 0 busy %.1f%%, engine 1 busy %.1f%% (target >= 85%% each)\n", pct0, pct1);
  printf("THROUGHPUT %.0f engine cycles per block, %.1f per iteration (budget about 910 and 114)\n", per_block,
         per_block / iterations);
  if (decoded != blocks) env.sim.fail("BLOCKS_DECODED is %u after %u blocks", decoded, blocks);
  check_decode_spans(env);
  env.finish();
  bool met = gbps >= 4.0 && pct0 >= 85.0 && pct1 >= 85.0;
  if (!met) {
    printf("FAIL %s: throughput target missed\n", env.sim.test_name.c_str());
    fflush(stdout);
    std::_Exit(1);
  }
}

// ENGINE BUSY UNDER WRITE BACKPRESSURE
// The throughput run's 200 blocks with random W and B backpressure and three windows in
// which WREADY stays low, so decoded blocks wait for room in the output buffer. In a window
// the engines can count only the decode and read-out of blocks already inside the block:
// those with an LLR read issued before the window ends and a payload not yet acknowledged
// when it began. Each such block adds at most the run's mean busy cycles per block, since
// the 200 blocks are alike and their decode does not depend on memory timing.
void test_throughput_stall(Env& env) {
  start_case(env, 5);
  env.set_memory_throughput();
  env.axi.config.write_latency_max = 200;
  env.axi.config.wready = 0.5;
  env.axi.config.bvalid = 0.5;
  env.use_irq = false;
  static constexpr uint64_t kWindowCycles = 12000;
  static constexpr int kWindowStarts[] = {40, 100, 160};  // blocks out before each window

  // Block r of job j: LLRs at llr_addr + r E, payload bytes from r (K' - 24) / 8
  struct Block {
    Range llr, out;
    uint64_t first_read = 0;
    uint64_t bytes_left = 0;
    uint64_t out_cycle = 0;
  };
  std::vector<Block> blocks;
  for (auto& job : env.jobs) {
    uint64_t c = job->key("c"), e = job->key("g") / c, tb_bytes = job->key("tbs") / 8;
    uint64_t per_block = (job->key("tbs") + 24) / c;
    for (uint64_t r = 0; r < c; r++) {
      Block block;
      block.llr = {job->key("llr_addr") + r * e, job->key("llr_addr") + (r + 1) * e};
      uint64_t lo = r * per_block / 8, hi = std::min(tb_bytes, (r + 1) * per_block / 8);
      block.out = {job->key("out_addr") + lo, job->key("out_addr") + hi};
      block.bytes_left = hi - lo;
      blocks.push_back(block);
    }
  }
  uint64_t first_llr = 0, last_payload = 0;
  int blocks_out = 0;
  env.axi.on_read_issue = [&](int id, uint64_t address, int beats) {
    if (id != 1) return;
    if (!first_llr) first_llr = env.sim.cycle;
    for (auto& block : blocks)
      if (!block.first_read && block.llr.overlaps(address, address + 64ull * beats)) block.first_read = env.sim.cycle;
  };
  auto done_before = env.axi.on_write_done;
  env.axi.on_write_done = [&, done_before](const WriteBurst& burst) {
    done_before(burst);
    if (burst.id != 2 || burst.resp) return;
    last_payload = env.sim.cycle;
    for (auto& block : blocks) {
      if (!block.bytes_left || !block.out.overlaps(burst.address, burst.address + 64ull * burst.beats)) continue;
      for (int beat = 0; beat < burst.beats; beat++)
        for (int k = 0; k < 64; k++) {
          uint64_t address = burst.address + 64ull * beat + k;
          if ((burst.strobe[beat] >> k & 1) && address >= block.out.lo && address < block.out.hi) block.bytes_left--;
        }
      if (!block.bytes_left) {
        block.out_cycle = env.sim.cycle;
        blocks_out++;
      }
    }
  };

  struct Window {
    uint64_t begin = 0, end = 0;
    uint32_t busy0 = 0, busy1 = 0, delta0 = 0, delta1 = 0;
    int inside = 0;
  };
  std::vector<Window> windows;
  env.regs.write(SFEC_PERF_CTRL, 1);
  std::vector<Job*> list = all_jobs(env);
  for (Job* job : list) env.post(*job);
  env.rings[0]->doorbell();
  uint64_t limit = env.sim.cycle + env.sim.watchdog;
  auto all_done = [&] { return std::all_of(list.begin(), list.end(), [](Job* job) { return job->done; }); };
  while (!all_done()) {
    if (env.sim.cycle > limit) env.sim.fail("jobs did not complete within %llu cycles", (unsigned long long)env.sim.watchdog);
    if (windows.size() < std::size(kWindowStarts) && blocks_out >= kWindowStarts[windows.size()]) {
      Window window;
      window.busy0 = env.regs.read(SFEC_ENGINE0_BUSY);
      window.busy1 = env.regs.read(SFEC_ENGINE1_BUSY);
      window.begin = env.sim.cycle;
      double wready = env.axi.config.wready;
      env.axi.config.wready = 0.0;
      env.sim.run(kWindowCycles);
      window.delta0 = env.regs.read(SFEC_ENGINE0_BUSY) - window.busy0;
      window.delta1 = env.regs.read(SFEC_ENGINE1_BUSY) - window.busy1;
      window.end = env.sim.cycle;
      env.axi.config.wready = wready;
      for (auto& block : blocks)
        window.inside += block.first_read && block.first_read < window.end &&
                         !(block.out_cycle && block.out_cycle < window.begin);
      windows.push_back(window);
    }
    env.service_all();
  }
  env.axi.on_read_issue = nullptr;
  env.axi.on_write_done = done_before;
  const char* name = env.sim.test_name.c_str();
  if (env.regs.read(SFEC_BLOCKS_DECODED) != blocks.size())
    env.sim.fail("BLOCKS_DECODED is %u after %zu blocks", env.regs.last_rdata, blocks.size());
  uint32_t cycles = env.regs.read(SFEC_CYCLE_COUNT);
  uint32_t busy0 = env.regs.read(SFEC_ENGINE0_BUSY), busy1 = env.regs.read(SFEC_ENGINE1_BUSY);
  if (windows.size() != std::size(kWindowStarts)) env.sim.fail("only %zu of the stall windows were opened", windows.size());

  double per_block = double(busy0 + busy1) / blocks.size();
  printf("%s %zu blocks, %u cycles, %.3f Gb/s, engine 0 busy %.1f%%, engine 1 busy %.1f%%, %.0f busy cycles per block\n",
         name, blocks.size(), cycles, 8424.0 * blocks.size() * 333e6 / cycles / 1e9, 100.0 * busy0 / cycles,
         100.0 * busy1 / cycles, per_block);
  if (first_llr == 0 || last_payload < first_llr) env.sim.fail("no LLR read or payload write in the run");
  if (busy0 > last_payload - first_llr || busy1 > last_payload - first_llr)
    env.sim.fail("an engine counts more busy cycles than the %llu from the first LLR read to the last payload write",
                 (unsigned long long)(last_payload - first_llr));
  for (size_t w = 0; w < windows.size(); w++) {
    const Window& window = windows[w];
    uint64_t length = window.end - window.begin;
    double bound = window.inside * per_block;
    printf("%s window %zu: WREADY low for %llu cycles, %d blocks inside, engine 0 +%u, engine 1 +%u, bound %.0f for "
           "both\n",
           name, w, (unsigned long long)length, window.inside, window.delta0, window.delta1, bound);
    if (window.delta0 > length + 8 || window.delta1 > length + 8)
      env.sim.fail("window %zu: an engine counts more busy cycles than the window has", w);
    if (window.delta0 + window.delta1 > bound)
      env.sim.fail("window %zu: the engines count %u busy cycles while WREADY was low, more than the %.0f that the %d "
                   "blocks inside can take at %.0f cycles each",
                   w, window.delta0 + window.delta1, bound, window.inside, per_block);
  }
  env.finish();
}

// Retransmissions of the throughput run's blocks. The RV0 pass fills the soft buffers and is
// not timed. The counters are cleared before the RV2 pass is posted.
void test_throughput_retx(Env& env) {
  start_case(env, 5);
  env.set_memory_throughput();
  env.doorbell_batch = 32;
  std::vector<Job*> fill, retx;
  for (auto& job : env.jobs) (job->key("combine") ? retx : fill).push_back(job.get());
  if (fill.empty() || retx.empty()) env.sim.fail("the case needs RV0 jobs and combining RV2 jobs");
  env.run_jobs(fill, env.sim.watchdog);
  uint32_t blocks = 0;
  for (Job* job : retx) blocks += uint32_t(job->key("c"));
  uint32_t decoded_before = env.regs.read(SFEC_BLOCKS_DECODED);
  env.regs.write(SFEC_PERF_CTRL, 1);
  env.run_jobs(retx, env.sim.watchdog);
  uint32_t cycles = env.regs.read(SFEC_CYCLE_COUNT);
  uint32_t busy0 = env.regs.read(SFEC_ENGINE0_BUSY);
  uint32_t busy1 = env.regs.read(SFEC_ENGINE1_BUSY);
  uint32_t decoded = env.regs.read(SFEC_BLOCKS_DECODED);
  double gbps = 8424.0 * blocks * 333e6 / cycles / 1e9;
  double pct0 = 100.0 * busy0 / cycles, pct1 = 100.0 * busy1 / cycles;
  printf("THROUGHPUT-RETX %u RV2 blocks after %u RV0 blocks, %u cycles\n", blocks, decoded_before, cycles);
  printf("THROUGHPUT-RETX decoded %.3f Gb/s at 333 MHz (target >= 4.0)\n", gbps);
  printf("THROUGHPUT-RETX engine 0 busy %.1f%%, engine 1 busy %.1f%% (target >= 85%% each)\n", pct0, pct1);
  printf("THROUGHPUT-RETX %.0f cycles per block\n", double(cycles) / blocks);
  if (decoded != blocks) env.sim.fail("BLOCKS_DECODED is %u after %u retransmitted blocks", decoded, blocks);
  env.finish();
  if (!(gbps >= 4.0 && pct0 >= 85.0 && pct1 >= 85.0)) {
    printf("FAIL %s: throughput target missed\n", env.sim.test_name.c_str());
    fflush(stdout);
    std::_Exit(1);
  }
}

const std::vector<TestEntry> kTests = {
    {"regs", test_regs, 200000},
    {"rings-invalid", test_rings_invalid, 400000},
    {"dec-single", test_case, 400000},
    {"dec-multi", test_case, 600000},
    {"dec-c152", test_case_latency, 3000000},
    {"dec-qm", test_case_hostile, 600000},
    {"dec-rv", test_case, 600000},
    {"dec-lbrm", test_case, 600000},
    {"dec-bg2-short", test_case, 400000},
    {"dec-z2", test_case_fast, 400000},
    {"dec-z384", test_case, 600000},
    {"dec-zsweep", test_case_fast, 2000000},
    {"harq-b2b", test_case_hostile, 1000000},
    {"invalid", test_invalid, 600000},
    {"err-desc-fetch", test_err_desc_fetch, 1000000},
    {"err-llr-read", test_err_llr_read, 600000},
    {"err-harq-read", test_poison_harq_read, 800000},
    {"err-harq-write", test_poison_harq_write, 800000},
    {"err-payload-write", test_err_payload_write, 600000},
    {"err-cpl-write", test_err_cpl_write, 1000000},
    {"poison-sticky", test_poison_sticky, 2000000},
    {"reset-alone", test_reset_alone, 400000},
    {"reset-mid", test_reset_mid, 1500000},
    {"reset-first-access", test_reset_first_access, 400000},
    {"reset-one-cycle", test_reset_one_cycle, 3000000},
    {"mix-1", [](Env& env) { test_mix(env, true); }, 3000000},
    {"mix-2", [](Env& env) { test_mix(env, false); }, 3000000},
    {"mix-3", [](Env& env) { test_mix(env, true); }, 3000000},
    {"mix-errors", test_mix_errors, 3000000},
    {"throughput", test_throughput, 1500000},
    {"cycles-46", test_decode_spans, 600000},
    {"throughput-retx", test_throughput_retx, 3000000},
    {"throughput-stall", test_throughput_stall, 1500000},
    {"dr1-retx-latency", test_dr1, 2000000},
    {"dr2-rv3-wrap", test_case, 600000},
    {"dr2-e-above-3ncb", test_case, 600000},
    {"dr3-packed-rows", test_case_fast, 600000},
    {"dr4-packed-error", test_err_llr_read, 600000},
    {"dr5-poison-harq-write", test_poison_harq_write, 1000000},
    {"dr5-poison-llr-read", test_poison_llr_read, 1000000},
    {"dr6-unequal-e", test_case, 1500000},
    {"dr9-early-term", test_early_term, 2000000},
    {"rev2-span", test_rev2_span, 1500000},
    {"rev2-own-read", test_own_read, 1500000},
    {"rev2-late-payload-error", test_late_payload_error, 1000000},
    {"rev2-rep-order", test_case, 400000},
    {"rev2-payload-error-early", test_early_payload_error, 1500000},
    {"pdec-modes", test_pdec_case, 1500000},
    {"pdec-sizes", test_pdec_hostile, 1500000},
    {"pdec-pc", test_pdec_case, 1000000},
    {"pdec-crc-fail", test_pdec_crc_fail, 1000000},
    {"pdec-invalid", test_pdec_invalid, 600000},
    {"pdec-err-llr-read", test_pdec_err_llr_read, 1000000},
    {"pdec-err-payload-write", test_pdec_err_payload_write, 1000000},
    {"pdec-reset-mid", test_pdec_reset_mid, 1500000},
    {"pdec-mix", test_pdec_mix, 3000000},
    {"enc-basic", test_encode_case, 600000},
    {"enc-zsweep-bg1", test_encode_case, 2000000},
    {"enc-zsweep-bg2", test_encode_case, 2000000},
    {"enc-qm", test_encode_hostile, 1000000},
    {"enc-rv", test_encode_case, 1000000},
    {"enc-lbrm", test_encode_case, 1000000},
    {"enc-multi", test_encode_case, 1500000},
    {"enc-c152", test_encode_case, 4000000},
    {"enc-bg2-short", test_encode_case, 400000},
    {"enc-crc16", test_encode_case, 400000},
    {"enc-invalid", test_encode_invalid, 600000},
    {"enc-bounds", test_encode_bounds, 40000},
    {"enc-cpl-hold", test_encode_cpl_hold, 400000},
    {"enc-err-read", test_encode_err_read, 1000000},
    {"enc-err-write", test_encode_err_write, 1000000},
    {"enc-reset-mid", test_encode_reset, 2000000},
    {"enc-mix", test_encode_mix, 3000000},
    {"dr1-all-rings", test_dr1_all_rings, 4000000},
    {"gate", test_gate, 200000},
    {"enc-loop", test_encode_loop, 1500000},
    {"enc-cycles", test_encode_cycles, 1500000},
    {"penc-a", test_encode_case, 1500000},
    {"penc-al", test_encode_case, 600000},
    {"penc-pbch", test_encode_case, 400000},
    {"penc-rnti", test_encode_case, 400000},
    {"penc-e", test_encode_case, 600000},
    {"penc-invalid", test_encode_invalid, 600000},
    {"penc-err-write", test_encode_err_write, 600000},
    {"penc-reset-mid", test_encode_reset, 1500000},
    {"penc-mix", test_encode_mix, 2000000},
    {"cpl-window", test_cpl_window, 1500000},
    {"dr1-all-slots", test_all_slots, 3000000},
    {"doorbell-storm", test_doorbell_storm, 400000},
    {"enc-short", test_encode_case, 8000},
    {"dispatch-hold-z96", test_dispatch_hold, 400000},
    {"dispatch-hold-z192", test_dispatch_hold, 400000},
    {"aw-waits-w", test_aw_waits_w, 600000},
};

}  // namespace

int run_test(Env& env, const std::string& name) {
  if (run_entry(env, kTests, name) || run_harq_test(env, name)) return 0;
  printf("FAIL %s: no such test\n", name.c_str());
  return 1;
}
