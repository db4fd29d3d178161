#include <algorithm>
#include <cmath>
#include <cstring>
#include <sstream>

#include "encode.h"
#include "sfec_regs.h"

namespace {

Range out_range(const Job& job) { return {job.key("out_addr"), job.key("out_addr") + job.key("out_bytes")}; }
Range in_range(const Job& job) { return {job.key("in_addr"), job.key("in_addr") + job.key("in_bytes")}; }

uint32_t status_of(const Job& job) { return job.record[0] >> 16 & 0xFF; }

void start(Env& env, int size_log2 = 4) { start_case(env, size_log2, kEncodeJobs); }

std::vector<Job*> encode_jobs(Env& env) {
  std::vector<Job*> list;
  for (auto& job : env.jobs)
    if (job->encode) list.push_back(job.get());
  return list;
}

std::vector<Job*> decode_jobs(Env& env) {
  std::vector<Job*> list;
  for (auto& job : env.jobs)
    if (!job->encode && job->ring == 0) list.push_back(job.get());
  return list;
}

}  // namespace

// CASE LOADING
// Lines of the form "encode name=... ring=... desc=w0,...,w15" come from the encode generator.
void load_encode_jobs(Env& env) {
  env.read_manifest([&](const std::string& kind, const Fields& fields) {
    if (kind != "encode") return;
    Job& job = env.add_job(fields);
    job.ring = int(job.key("ring"));
    job.encode = true;
    std::istringstream desc(job.keys["desc"]);
    std::string hex;
    for (int w = 0; w < 16; w++) {
      if (!std::getline(desc, hex, ',')) env.sim.fail("job %s: descriptor has fewer than 16 words", job.name.c_str());
      job.desc[w] = uint32_t(std::stoul(hex, nullptr, 16));
    }
    if (job.ring != 1 && job.ring != 3) env.sim.fail("job %s: encode jobs run on rings 1 and 3", job.name.c_str());
  });
}

// OWNERSHIP
void grant_encode(Env& env, Job& job) {
  if (job.trap) {
    for (const char* key : {"in_addr", "out_addr"}) {
      uint64_t base = job.key(key);
      env.axi.traps.push_back({{base, base + kTrapSize}, -1, true, true, "the buffers of invalid job " + job.name});
    }
    return;
  }
  if (job.ring == 1) {
    env.axi.read_windows.push_back({in_range(job), kEncodeId, job.id});
    job.write_ranges.push_back(out_range(job));
    env.axi.windows.push_back({out_range(job), kEncodeId, job.id});
  } else {
    job.write_ranges.push_back(out_range(job));
    env.axi.windows.push_back({out_range(job), kPolarEncodeWriteId, job.id});
  }
}

// CODED-BIT WRITES
// Bursts of one ID return their B responses in AW order, so each ID keeps the owners of its
// bursts in that order. A burst belongs to the one job in flight whose buffer it overlaps.
void encode_write_issued(Env& env, int id, uint64_t address, int beats) {
  if (id != kEncodeId && id != kPolarEncodeWriteId) return;
  int ring = id == kEncodeId ? 1 : 3;
  Range burst{address, address + 64ull * beats};
  Job* owner = nullptr;
  for (auto& job : env.jobs) {
    if (!job->encode || job->ring != ring || !job->posted || job->done || job->trap || job->fetch_error) continue;
    if (!out_range(*job).overlaps(burst.lo, burst.hi)) continue;
    if (job->completion_issued)
      env.sim.fail("job %s: coded-bit write at 0x%010llx (%d beats) issued after its completion record",
                   job->name.c_str(), (unsigned long long)address, beats);
    if (owner)
      env.sim.fail("coded-bit write at 0x%010llx overlaps the buffers of jobs %s and %s", (unsigned long long)address,
                   owner->name.c_str(), job->name.c_str());
    owner = job.get();
  }
  if (!owner)
    env.sim.fail("write of ID %d at 0x%010llx (%d beats) overlaps the coded-bit buffer of no job in flight", id,
                 (unsigned long long)address, beats);
  if (owner->byte_writes.empty()) owner->byte_writes.assign(owner->key("out_bytes"), 0);
  owner->writes_awaiting_response++;
  env.coded_writes[id].push_back(owner);
}

