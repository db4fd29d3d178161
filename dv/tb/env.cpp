#include <algorithm>
#include <cstring>
#include <fstream>
#include <sstream>

#include "env.h"
#include "polar.h"
#include "sfec_regs.h"

static constexpr uint64_t kDescRingBase = 0x78'0000'0000ull;
static constexpr uint64_t kCplRingBase = 0x79'0000'0000ull;

uint64_t Job::key(const std::string& name, uint64_t fallback) const {
  auto it = keys.find(name);
  return it == keys.end() ? fallback : std::stoull(it->second, nullptr, 0);
}

static uint64_t ceil_div(uint64_t x, uint64_t y) { return (x + y - 1) / y; }

// SET-UP
Env::Env(int argc, char** argv, const std::string& test, uint64_t seed)
    : sim(argc, argv, seed), regs(sim), axi(sim, memory), monitor(sim) {
  sim.test_name = test;

  // Build sizes, shipped unless the make target that sized the build passes its own
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    for (auto [name, field] : {std::pair<const char*, unsigned*>{"+lanes=", &sizes.lanes},
                               {"+pscl_lanes=", &sizes.pscl_lanes},
                               {"+pscl_max_log2n=", &sizes.pscl_max_log2_n}})
      if (arg.rfind(name, 0) == 0) {
        *field = unsigned(std::stoul(arg.substr(std::strlen(name))));
        sizes_given = true;
      }
  }
  if (!sizes.allowed())
    sim.fail("build sizes Lanes %u, PsclLanes %u and PsclMaxLog2N %u are not allowed", sizes.lanes, sizes.pscl_lanes,
             sizes.pscl_max_log2_n);
  if (sizes_given)
    sim.note("build sizes Lanes %u, PsclLanes %u, PsclMaxLog2N %u", sizes.lanes, sizes.pscl_lanes,
             sizes.pscl_max_log2_n);

  // Memory and register timing from the command line, which replaces the test's own on
  // every cycle, for runs on other seeds than those of the test targets
  std::vector<std::function<void(MemoryConfig&)>> memory_pins;
  std::vector<std::function<void(AxiLite&)>> register_pins;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto eq = arg.find('=');
    if (arg.rfind("+mem_", 0) != 0 && arg.rfind("+lite_", 0) != 0) continue;
    if (eq == std::string::npos) sim.fail("timing option %s has no value", arg.c_str());
    std::string name = arg.substr(1, eq - 1), value = arg.substr(eq + 1);
    auto comma = value.find(',');
    double first = std::stod(value);
    double second = comma == std::string::npos ? first : std::stod(value.substr(comma + 1));
    uint64_t lo = uint64_t(first), hi = uint64_t(second);
    if (name == "mem_read_latency")
      memory_pins.push_back([lo, hi](MemoryConfig& c) { c.read_latency_min = lo, c.read_latency_max = hi; });
    else if (name == "mem_write_latency")
      memory_pins.push_back([lo, hi](MemoryConfig& c) { c.write_latency_min = lo, c.write_latency_max = hi; });
    else if (name == "mem_ready")
      memory_pins.push_back([first](MemoryConfig& c) { c.arready = c.awready = c.wready = first; });
    else if (name == "mem_valid")
      memory_pins.push_back([first](MemoryConfig& c) { c.rvalid = c.bvalid = first; });
    else if (name == "mem_aw_wait")
      memory_pins.push_back([first](MemoryConfig& c) { c.aw_wait = first; });
    else if (name == "mem_interleave")
      memory_pins.push_back([lo](MemoryConfig& c) { c.interleave = lo != 0; });
    else if (name == "mem_reorder")
      memory_pins.push_back([lo](MemoryConfig& c) { c.reorder = lo != 0; });
    else if (name == "lite_gap")
      register_pins.push_back([first](AxiLite& lite) { lite.gap_probability = first; });
    else if (name == "lite_ready")
      register_pins.push_back([first](AxiLite& lite) { lite.ready_probability = first; });
    else
      sim.fail("unknown timing option %s", arg.c_str());
    bool latency = name.find("latency") != std::string::npos;
    if (first < 0 || second < first || (!latency && second > 1))
      sim.fail("timing option %s is out of range", arg.c_str());
  }
  for (int i = 1; i < argc; i++)
    if (!std::strcmp(argv[i], "+trace")) trace = axi.trace = true;
  if (!memory_pins.empty())
    axi.pin = [memory_pins](MemoryConfig& config) {
      for (auto& apply : memory_pins) apply(config);
    };
  if (!register_pins.empty())
    regs.pin = [register_pins](AxiLite& lite) {
      for (auto& apply : register_pins) apply(lite);
    };

  // Default memory profile
  axi.config.aw_wait = 0.25;

  sim.add(&regs);
  sim.add(&axi);
  sim.add(&monitor);
  for (int r = 0; r < 4; r++) rings[r].reset(new RingDriver(sim, regs, memory, r));

  axi.on_error = [this](const ErrorRule& rule, bool write, int id, uint64_t address, int beats) {
    if (!write && id == 0) {
      for (int r = 0; r < 4; r++) {
        if (!rings[r]->desc_ring().overlaps(address, address + 64ull * beats)) continue;
        for (Job* job : in_flight_[r]) {
          uint64_t slot = rings[r]->desc_slot(job->index);
          if (slot >= address && slot < address + 64ull * beats) {
            // The design never saw this descriptor, so its buffers are off limits from here on.
            job->fetch_error = true;
            revoke(*job, true);
          }
        }
      }
      return;
    }
    if (write && id == 0) return;
    int owner = owner_of_error(rule, write, id, address, beats);
    Job& job = *jobs[owner];
    if (!write && id == 1) job.errors.llr_read = true;
    if (!write && id == 2) job.errors.harq_read = true;
    if (write && id == 1) job.errors.harq_write = true;
    if (write && id == 2) job.errors.payload_write = true;
    error_owners_[{write, id}].push_back({address, owner});
    sim.note("%s error injected on ID %d at 0x%010llx (%d beats), charged to job %s", write ? "write" : "read", id,
             (unsigned long long)address, beats, job.name.c_str());
  };
  axi.on_read_error = [this](int id, uint64_t address) {
    if (id != 0) error_answered(false, id, address);
  };
  monitor.on_read = [this](int id, uint64_t address, int beats) { read_accepted(id, address, beats); };
  axi.on_write_issue = [this](int id, uint64_t address, int beats, uint64_t issue_cycle) {
    if (id == 0) completion_write(id, address, 0, true, issue_cycle);
    encode_write_issued(*this, id, address, beats);
  };
  axi.on_write_done = [this](const WriteBurst& burst) {
    if (burst.id == 0) completion_write(burst.id, burst.address, burst.resp, false, burst.issue_cycle);
    if (burst.id != 0 && burst.resp) error_answered(true, burst.id, burst.address);
    if (burst.id == 1) {
      harq_log_.push_back(burst);
      harq_responses_.push_back({burst.done_cycle, {burst.address, burst.address + 64ull * burst.beats}});
    }
    encode_write_done(*this, burst);
  };
}

