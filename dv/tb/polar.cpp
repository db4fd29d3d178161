#include <algorithm>
#include <cstring>

#include "polar.h"
#include "sfec_regs.h"

namespace {

Range llr_range(const Job& job) { return {job.key("llr_addr"), job.key("llr_addr") + job.key("e")}; }
Range out_range(const Job& job) { return {job.key("out_addr"), job.key("out_addr") + (job.key("a") + 7) / 8}; }

void start(Env& env, int size_log2 = 4) { start_case(env, size_log2, kPolarJobs); }

}  // namespace

// CASE LOADING
// Lines "polar name=... a=... e=... llr_addr=... out_addr=..." come from dv/tests/polar_image.py.
void load_polar_jobs(Env& env) {
  env.read_manifest([&](const std::string& kind, const Fields& fields) {
    if (kind != "polar") return;
    Job& job = env.add_job(fields);
    job.ring = 2;
    job.polar = true;
    job.expect_ok = job.key("expect_ok");
    if (job.keys.count("status")) job.expect_status = int(job.key("status"));
    sfec::PolarDecodeDescriptor d;
    d.cookie = uint16_t(0x6000 + job.id * 5);
    d.payload_bits = uint32_t(job.key("a"));
    d.coded_bits = uint32_t(job.key("e"));
    d.llr_addr = job.key("llr_addr");
    d.out_addr = job.key("out_addr");
    auto raw = d.pack();
    for (int w = 0; w < 16; w++) std::memcpy(&job.desc[w], &raw[4 * w], 4);
  });
}

// OWNERSHIP
void grant_polar(Env& env, Job& job) {
  if (job.trap) {
    for (const char* key : {"llr_addr", "out_addr"}) {
      uint64_t base = job.key(key) & ~(kTrapSize - 1);
      env.axi.traps.push_back({{base, base + kTrapSize}, -1, true, true, "the buffers of invalid job " + job.name});
    }
    job.expect_status = SFEC_STATUS_INVALID_PARAM;
    return;
  }
  // A job that fails its checks, the build's largest code among them, may touch no buffer
  if (!sfec::plan_polar_decode(desc_bytes(job.desc).data(), env.sizes).valid) return;
  env.axi.read_windows.push_back({llr_range(job), kPolarDecodeId, job.id});
  job.write_ranges.push_back(out_range(job));
  env.axi.windows.push_back({out_range(job), kPolarDecodeId, job.id});
}

// COMPLETION CHECK
void check_polar(Env& env, Job& job, const Completion& completion) {
  const char* name = job.name.c_str();
  auto raw = desc_bytes(job.desc);
  sfec::JobErrors errors;
  for (auto& rule : env.axi.errors)
    if (rule.owner == job.id && rule.hits > 0) (rule.write ? errors.payload_write : errors.llr_read) = true;

  sfec::MemReader reader = [&env](uint64_t address, uint8_t* data, size_t count) {
    env.shadow.read_block(address, count, data);
  };
  sfec::PolarJobResult model = sfec::run_polar_decode_job(raw.data(), job.index, reader, errors, env.sizes);
  const sfec::JobResult& result = model.job;
  int status = int(result.status);
  uint32_t got_status = completion.words[0] >> 16 & 0xFF;

  for (int w = 0; w < 16; w++) {
    uint32_t want;
    std::memcpy(&want, &result.record[4 * w], 4);
    bool defined = w < 2 || w >= 10 || result.result_defined;
    if (defined && completion.words[w] != want)
      env.sim.fail("job %s (ring 2 index %u): completion word %d is 0x%08x, the model gives 0x%08x (model status %d, "
                   "design %u)",
                   name, job.index, w, completion.words[w], want, status, got_status);
  }
  if (job.expect_status >= 0 && status != job.expect_status)
    env.sim.fail("job %s: the model gives status %d where the test expects %d", name, status, job.expect_status);
  if (job.expect_ok && status != SFEC_STATUS_OK)
    env.sim.fail("job %s: the case needs a decode that passes, the model gives status %d", name, status);
  if (job.key("no_paths"))
    for (size_t s = 0; s < model.segments.size(); s++)
      if (model.segments[s].crc_paths != 0)
        env.sim.fail("job %s: the case needs every path to fail its CRC, the model keeps %u passing paths in segment "
                     "%zu",
                     name, model.segments[s].crc_paths, s);

  std::string segments;
  for (const auto& segment : model.segments)
    segments += " " + std::to_string(segment.crc_ok) + "/" + std::to_string(segment.metric) + "/" +
                std::to_string(segment.crc_paths);
  env.sim.note("job %s: status %d, N %u, segments (crc_ok/metric/crc_paths)%s, %llu cycles from post to completion",
               name, status, model.plan.code.n, segments.c_str(),
               (unsigned long long)(env.sim.cycle - job.post_cycle));

  // Figures the case generator computed from the specification
  if (status == SFEC_STATUS_OK || status == SFEC_STATUS_CRC_FAIL) {
    uint32_t w2 = completion.words[2];
    uint32_t k = completion.words[3] >> 20 & 0x7FF;
    if ((w2 & 3) != job.key("c") || (w2 >> 8 & 0xF) != job.key("log2_n") || k != job.key("k"))
      env.sim.fail("job %s: num_seg %u, log2_n %u and K %u, the generator computes %llu, %llu and %llu", name, w2 & 3,
                   w2 >> 8 & 0xF, k, (unsigned long long)job.key("c"), (unsigned long long)job.key("log2_n"),
                   (unsigned long long)job.key("k"));
  }

  // Payload against the model, and against the transmitted message when the case asks for it
  if (status != SFEC_STATUS_OK && status != SFEC_STATUS_CRC_FAIL) {
    for (auto& range : job.write_ranges) env.shadow.copy_from(env.memory, range.lo, range.hi - range.lo);
    return;
  }
  const sfec::MemWrite& write = result.writes.at(0);
  Range range = out_range(job);
  if (write.addr != range.lo || write.data.size() != range.hi - range.lo)
    env.sim.fail("job %s: the model writes %zu bytes at 0x%010llx, the harness expects %llu at 0x%010llx", name,
                 write.data.size(), (unsigned long long)write.addr, (unsigned long long)(range.hi - range.lo),
                 (unsigned long long)range.lo);
  auto got = env.memory.bytes(range.lo, write.data.size());
  for (size_t i = 0; i < got.size(); i++)
    if (got[i] != write.data[i])
      env.sim.fail("job %s: payload byte %zu is 0x%02x, the model gives 0x%02x", name, i, got[i], write.data[i]);
  env.shadow.write_block(write.addr, write.data.size(), write.data.data());
  if (job.expect_ok && job.keys.count("payload_file") && got != read_case_file(env, job.keys["payload_file"]))
    env.sim.fail("job %s: status OK but the payload differs from the transmitted message", name);
}