void encode_write_done(Env& env, const WriteBurst& burst) {
  if (burst.id != kEncodeId && burst.id != kPolarEncodeWriteId) return;
  auto& owners = env.coded_writes[burst.id];
  if (owners.empty()) env.sim.fail("B response of ID %d with no coded-bit write awaiting it", burst.id);
  Job& job = *owners.front();
  owners.pop_front();
  job.writes_awaiting_response--;
  job.last_coded_response = env.sim.cycle;
  Range range = out_range(job);
  for (int beat = 0; beat < burst.beats; beat++)
    for (int k = 0; k < 64; k++) {
      if (!(burst.strobe[beat] >> k & 1)) continue;
      uint64_t address = burst.address + 64ull * beat + k;
      if (!range.contains(address, address + 1))
        env.sim.fail("job %s: coded-bit write to byte 0x%010llx, outside its buffer 0x%010llx..0x%010llx",
                     job.name.c_str(), (unsigned long long)address, (unsigned long long)range.lo,
                     (unsigned long long)range.hi);
      job.byte_writes[address - range.lo]++;
    }
}

// The completion record may only be written once every coded-bit write of its job has its
// B response, whatever the job's status. A record whose W beat came ahead of its AW was
// written from that beat on.
void encode_completion_issued(Env& env, Job& job, uint64_t issue_cycle) {
  if (job.trap || job.fetch_error) return;
  job.completion_issued = true;
  if (job.writes_awaiting_response)
    env.sim.fail("job %s: completion record issued while %u of its coded-bit writes await their B response",
                 job.name.c_str(), job.writes_awaiting_response);
  if (job.last_coded_response >= issue_cycle)
    env.sim.fail("job %s: completion record written from cycle %llu, but a coded-bit write had its B response in "
                 "cycle %llu",
                 job.name.c_str(), (unsigned long long)issue_cycle, (unsigned long long)job.last_coded_response);
  job.bytes_before_completion = 0;
  job.byte_writes_before_completion = 0;
  for (uint32_t count : job.byte_writes) {
    job.bytes_before_completion += count > 0;
    job.byte_writes_before_completion += count;
  }
}