void Env::boot(int reset_cycles) {
  sim.apply_reset(reset_cycles);
  sim.run(2);
  if (regs.read(SFEC_ID) != SFEC_ID_VALUE) sim.fail("ID register does not read 0x%08x", SFEC_ID_VALUE);
}

void Env::setup_rings(int size_log2) {
  for (int r = 0; r < 4; r++) {
    rings[r]->setup(kDescRingBase + 0x10000ull * r, kCplRingBase + 0x10000ull * r + 0x40 * r, size_log2, 1 + r);
    axi.read_windows.push_back({rings[r]->desc_ring(), 0, -1});
  }
  regs.write(SFEC_IRQ_ENABLE, use_irq ? 0xF : 0);
  cpl_issued_.fill(0);
  halted.fill(false);
}

void Env::set_memory_fast() {
  axi.config = MemoryConfig{4, 20, 2, 10, 1.0, 1.0, 1.0, 1.0, 1.0, true, true};
  regs.gap_probability = 0.1;
  regs.ready_probability = 0.9;
}

void Env::set_memory_throughput() {
  axi.config = MemoryConfig{200, 200, 10, 30, 1.0, 1.0, 1.0, 1.0, 1.0, true, true};
}

void Env::set_memory_hostile() {
  axi.config = MemoryConfig{20, 260, 5, 200, 0.35, 0.35, 0.4, 0.5, 0.4, true, true};
  axi.config.aw_wait = 0.5;
  regs.gap_probability = 0.5;
  regs.ready_probability = 0.4;
}

// CASES
void Env::load_case(const std::string& dir) {
  case_dir = dir;
  if (!memory.load_image(dir + "/mem.bin")) sim.fail("cannot read %s/mem.bin", dir.c_str());
  shadow.load_image(dir + "/mem.bin");
  bool sync = false;
  read_manifest([&](const std::string& kind, const Fields& fields) {
    if (kind == "sync") {
      sync = true;
      return;
    }
    if (kind != "job") return;
    Job& job = add_job(fields);
    job.expect_ok = job.key("expect_ok");
    job.sync_before = sync;
    sync = false;
    sfec::DecodeDescriptor d;
    d.cookie = uint16_t(0x4000 + job.id * 7);
    d.tbs = uint32_t(job.key("tbs"));
    d.base_graph = job.key("bg") == 2 ? 1 : 0;
    d.qm = unsigned(job.key("qm"));
    d.layers = unsigned(job.key("layers"));
    d.rv = unsigned(job.key("rv"));
    d.max_iter = unsigned(job.key("iter"));
    d.early_term = job.key("et");
    d.harq_combine = job.key("combine");
    d.harq_writeback = job.key("writeback");
    d.lbrm_enable = job.key("lbrm");
    d.coded_bits = uint32_t(job.key("g"));
    d.tbs_lbrm = uint32_t(job.key("tbs_lbrm"));
    d.harq_span = uint16_t(job.key("span"));
    d.llr_addr = job.key("llr_addr");
    d.out_addr = job.key("out_addr");
    d.harq_addr = job.key("harq_addr");
    auto raw = d.pack();
    for (int w = 0; w < 16; w++) std::memcpy(&job.desc[w], &raw[4 * w], 4);
  });
}

// Every line of the manifest is a kind followed by name=value fields
void Env::read_manifest(const std::function<void(const std::string& kind, const Fields& fields)>& line) {
  std::ifstream manifest(case_dir + "/manifest.txt");
  if (!manifest) sim.fail("cannot read %s/manifest.txt", case_dir.c_str());
  std::string text;
  while (std::getline(manifest, text)) {
    std::istringstream words(text);
    std::string kind, word;
    words >> kind;
    Fields fields;
    while (words >> word) {
      auto eq = word.find('=');
      fields[word.substr(0, eq)] = word.substr(eq + 1);
    }
    line(kind, fields);
  }
}

Job& Env::add_job(const Fields& fields) {
  auto job = std::make_unique<Job>();
  job->id = int(jobs.size());
  job->keys = fields;
  job->name = job->keys["name"];
  job->trap = job->key("trap");
  jobs.push_back(std::move(job));
  return *jobs.back();
}

Job& Env::add_invalid(int ring, uint16_t cookie) {
  auto job = std::make_unique<Job>();
  job->id = int(jobs.size());
  job->name = "ring" + std::to_string(ring) + "_" + std::to_string(job->id);
  job->ring = ring;
  for (auto& w : job->desc) w = uint32_t(sim.rng());
  job->desc[0] = (job->desc[0] & 0xFFFF0000u) | cookie;

  // Random words with the payload size out of range, so the job must touch no memory
  if (ring == 1) job->desc[1] = (job->desc[1] & ~0x1FFFFFu) | uint32_t(sim.uniform(0, 23));
  if (ring == 2) job->desc[1] = (job->desc[1] & ~0x7FFu) | uint32_t(sim.uniform(0, 11));
  if (ring == 3) job->desc[1] = (job->desc[1] & ~0x1FFu) | uint32_t(sim.uniform(141, 255));
  jobs.push_back(std::move(job));
  return *jobs.back();
}

Job& Env::job(const std::string& name) {
  for (auto& job : jobs)
    if (job->name == name) return *job;
  sim.fail("no job named %s in the case", name.c_str());
}