// TESTS
void test_pdec_case(Env& env) { run_case(env, kPolarJobs); }

void test_pdec_hostile(Env& env) { run_case(env, kPolarJobs, true); }

void test_pdec_crc_fail(Env& env) {
  start(env);
  for (auto& job : env.jobs)
    if (job->key("no_paths")) job->expect_status = SFEC_STATUS_CRC_FAIL;
  env.run(env.sim.watchdog);
  env.finish();
}

void test_pdec_invalid(Env& env) {
  start(env);
  size_t traps = 0;
  for (auto& job : env.jobs) traps += job->trap;
  if (traps == 0) env.sim.fail("the case has no invalid descriptor");
  env.run(env.sim.watchdog);
  env.finish();
}

void test_pdec_err_llr_read(Env& env) {
  start(env);
  Job& victim = env.job("bad");
  run_with_error(env, victim, false, kPolarDecodeId, llr_range(victim), int(victim.key("err_skip")), 2);
}

void test_pdec_err_payload_write(Env& env) {
  start(env);
  Job& victim = env.job("bad");
  run_with_error(env, victim, true, kPolarDecodeId, out_range(victim), 0, 3);
}

// Resets while ring 2 jobs are decoding, each followed by a register read in its first
// cycle. Jobs in flight are posted again afterwards.
void test_pdec_reset_mid(Env& env) {
  start(env);
  std::vector<Job*> list = all_jobs(env);
  for (int round = 0; round < 2; round++) {
    for (Job* job : list)
      if (!job->posted && env.rings[job->ring]->room()) env.post(*job);
    for (auto& ring : env.rings) ring->doorbell();
    uint64_t limit = env.sim.cycle + 200000;
    bool polar_read = false;
    while (!polar_read && env.sim.cycle < limit) {
      polar_read = env.sim.top->m_axi_arvalid && env.sim.top->m_axi_arready && env.sim.top->m_axi_arid == kPolarDecodeId;
      env.sim.step();
    }
    if (!polar_read) env.sim.fail("no polar LLR read was issued before the reset");
    uint64_t when = env.sim.cycle + env.sim.uniform(100, 1500);
    while (env.sim.cycle < when) env.service_all();
    std::string running;
    for (Job* job : list)
      if (job->posted && !job->done) running += " " + job->name;
    env.sim.note("reset %d with %zu memory transactions outstanding and jobs%s in flight", round,
                 env.axi.outstanding(), running.c_str());
    env.sim.apply_reset(int(env.sim.uniform(1, 10)));
    env.regs.no_gaps_once = true;
    env.regs.start_read(SFEC_RING_BASE(2) + SFEC_RING_CPL_PROD);
    env.sim.wait_until([&] { return !env.regs.busy(); }, 100, "the first access after reset");
    if (env.regs.last_rresp != 0 || env.regs.last_rdata != 0)
      env.sim.fail("first read after reset returned 0x%08x, response %d", env.regs.last_rdata, env.regs.last_rresp);
    list = repost_after_reset(env, list);
    allow_ids(env, {kPolarDecodeId}, {kPolarDecodeId});
  }
  env.run_jobs(list, env.sim.watchdog);
  env.finish();
}

void test_pdec_mix(Env& env) {
  start(env, 3);
  env.set_memory_hostile();
  std::vector<Job*> list = all_jobs(env);
  std::shuffle(list.begin(), list.end(), env.sim.rng);
  env.doorbell_batch = 1 + uint32_t(env.sim.uniform(0, 4));
  env.run_jobs(list, env.sim.watchdog);
  env.finish();
}