// COMPLETION CHECK
void check_encode(Env& env, Job& job, const Completion& completion) {
  const char* name = job.name.c_str();
  auto raw = desc_bytes(job.desc);
  sfec::JobErrors errors;
  for (auto& rule : env.axi.errors)
    if (rule.owner == job.id && rule.hits > 0) (rule.write ? errors.payload_write : errors.llr_read) = true;

  sfec::MemReader reader = [&env](uint64_t address, uint8_t* data, size_t count) {
    env.shadow.read_block(address, count, data);
  };
  sfec::JobResult result = job.ring == 1 ? sfec::run_ldpc_encode_job(raw.data(), job.index, reader, errors)
                                         : sfec::run_polar_encode_job(raw.data(), job.index, errors);
  int status = int(result.status);
  uint32_t got_status = completion.words[0] >> 16 & 0xFF;

  for (int w = 0; w < 16; w++) {
    uint32_t want;
    std::memcpy(&want, &result.record[4 * w], 4);
    bool defined = w < 2 || w >= 10 || result.result_defined;
    if (defined && completion.words[w] != want)
      env.sim.fail("job %s (ring %d index %u): completion word %d is 0x%08x, the model gives 0x%08x (model status %d, "
                   "design %u)",
                   name, job.ring, job.index, w, completion.words[w], want, status, got_status);
  }
  if (job.expect_status >= 0 && status != job.expect_status)
    env.sim.fail("job %s: the model gives status %d where the test expects %d", name, status, job.expect_status);
  if (job.trap && status != SFEC_STATUS_INVALID_PARAM)
    env.sim.fail("job %s: invalid descriptor completed with status %d", name, status);
  if (!job.trap && !errors.payload_write && !errors.llr_read && status != SFEC_STATUS_OK)
    env.sim.fail("job %s: the generator built a valid job, the model gives status %d", name, status);

  // Result fields against the generator's own computation
  if (status == SFEC_STATUS_OK) {
    uint32_t w2 = completion.words[2];
    if (job.ring == 1 && (w2 >> 8 & 0xFF) != job.key("c"))
      env.sim.fail("job %s: num_cb %u, the generator computes %llu", name, w2 >> 8 & 0xFF,
                   (unsigned long long)job.key("c"));
    if (job.ring == 3 && ((w2 & 0xF) != job.key("log2_n") || (w2 >> 16 & 0xFF) != job.key("k")))
      env.sim.fail("job %s: log2_n %u and K %u, the generator computes %llu and %llu", name, w2 & 0xF, w2 >> 16 & 0xFF,
                   (unsigned long long)job.key("log2_n"), (unsigned long long)job.key("k"));
  }

  // Coded bits against the model and against py3gpp
  if (status != SFEC_STATUS_OK) {
    for (auto& range : job.write_ranges) env.shadow.copy_from(env.memory, range.lo, range.hi - range.lo);
    return;
  }
  if (result.writes.size() != 1) env.sim.fail("job %s: the model gives %zu writes", name, result.writes.size());
  const sfec::MemWrite& write = result.writes[0];
  Range range = out_range(job);
  if (write.addr != range.lo || write.data.size() != range.hi - range.lo)
    env.sim.fail("job %s: the model writes %zu bytes at 0x%010llx, the generator %llu at 0x%010llx", name,
                 write.data.size(), (unsigned long long)write.addr, (unsigned long long)(range.hi - range.lo),
                 (unsigned long long)range.lo);
  uint64_t buffer_bytes = range.hi - range.lo;
  if (job.bytes_before_completion != buffer_bytes)
    env.sim.fail("job %s: %llu of the %llu bytes of its coded-bit buffer were written before its completion record",
                 name, (unsigned long long)job.bytes_before_completion, (unsigned long long)buffer_bytes);
  // The encoder has no reason to write a byte twice, so a second write counts as an error
  if (job.byte_writes_before_completion != buffer_bytes)
    env.sim.fail("job %s: %llu byte writes to its coded-bit buffer of %llu bytes", name,
                 (unsigned long long)job.byte_writes_before_completion, (unsigned long long)buffer_bytes);
  std::vector<uint8_t> expected = read_case_file(env, job.keys["expect"]);
  if (expected != write.data) env.sim.fail("job %s: the model's coded bits differ from py3gpp's", name);
  env.shadow.write_block(write.addr, write.data.size(), write.data.data());
  uint64_t wrong = 0, first = 0, last = 0;
  for (uint64_t a = range.lo; a < range.hi; a++) {
    uint8_t diff = expected[a - range.lo] ^ env.memory.read(a);
    for (int bit = 0; bit < 8; bit++) {
      if (!(diff >> (7 - bit) & 1)) continue;
      uint64_t index = 8 * (a - range.lo) + bit;
      if (!wrong++) first = index;
      last = index;
    }
  }
  if (wrong) {
    uint64_t byte = first / 8;
    env.sim.fail("job %s: %llu of %llu coded bits differ from py3gpp and the model, bits %llu to %llu; byte %llu is "
                 "0x%02x, expected 0x%02x",
                 name, (unsigned long long)wrong, (unsigned long long)(8 * (range.hi - range.lo)),
                 (unsigned long long)first, (unsigned long long)last, (unsigned long long)byte,
                 env.memory.read(range.lo + byte), expected[byte]);
  }
  env.compared_bytes += range.hi - range.lo;
}

// TESTS
void test_encode_case(Env& env) { run_case(env, kEncodeJobs); }

void test_encode_hostile(Env& env) { run_case(env, kEncodeJobs, true); }

void test_encode_invalid(Env& env) {
  start(env);
  for (Job* job : encode_jobs(env))
    if (job->trap) job->expect_status = SFEC_STATUS_INVALID_PARAM;
  env.run(env.sim.watchdog);
  env.finish();
}

// An error response on the payload read of job "bad"; the jobs after it must be unaffected.
void test_encode_err_read(Env& env) {
  start(env);
  Job& victim = env.job("bad");
  run_with_error(env, victim, false, kEncodeId, in_range(victim), int(victim.key("err_skip")), 2);
}