// OWNERSHIP WINDOWS
void Env::grant(Job& job) {
  RingDriver& ring = *rings[job.ring];
  axi.windows.push_back({{ring.cpl_slot(job.index), ring.cpl_slot(job.index) + 64}, 0, job.id});
  if (job.trap) {
    for (const char* key : {"llr_addr", "out_addr", "harq_addr"}) {
      uint64_t base = job.key(key) & ~uint64_t(kTrapSize - 1);
      axi.traps.push_back({{base, base + kTrapSize}, -1, true, true, "the buffers of invalid job " + job.name});
    }
  }
  if (job.encode) {
    grant_encode(*this, job);
    return;
  }
  if (job.polar) {
    grant_polar(*this, job);
    return;
  }
  if (job.ring != 0) return;
  auto raw = desc_bytes(job.desc);
  job.plan = sfec::plan_decode(raw.data(), sizes);
  if (!job.plan.valid) {
    if (!job.trap && job.expect_status < 0) job.expect_status = SFEC_STATUS_INVALID_PARAM;
    return;
  }
  const auto& d = job.plan.desc;
  const auto& p = job.plan;
  uint64_t stride = 64ull * p.stride_beats;
  if (d.harq_combine || d.harq_writeback) {
    job.harq_region = {d.harq_addr, d.harq_addr + stride * p.c};
    monitor.harq_regions[job.id] = {job.harq_region, stride, 64 * ceil_div(d.harq_span * 6ull, 512),
                                    64 * ceil_div(p.new_span * 6ull, 512), d.harq_combine, d.harq_writeback};
  }
  if (d.harq_writeback)
    job.harq_beats.assign(p.c, std::vector<uint8_t>(ceil_div(p.new_span * 6ull, 512), Job::BeatNone));
  axi.read_windows.push_back({{d.llr_addr, d.llr_addr + d.coded_bits}, 1, job.id});
  if (d.harq_combine && job.expect_status != SFEC_STATUS_HARQ_DEP)
    for (uint32_t r = 0; r < p.c; r++)
      axi.read_windows.push_back(
          {{d.harq_addr + stride * r, d.harq_addr + stride * r + 64 * ceil_div(d.harq_span * 6ull, 512)}, 2, job.id});
  if (job.expect_status == SFEC_STATUS_HARQ_DEP) return;
  job.write_ranges.push_back({d.out_addr, d.out_addr + d.tbs / 8});
  axi.windows.push_back({job.write_ranges.back(), 2, job.id});
  if (d.harq_writeback)
    for (uint32_t r = 0; r < p.c; r++) {
      Range range{d.harq_addr + stride * r, d.harq_addr + stride * r + 64 * ceil_div(p.new_span * 6ull, 512)};
      job.write_ranges.push_back(range);
      axi.windows.push_back({range, 1, job.id});
    }
}

void Env::revoke(Job& job, bool keep_completion) {
  auto owned = [&](const WriteWindow& w) { return w.owner == job.id && !(keep_completion && w.id == 0); };
  axi.windows.erase(std::remove_if(axi.windows.begin(), axi.windows.end(), owned), axi.windows.end());
  axi.read_windows.erase(std::remove_if(axi.read_windows.begin(), axi.read_windows.end(), owned),
                         axi.read_windows.end());
  monitor.harq_regions.erase(job.id);
}

int Env::owner_of_error(const ErrorRule& rule, bool write, int id, uint64_t address, int beats) {
  if (rule.owner >= 0) return rule.owner;
  Range burst{address, address + 64ull * beats};
  std::vector<int> owners;
  for (Job* job : in_flight_[0]) {
    if (!job->plan.valid) continue;
    const auto& d = job->plan.desc;
    bool hit = false;
    if (!write && id == 1) hit = Range{d.llr_addr, d.llr_addr + d.coded_bits}.overlaps(burst.lo, burst.hi);
    if (!write && id == 2) hit = job->harq_region.overlaps(burst.lo, burst.hi) && d.harq_combine;
    if (write)
      for (auto& range : job->write_ranges) hit = hit || range.overlaps(burst.lo, burst.hi);
    if (hit) owners.push_back(job->id);
  }
  if (owners.size() != 1)
    sim.fail("injected error at 0x%010llx matches %zu in-flight jobs; the test must name its owner",
             (unsigned long long)address, owners.size());
  return owners[0];
}

void Env::error_answered(bool write, int id, uint64_t address) {
  auto& queue = error_owners_[{write, id}];
  for (auto it = queue.begin(); it != queue.end(); ++it) {
    if (it->first != address) continue;
    Job& job = *jobs[it->second];
    if (job.error_response == 0) job.error_response = sim.cycle;
    queue.erase(it);
    return;
  }
}

// COMPLETION RECORD WRITES
void Env::completion_write(int, uint64_t address, uint8_t resp, bool issue, uint64_t issue_cycle) {
  for (int r = 0; r < 4; r++) {
    RingDriver& ring = *rings[r];
    if (!ring.cpl_ring().overlaps(address, address + 64)) continue;
    if (issue) {
      uint16_t index = cpl_issued_[r];
      if (address != ring.cpl_slot(index))
        sim.fail("ring %d completion record written to slot 0x%010llx, expected index %u at 0x%010llx", r,
                 (unsigned long long)address, index, (unsigned long long)ring.cpl_slot(index));
      if (uint16_t(index - ring.completed()) >= uint16_t(ring.rung() - ring.completed()))
        sim.fail("ring %d completion record for index %u, which was never posted", r, index);
      for (Job* job : in_flight_[r]) {
        if (job->index != index) continue;
        if (job->record_cycle == 0) job->record_cycle = issue_cycle;
        if (job->encode) encode_completion_issued(*this, *job, issue_cycle);
      }
      cpl_issued_[r]++;
    } else if (resp == 0) {
      ring.cpl_writes++;
    } else {
      halted[r] = true;
      halt_cycle_[r] = sim.cycle;
      sim.note("completion write of ring %d at 0x%010llx failed; the ring must halt", r, (unsigned long long)address);
    }
    return;
  }
  sim.fail("ID 0 write at 0x%010llx is in no completion ring", (unsigned long long)address);
}

// HARQ WRITE-BACK TRACKING
// Jobs claim acknowledged HARQ bursts at completion, in ring order. A burst in the job's new
// span belongs to it when no younger in-flight write-back job shares the region. Otherwise a
// younger job may already have written beats this one skipped, so the data must also equal
// this job's own image. A job that read an errored burst has no known image. It poisons its
// region anyway, and it takes bursts in order until one repeats a beat it already holds,
// because blocks pass the HARQ stage in job order.
void Env::claim_harq_writes(Job& job, const sfec::HarqState& state) {
  const auto& d = job.plan.desc;
  const auto& p = job.plan;
  if (!p.valid || !d.harq_writeback) return;
  if (d.harq_combine && state.blocks_combine({job.harq_region.lo, job.harq_region.hi})) {
    job.errors.writeback_incomplete = true;
    return;
  }
  bool shared = false;
  for (Job* other : in_flight_[0])
    shared = shared || (other != &job && !other->fetch_error && other->plan.valid && other->plan.desc.harq_writeback &&
                        other->harq_region.overlaps(job.harq_region.lo, job.harq_region.hi));
  bool unknown_image = job.errors.llr_read || job.errors.harq_read;
  bool check_data = shared && !unknown_image;

  std::map<uint64_t, const uint8_t*> image;
  sfec::JobResult expected;
  if (check_data) {
    auto raw = desc_bytes(job.desc);
    sfec::HarqState scratch = state;
    sfec::MemReader reader = [this](uint64_t address, uint8_t* data, size_t count) {
      shadow.read_block(address, count, data);
    };
    expected = sfec::run_decode_job(raw.data(), job.index, reader, scratch, job.errors, sizes);
    for (auto& write : expected.writes)
      if (write.kind == sfec::MemWrite::Kind::Harq)
        for (size_t offset = 0; offset < write.data.size(); offset += 64)
          image[write.addr + offset] = &write.data[offset];
  }

  uint64_t stride = 64ull * p.stride_beats;
  auto slot = [&](uint64_t beat) -> uint8_t* {
    if (beat < job.harq_region.lo || beat >= job.harq_region.hi) return nullptr;
    auto& block = job.harq_beats[(beat - job.harq_region.lo) / stride];
    uint64_t index = (beat - job.harq_region.lo) % stride / 64;
    return index < block.size() ? &block[index] : nullptr;
  };
  for (auto it = harq_log_.begin(); it != harq_log_.end();) {
    bool inside = true, fresh = true, equal = true;
    for (int beat = 0; beat < it->beats; beat++) {
      uint64_t address = it->address + 64ull * beat;
      uint8_t* state = slot(address);
      inside = inside && state != nullptr;
      fresh = fresh && state != nullptr && *state == Job::BeatNone;
      if (check_data && state != nullptr) {
        auto want = image.find(address);
        equal = equal && want != image.end();
        for (int k = 0; k < 64 && equal; k++)
          if (it->strobe[beat] >> k & 1) equal = it->data[beat][k] == want->second[k];
      }
    }
    if (inside && !fresh && shared && unknown_image) break;
    if (!inside || !fresh || !equal) {
      ++it;
      continue;
    }
    for (int beat = 0; beat < it->beats; beat++)
      *slot(it->address + 64ull * beat) = it->resp ? Job::BeatError : Job::BeatOkay;
    job.last_harq_ack = std::max(job.last_harq_ack, it->done_cycle);
    it = harq_log_.erase(it);
  }
  for (auto& block : job.harq_beats)
    for (uint8_t state : block)
      if (state != Job::BeatOkay) job.errors.writeback_incomplete = true;
}