// An error response on a coded-bit write of every job named "bad..."
void test_encode_err_write(Env& env) {
  start(env);
  int victims = 0;
  for (Job* job : encode_jobs(env)) {
    if (job->name.rfind("bad", 0) != 0) continue;
    job->expect_status = SFEC_STATUS_AXI_ERROR;
    int id = job->ring == 1 ? kEncodeId : kPolarEncodeWriteId;
    add_error(env, true, id, out_range(*job), job->id, int(job->key("err_skip")), uint8_t(2 + victims % 2));
    victims++;
  }
  if (!victims) env.sim.fail("the case names no job bad");
  env.run(env.sim.watchdog);
  require_hit(env);
  env.finish();
}

// Slow and reordered write responses expose a completion that does not wait for them. The
// case must hold one-block TBs and, for each base graph, a multi-block TB whose blocks each
// send every column of the circular buffer. Jobs bad_first and bad_last get SLVERR on the
// burst that holds the first or the last byte of their buffer.
void test_encode_bounds(Env& env) {
  start(env);
  env.set_memory_hostile();
  for (const char* name : {"bad_first", "bad_last"}) {
    Job& victim = env.job(name);
    victim.expect_status = SFEC_STATUS_AXI_ERROR;
    Range range = out_range(victim);
    uint64_t byte = victim.name == "bad_last" ? range.hi - 1 : range.lo;
    add_error(env, true, kEncodeId, {byte, byte + 1}, victim.id, 0, 2);
  }
  bool one_block = false;
  std::array<bool, 2> every_column{};
  for (Job* job : encode_jobs(env)) {
    if (job->ring != 1) continue;
    one_block = one_block || job->key("c") == 1;
    int graph = job->desc[2] & 1;
    if (job->key("c") > 1 && job->key("e_min") >= job->key("ncb")) every_column[graph] = true;
  }
  if (!one_block || !every_column[0] || !every_column[1])
    env.sim.fail("the case lacks a one-block TB or a multi-block TB of each graph sending every column");
  env.stall_limit = 20000;
  env.run(env.sim.watchdog);
  require_hit(env);

  uint64_t bytes = 0, writes = 0;
  for (Job* job : encode_jobs(env)) {
    if (job->expect_status == SFEC_STATUS_AXI_ERROR) continue;
    bytes += job->key("out_bytes");
    for (uint32_t count : job->byte_writes) writes += count;
  }
  env.sim.note("%llu coded-bit bytes in the buffers, %llu byte writes", (unsigned long long)bytes,
               (unsigned long long)writes);
  env.finish();
}

// The B responses of ring 1's completion records are held until the encoder has written
// nothing for a while, so the ring's completion window fills and finished jobs wait for their
// records. Coded-bit responses that arrive meanwhile belong to the later jobs, and every job
// must still complete with its own status and coded bits.
void test_encode_cpl_hold(Env& env) {
  constexpr uint64_t kQuiet = 3000;
  constexpr int kWindow = 16;
  start(env, 6);
  Range ring = env.rings[1]->cpl_ring();
  int open = 0, peak = 0;
  uint64_t last_coded = 0, coded_while_full = 0;
  auto issue = env.axi.on_write_issue;
  env.axi.on_write_issue = [&, issue](int id, uint64_t address, int beats, uint64_t issue_cycle) {
    if (id == 0 && ring.overlaps(address, address + 64)) peak = std::max(peak, ++open);
    issue(id, address, beats, issue_cycle);
  };
  auto done = env.axi.on_write_done;
  env.axi.on_write_done = [&, done](const WriteBurst& burst) {
    if (burst.id == 0 && ring.overlaps(burst.address, burst.address + 64)) open--;
    if (burst.id == kEncodeId) {
      last_coded = env.sim.cycle;
      if (open >= kWindow) coded_while_full++;
    }
    done(burst);
  };
  BHold hold;
  hold.range = ring;
  hold.id = 0;
  hold.release = [&env, &last_coded] { return last_coded && env.sim.cycle - last_coded > kQuiet; };
  env.axi.b_holds.push_back(hold);
  env.stall_limit = 40000;
  env.run(env.sim.watchdog);

  env.sim.note("at most %d completion writes of ring 1 awaited B, %llu coded-bit responses arrived with the window "
               "full",
               peak, (unsigned long long)coded_while_full);
  if (peak < kWindow) env.sim.fail("at most %d completion writes were open, below the window of %d", peak, kWindow);
  if (!coded_while_full) env.sim.fail("no coded-bit write response arrived while the completion window was full");
  env.finish();
}