// DESCRIPTOR FETCHES AND HARQ READS
// All HARQ reads share one AXI ID, and the specification fixes neither their order across
// jobs nor which job's read comes first, so a burst in the stored span of several in-flight
// jobs cannot be given to one of them. The reads are therefore counted per beat. A combining
// job reads each beat of its stored span once, so once no ring 0 job is in flight every beat
// must have been read exactly as often as the combining jobs that completed needed it.
void Env::read_accepted(int id, uint64_t address, int beats) {
  uint64_t end = address + 64ull * beats;
  if (id == 0) {
    for (auto& [r, list] : in_flight_) {
      if (!rings[r]->desc_ring().overlaps(address, end)) continue;
      for (Job* job : list) {
        uint64_t slot = rings[r]->desc_slot(job->index);
        if (job->fetch_cycle == 0 && slot >= address && slot < end) job->fetch_cycle = sim.cycle;
      }
    }
    return;
  }
  if (id != 2) return;
  std::vector<Job*> owners;
  for (Job* job : in_flight_[0])
    for (uint64_t beat = address; beat < end; beat += 64)
      if (reads_beat(*job, beat)) {
        owners.push_back(job);
        break;
      }
  for (Job* job : owners) {
    if (job->first_harq_read || job->harq_read_shared) continue;
    if (owners.size() == 1)
      job->first_harq_read = sim.cycle;
    else
      job->harq_read_shared = true;
  }
  for (uint64_t beat = address; beat < end; beat += 64) harq_reads_[beat]++;
}

bool Env::reads_beat(const Job& job, uint64_t beat) const {
  if (job.fetch_error || !job.plan.valid || !job.plan.desc.harq_combine) return false;
  if (beat < job.harq_region.lo || beat >= job.harq_region.hi) return false;
  uint64_t count = ceil_div(job.plan.desc.harq_span * 6ull, 512);
  return (beat - job.harq_region.lo) % (64ull * job.plan.stride_beats) < 64 * count;
}

std::vector<uint64_t> Env::stored_beats(const Job& job) const {
  std::vector<uint64_t> beats;
  if (!job.plan.valid || !job.plan.desc.harq_combine) return beats;
  uint64_t stride = 64ull * job.plan.stride_beats;
  uint64_t count = ceil_div(job.plan.desc.harq_span * 6ull, 512);
  for (uint32_t r = 0; r < job.plan.c; r++)
    for (uint64_t k = 0; k < count; k++) beats.push_back(job.plan.desc.harq_addr + stride * r + 64 * k);
  return beats;
}

// A HARQ_DEP job is checked at its completion against every reader it could share a beat
// with: the combining jobs already completed and those still in flight.
void Env::tally_harq_reads(const Job& job, int status) {
  if (!job.plan.valid || !job.plan.desc.harq_combine) return;
  if (status == SFEC_STATUS_HARQ_DEP) {
    for (uint64_t beat : stored_beats(job)) {
      uint32_t readers = harq_expected_[beat];
      for (Job* other : in_flight_[0]) readers += reads_beat(*other, beat);
      if (harq_reads_[beat] > readers)
        sim.fail("job %s completed HARQ_DEP, but its stored beat at 0x%010llx has been read %u times, and the "
                 "other combining jobs completed or in flight account for %u",
                 job.name.c_str(), (unsigned long long)beat, harq_reads_[beat], readers);
    }
    return;
  }
  for (uint64_t beat : stored_beats(job)) {
    harq_expected_[beat]++;
    if (status == SFEC_STATUS_AXI_ERROR) harq_inexact_.insert(beat);
  }
}

void Env::settle_harq_reads() {
  std::set<uint64_t> beats;
  for (auto& [beat, count] : harq_reads_) beats.insert(beat);
  for (auto& [beat, count] : harq_expected_) beats.insert(beat);
  for (uint64_t beat : beats) {
    uint32_t got = harq_reads_[beat], want = harq_expected_[beat];
    if (got > want)
      sim.fail("HARQ beat 0x%010llx was read %u times, but the combining jobs that completed needed it %u times",
               (unsigned long long)beat, got, want);
    if (got < want && !harq_inexact_.count(beat))
      sim.fail("HARQ beat 0x%010llx was read %u times, but %u combining jobs without errors needed it",
               (unsigned long long)beat, got, want);
  }
  harq_reads_.clear();
  harq_expected_.clear();
  harq_inexact_.clear();
}

// HARQ_CTRL[0] WITH JOBS IN FLIGHT
// The clear takes effect in some cycle from the one in which the register write is accepted
// (AW and W both taken) to the one in which its response is taken, both included. A decision
// in the same cycle is applied after it, so a decision is before the clear only when its last
// possible cycle precedes the acceptance, and after it from the response cycle on. A combining
// check lies after the job's descriptor read and after the decision of every earlier write-back
// job on its region, and no later than its first HARQ read or, without one, its completion
// record. A poison decision lies after the decisions of earlier write-back jobs on its region
// and before the completion record. When every beat of the write-back was acknowledged, it
// takes effect kDecisionDelay cycles after the last response, or later behind other decisions
// (decision_bound). Otherwise it follows the job's first error response.
static constexpr uint64_t kDecisionDelay = 4;
static constexpr uint64_t kDecisionSpacing = 5;

void Env::clear_poison_table() {
  if (clear_.active) sim.fail("HARQ_CTRL[0] written again before the jobs in flight at the last write completed");
  if (harq.sticky() && !in_flight_[0].empty())
    sim.fail("the harness does not follow a clear of the sticky flag with jobs in flight");
  regs.write(SFEC_HARQ_CTRL, 1);
  clear_.presented = regs.write_presented;
  clear_.begin = regs.write_accepted;
  clear_.end = regs.write_answered;
  sticky_setter_ = -1;
  if (in_flight_[0].empty()) {
    harq.clear();
    return;
  }
  clear_.active = true;
  clear_.jobs.clear();
  for (Job* job : in_flight_[0]) clear_.jobs.insert(job->id);
  clear_.after = sfec::HarqState();
  sim.note("HARQ_CTRL[0] presented in cycle %llu, accepted in cycle %llu and answered in cycle %llu with %zu ring 0 "
           "jobs in flight",
           (unsigned long long)clear_.presented, (unsigned long long)clear_.begin, (unsigned long long)clear_.end,
           clear_.jobs.size());
}

sfec::HarqState* Env::clear_check_state(Job& job, uint32_t got_status) {
  if (!job.plan.valid || !job.plan.desc.harq_combine) return &harq;
  uint64_t lo = job.fetch_cycle;
  for (auto& other : jobs)
    if (other->done && other.get() != &job && other->ring == 0 && other->plan.valid &&
        other->plan.desc.harq_writeback && other->harq_region.overlaps(job.harq_region.lo, job.harq_region.hi))
      lo = std::max(lo, other->decision_lo);
  uint64_t hi = job.first_harq_read ? job.first_harq_read : job.record_cycle;
  const char* name = job.name.c_str();
  if (hi != 0 && hi < clear_.begin) {
    job.check_order = Job::ClearBefore;
    sim.note("job %s: combining check by cycle %llu, before HARQ_CTRL[0]", name, (unsigned long long)hi);
    return &harq;
  }
  // The check follows the descriptor read strictly, and an earlier decision from the response
  // cycle on is itself after the clear.
  if (lo >= clear_.end) {
    job.check_order = Job::ClearAfter;
    sim.note("job %s: combining check from cycle %llu, after HARQ_CTRL[0]", name, (unsigned long long)lo);
    return &clear_.after;
  }
  sfec::Region region{job.harq_region.lo, job.harq_region.hi};
  job.check_order = Job::ClearUnordered;
  bool before_blocks = harq.blocks_combine(region), after_blocks = clear_.after.blocks_combine(region);
  sim.note("job %s: combining check between cycles %llu and %llu, not ordered against HARQ_CTRL[0]; the table "
           "before it %s, the table after it %s, the design gave status %u",
           name, (unsigned long long)lo, (unsigned long long)hi, before_blocks ? "blocks" : "allows",
           after_blocks ? "blocks" : "allows", got_status);
  if (before_blocks != after_blocks && (got_status == SFEC_STATUS_HARQ_DEP) == before_blocks) return &harq;
  return &clear_.after;
}

// First cycle in which the decision of a job can take effect when every HARQ beat of it was
// acknowledged, the last in cycle last_ack
uint64_t Env::decision_start(const Job& job, uint64_t last_ack) const {
  uint64_t lo = last_ack + kDecisionDelay;
  for (auto& other : jobs)
    if (other->done && other.get() != &job && other->ring == 0 && other->plan.valid &&
        other->plan.desc.harq_writeback && other->decides &&
        other->harq_region.overlaps(job.harq_region.lo, job.harq_region.hi))
      lo = std::max(lo, other->decision_lo);
  return lo;
}

// Latest cycle in which the decision of a job can take effect when every HARQ beat of it was
// acknowledged, the last in cycle last_ack. Each decision of another job in the window adds
// kDecisionSpacing. Decisions are not seen at the ports, so the count takes every other
// write-back job that can decide in the window: a completed one whose own window meets it, or
// one in flight with a HARQ write response on its region, after its descriptor read and
// kDecisionDelay cycles before the window's end, or an error response of its own before that
// end. It is repeated until the window stops growing. Returns 0 while an older overlapping job
// is in flight.
uint64_t Env::decision_bound(const Job& job, uint64_t last_ack, size_t* others) const {
  auto overlapping = [&](const Job& other) {
    return other.harq_region.overlaps(job.harq_region.lo, job.harq_region.hi);
  };
  auto writes_back = [](const Job& other) {
    return other.ring == 0 && !other.fetch_error && other.plan.valid && other.plan.desc.harq_writeback;
  };

  // Older overlapping decisions come first
  uint64_t base = last_ack + kDecisionDelay, from = last_ack;
  for (auto& other : jobs)
    if (other->done && other.get() != &job && writes_back(*other) && other->decides && overlapping(*other)) {
      base = std::max(base, other->decision_hi + kDecisionSpacing);
      from = std::max(from, other->decision_lo);
    }
  auto ring0 = in_flight_.find(0);
  if (ring0 != in_flight_.end() && std::count(ring0->second.begin(), ring0->second.end(), &job))
    for (Job* other : ring0->second) {
      if (other == &job) break;
      if (writes_back(*other) && overlapping(*other)) return 0;
    }

  // Other decisions that can fall in the window
  uint64_t hi = base;
  size_t count = 0;
  for (;;) {
    auto responded = [&](const Job& other) {
      for (auto& [cycle, range] : harq_responses_)
        if (other.fetch_cycle && cycle > other.fetch_cycle && cycle + kDecisionDelay <= hi &&
            other.harq_region.overlaps(range.lo, range.hi))
          return true;
      return false;
    };
    size_t found = 0;
    for (auto& other : jobs) {
      if (other.get() == &job || !other->posted || !writes_back(*other)) continue;
      if (other->done) {
        if (!overlapping(*other) && other->decides && other->decision_hi >= from && other->decision_lo <= hi) found++;
        continue;
      }
      if (overlapping(*other)) continue;
      if (other->record_cycle && other->record_cycle <= from) continue;
      if (responded(*other) || (other->error_response && other->error_response < hi)) found++;
    }
    if (found == count) break;
    count = found;
    hi = base + kDecisionSpacing * count;
  }
  if (others) *others = count;
  return hi;
}