// Resets land while encode jobs are in flight. The register port must serve an access in
// the first cycle after reset, and the jobs posted afterwards must be exact.
void test_encode_reset(Env& env) {
  start(env);
  std::vector<Job*> list;
  for (auto& job : env.jobs) list.push_back(job.get());
  uint64_t encode_writes = 0;
  auto done = env.axi.on_write_done;
  env.axi.on_write_done = [&, done](const WriteBurst& burst) {
    if (burst.id == kEncodeId || burst.id == kPolarEncodeWriteId) encode_writes++;
    done(burst);
  };
  for (int round = 0; round < 2; round++) {
    for (Job* job : list)
      if (!job->posted && env.rings[job->ring]->room()) env.post(*job);
    for (auto& ring : env.rings) ring->doorbell();
    encode_writes = 0;

    // The reset lands on the B response of a coded-bit write some random time in, so the job
    // that owns the write has not completed yet.
    uint64_t extra = env.sim.uniform(0, 1500);
    env.sim.wait_until([&] { return encode_writes > 0; }, 200000, "the first coded-bit write");
    env.sim.run(extra);
    uint64_t writes_before = encode_writes;
    // An encode job whose completion record is on its way has written all its coded bits
    auto in_flight = [&] {
      for (Job* job : list)
        if (job->posted && !job->done && job->encode && !job->record_cycle) return true;
      return false;
    };
    env.sim.wait_until([&] { return encode_writes > writes_before || !in_flight(); }, 200000, "a coded-bit write");
    if (!in_flight()) env.sim.fail("no encode job is in flight at the reset; the test does not reset mid-job");
    env.sim.note("reset %d at cycle %llu, on the B response of a coded-bit write, with %zu other memory transactions "
                 "outstanding",
                 round,
                 (unsigned long long)env.sim.cycle, env.axi.outstanding());

    reset_and_access(env, int(env.sim.uniform(1, 10)), false, false);
    for (int r = 0; r < 4; r++)
      for (uint32_t offset : {SFEC_RING_DESC_CONS, SFEC_RING_CPL_PROD, SFEC_RING_STATUS})
        if (env.regs.read(SFEC_RING_BASE(r) + offset) != 0)
          env.sim.fail("ring %d register 0x%02x reads 0x%x after reset", r, offset, env.regs.last_rdata);
    if (env.sim.top->irq) env.sim.fail("irq is 0x%x after reset", (unsigned)env.sim.top->irq);

    env.harq = sfec::HarqState();
    list = repost_after_reset(env, list);
  }
  env.run_jobs(list, env.sim.watchdog);
  env.finish();
}

// Decode jobs posted behind long encode jobs. Every job completes within the watchdog, and
// the decode latencies are printed.
void test_encode_mix(Env& env) {
  start(env, 5);
  env.axi.config.read_latency_min = 200;
  env.axi.config.read_latency_max = 230;
  std::vector<Job*> encodes = encode_jobs(env), decodes = decode_jobs(env), list;
  size_t e = 0, d = 0;
  while (e < encodes.size() || d < decodes.size()) {
    if (e < encodes.size()) list.push_back(encodes[e++]);
    for (int k = 0; k < 3 && d < decodes.size(); k++) list.push_back(decodes[d++]);
  }
  env.run_jobs(list, env.sim.watchdog);
  uint64_t worst = 0, encode_span = 0;
  for (Job* job : decodes) worst = std::max(worst, job->done_cycle - job->post_cycle);
  for (Job* job : encodes) encode_span = std::max(encode_span, job->done_cycle - job->post_cycle);
  env.sim.note("%zu decode jobs, longest %llu cycles from post to completion; longest encode job %llu cycles",
               decodes.size(), (unsigned long long)worst, (unsigned long long)encode_span);
  env.finish();
}