void Env::clear_decision(Job& job, const sfec::JobResult& result) {
  if (!job.plan.valid || !job.plan.desc.harq_writeback) return;
  job.decides = result.status != sfec::Status::HarqDep && result.status != sfec::Status::InvalidParam;
  bool acknowledged = job.last_harq_ack != 0;
  for (auto& block : job.harq_beats)
    for (uint8_t state : block) acknowledged = acknowledged && state != Job::BeatNone;

  // A job that wrote only part of its write-back decides after the error that stopped it
  uint64_t lo = job.last_harq_ack ? job.last_harq_ack : job.fetch_cycle;
  if (acknowledged) lo += kDecisionDelay;
  if (!acknowledged && job.error_response)
    lo = job.last_harq_ack ? std::min(lo, job.error_response) : job.error_response;
  size_t others = 0;
  uint64_t hi = acknowledged ? decision_bound(job, job.last_harq_ack, &others) : job.record_cycle;
  if (hi == 0) sim.fail("job %s: no bound on its poison decision at completion", job.name.c_str());
  for (auto& other : jobs)
    if (other->done && other.get() != &job && other->ring == 0 && other->plan.valid &&
        other->plan.desc.harq_writeback && other->decides &&
        other->harq_region.overlaps(job.harq_region.lo, job.harq_region.hi))
      lo = std::max(lo, other->decision_lo);
  if (job.record_cycle) hi = std::min(hi, job.record_cycle);
  job.decision_lo = lo;
  job.decision_hi = hi;
  if (!clear_.active || !clear_.jobs.count(job.id)) return;
  if (acknowledged)
    sim.note("job %s: last HARQ write response in cycle %llu, decision in cycles %llu to %llu with %zu other "
             "decisions counted", job.name.c_str(), (unsigned long long)job.last_harq_ack, (unsigned long long)lo,
             (unsigned long long)hi, others);

  sfec::apply_decision(harq, result);
  if (!result.poisoned && !result.released) return;
  const char* name = job.name.c_str();
  const char* kind = result.poisoned ? "poisoning" : "clean release";
  if (lo >= clear_.end) {
    job.decision_order = Job::ClearAfter;
    sfec::apply_decision(clear_.after, result);
    sim.note("job %s: %s from cycle %llu, after HARQ_CTRL[0]", name, kind, (unsigned long long)lo);
    return;
  }
  if (hi < clear_.begin) {
    job.decision_order = Job::ClearBefore;
    sim.note("job %s: %s by cycle %llu, before HARQ_CTRL[0], so the clear removes it", name, kind,
             (unsigned long long)hi);
    return;
  }
  job.decision_order = Job::ClearUnordered;
  sfec::HarqState applied = clear_.after;
  sfec::apply_decision(applied, result);
  auto same = [](const sfec::HarqState& x, const sfec::HarqState& y) {
    if (x.sticky() != y.sticky() || x.regions().size() != y.regions().size()) return false;
    for (size_t i = 0; i < x.regions().size(); i++)
      if (x.regions()[i].begin != y.regions()[i].begin || x.regions()[i].end != y.regions()[i].end) return false;
    return true;
  };
  if (!same(applied, clear_.after))
    sim.fail("job %s: its %s lies between cycles %llu and %llu and HARQ_CTRL[0] was accepted in cycle %llu and "
             "answered in cycle %llu; the test must keep them apart",
             name, kind, (unsigned long long)lo, (unsigned long long)hi, (unsigned long long)clear_.begin,
             (unsigned long long)clear_.end);
}

// POSTING AND SERVICE
void Env::post(Job& job) {
  RingDriver& ring = *rings[job.ring];
  job.index = ring.post(job.desc);
  job.posted = true;
  job.post_cycle = sim.cycle;
  grant(job);
  in_flight_[job.ring].push_back(&job);
}

void Env::service_all() {
  uint32_t mask = 0;
  for (int r = 0; r < 4; r++)
    if (!in_flight_[r].empty() && !halted[r]) mask |= 1u << r;
  if (!mask) {
    sim.step();
    return;
  }
  if (use_irq) {
    uint64_t limit = sim.cycle + 3000;
    while (!(sim.top->irq & mask) && sim.cycle < limit) sim.step();
  } else {
    sim.run(sim.uniform(20, 400));
  }
  for (int r = 0; r < 4; r++) {
    if (!(mask >> r & 1)) continue;
    RingDriver& ring = *rings[r];
    if (use_irq && sim.chance(0.2)) {
      uint16_t produced = uint16_t(ring.reg(SFEC_RING_CPL_PROD));
      if (produced != ring.consumed()) {
        uint32_t status = regs.read(SFEC_IRQ_STATUS);
        if (!(status >> r & 1) || !(sim.top->irq >> r & 1))
          sim.fail("ring %d has unconsumed completions but IRQ_STATUS is 0x%x and irq is 0x%x", r, status,
                   (unsigned)sim.top->irq);
      }
    }
    for (auto& completion : ring.service()) complete(r, completion);
  }
}

void Env::run_jobs(std::vector<Job*> list, uint64_t timeout) {
  uint64_t limit = sim.cycle + timeout;
  size_t next = 0;
  auto all_done = [&] {
    for (Job* job : list)
      if (!job->done) return false;
    return true;
  };
  last_completion_ = sim.cycle;
  while (!all_done()) {
    if (sim.cycle > limit) sim.fail("jobs did not complete within %llu cycles", (unsigned long long)timeout);
    if (stall_limit && sim.cycle - last_completion_ > stall_limit)
      sim.fail("no completion for %llu cycles with jobs in flight; memory port: %s", (unsigned long long)stall_limit,
               axi.write_state().c_str());
    uint32_t since_doorbell = 0;
    while (next < list.size()) {
      Job& job = *list[next];
      if (job.sync_before && std::any_of(list.begin(), list.begin() + next, [](Job* j) { return !j->done; })) break;
      if (!rings[job.ring]->room()) break;
      post(job);
      next++;
      if (++since_doorbell >= doorbell_batch || sim.chance(0.3)) {
        rings[job.ring]->doorbell();
        since_doorbell = 0;
      }
    }
    for (auto& ring : rings) ring->doorbell();
    for (auto& [ring, list] : in_flight_)
      for (Job* job : list)
        if (job->rung_cycle == 0) job->rung_cycle = sim.cycle;
    service_all();
  }
}

void Env::run(uint64_t timeout) {
  std::vector<Job*> list;
  for (auto& job : jobs)
    if (!job->posted) list.push_back(job.get());
  run_jobs(list, timeout);
}

// COMPLETION CHECKS
void Env::complete(int r, const Completion& completion) {
  if (in_flight_[r].empty()) sim.fail("ring %d completed index %u with nothing in flight", r, completion.index);
  Job& job = *in_flight_[r].front();
  in_flight_[r].pop_front();
  if (job.index != completion.index) sim.fail("ring %d completion order broken", r);
  check_completion(r, job, completion);
  if (r != 0) return;
  if (clear_.active && clear_.jobs.erase(job.id) && clear_.jobs.empty()) {
    harq = clear_.after;
    clear_.active = false;
    sim.note("every job in flight at HARQ_CTRL[0] has completed, %zu poisoned entries taken after it",
             harq.regions().size());
  }
  if (in_flight_[0].empty()) settle_harq_reads();
}