// Design review DR-1 with every ring busy: multi-block retransmissions that combine and
// write back, behind long encode TBs, with polar decode and encode jobs in between, under
// 200-cycle read latency. Every job must complete within the watchdog.
void test_dr1_all_rings(Env& env) {
  start_case(env, 5, kEncodeJobs | kPolarJobs);
  env.axi.config.read_latency_min = 200;
  env.axi.config.read_latency_max = 230;

  std::array<std::vector<Job*>, 4> by_ring;
  for (auto& job : env.jobs) by_ring[job->ring].push_back(job.get());
  std::vector<Job*> list;
  std::array<size_t, 4> next{};
  for (bool more = true; more;) {
    more = false;
    for (int ring : {1, 0, 2, 3}) {
      if (next[ring] < by_ring[ring].size()) list.push_back(by_ring[ring][next[ring]++]);
      more = more || next[ring] < by_ring[ring].size();
    }
  }
  env.run_jobs(list, env.sim.watchdog);

  uint64_t worst = 0;
  for (Job* job : by_ring[0]) worst = std::max(worst, job->done_cycle - job->post_cycle);
  env.sim.note("%zu, %zu, %zu and %zu jobs on rings 0 to 3, longest decode %llu cycles from post to completion",
               by_ring[0].size(), by_ring[1].size(), by_ring[2].size(), by_ring[3].size(), (unsigned long long)worst);
  env.finish();
}

// One short job on every ring, for the synthesized netlist, where every cycle is costly. On a
// smaller build every size below the shipped one must change the model's result of some job of
// the case, so that a harness told other sizes than the build's fails.
void test_gate(Env& env) {
  start_case(env, 4, kEncodeJobs | kPolarJobs);
  std::array<int, 4> per_ring{};
  std::vector<Job*> list;
  for (auto& job : env.jobs) {
    per_ring[job->ring]++;
    list.push_back(job.get());
  }
  if (std::find(per_ring.begin(), per_ring.end(), 0) != per_ring.end())
    env.sim.fail("the case leaves a ring without a job");

  // Jobs that the build's sizes change
  const sfec::BuildSizes shipped;
  sfec::MemReader reader = [&env](uint64_t address, uint8_t* data, size_t count) {
    env.shadow.read_block(address, count, data);
  };
  std::string lanes_job, code_job, rate_one_job;
  for (Job* job : list) {
    auto raw = desc_bytes(job->desc);
    if (job->ring == 0 && sfec::plan_decode(raw.data(), env.sizes).reason == "lanes") lanes_job = job->name;
    if (!job->polar) continue;
    if (!sfec::plan_polar_decode(raw.data(), env.sizes).valid) {
      if (sfec::plan_polar_decode(raw.data()).valid) code_job = job->name;
      continue;
    }
    sfec::JobResult here = sfec::run_polar_decode_job(raw.data(), 0, reader, {}, env.sizes).job;
    sfec::JobResult there = sfec::run_polar_decode_job(raw.data(), 0, reader, {}, shipped).job;
    if (here.record != there.record || here.writes.at(0).data != there.writes.at(0).data) rate_one_job = job->name;
  }
  if (env.sizes.lanes < shipped.lanes && lanes_job.empty())
    env.sim.fail("the case holds no decode job whose Z is above the build's %u lanes", env.sizes.lanes);
  if (env.sizes.pscl_max_log2_n < shipped.pscl_max_log2_n && code_job.empty())
    env.sim.fail("the case holds no polar decode job whose N is above 2^%u", env.sizes.pscl_max_log2_n);
  if (env.sizes.rate_one_max() < shipped.rate_one_max() && rate_one_job.empty())
    env.sim.fail("the case holds no polar decode job that rate-1 nodes of at most %u positions decode otherwise",
                 env.sizes.rate_one_max());
  if (env.sizes_given)
    env.sim.note("jobs changed by the build's sizes: %s (Lanes), %s (PsclMaxLog2N), %s (PsclLanes)",
                 lanes_job.empty() ? "none" : lanes_job.c_str(), code_job.empty() ? "none" : code_job.c_str(),
                 rate_one_job.empty() ? "none" : rate_one_job.c_str());
  env.run_jobs(list, env.sim.watchdog);
  env.sim.note("%d, %d, %d and %d jobs on rings 0 to 3 in %llu cycles", per_ring[0], per_ring[1], per_ring[2],
               per_ring[3], (unsigned long long)env.sim.cycle);
  env.finish();
}