void Env::check_completion(int r, Job& job, const Completion& completion) {
  job.record = completion.words;
  job.done = true;
  job.done_cycle = sim.cycle;
  last_completion_ = sim.cycle;
  if (trace)
    sim.note("completion of job %s, ring %d index %u: status %u, words 2 to 4 0x%08x 0x%08x 0x%08x", job.name.c_str(), r,
             job.index, completion.words[0] >> 16 & 0xFF, completion.words[2], completion.words[3], completion.words[4]);
  uint32_t got_index = completion.words[1];
  if (got_index != job.index)
    sim.fail("job %s (ring %d index %u): completion desc_index word is 0x%08x", job.name.c_str(), r, job.index, got_index);

  std::array<uint8_t, 64> expected{};
  if (job.fetch_error) {
    expected = sfec::completion_record(0, sfec::Status::FetchError, job.index, nullptr);
  } else if (job.encode) {
    check_encode(*this, job, completion);
    revoke(job);
    if (on_complete) on_complete(job);
    return;
  } else if (job.polar) {
    check_polar(*this, job, completion);
    revoke(job);
    if (on_complete) on_complete(job);
    return;
  } else if (r != 0) {
    expected = sfec::completion_record(uint16_t(job.desc[0]), sfec::Status::InvalidParam, job.index, nullptr);
  } else {
    check_decode(job, completion);
    revoke(job);
    if (on_complete) on_complete(job);
    return;
  }
  for (int w = 0; w < 16; w++) {
    uint32_t want;
    std::memcpy(&want, &expected[4 * w], 4);
    if (completion.words[w] != want)
      sim.fail("job %s (ring %d index %u): completion word %d is 0x%08x, expected 0x%08x", job.name.c_str(), r, job.index,
               w, completion.words[w], want);
  }
  if (job.expect_status >= 0 && int(completion.words[0] >> 16 & 0xFF) != job.expect_status)
    sim.fail("job %s: status %u, the test expects %d", job.name.c_str(), completion.words[0] >> 16 & 0xFF,
             job.expect_status);
  if (job.ring == 0 && !job.plan.valid) job.plan = sfec::plan_decode(desc_bytes(job.desc).data(), sizes);
  revoke(job);
  if (on_complete) on_complete(job);
}

// STICKY FLAG ORDER
// A combining job that overlaps neither the region nor the unsplit entry of the decision that
// set the flag, and whose doorbell came before that job's completion record was issued, may
// see the table with or without the flag. Only the harness knows both cycles, and it takes the
// doorbell late and the completion early, so no job is let off that software could have ordered.
bool Env::sticky_unordered(const Job& job) const {
  if (sticky_setter_ < 0 || sticky_setter_ == job.id || !job.plan.valid || !job.plan.desc.harq_combine) return false;
  if (job.expect_status == SFEC_STATUS_HARQ_DEP || job.fetch_error) return false;
  const Job& setter = *jobs[sticky_setter_];
  if (job.rung_cycle == 0 || setter.record_cycle == 0 || job.rung_cycle >= setter.record_cycle) return false;
  return harq.sticky_unordered({job.harq_region.lo, job.harq_region.hi});
}