// Loop-back: ring 1 encodes, the testbench adds the case's NumPy noise to the design's coded
// bits, and ring 0 decodes them with the same descriptor fields.
void test_encode_loop(Env& env) {
  start(env);
  int loops = 0;
  for (Job* job : encode_jobs(env)) {
    env.run_jobs({job}, env.sim.watchdog);
    if (!job->keys.count("loop")) continue;
    Job& decode = env.job(job->keys["loop"]);
    uint64_t g = decode.key("g");
    std::vector<uint8_t> raw_noise = read_case_file(env, job->keys["noise"]);
    if (raw_noise.size() < 4 * g) env.sim.fail("noise file of %s holds %zu bytes", job->name.c_str(), raw_noise.size());
    double scale = std::stod(job->keys["scale"]);
    uint64_t out = job->key("out_addr"), llr_addr = decode.key("llr_addr");
    for (uint64_t k = 0; k < g; k++) {
      float noise;
      std::memcpy(&noise, &raw_noise[4 * k], 4);
      int bit = env.memory.read(out + k / 8) >> (7 - k % 8) & 1;
      double value = std::nearbyint((1.0 - 2.0 * bit + noise) * scale);
      uint8_t llr = uint8_t(int8_t(std::clamp(value, -128.0, 127.0)));
      env.memory.write(llr_addr + k, llr);
      env.shadow.write(llr_addr + k, llr);
    }
    env.run_jobs({&decode}, env.sim.watchdog);
    if (status_of(decode) != SFEC_STATUS_OK) env.sim.fail("loop-back decode %s ends with status %u", decode.name.c_str(), status_of(decode));
    std::vector<uint8_t> payload = read_case_file(env, job->keys["payload"]);
    if (env.memory.bytes(decode.key("out_addr"), payload.size()) != payload)
      env.sim.fail("loop-back of %s: the decoded payload differs from the encoded one", job->name.c_str());
    env.sim.note("loop-back %s: %llu coded bits encoded, decoded in %u iterations (sum over %u blocks)",
                 job->name.c_str(), (unsigned long long)g, decode.record[3], decode.record[2] >> 8 & 0xFF);
    loops++;
  }
  if (!loops) env.sim.fail("the case holds no loop-back job");
  env.finish();
}

// Cycles from the doorbell to the last completion record's B response, with fast memory.
// Jobs named "<figure>_<n>" are grouped by figure and posted together.
void test_encode_cycles(Env& env) {
  start(env);
  env.set_memory_fast();
  uint64_t last_completion = 0;
  auto done = env.axi.on_write_done;
  env.axi.on_write_done = [&, done](const WriteBurst& burst) {
    if (burst.id == 0) last_completion = env.sim.cycle;
    done(burst);
  };
  std::map<std::string, std::vector<Job*>> groups;
  std::vector<std::string> order;
  for (Job* job : encode_jobs(env)) {
    std::string figure = job->name.substr(0, job->name.rfind('_'));
    if (!groups.count(figure)) order.push_back(figure);
    groups[figure].push_back(job);
  }
  for (auto& figure : order) {
    std::vector<Job*>& list = groups[figure];
    RingDriver& ring = *env.rings[list[0]->ring];
    ring.consume(uint16_t(ring.completed() - ring.consumed()));
    for (Job* job : list) env.post(*job);
    ring.doorbell();
    uint64_t start_cycle = env.sim.cycle;
    while (std::any_of(list.begin(), list.end(), [](Job* job) { return !job->done; })) env.service_all();
    uint64_t cycles = last_completion - start_cycle;
    uint64_t units = 0;
    for (Job* job : list) units += job->ring == 1 ? job->key("c") : 1;
    printf("CYCLES %s: %zu job(s), %llu %s, %llu cycles from doorbell to completion, %.0f cycles per %s\n",
           figure.c_str(), list.size(), (unsigned long long)units, list[0]->ring == 1 ? "blocks" : "DCIs",
           (unsigned long long)cycles, double(cycles) / double(units), list[0]->ring == 1 ? "block" : "DCI");
  }
  env.finish();
}