void Env::check_decode(Job& job, const Completion& completion) {
  auto raw = desc_bytes(job.desc);
  uint32_t got_status = completion.words[0] >> 16 & 0xFF;

  // The model's later state follows the result the design gave
  job.sticky_unordered = sticky_unordered(job);
  job.combined_unordered = job.sticky_unordered && got_status != SFEC_STATUS_HARQ_DEP;
  sfec::HarqState unordered_state;
  if (job.combined_unordered) unordered_state = harq.without_sticky();
  bool in_clear = clear_.active && clear_.jobs.count(job.id);
  sfec::HarqState clear_state;
  if (in_clear) clear_state = *clear_check_state(job, got_status);
  sfec::HarqState& state = in_clear ? clear_state : job.combined_unordered ? unordered_state : harq;
  bool sticky_before = harq.sticky();
  if (job.sticky_unordered)
    sim.note("job %s is not ordered against the sticky flag set by job %s and completed with status %u", job.name.c_str(),
             jobs[sticky_setter_]->name.c_str(), got_status);
  claim_harq_writes(job, state);
  // A region left unpoisoned must hold the new span, whatever else failed.
  const auto& errors = job.errors;
  if (job.plan.valid && job.plan.desc.harq_writeback && !errors.writeback_incomplete && !errors.llr_read &&
      !errors.harq_read && !errors.harq_write)
    job.harq_intact = true;
  sfec::MemReader reader = [this](uint64_t address, uint8_t* data, size_t count) {
    shadow.read_block(address, count, data);
  };
  sfec::JobResult result = sfec::run_decode_job(raw.data(), job.index, reader, state, job.errors, sizes);
  clear_decision(job, result);
  tally_harq_reads(job, int(got_status));
  if (job.combined_unordered) {
    unordered_state.keep_sticky(harq);
    harq = unordered_state;
  }
  if (!sticky_before && harq.sticky()) sticky_setter_ = job.id;
  int status = int(result.status);
  const char* name = job.name.c_str();

  // Traced runs show where the memory differs from the model's writes before any check fails
  if (trace)
    for (auto& write : result.writes) {
      std::vector<size_t> differ;
      for (size_t k = 0; k < write.data.size(); k++)
        if (memory.read(write.addr + k) != write.data[k]) differ.push_back(k);
      sim.note("job %s: model %s write of %zu bytes at 0x%010llx, %zu bytes differ in memory", name,
               write.kind == sfec::MemWrite::Kind::Harq ? "HARQ" : "payload", write.data.size(),
               (unsigned long long)write.addr, differ.size());
      for (size_t i = 0; i < std::min<size_t>(differ.size(), 16); i++)
        sim.note("job %s: byte %zu is 0x%02x, the model gives 0x%02x", name, differ[i],
                 memory.read(write.addr + differ[i]), write.data[differ[i]]);
    }

  for (int w = 0; w < 16; w++) {
    uint32_t want;
    std::memcpy(&want, &result.record[4 * w], 4);
    bool defined = w < 2 || w >= 10 || result.result_defined;
    if (defined && completion.words[w] != want)
      sim.fail("job %s (index %u): completion word %d is 0x%08x, the model gives 0x%08x (model status %d, design %u)",
               name, job.index, w, completion.words[w], want, status, got_status);
  }
  if (job.expect_status >= 0 && status != job.expect_status)
    sim.fail("job %s: the model gives status %d where the test expects %d", name, status, job.expect_status);
  if (job.expect_ok && status != SFEC_STATUS_OK)
    sim.fail("job %s: the case needs a decode that passes, the model gives status %d", name, status);
  if (job.trap && status != SFEC_STATUS_INVALID_PARAM) sim.fail("job %s: invalid descriptor completed with status %d", name, status);

  // Figures the case generator computed from the specification
  if (result.result_defined && status != SFEC_STATUS_INVALID_PARAM && job.keys.count("new_span")) {
    uint32_t span = completion.words[4] & 0x7FFF;
    uint32_t blocks = completion.words[2] >> 8 & 0xFF;
    if (span != job.key("new_span")) sim.fail("job %s: harq_span %u, the case generator computes %llu", name, span, (unsigned long long)job.key("new_span"));
    if (blocks != job.key("c")) sim.fail("job %s: num_cb %u, the case generator computes %llu", name, blocks, (unsigned long long)job.key("c"));
  }

  // Memory written by the job
  bool exact = status == SFEC_STATUS_OK || status == SFEC_STATUS_CRC_FAIL;
  if (status == SFEC_STATUS_HARQ_DEP) {
    if (!result.writes.empty()) sim.fail("job %s: the model writes for a HARQ_DEP job", name);
    const auto& d = job.plan.desc;
    compare(job, {d.out_addr, d.out_addr + d.tbs / 8}, "payload of a HARQ_DEP job");
    compare(job, job.harq_region, "HARQ region of a HARQ_DEP job");
  }
  for (auto& write : result.writes) {
    Range range{write.addr, write.addr + write.data.size()};
    bool harq_kind = write.kind == sfec::MemWrite::Kind::Harq;
    if (exact || (harq_kind && job.harq_intact)) {
      shadow.write_block(write.addr, write.data.size(), write.data.data());
      compare(job, range, harq_kind ? "HARQ buffer" : "payload");
    }
  }
  // A HARQ_DEP job writes nothing, so the model's values stay. Its buffers can already hold
  // the writes of a later job that overlaps them, such as a retransmission that combines from
  // a part of the region no poisoned entry covers, and that job reads the model's values.
  if (!exact && status != SFEC_STATUS_HARQ_DEP)
    for (auto& range : job.write_ranges) {
      bool harq_range = !(range.lo == job.plan.desc.out_addr);
      if (harq_range && job.harq_intact) continue;
      shadow.copy_from(memory, range.lo, range.hi - range.lo);
    }

  // Payload against the transport block py3gpp encoded
  // A failed decode can settle on the all-zero block, whose CRC is zero too, so only cases
  // that assert a good channel are held to the transmitted block.
  if (status == SFEC_STATUS_OK && job.expect_ok && job.keys.count("tb_file")) {
    std::ifstream in(case_dir + "/" + job.keys["tb_file"], std::ios::binary);
    std::vector<uint8_t> bits((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
    auto got = memory.bytes(job.plan.desc.out_addr, bits.size());
    bool deferred = false;
    for (auto& [owner, range] : deferred_)
      if (owner == job.id) deferred = true;
    if (!deferred && got != bits) sim.fail("job %s: status OK but the payload differs from the transmitted block", name);
    payload_matches++;
  }
}

void Env::compare(const Job& job, const Range& range, const char* what) {
  for (auto& [ring, list] : in_flight_)
    for (Job* later : list)
      for (auto& other : later->write_ranges)
        if (other.overlaps(range.lo, range.hi)) {
          deferred_.emplace_back(job.id, range);
          deferred_bytes += range.hi - range.lo;
          return;
        }
  for (uint64_t a = range.lo; a < range.hi; a++) {
    uint8_t want = shadow.read(a), got = memory.read(a);
    if (want != got)
      sim.fail("job %s: %s byte at 0x%010llx (offset %llu) is 0x%02x, the model gives 0x%02x", job.name.c_str(), what,
               (unsigned long long)a, (unsigned long long)(a - range.lo), got, want);
  }
  compared_bytes += range.hi - range.lo;
}

// END OF TEST
void Env::drain(uint64_t timeout) {
  sim.wait_until([this] { return axi.outstanding() == 0; }, timeout, "memory transactions to drain");
}

void Env::abandon_in_flight() {
  for (auto& [ring, list] : in_flight_) {
    for (Job* job : list) revoke(*job);
    list.clear();
  }
  for (auto& job : jobs) job->errors = {};
  harq_log_.clear();
  harq_responses_.clear();
  error_owners_.clear();
  harq_reads_.clear();
  harq_expected_.clear();
  harq_inexact_.clear();
  clear_ = PoisonClear();
  coded_writes.clear();
  cpl_issued_.fill(0);
  halted.fill(false);
}

void Env::finish() {
  for (auto& job : jobs)
    if (job->posted && !job->done) sim.fail("job %s never completed", job->name.c_str());
  if (in_flight_[0].empty()) settle_harq_reads();
  drain(20000);
  sim.run(50);
  if (axi.outstanding()) sim.fail("memory transactions issued after every job completed");
  for (int r = 0; r < 4; r++) {
    RingDriver& ring = *rings[r];
    if (halted[r]) continue;
    uint32_t cons = ring.reg(SFEC_RING_DESC_CONS), prod = ring.reg(SFEC_RING_CPL_PROD);
    if (cons != ring.rung() || prod != ring.rung())
      sim.fail("ring %d ends with DESC_CONS %u and CPL_PROD %u after %u descriptors", r, cons, prod, ring.rung());
    if (ring.reg(SFEC_RING_STATUS) & SFEC_RING_STATUS_BUSY) sim.fail("ring %d still busy at the end", r);
  }
  for (auto& [owner, range] : deferred_)
    for (uint64_t a = range.lo; a < range.hi; a++)
      if (shadow.read(a) != memory.read(a))
        sim.fail("job %s: byte at 0x%010llx is 0x%02x at the end, the model gives 0x%02x", jobs[owner]->name.c_str(),
                 (unsigned long long)a, memory.read(a), shadow.read(a));
  size_t done = 0;
  for (auto& job : jobs) done += job->done;
  sim.note("%llu read bursts (%llu beats), %llu write bursts (%llu beats), %llu AWs that waited for W, %llu W beats "
           "ahead of their AW",
           (unsigned long long)axi.reads, (unsigned long long)axi.read_beats, (unsigned long long)axi.writes,
           (unsigned long long)axi.write_beats, (unsigned long long)axi.order.aw_waited,
           (unsigned long long)axi.order.w_beats_ahead);
  sim.note("%zu jobs, %llu cycles, %llu bytes compared at completion, %llu at the end, %llu payloads equal to the "
           "transmitted block, %llu HARQ reads checked (%llu with HARQ writes outstanding)",
           done, (unsigned long long)sim.cycle, (unsigned long long)compared_bytes, (unsigned long long)deferred_bytes,
           (unsigned long long)payload_matches, (unsigned long long)monitor.harq_reads_checked,
           (unsigned long long)monitor.harq_reads_while_writing);
  printf("PASS %s\n", sim.test_name.c_str());
}
