#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vsfec_host_tb.h"
#include "../../coverage/sfec_coverage.h"
#include "sfec_regs.h"
#include "verilated.h"

namespace {

constexpr int kRings = 4;
constexpr int kBeatWords = 16;
constexpr int kDescWordsChecked = 12;  // words 12 to 15 are reserved in every ring format
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlverr = 2;
constexpr uint64_t kPageBeats = 64;

using Beat = std::array<uint32_t, kBeatWords>;

// SIMULATION CORE

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vsfec_host_tb> top;
std::mt19937 rng;
uint64_t cycle = 0;
int failures = 0;
std::string phase = "start";

void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::fprintf(stderr, "ERROR [%s] cycle %llu: ", phase.c_str(), (unsigned long long)cycle);
  std::vfprintf(stderr, format, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  if (++failures >= 20) {
    std::fprintf(stderr, "too many errors\n");
    std::exit(1);
  }
}

#define CHECK(condition, ...)  \
  do {                         \
    if (!(condition)) {        \
      fail(__VA_ARGS__);       \
    }                          \
  } while (0)

void set_phase(const char* name) {
  phase = name;
  std::printf("cycle %llu: %s\n", (unsigned long long)cycle, name);
  std::fflush(stdout);
}

bool chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

uint32_t mix(uint32_t a, uint32_t b, uint32_t c) {
  uint32_t h = a * 0x9E3779B1u ^ (b + 0x7F4A7C15u) * 0x85EBCA77u ^ (c + 0x165667B1u) * 0xC2B2AE3Du;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  return h;
}

// MEMORY

std::unordered_map<uint64_t, Beat> memory;

Beat memory_read(uint64_t beat_address) {
  auto found = memory.find(beat_address);
  return found == memory.end() ? Beat{} : found->second;
}

// RING SOFTWARE STATE

struct Ring {
  bool configured = false;
  uint64_t desc_base = 0;  // byte addresses
  uint64_t cpl_base = 0;
  unsigned size_log2 = 1;
  uint16_t prod = 0;      // last DESC_PROD written or being written
  uint16_t cons = 0;      // last CPL_CONS written or being written
  uint16_t fetch_next = 0;
  uint16_t cpl_prod_seen = 0;
  uint64_t consumed = 0;
  uint64_t fetched = 0;
  uint64_t halt_cycle = UINT64_MAX;  // cycle of a failed completion write
  std::unordered_map<uint16_t, Beat> posted;
  std::set<uint16_t> fetch_error_expected;

  unsigned size() const { return 1u << size_log2; }
  uint64_t desc_beat(uint16_t index) const { return desc_base / 64 + (index & (size() - 1)); }
  uint64_t cpl_beat(uint16_t index) const { return cpl_base / 64 + (index & (size() - 1)); }
};

std::array<Ring, kRings> rings;

Beat make_descriptor(int ring, uint16_t index, uint64_t serial) {
  Beat beat;
  for (int word = 0; word < kBeatWords; word++) {
    beat[word] = mix(uint32_t(ring * 131 + word), index, uint32_t(serial));
  }
  return beat;
}

// AXI4-LITE MASTER

struct AxilMaster {
  double bready_probability = 0.6;
  double rready_probability = 0.6;

  bool write_busy = false;
  uint32_t write_addr = 0;
  uint32_t write_data = 0;
  int aw_delay = 0;
  int w_delay = 0;
  bool aw_done = false;
  bool w_done = false;
  bool b_done = false;
  uint32_t b_resp = 0;
  uint64_t write_first_cycle = 0;
  uint64_t b_cycle = 0;

  bool read_busy = false;
  uint32_t read_addr = 0;
  int ar_delay = 0;
  bool ar_done = false;
  bool r_done = false;
  uint32_t r_data = 0;
  uint32_t r_resp = 0;
  uint64_t ar_cycle = 0;
  uint64_t r_cycle = 0;

  bool aw_fire = false, w_fire = false, b_fire = false, ar_fire = false, r_fire = false;

  void reset() {
    write_busy = read_busy = false;
    aw_done = w_done = b_done = ar_done = r_done = false;
  }

  void start_write(uint32_t addr, uint32_t data, bool immediate = false) {
    write_busy = true;
    write_addr = addr;
    write_data = data;
    aw_delay = immediate ? 0 : uniform(0, 3);
    w_delay = immediate ? 0 : uniform(0, 3);
    aw_done = w_done = b_done = false;
    write_first_cycle = UINT64_MAX;
  }

  void start_read(uint32_t addr, bool immediate = false) {
    read_busy = true;
    read_addr = addr;
    ar_delay = immediate ? 0 : uniform(0, 3);
    ar_done = r_done = false;
  }

  void drive() {
    top->s_axil_awvalid = write_busy && !aw_done && aw_delay == 0;
    top->s_axil_awaddr = write_addr;
    top->s_axil_wvalid = write_busy && !w_done && w_delay == 0;
    top->s_axil_wdata = write_data;
    top->s_axil_wstrb = uint8_t(uniform(0, 15));
    top->s_axil_bready = chance(bready_probability);
    top->s_axil_arvalid = read_busy && !ar_done && ar_delay == 0;
    top->s_axil_araddr = read_addr;
    top->s_axil_rready = chance(rready_probability);
  }

  void sample() {
    aw_fire = top->s_axil_awvalid && top->s_axil_awready;
    w_fire = top->s_axil_wvalid && top->s_axil_wready;
    b_fire = top->s_axil_bvalid && top->s_axil_bready;
    ar_fire = top->s_axil_arvalid && top->s_axil_arready;
    r_fire = top->s_axil_rvalid && top->s_axil_rready;
    if (b_fire) {
      CHECK(write_busy && aw_done && w_done && !b_done, "unexpected write response");
      b_resp = top->s_axil_bresp;
    }
    if (r_fire) {
      CHECK(read_busy && ar_done && !r_done, "unexpected read response");
      r_data = top->s_axil_rdata;
      r_resp = top->s_axil_rresp;
      if (r_resp == kRespSlverr) {
        CHECK(r_data == 0, "SLVERR read returned data %08x", r_data);
      }
    }
  }

  void update() {
    if (write_busy) {
      if (!aw_done && aw_delay > 0) aw_delay--;
      if (!w_done && w_delay > 0) w_delay--;
    }
    if (read_busy && !ar_done && ar_delay > 0) ar_delay--;
    if (aw_fire || w_fire) write_first_cycle = std::min(write_first_cycle, cycle);
    if (aw_fire) aw_done = true;
    if (w_fire) w_done = true;
    if (b_fire) {
      b_done = true;
      b_cycle = cycle;
    }
    if (ar_fire) {
      ar_done = true;
      ar_cycle = cycle;
    }
    if (r_fire) {
      r_done = true;
      r_cycle = cycle;
    }
  }
};

AxilMaster axil;

// DESCRIPTOR FETCH MEMORY

struct FetchBurst {
  uint64_t addr;
  unsigned beats;
  unsigned sent;
  uint64_t due;
  int ring;
};

struct FetchRecord {
  int ring;
  unsigned beats;
  uint64_t present_cycle;
};

struct FetchServer {
  double req_ready_probability = 0.7;
  double rsp_probability = 0.8;
  int latency_min = 1;
  int latency_max = 40;
  std::deque<FetchBurst> bursts;
  std::set<uint64_t> fail_beats;  // beat addresses answered once with an error
  std::vector<FetchRecord> log;
  uint64_t release_cycle = 0;  // fetch_req_ready stays low before this cycle
  bool req_fire = false;
  bool rsp_fire = false;
  bool request_seen = false;  // the request on the port was already presented
  uint64_t present_cycle = 0;
  bool rsp_valid = false;
  Beat rsp_beat{};
  bool rsp_error = false;
  bool rsp_last = false;

  void reset() {
    bursts.clear();
    release_cycle = 0;
    request_seen = false;
    rsp_valid = false;
  }

  int ring_of(uint64_t beat_address) {
    for (int ring = 0; ring < kRings; ring++) {
      const Ring& state = rings[ring];
      if (state.configured && beat_address >= state.desc_base / 64 &&
          beat_address < state.desc_base / 64 + state.size()) {
        return ring;
      }
    }
    return -1;
  }

  void check_request(uint64_t addr, unsigned beats) {
    CHECK(beats >= 1 && beats <= 16, "fetch of %u beats", beats);
    CHECK((addr % kPageBeats) + beats <= kPageBeats, "fetch crosses 4 KB at %llx",
          (unsigned long long)addr);
    int ring = ring_of(addr);
    if (ring < 0) {
      fail("fetch from %llx outside every ring", (unsigned long long)addr);
      return;
    }
    Ring& state = rings[ring];
    uint16_t first = state.fetch_next;
    CHECK(addr == state.desc_beat(first), "ring %d fetch at %llx, expected index %u", ring,
          (unsigned long long)addr, first);
    CHECK((first & (state.size() - 1)) + beats <= state.size(), "ring %d fetch wraps", ring);
    uint16_t last = uint16_t(first + beats - 1);
    CHECK(uint16_t(last - state.cons) < state.size(),
          "ring %d fetches index %u with CPL_CONS %u (size %u)", ring, last, state.cons,
          state.size());
    CHECK(uint16_t(state.prod - first) >= beats && uint16_t(state.prod - first) < 0x8000,
          "ring %d fetches index %u past DESC_PROD %u", ring, last, state.prod);
    CHECK(present_cycle <= state.halt_cycle, "ring %d fetch presented at %llu after its halt at %llu",
          ring, (unsigned long long)present_cycle, (unsigned long long)state.halt_cycle);
    state.fetch_next = uint16_t(first + beats);
    state.fetched += beats;
    log.push_back({ring, beats, present_cycle});
  }

  void drive() {
    top->fetch_req_ready = cycle >= release_cycle && chance(req_ready_probability);
    if (!rsp_valid && !bursts.empty() && bursts.front().due <= cycle && chance(rsp_probability)) {
      FetchBurst& burst = bursts.front();
      uint64_t beat_address = burst.addr + burst.sent;
      rsp_valid = true;
      rsp_last = burst.sent + 1 == burst.beats;
      if (fail_beats.count(beat_address)) {
        fail_beats.erase(beat_address);
        rsp_error = true;
        rsp_beat = Beat{};
      } else {
        rsp_error = false;
        rsp_beat = memory_read(beat_address);
      }
    }
    top->fetch_rsp_valid = rsp_valid;
    top->fetch_rsp_last = rsp_last;
    top->fetch_rsp_error = rsp_error;
    for (int word = 0; word < kBeatWords; word++) {
      top->fetch_rsp_data[word] = rsp_beat[word];
    }
  }

  void sample() {
    if (top->fetch_req_valid && !request_seen) {
      request_seen = true;
      present_cycle = cycle;
    }
    req_fire = top->fetch_req_valid && top->fetch_req_ready;
    rsp_fire = top->fetch_rsp_valid && top->fetch_rsp_ready;
    if (req_fire) {
      uint64_t addr = top->fetch_req_addr;
      unsigned beats = unsigned(top->fetch_req_len) + 1;
      check_request(addr, beats);
      bursts.push_back({addr, beats, 0, cycle + uint64_t(uniform(latency_min, latency_max)),
                        ring_of(addr)});
    }
  }

  void update() {
    if (req_fire) request_seen = false;
    if (rsp_fire) {
      rsp_valid = false;
      FetchBurst& burst = bursts.front();
      if (++burst.sent == burst.beats) bursts.pop_front();
    }
  }
};

FetchServer fetch;

// PIPELINE MODELS

struct Job {
  uint16_t index;
  Beat record;
  uint64_t due;
};

struct Pipeline {
  int ring = 0;
  double ready_probability = 0.6;
  int delay_max = 40;
  bool paused = false;
  uint16_t next_index = 0;
  std::deque<Job> jobs;
  bool cpl_valid = false;
  bool desc_fire = false;
  bool cpl_fire = false;
  std::unordered_map<uint16_t, Beat> sent;
  std::unordered_map<uint16_t, uint64_t> sent_cycle;
  uint64_t received = 0;

  void reset() {
    next_index = 0;
    jobs.clear();
    cpl_valid = false;
    sent.clear();
    sent_cycle.clear();
  }

  Beat make_record(uint16_t index, const Beat& desc, bool fetch_error) {
    Beat record{};
    uint32_t status = fetch_error ? SFEC_STATUS_FETCH_ERROR : SFEC_STATUS_OK;
    uint32_t cookie = fetch_error ? 0 : (desc[0] & 0xFFFF);
    record[0] = cookie | (status << 16);
    record[1] = index;
    if (!fetch_error) {
      for (int word = 2; word < 10; word++) {
        record[word] = mix(desc[word], index, uint32_t(ring));
      }
    }
    return record;
  }

  void check_descriptor(uint16_t index, const Beat& desc, bool fetch_error) {
    Ring& state = rings[ring];
    CHECK(index == next_index, "ring %d descriptor index %u, expected %u", ring, index,
          next_index);
    bool error_expected = state.fetch_error_expected.count(index) != 0;
    CHECK(fetch_error == error_expected, "ring %d descriptor %u fetch_error %d, expected %d", ring,
          index, fetch_error, error_expected);
    if (fetch_error) {
      for (int word = 0; word < kBeatWords; word++) {
        CHECK(desc[word] == 0, "ring %d failed descriptor %u word %d not zero", ring, index, word);
      }
      state.fetch_error_expected.erase(index);
    } else {
      auto found = state.posted.find(index);
      if (found == state.posted.end()) {
        fail("ring %d descriptor %u was never posted", ring, index);
      } else {
        for (int word = 0; word < kDescWordsChecked; word++) {
          CHECK(desc[word] == found->second[word], "ring %d descriptor %u word %d %08x, expected %08x",
                ring, index, word, desc[word], found->second[word]);
        }
      }
    }
  }

  void drive() {
    top->desc_ready = (top->desc_ready & ~(1u << ring)) |
                      ((!paused && chance(ready_probability)) ? (1u << ring) : 0);
    if (!cpl_valid && !paused && !jobs.empty() && jobs.front().due <= cycle) {
      cpl_valid = true;
    }
    top->cpl_valid = (top->cpl_valid & ~(1u << ring)) | (cpl_valid ? (1u << ring) : 0);
    Beat record = cpl_valid ? jobs.front().record : Beat{};
    for (int word = 0; word < kBeatWords; word++) {
      top->cpl_record[ring * kBeatWords + word] = record[word];
    }
  }

  void sample() {
    desc_fire = ((top->desc_valid >> ring) & 1) && ((top->desc_ready >> ring) & 1);
    cpl_fire = ((top->cpl_valid >> ring) & 1) && ((top->cpl_ready >> ring) & 1);
    if (desc_fire) {
      Beat desc;
      for (int word = 0; word < kBeatWords; word++) {
        desc[word] = top->desc_data[ring * kBeatWords + word];
      }
      uint16_t index = uint16_t(top->desc_index >> (16 * ring));
      bool fetch_error = (top->desc_fetch_error >> ring) & 1;
      check_descriptor(index, desc, fetch_error);
      Beat record = make_record(index, desc, fetch_error);
      uint64_t due = std::max(cycle, jobs.empty() ? cycle : jobs.back().due) +
                     uint64_t(uniform(0, delay_max));
      jobs.push_back({index, record, due});
    }
  }

  void update() {
    if (desc_fire) {
      next_index++;
      received++;
    }
    if (cpl_fire) {
      sent[jobs.front().index] = jobs.front().record;
      sent_cycle[jobs.front().index] = cycle;
      jobs.pop_front();
      cpl_valid = false;
    }
  }
};

std::array<Pipeline, kRings> pipelines;

// COMPLETION WRITE MEMORY

struct PendingWrite {
  uint64_t addr;
  uint8_t tag;
  Beat data;
  uint64_t due;
  bool error;
  int ring;
  uint16_t index;
};

struct CplServer {
  double aw_ready_probability = 0.7;
  double w_ready_probability = 0.7;
  int latency_min = 1;
  int latency_max = 30;
  bool reorder = false;
  int hold_ring = -1;              // responses of this ring are held back
  bool hold_after_error = false;   // hold a ring's responses once it gets an error
  int fail_latency = 0;            // response latency of a failing record, 0 for the usual
  std::deque<std::pair<uint64_t, uint8_t>> addresses;  // accepted AW waiting for W
  std::vector<PendingWrite> responses;
  std::set<std::pair<int, uint16_t>> fail_records;
  std::array<std::unordered_map<uint16_t, uint64_t>, kRings> acked;  // index -> cycle of OKAY
  std::array<uint64_t, kRings> error_cycle{};
  bool aw_fire = false;
  bool w_fire = false;
  bool b_valid = false;
  PendingWrite b_write{};

  void reset() {
    addresses.clear();
    responses.clear();
    b_valid = false;
    for (auto& map : acked) map.clear();
  }

  void drive() {
    top->cpl_aw_ready = chance(aw_ready_probability);
    top->cpl_w_ready = chance(w_ready_probability);
    b_valid = false;
    std::vector<size_t> eligible;
    for (size_t entry = 0; entry < responses.size(); entry++) {
      if (responses[entry].ring != hold_ring) eligible.push_back(entry);
    }
    if (!eligible.empty()) {
      size_t pick = eligible[reorder ? size_t(uniform(0, int(eligible.size()) - 1)) : 0];
      if (responses[pick].due <= cycle && chance(0.8)) {
        b_valid = true;
        b_write = responses[pick];
        responses.erase(responses.begin() + long(pick));
      }
    }
    top->cpl_b_valid = b_valid;
    top->cpl_b_tag = b_valid ? b_write.tag : 0;
    top->cpl_b_error = b_valid && b_write.error;
  }

  void sample() {
    aw_fire = top->cpl_aw_valid && top->cpl_aw_ready;
    w_fire = top->cpl_w_valid && top->cpl_w_ready;
    if (aw_fire) {
      CHECK(top->cpl_aw_len == 0, "completion write of %u beats", top->cpl_aw_len + 1);
      addresses.push_back({top->cpl_aw_addr, uint8_t(top->cpl_aw_tag)});
    }
    if (w_fire) {
      CHECK(top->cpl_w_last == 1, "completion beat without last");
      CHECK(top->cpl_w_strb == ~0ull, "completion beat with partial strobes");
      if (addresses.empty()) {
        fail("completion data before its address");
        return;
      }
      PendingWrite write{};
      write.addr = addresses.front().first;
      write.tag = addresses.front().second;
      addresses.pop_front();
      for (int word = 0; word < kBeatWords; word++) {
        write.data[word] = top->cpl_w_data[word];
      }
      write.ring = write.tag >> 6;
      write.index = uint16_t(write.data[1]);
      const Ring& state = rings[write.ring];
      CHECK(write.addr == state.cpl_beat(write.index),
            "ring %d completion %u written at %llx, expected %llx", write.ring, write.index,
            (unsigned long long)write.addr, (unsigned long long)state.cpl_beat(write.index));
      auto sent = pipelines[write.ring].sent.find(write.index);
      if (sent == pipelines[write.ring].sent.end()) {
        fail("ring %d completion %u written but never sent", write.ring, write.index);
      } else {
        CHECK(write.data == sent->second, "ring %d completion %u content differs", write.ring,
              write.index);
        CHECK(pipelines[write.ring].sent_cycle[write.index] <= state.halt_cycle,
              "ring %d completion %u arrived after the halt and was written", write.ring,
              write.index);
      }
      write.error = fail_records.count({write.ring, write.index}) != 0;
      if (write.error) fail_records.erase({write.ring, write.index});
      write.due = cycle + uint64_t(write.error && fail_latency != 0
                                       ? fail_latency
                                       : uniform(latency_min, latency_max));
      responses.push_back(write);
    }
  }

  void update() {
    if (b_valid) {
      if (b_write.error) {
        error_cycle[b_write.ring] = cycle;
        rings[b_write.ring].halt_cycle = cycle;
        if (hold_after_error) hold_ring = b_write.ring;
      } else {
        memory[b_write.addr] = b_write.data;
        acked[b_write.ring][b_write.index] = cycle;
      }
    }
  }
};

CplServer cpl_server;

// STATUS INPUTS

struct StatusDriver {
  bool active = false;
  bool sticky = false;
  std::array<uint64_t, 2> busy_count{};
  uint64_t blocks_count = 0;
  uint64_t poison_pulses = 0;
  uint64_t last_pulse_cycle = 0;

  void drive() {
    unsigned busy = active ? unsigned(uniform(0, 3)) : 0;
    bool done = active && chance(0.2);
    top->engine_busy = busy;
    top->blocks_done = done;
    top->poison_sticky = sticky;
  }

  void sample() {
    if (top->engine_busy & 1) busy_count[0]++;
    if (top->engine_busy & 2) busy_count[1]++;
    if (top->blocks_done) blocks_count++;
    if (top->poison_clear) {
      poison_pulses++;
      last_pulse_cycle = cycle;
    }
  }
};

StatusDriver status_driver;

// CLOCK

bool in_reset = false;
uint64_t reset_edges = 0;

bool reset_junk = false;  // inputs toggle at random while the block is in reset

void drive_junk() {
  top->s_axil_awvalid = chance(0.5);
  top->s_axil_awaddr = uint32_t(uniform(0, 0xFFF));
  top->s_axil_wvalid = chance(0.5);
  top->s_axil_wdata = uint32_t(rng());
  top->s_axil_arvalid = chance(0.5);
  top->s_axil_araddr = uint32_t(uniform(0, 0xFFF));
  top->fetch_rsp_valid = chance(0.5);
  top->fetch_rsp_last = chance(0.5);
  top->fetch_rsp_error = chance(0.5);
  top->cpl_valid = uint32_t(uniform(0, 15));
  for (int word = 0; word < kRings * kBeatWords; word++) top->cpl_record[word] = uint32_t(rng());
  top->cpl_b_valid = chance(0.5);
  top->cpl_b_tag = uint32_t(uniform(0, 255));
  top->cpl_b_error = chance(0.5);
}

void drive_all() {
  axil.drive();
  fetch.drive();
  cpl_server.drive();
  for (auto& pipeline : pipelines) pipeline.drive();
  status_driver.drive();
  if (reset_junk) drive_junk();
}

void check_reset_outputs() {
  CHECK(!top->s_axil_awready && !top->s_axil_wready && !top->s_axil_arready,
        "register port ready in reset");
  if (reset_edges > 0) {
    CHECK(!top->fetch_req_valid && !top->cpl_aw_valid && !top->cpl_w_valid,
          "memory client valid in reset");
    CHECK(top->desc_valid == 0, "descriptor valid in reset");
    CHECK(!top->s_axil_bvalid && !top->s_axil_rvalid, "register response in reset");
  }
}

void tick() {
  top->clk = 0;
  top->eval();
  // Models see no transfer while the block is in reset
  bool active = !in_reset;
  if (in_reset) check_reset_outputs();
  if (active) {
    axil.sample();
    fetch.sample();
    cpl_server.sample();
    for (auto& pipeline : pipelines) pipeline.sample();
    status_driver.sample();
  }

  top->clk = 1;
  top->eval();
  context->timeInc(1);
  cycle++;
  if (in_reset) reset_edges++;

  if (active) {
    axil.update();
    fetch.update();
    cpl_server.update();
    for (auto& pipeline : pipelines) pipeline.update();
  }
  drive_all();
}

void wait_cycles(int count) {
  for (int step = 0; step < count; step++) tick();
}

bool wait_until(const std::function<bool()>& condition, uint64_t limit, const char* what) {
  for (uint64_t step = 0; step < limit; step++) {
    if (condition()) return true;
    tick();
  }
  fail("timed out waiting for %s", what);
  return false;
}

// REGISTER ACCESS

uint32_t reg_read(uint32_t addr, uint32_t* resp = nullptr) {
  axil.start_read(addr);
  axil.drive();
  wait_until([] { return axil.r_done; }, 1000, "read response");
  axil.read_busy = false;
  if (resp) {
    *resp = axil.r_resp;
  } else {
    CHECK(axil.r_resp == kRespOkay, "read of %03x answered %u", addr, axil.r_resp);
  }
  return axil.r_data;
}

uint32_t reg_write(uint32_t addr, uint32_t data, bool expect_okay = true) {
  axil.start_write(addr, data);
  axil.drive();
  wait_until([] { return axil.b_done; }, 1000, "write response");
  axil.write_busy = false;
  if (expect_okay) {
    CHECK(axil.b_resp == kRespOkay, "write of %03x answered %u", addr, axil.b_resp);
  }
  return axil.b_resp;
}

uint32_t ring_reg(int ring, uint32_t offset) { return SFEC_RING_BASE(ring) + offset; }

void expect_reg(uint32_t addr, uint32_t expected, const char* name) {
  uint32_t value = reg_read(addr);
  CHECK(value == expected, "%s at %03x reads %08x, expected %08x", name, addr, value, expected);
}

// RESET

void reset_models() {
  axil.reset();
  fetch.reset();
  cpl_server.reset();
  for (int ring = 0; ring < kRings; ring++) {
    pipelines[ring].reset();
    rings[ring] = Ring{};
  }
}

// Inputs carry junk in every reset cycle but the last
void apply_reset(int cycles) {
  top->rst_n = 0;
  in_reset = true;
  reset_edges = 0;
  reset_models();
  reset_junk = cycles > 1;
  drive_all();
  for (int step = 0; step < cycles; step++) {
    if (step == cycles - 1) {
      reset_junk = false;
      drive_all();
    }
    tick();
  }
  in_reset = false;
  top->rst_n = 1;
}

// RING SOFTWARE

void setup_ring(int ring, uint64_t desc_base, uint64_t cpl_base, unsigned size_log2,
                unsigned weight) {
  // Stop the ring, wait for its jobs and zero its indices
  reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x100);
  wait_until(
      [&] { return (reg_read(ring_reg(ring, SFEC_RING_STATUS)) & SFEC_RING_STATUS_BUSY) == 0; },
      100000, "the ring to go idle");
  reg_write(ring_reg(ring, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX | SFEC_RING_CMD_CLEAR_ERR);
  Ring& state = rings[ring];
  state = Ring{};
  pipelines[ring].reset();
  cpl_server.acked[ring].clear();
  state.desc_base = desc_base;
  state.cpl_base = cpl_base;
  state.size_log2 = size_log2;
  state.configured = true;
  reg_write(ring_reg(ring, SFEC_RING_DESC_BASE_LO), uint32_t(desc_base));
  reg_write(ring_reg(ring, SFEC_RING_DESC_BASE_HI), uint32_t(desc_base >> 32));
  reg_write(ring_reg(ring, SFEC_RING_CPL_BASE_LO), uint32_t(cpl_base));
  reg_write(ring_reg(ring, SFEC_RING_CPL_BASE_HI), uint32_t(cpl_base >> 32));
  reg_write(ring_reg(ring, SFEC_RING_SIZE_LOG2), size_log2);
  reg_write(ring_reg(ring, SFEC_RING_CTRL), SFEC_RING_CTRL_ENABLE | SFEC_RING_CTRL_WEIGHT(weight));
  // Completion slots start with a pattern that no record carries
  for (unsigned slot = 0; slot < state.size(); slot++) {
    memory[cpl_base / 64 + slot] = Beat{0xDEAD0000u + slot};
  }
}

uint64_t serial_counter = 0;

// Post up to count descriptors, returns the number posted
unsigned post(int ring, unsigned count, const std::set<unsigned>& fail_offsets = {}) {
  Ring& state = rings[ring];
  unsigned room = state.size() - uint16_t(state.prod - state.cons);
  unsigned posted = std::min(room, count);
  if (posted == 0) return 0;
  for (unsigned offset = 0; offset < posted; offset++) {
    uint16_t index = uint16_t(state.prod + offset);
    Beat desc = make_descriptor(ring, index, uint32_t(serial_counter++));
    state.posted[index] = desc;
    memory[state.desc_beat(index)] = desc;
    if (fail_offsets.count(offset)) {
      fetch.fail_beats.insert(state.desc_beat(index));
      state.fetch_error_expected.insert(index);
    }
  }
  state.prod = uint16_t(state.prod + posted);
  reg_write(ring_reg(ring, SFEC_RING_DESC_PROD), state.prod);
  return posted;
}

// Read CPL_PROD, check up to most new records and hand their slots back
unsigned consume(int ring, bool write_cons = true, unsigned most = 0xFFFF) {
  Ring& state = rings[ring];
  uint32_t value = reg_read(ring_reg(ring, SFEC_RING_CPL_PROD));
  uint64_t read_cycle = axil.r_cycle;
  CHECK(value <= 0xFFFF, "ring %d CPL_PROD %08x has high bits", ring, value);
  uint16_t cpl_prod = uint16_t(value);
  uint16_t fresh = uint16_t(cpl_prod - state.cons);
  CHECK(fresh <= state.size(), "ring %d CPL_PROD %u runs ahead of CPL_CONS %u", ring, cpl_prod,
        state.cons);
  CHECK(uint16_t(cpl_prod - state.cpl_prod_seen) <= state.size(), "ring %d CPL_PROD went back",
        ring);
  state.cpl_prod_seen = cpl_prod;
  fresh = uint16_t(std::min<unsigned>(fresh, most));
  for (uint16_t step = 0; step < fresh; step++) {
    uint16_t index = uint16_t(state.cons + step);
    auto acked = cpl_server.acked[ring].find(index);
    if (acked == cpl_server.acked[ring].end() || acked->second >= read_cycle) {
      fail("ring %d CPL_PROD passed record %u before its write response", ring, index);
      continue;
    }
    cpl_server.acked[ring].erase(acked);
    auto sent = pipelines[ring].sent.find(index);
    Beat stored = memory_read(state.cpl_beat(index));
    if (sent == pipelines[ring].sent.end()) {
      fail("ring %d record %u consumed but never sent", ring, index);
    } else {
      CHECK(stored == sent->second, "ring %d record %u in memory differs", ring, index);
      pipelines[ring].sent.erase(sent);
    }
    memory[state.cpl_beat(index)] = Beat{0xDEAD0000u + (index & (state.size() - 1))};
    state.posted.erase(index);
    state.consumed++;
  }
  if (fresh != 0 && write_cons) {
    state.cons = uint16_t(state.cons + fresh);
    reg_write(ring_reg(ring, SFEC_RING_CPL_CONS), state.cons);
  }
  return fresh;
}

// No completion slot holds anything but the pattern of a consumed slot
void check_slots_clean(int ring) {
  const Ring& state = rings[ring];
  for (unsigned slot = 0; slot < state.size(); slot++) {
    Beat stored = memory_read(state.cpl_base / 64 + slot);
    CHECK(stored == Beat{0xDEAD0000u + slot}, "ring %d completion slot %u written again", ring,
          slot);
  }
}

// Random traffic on the given rings until each has completed target descriptors
void run_traffic(const std::vector<int>& active, uint64_t target, uint64_t limit) {
  std::map<int, uint64_t> goal;
  for (int ring : active) goal[ring] = rings[ring].consumed + target;
  uint64_t start = cycle;
  while (true) {
    bool done = true;
    for (int ring : active) {
      Ring& state = rings[ring];
      uint64_t posted_total = state.consumed + uint16_t(state.prod - state.cons);
      if (posted_total < goal[ring] && chance(0.7)) {
        post(ring, unsigned(std::min<uint64_t>(goal[ring] - posted_total, uint64_t(uniform(1, 20)))));
      }
      consume(ring);
      if (state.consumed < goal[ring]) done = false;
    }
    if (done) break;
    if (cycle - start > limit) {
      fail("traffic did not finish within %llu cycles", (unsigned long long)limit);
      break;
    }
  }
}

bool idle(const std::vector<int>& active) {
  if (top->fetch_req_valid || !fetch.bursts.empty()) return false;
  if (!cpl_server.addresses.empty()) return false;
  for (const PendingWrite& write : cpl_server.responses) {
    for (int ring : active) {
      if (write.ring == ring) return false;
    }
  }
  for (int ring : active) {
    const Pipeline& pipeline = pipelines[ring];
    if (pipeline.next_index != rings[ring].fetch_next) return false;
    if (!pipeline.jobs.empty() || pipeline.cpl_valid) return false;
  }
  return true;
}

// Wait until the listed rings have nothing in flight and read every completion
void drain(const std::vector<int>& active, bool all_posted = true) {
  uint64_t start = cycle;
  while (true) {
    wait_until([&] { return idle(active); }, 100000, "the rings to go idle");
    wait_cycles(10);
    bool done = idle(active);
    for (int ring : active) {
      consume(ring);
      if (all_posted && rings[ring].prod != rings[ring].cons) done = false;
    }
    if (done) break;
    if (cycle - start > 200000) {
      fail("rings did not drain");
      break;
    }
  }
}

void set_models(double ready, int delay, int fetch_latency_max, int cpl_latency_max) {
  for (auto& pipeline : pipelines) {
    pipeline.ready_probability = ready;
    pipeline.delay_max = delay;
  }
  fetch.req_ready_probability = ready;
  fetch.rsp_probability = ready;
  fetch.latency_max = fetch_latency_max;
  cpl_server.aw_ready_probability = ready;
  cpl_server.w_ready_probability = ready;
  cpl_server.latency_max = cpl_latency_max;
  axil.bready_probability = ready;
  axil.rready_probability = ready;
}

// TESTS

void test_reset_values() {
  set_phase("reset values");
  expect_reg(SFEC_ID, SFEC_ID_VALUE, "ID");
  expect_reg(SFEC_STATUS, 0, "STATUS");
  expect_reg(SFEC_IRQ_ENABLE, 0, "IRQ_ENABLE");
  expect_reg(SFEC_IRQ_STATUS, 0, "IRQ_STATUS");
  expect_reg(SFEC_ENGINE0_BUSY, 0, "ENGINE0_BUSY");
  expect_reg(SFEC_ENGINE1_BUSY, 0, "ENGINE1_BUSY");
  expect_reg(SFEC_BLOCKS_DECODED, 0, "BLOCKS_DECODED");
  for (int ring = 0; ring < kRings; ring++) {
    expect_reg(ring_reg(ring, SFEC_RING_DESC_BASE_LO), 0, "DESC_BASE_LO");
    expect_reg(ring_reg(ring, SFEC_RING_DESC_BASE_HI), 0, "DESC_BASE_HI");
    expect_reg(ring_reg(ring, SFEC_RING_CPL_BASE_LO), 0, "CPL_BASE_LO");
    expect_reg(ring_reg(ring, SFEC_RING_CPL_BASE_HI), 0, "CPL_BASE_HI");
    expect_reg(ring_reg(ring, SFEC_RING_SIZE_LOG2), 1, "SIZE_LOG2");
    expect_reg(ring_reg(ring, SFEC_RING_CTRL), 0x100, "CTRL");
    expect_reg(ring_reg(ring, SFEC_RING_STATUS), 0, "RING_STATUS");
    expect_reg(ring_reg(ring, SFEC_RING_DESC_PROD), 0, "DESC_PROD");
    expect_reg(ring_reg(ring, SFEC_RING_DESC_CONS), 0, "DESC_CONS");
    expect_reg(ring_reg(ring, SFEC_RING_CPL_PROD), 0, "CPL_PROD");
    expect_reg(ring_reg(ring, SFEC_RING_CPL_CONS), 0, "CPL_CONS");
  }
  uint32_t resp = 0;
  for (uint32_t addr : {uint32_t(SFEC_HARQ_CTRL), uint32_t(SFEC_PERF_CTRL), ring_reg(2, SFEC_RING_CMD)}) {
    reg_read(addr, &resp);
    CHECK(resp == kRespOkay, "read of write-only register %03x answered %u", addr, resp);
  }
}

void test_register_fields() {
  set_phase("register fields");
  for (int ring = 0; ring < kRings; ring++) {
    reg_write(ring_reg(ring, SFEC_RING_DESC_BASE_LO), 0xFFFFFFFFu);
    expect_reg(ring_reg(ring, SFEC_RING_DESC_BASE_LO), 0xFFFFFFC0u, "DESC_BASE_LO");
    reg_write(ring_reg(ring, SFEC_RING_DESC_BASE_HI), 0xFFFFFFFFu);
    expect_reg(ring_reg(ring, SFEC_RING_DESC_BASE_HI), 0xFFu, "DESC_BASE_HI");
    reg_write(ring_reg(ring, SFEC_RING_CPL_BASE_LO), 0x12345678u);
    expect_reg(ring_reg(ring, SFEC_RING_CPL_BASE_LO), 0x12345640u, "CPL_BASE_LO");
    reg_write(ring_reg(ring, SFEC_RING_CPL_BASE_HI), 0xABCDEF5Au);
    expect_reg(ring_reg(ring, SFEC_RING_CPL_BASE_HI), 0x5Au, "CPL_BASE_HI");
    reg_write(ring_reg(ring, SFEC_RING_SIZE_LOG2), 12);
    expect_reg(ring_reg(ring, SFEC_RING_SIZE_LOG2), 12, "SIZE_LOG2");
    for (uint32_t illegal : {0u, 13u, 15u, 0x10u}) {
      reg_write(ring_reg(ring, SFEC_RING_SIZE_LOG2), illegal);
      expect_reg(ring_reg(ring, SFEC_RING_SIZE_LOG2), 12, "SIZE_LOG2 after an illegal value");
    }
    reg_write(ring_reg(ring, SFEC_RING_SIZE_LOG2), 0xF3);
    expect_reg(ring_reg(ring, SFEC_RING_SIZE_LOG2), 3, "SIZE_LOG2 field");
    reg_write(ring_reg(ring, SFEC_RING_CTRL), 0xFFFFF0FEu);
    expect_reg(ring_reg(ring, SFEC_RING_CTRL), 0x000u, "CTRL");
    reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x00000A00u);
    expect_reg(ring_reg(ring, SFEC_RING_CTRL), 0xA00u, "CTRL weight");
    reg_write(ring_reg(ring, SFEC_RING_CPL_CONS), 0xFFFF1234u);
    expect_reg(ring_reg(ring, SFEC_RING_CPL_CONS), 0x1234u, "CPL_CONS");
    // Read-only registers ignore writes
    reg_write(ring_reg(ring, SFEC_RING_DESC_CONS), 0x55u);
    reg_write(ring_reg(ring, SFEC_RING_CPL_PROD), 0x55u);
    reg_write(ring_reg(ring, SFEC_RING_STATUS), 0x3u);
    expect_reg(ring_reg(ring, SFEC_RING_DESC_CONS), 0, "DESC_CONS after a write");
    expect_reg(ring_reg(ring, SFEC_RING_CPL_PROD), 0, "CPL_PROD after a write");
    // The ring is idle, so CMD[0] zeroes the software indices too
    reg_write(ring_reg(ring, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX);
    expect_reg(ring_reg(ring, SFEC_RING_CPL_CONS), 0, "CPL_CONS after CMD[0]");
    expect_reg(ring_reg(ring, SFEC_RING_STATUS), 0, "RING_STATUS");
    // Enabled ring keeps its base and size
    reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x101);
    reg_write(ring_reg(ring, SFEC_RING_DESC_BASE_LO), 0x1000);
    reg_write(ring_reg(ring, SFEC_RING_CPL_BASE_HI), 0x1);
    reg_write(ring_reg(ring, SFEC_RING_SIZE_LOG2), 5);
    expect_reg(ring_reg(ring, SFEC_RING_DESC_BASE_LO), 0xFFFFFFC0u, "DESC_BASE_LO while enabled");
    expect_reg(ring_reg(ring, SFEC_RING_CPL_BASE_HI), 0x5Au, "CPL_BASE_HI while enabled");
    expect_reg(ring_reg(ring, SFEC_RING_SIZE_LOG2), 3, "SIZE_LOG2 while enabled");
    reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x100);
  }
  reg_write(SFEC_IRQ_ENABLE, 0xFFFFFFFFu);
  expect_reg(SFEC_IRQ_ENABLE, 0xF, "IRQ_ENABLE");
  reg_write(SFEC_IRQ_ENABLE, 0);
  reg_write(SFEC_ID, 0);
  reg_write(SFEC_STATUS, 0xFF);
  reg_write(SFEC_IRQ_STATUS, 0xF);
  expect_reg(SFEC_ID, SFEC_ID_VALUE, "ID after a write");
  expect_reg(SFEC_STATUS, 0, "STATUS after a write");
  // An address inside a word reaches that word
  expect_reg(SFEC_ID + 2, SFEC_ID_VALUE, "ID at a byte offset");
}

void test_unmapped() {
  set_phase("unmapped");
  std::vector<uint32_t> addresses = {0x028, 0x02C, 0x0FC, 0x130, 0x134, 0x13C, 0x170,
                                     0x1F0, 0x1FC, 0x200, 0x400, 0x800, 0xFFC};
  for (int extra = 0; extra < 20; extra++) {
    uint32_t addr = uint32_t(uniform(0x200, 0xFFF)) & ~3u;
    addresses.push_back(addr);
  }
  for (uint32_t addr : addresses) {
    uint32_t resp = 0;
    uint32_t data = reg_read(addr, &resp);
    CHECK(resp == kRespSlverr, "read of unmapped %03x answered %u", addr, resp);
    CHECK(data == 0, "read of unmapped %03x returned %08x", addr, data);
    resp = reg_write(addr, 0xFFFFFFFFu, false);
    CHECK(resp == kRespSlverr, "write of unmapped %03x answered %u", addr, resp);
  }
  // The writes above changed nothing
  expect_reg(SFEC_IRQ_ENABLE, 0, "IRQ_ENABLE after unmapped writes");
  for (int ring = 0; ring < kRings; ring++) {
    expect_reg(ring_reg(ring, SFEC_RING_CTRL), 0x100, "CTRL after unmapped writes");
    expect_reg(ring_reg(ring, SFEC_RING_DESC_PROD), 0, "DESC_PROD after unmapped writes");
  }
}

void test_overlapped_access() {
  set_phase("overlapped access");
  // A read and a write in flight together, on different registers
  for (int trial = 0; trial < 50; trial++) {
    int ring = uniform(0, 3);
    uint32_t value = uint32_t(uniform(0, 0xFFFF));
    axil.start_write(ring_reg(ring, SFEC_RING_CPL_CONS), value);
    axil.start_read(SFEC_ID);
    wait_until([] { return axil.b_done && axil.r_done; }, 1000, "both responses");
    axil.write_busy = axil.read_busy = false;
    CHECK(axil.b_resp == kRespOkay && axil.r_resp == kRespOkay, "overlapped access failed");
    CHECK(axil.r_data == SFEC_ID_VALUE, "ID read %08x while a write ran", axil.r_data);
    expect_reg(ring_reg(ring, SFEC_RING_CPL_CONS), value, "CPL_CONS");
  }
  for (int ring = 0; ring < kRings; ring++) reg_write(ring_reg(ring, SFEC_RING_CPL_CONS), 0);
}

void test_status_registers() {
  set_phase("status registers");
  // Poison clear pulses
  status_driver.poison_pulses = 0;
  reg_write(SFEC_HARQ_CTRL, 0xFFFFFFFEu);
  wait_cycles(3);
  CHECK(status_driver.poison_pulses == 0, "HARQ_CTRL[0] = 0 pulsed poison_clear");
  for (int trial = 0; trial < 5; trial++) {
    uint64_t before = status_driver.poison_pulses;
    reg_write(SFEC_HARQ_CTRL, 1);
    wait_cycles(3);
    CHECK(status_driver.poison_pulses == before + 1, "HARQ_CTRL[0] gave %llu pulses",
          (unsigned long long)(status_driver.poison_pulses - before));
  }
  status_driver.sticky = true;
  wait_cycles(2);
  expect_reg(SFEC_STATUS, SFEC_STATUS_POISON, "STATUS with the sticky flag");
  status_driver.sticky = false;
  wait_cycles(2);
  expect_reg(SFEC_STATUS, 0, "STATUS without the sticky flag");

  // Counters over a window of random activity
  for (int trial = 0; trial < 3; trial++) {
    status_driver.active = false;
    wait_cycles(2);
    reg_write(SFEC_PERF_CTRL, 1);
    uint64_t clear_first = axil.write_first_cycle;
    uint64_t clear_done = axil.b_cycle;
    status_driver.busy_count = {0, 0};
    status_driver.blocks_count = 0;
    status_driver.active = true;
    wait_cycles(uniform(50, 400));
    status_driver.active = false;
    wait_cycles(2);
    expect_reg(SFEC_ENGINE0_BUSY, uint32_t(status_driver.busy_count[0]), "ENGINE0_BUSY");
    expect_reg(SFEC_ENGINE1_BUSY, uint32_t(status_driver.busy_count[1]), "ENGINE1_BUSY");
    expect_reg(SFEC_BLOCKS_DECODED, uint32_t(status_driver.blocks_count), "BLOCKS_DECODED");
    uint32_t cycles = reg_read(SFEC_CYCLE_COUNT);
    // The clear and the sample fall somewhere inside their accesses
    uint64_t low = axil.ar_cycle - clear_done - 2;
    uint64_t high = axil.r_cycle - clear_first + 2;
    CHECK(cycles >= low && cycles <= high, "CYCLE_COUNT %u outside %llu..%llu", cycles,
          (unsigned long long)low, (unsigned long long)high);
    // PERF_CTRL[0] = 0 leaves the counters running
    reg_write(SFEC_PERF_CTRL, 0);
    expect_reg(SFEC_ENGINE0_BUSY, uint32_t(status_driver.busy_count[0]), "ENGINE0_BUSY kept");
    uint32_t later = reg_read(SFEC_CYCLE_COUNT);
    CHECK(later > cycles, "CYCLE_COUNT cleared by PERF_CTRL = 0");
  }
  reg_write(SFEC_PERF_CTRL, 1);
  expect_reg(SFEC_ENGINE1_BUSY, 0, "ENGINE1_BUSY after clear");
  expect_reg(SFEC_BLOCKS_DECODED, 0, "BLOCKS_DECODED after clear");
}

void setup_four_rings() {
  // Ring 1 starts three entries below a 4 KB line, so its bursts must split there
  setup_ring(0, 0x0010000000ull, 0x0020000000ull, 6, 2);
  setup_ring(1, 0x0110000F40ull, 0x0120000000ull, 5, 4);
  setup_ring(2, 0x0210000000ull, 0x0220000FC0ull, 3, 1);
  setup_ring(3, 0x0310000040ull, 0x0320000000ull, 1, 3);
}

void test_traffic() {
  set_phase("traffic");
  setup_four_rings();
  set_models(0.6, 40, 40, 30);
  cpl_server.reorder = true;
  run_traffic({0, 1, 2, 3}, 300, 400000);
  drain({0, 1, 2, 3});
  for (int ring = 0; ring < kRings; ring++) {
    check_slots_clean(ring);
    expect_reg(ring_reg(ring, SFEC_RING_STATUS), 0, "RING_STATUS after traffic");
    expect_reg(ring_reg(ring, SFEC_RING_DESC_CONS), rings[ring].prod, "DESC_CONS after traffic");
  }
  cpl_server.reorder = false;
}

void test_fetch_error() {
  set_phase("fetch error");
  set_models(0.7, 20, 40, 20);
  for (int trial = 0; trial < 4; trial++) {
    int ring = trial;
    unsigned count = std::min(6u, rings[ring].size());
    post(ring, count, {unsigned(uniform(0, int(count) - 1))});
    drain({ring});
  }
  for (int ring = 0; ring < kRings; ring++) {
    CHECK(rings[ring].fetch_error_expected.empty(), "ring %d failed fetch never delivered", ring);
  }
  run_traffic({0, 1, 2, 3}, 40, 100000);
  drain({0, 1, 2, 3});
}

void test_interrupts() {
  set_phase("interrupts");
  set_models(0.8, 10, 20, 20);
  reg_write(SFEC_IRQ_ENABLE, 0x5);
  wait_cycles(3);
  CHECK(top->irq == 0, "irq %x with every ring consumed", top->irq);
  for (int ring = 0; ring < kRings; ring++) post(ring, 2);
  wait_until(
      [] {
        for (int ring = 0; ring < kRings; ring++) {
          if (cpl_server.acked[ring].size() < 2) return false;
        }
        return true;
      },
      5000, "completions");
  wait_cycles(5);
  expect_reg(SFEC_IRQ_STATUS, 0xF, "IRQ_STATUS with unconsumed completions");
  CHECK(top->irq == 0x5, "irq %x, expected 5", top->irq);
  reg_write(SFEC_IRQ_ENABLE, 0xA);
  wait_cycles(2);
  CHECK(top->irq == 0xA, "irq %x, expected a", top->irq);
  for (int ring = 0; ring < kRings; ring++) {
    consume(ring);
    wait_cycles(2);
    uint32_t still_pending = 0;
    for (int other = ring + 1; other < kRings; other++) still_pending |= 1u << other;
    CHECK(top->irq == (0xA & still_pending), "irq %x after consuming ring %d", top->irq, ring);
    expect_reg(SFEC_IRQ_STATUS, still_pending, "IRQ_STATUS after consuming");
  }
  reg_write(SFEC_IRQ_ENABLE, 0xF);
}

void test_wrr(const std::array<unsigned, kRings>& weights) {
  set_phase("weighted round robin");
  const unsigned total = 400;
  for (int ring = 0; ring < kRings; ring++) {
    setup_ring(ring, 0x1000000000ull * uint64_t(ring + 1), 0x1000000000ull * uint64_t(ring + 1) + 0x100000,
               12, weights[ring]);
  }
  set_models(1.0, 0, 1, 5);
  fetch.latency_min = 1;
  fetch.latency_max = 1;
  // Disable, post everything, then enable all rings together
  for (int ring = 0; ring < kRings; ring++) {
    reg_write(ring_reg(ring, SFEC_RING_CTRL), SFEC_RING_CTRL_WEIGHT(weights[ring]));
    post(ring, total);
  }
  fetch.log.clear();
  for (int ring = 0; ring < kRings; ring++) {
    reg_write(ring_reg(ring, SFEC_RING_CTRL), SFEC_RING_CTRL_ENABLE | SFEC_RING_CTRL_WEIGHT(weights[ring]));
  }
  uint64_t all_enabled = axil.b_cycle;
  wait_until(
      [&] {
        for (int ring = 0; ring < kRings; ring++) {
          if (rings[ring].fetched < total) return false;
        }
        return true;
      },
      200000, "every descriptor fetched");

  // Group bursts into turns and skip the turns before every ring was enabled
  std::vector<std::pair<int, unsigned>> turns;
  std::array<unsigned, kRings> fetched{};
  for (const FetchRecord& record : fetch.log) {
    bool all_eligible = true;
    for (int ring = 0; ring < kRings; ring++) {
      if (total - fetched[ring] < 16) all_eligible = false;
    }
    fetched[record.ring] += record.beats;
    if (!all_eligible) break;
    if (record.present_cycle <= all_enabled + 2) continue;
    if (!turns.empty() && turns.back().first == record.ring) {
      turns.back().second += record.beats;
    } else {
      turns.push_back({record.ring, record.beats});
    }
  }
  CHECK(turns.size() > 20, "only %zu turns observed", turns.size());
  // The first turn may have started before the last ring was enabled
  for (size_t turn = 1; turn + 1 < turns.size(); turn++) {
    int ring = turns[turn].first;
    unsigned weight = weights[ring] == 0 ? 1 : weights[ring];
    CHECK(turns[turn].second == weight, "ring %d turn of %u descriptors, weight %u", ring,
          turns[turn].second, weight);
    CHECK(turns[turn + 1].first == (ring + 1) % kRings, "ring %d followed by ring %d", ring,
          turns[turn + 1].first);
  }
  drain({0, 1, 2, 3});
  while (true) {
    bool done = true;
    for (int ring = 0; ring < kRings; ring++) {
      consume(ring);
      if (rings[ring].consumed < total) done = false;
    }
    if (done) break;
  }
}

void test_index_wrap() {
  set_phase("index wrap");
  // More than 2^16 descriptors through a ring of eight entries
  setup_ring(3, 0x0400000000ull, 0x0400001000ull, 3, 8);
  set_models(0.9, 2, 3, 3);
  for (int ring = 0; ring < 3; ring++) reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x100);
  uint64_t target = 66000;
  while (rings[3].consumed < target) {
    Ring& state = rings[3];
    uint64_t posted_total = state.consumed + uint16_t(state.prod - state.cons);
    if (posted_total < target) post(3, unsigned(std::min<uint64_t>(target - posted_total, 8)));
    consume(3);
  }
  drain({3});
  expect_reg(ring_reg(3, SFEC_RING_DESC_CONS), uint16_t(target), "DESC_CONS after wrap");
  expect_reg(ring_reg(3, SFEC_RING_CPL_PROD), uint16_t(target), "CPL_PROD after wrap");
  check_slots_clean(3);
}

// A slow failure leaves later records written and awaiting responses when the ring halts,
// a fast one leaves later jobs still in the pipeline
void test_completion_error(int ring, bool slow) {
  set_phase(slow ? "slow completion error" : "fast completion error");
  setup_four_rings();
  set_models(0.7, 30, 30, 40);
  reg_write(SFEC_IRQ_ENABLE, 0xF);
  run_traffic({0, 1, 2, 3}, 20, 100000);
  drain({0, 1, 2, 3});

  uint16_t failed = uint16_t(rings[ring].prod + 5);
  cpl_server.fail_records.insert({ring, failed});
  cpl_server.error_cycle[ring] = 0;
  cpl_server.fail_latency = slow ? 300 : 0;
  cpl_server.hold_after_error = slow;
  post(ring, 30);
  std::vector<int> others;
  for (int other = 0; other < kRings; other++) {
    if (other != ring) others.push_back(other);
  }
  for (int other : others) post(other, 3);
  wait_until([&] { return cpl_server.error_cycle[ring] != 0; }, 50000, "the failed write");
  uint64_t error_cycle = cpl_server.error_cycle[ring];
  cpl_server.fail_latency = 0;
  cpl_server.hold_after_error = false;
  wait_cycles(2);
  CHECK(rings[ring].halt_cycle == error_cycle, "halt not recorded");
  CHECK(((top->irq >> ring) & 1) == 1, "irq of the halted ring is low");
  expect_reg(SFEC_STATUS, 1u << ring, "STATUS error bit");
  uint32_t ring_status = reg_read(ring_reg(ring, SFEC_RING_STATUS));
  CHECK(ring_status & SFEC_RING_STATUS_ERROR, "RING_STATUS %x after the error", ring_status);

  // Records still in flight are taken and dropped, CPL_PROD stays at the failed one
  drain(others);
  wait_until([&] { return pipelines[ring].jobs.empty() && !pipelines[ring].cpl_valid; }, 50000,
             "the halted pipeline to drain");
  wait_cycles(20);
  expect_reg(ring_reg(ring, SFEC_RING_CPL_PROD), failed, "CPL_PROD of the halted ring");
  uint32_t desc_cons = reg_read(ring_reg(ring, SFEC_RING_DESC_CONS));
  CHECK(desc_cons == rings[ring].fetch_next, "DESC_CONS %u, fetched up to %u", desc_cons,
        rings[ring].fetch_next);
  CHECK(uint16_t(desc_cons - failed) > 1, "no record after the failed one was in flight");

  // Writes issued before the halt still await their responses, so the ring stays busy
  reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x100);
  if (slow) {
    size_t held = 0;
    for (const PendingWrite& write : cpl_server.responses) held += write.ring == ring;
    CHECK(held > 0, "no completion write of the halted ring outstanding");
    ring_status = reg_read(ring_reg(ring, SFEC_RING_STATUS));
    CHECK(ring_status == (SFEC_RING_STATUS_ERROR | SFEC_RING_STATUS_BUSY),
          "RING_STATUS %x with writes outstanding", ring_status);
    reg_write(ring_reg(ring, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX);
    expect_reg(ring_reg(ring, SFEC_RING_CPL_PROD), failed, "CPL_PROD after CMD[0] while busy");
  }
  cpl_server.hold_ring = -1;
  wait_until([&] { return cpl_server.responses.empty(); }, 5000, "write responses");
  wait_cycles(5);
  expect_reg(ring_reg(ring, SFEC_RING_CPL_PROD), failed, "CPL_PROD after the later responses");

  // Other rings carry on
  run_traffic(others, 30, 100000);
  drain(others);

  // With every record consumed the error bit alone holds the interrupt
  consume(ring);
  wait_cycles(2);
  CHECK(((top->irq >> ring) & 1) == 1, "irq of the halted ring dropped with its error set");
  expect_reg(SFEC_IRQ_STATUS, 1u << ring, "IRQ_STATUS of the halted ring");

  // Recovery: clear the error, wait for idle, reset the indices
  reg_write(ring_reg(ring, SFEC_RING_CMD), SFEC_RING_CMD_CLEAR_ERR);
  expect_reg(SFEC_STATUS, 0, "STATUS after CMD[1]");
  wait_cycles(2);
  CHECK(((top->irq >> ring) & 1) == 0, "irq of the halted ring high after CMD[1]");
  wait_until(
      [&] { return (reg_read(ring_reg(ring, SFEC_RING_STATUS)) & SFEC_RING_STATUS_BUSY) == 0; },
      10000, "the halted ring to go idle");
  reg_write(ring_reg(ring, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX);
  expect_reg(ring_reg(ring, SFEC_RING_DESC_CONS), 0, "DESC_CONS after recovery");
  expect_reg(ring_reg(ring, SFEC_RING_CPL_PROD), 0, "CPL_PROD after recovery");
  expect_reg(ring_reg(ring, SFEC_RING_DESC_PROD), 0, "DESC_PROD after recovery");
  expect_reg(ring_reg(ring, SFEC_RING_CPL_CONS), 0, "CPL_CONS after recovery");
  wait_cycles(2);
  CHECK(((top->irq >> ring) & 1) == 0, "irq of the recovered ring is high");

  // The ring runs again
  setup_ring(ring, 0x0510000000ull + (uint64_t(ring) << 28), 0x0520000000ull, 4, 2);
  run_traffic({ring, others[0]}, 50, 100000);
  drain({ring, others[0]});
  check_slots_clean(ring);
}

// Software refills descriptor slots as soon as they are fetched but reads completions late,
// breaking the DESC_PROD - CPL_CONS rule, so only the completion-slot rule holds the fetch back
void test_slot_rule() {
  set_phase("completion slot rule");
  const int ring = 2;
  setup_ring(ring, 0x0600000000ull, 0x0600010000ull, 3, 4);
  set_models(0.8, 5, 10, 10);
  const uint64_t target = 400;
  uint64_t posted_total = 0;
  unsigned stops = 0;
  for (int round = 1; rings[ring].consumed < target; round++) {
    Ring& state = rings[ring];
    // A slot is refilled only once its descriptor reached the pipeline, because a slot
    // rewritten while its fetch is in flight may be read with either content
    wait_cycles(uniform(0, 20));
    unsigned room = state.size() - uint16_t(state.prod - pipelines[ring].next_index);
    unsigned count = unsigned(std::min<uint64_t>(room, target - posted_total));
    if (count != 0) {
      for (unsigned offset = 0; offset < count; offset++) {
        uint16_t index = uint16_t(state.prod + offset);
        Beat desc = make_descriptor(ring, index, uint32_t(serial_counter++));
        state.posted[index] = desc;
        memory[state.desc_beat(index)] = desc;
      }
      state.prod = uint16_t(state.prod + count);
      posted_total += count;
      reg_write(ring_reg(ring, SFEC_RING_DESC_PROD), state.prod);
    }
    if (round % 4 == 0 || posted_total == target) {
      // The fetch runs up to the last slot whose completion is consumed
      uint16_t ahead = uint16_t(state.prod - state.cons);
      uint16_t limit = ahead > state.size() ? uint16_t(state.cons + state.size()) : state.prod;
      wait_until([&] { return rings[ring].fetch_next == limit; }, 10000, "the fetch to reach its limit");
      if (ahead > state.size()) stops++;
      consume(ring);
    }
  }
  CHECK(stops > 10, "the completion-slot rule held the fetch only %u times", stops);
  drain({ring});
}

void test_disable() {
  set_phase("disable");
  set_models(0.7, 60, 30, 20);
  const int ring = 1;
  pipelines[ring].paused = true;
  post(ring, 20);
  wait_until([&] { return rings[ring].fetched >= 4; }, 10000, "some fetches");
  reg_write(ring_reg(ring, SFEC_RING_CTRL), 0x100);
  uint64_t disable_cycle = axil.b_cycle;
  uint16_t prod_before = rings[ring].prod;

  // Busy while disabled: configuration writes and CMD[0] are ignored
  expect_reg(ring_reg(ring, SFEC_RING_STATUS), SFEC_RING_STATUS_BUSY, "RING_STATUS busy");
  uint32_t size_before = reg_read(ring_reg(ring, SFEC_RING_SIZE_LOG2));
  reg_write(ring_reg(ring, SFEC_RING_SIZE_LOG2), size_before == 4 ? 5 : 4);
  expect_reg(ring_reg(ring, SFEC_RING_SIZE_LOG2), size_before, "SIZE_LOG2 while busy");
  reg_write(ring_reg(ring, SFEC_RING_CPL_BASE_LO), 0x40);
  expect_reg(ring_reg(ring, SFEC_RING_CPL_BASE_LO), uint32_t(rings[ring].cpl_base), "CPL_BASE_LO while busy");
  reg_write(ring_reg(ring, SFEC_RING_CMD), SFEC_RING_CMD_RESET_IDX);
  expect_reg(ring_reg(ring, SFEC_RING_DESC_PROD), prod_before, "DESC_PROD after an ignored CMD[0]");

  pipelines[ring].paused = false;
  wait_cycles(200);
  for (const FetchRecord& record : fetch.log) {
    CHECK(record.ring != ring || record.present_cycle <= disable_cycle,
          "ring %d fetch presented at %llu after the disable at %llu", ring,
          (unsigned long long)record.present_cycle, (unsigned long long)disable_cycle);
  }
  // Fetched jobs complete, then the ring is idle with the rest unfetched
  drain({ring}, false);
  uint32_t status = reg_read(ring_reg(ring, SFEC_RING_STATUS));
  CHECK(status == 0, "RING_STATUS %x after the fetched jobs", status);
  CHECK(rings[ring].fetch_next != rings[ring].prod, "ring fetched everything before the disable");
  // Enable again and finish
  reg_write(ring_reg(ring, SFEC_RING_CTRL), SFEC_RING_CTRL_ENABLE | SFEC_RING_CTRL_WEIGHT(4));
  run_traffic({ring}, 30, 100000);
  drain({ring});
}

// Post a few descriptors with the fetch port held and return the beats of the request that
// then waits on the port
unsigned hold_burst(int ring) {
  fetch.release_cycle = UINT64_MAX;
  post(ring, unsigned(uniform(1, 3)));
  wait_until([] { return top->fetch_req_valid != 0; }, 1000, "the held fetch request");
  CHECK(fetch.ring_of(top->fetch_req_addr) == ring, "held fetch request is not of ring %d", ring);
  unsigned beats = unsigned(top->fetch_req_len) + 1;
  expect_reg(ring_reg(ring, SFEC_RING_DESC_CONS), uint16_t(rings[ring].fetch_next + beats),
             "DESC_CONS with a fetch request held");
  return beats;
}

// The write is performed in the first cycle in which its address and data are both held, and
// its response follows in the next cycle. The fetch issues only while no request waits, so a
// release 0 or 1 cycles after the write is performed lets the ring's next burst issue in the
// first or second cycle of its hold, where a stale index would let the burst pass the new one.
void backward_write(int ring, uint32_t offset, uint16_t value, int release) {
  double bready = axil.bready_probability;
  axil.bready_probability = 1.0;
  axil.start_write(ring_reg(ring, offset), value, true);
  axil.drive();
  uint64_t performed = 0;
  uint64_t answered = 0;
  wait_until(
      [&] {
        if (performed == 0 && axil.aw_done && axil.w_done) {
          performed = cycle;
          fetch.release_cycle = cycle + uint64_t(release);
          top->fetch_req_ready = release == 0;
        }
        if (answered == 0 && top->s_axil_bvalid) answered = cycle;
        return axil.b_done;
      },
      1000, "the backward write");
  axil.write_busy = false;
  axil.bready_probability = bready;
  CHECK(axil.b_resp == kRespOkay, "backward write answered %u", axil.b_resp);
  CHECK(answered == performed + 1, "backward write answered in cycle %llu, expected %llu",
        (unsigned long long)answered, (unsigned long long)(performed + 1));
}

// DESC_PROD, or CPL_CONS to a value written before, is moved back to just ahead of DESC_CONS
// while a burst is held, so that a burst issued on the old value would pass the new one
void test_backward_writes(bool completion_index) {
  set_phase(completion_index ? "CPL_CONS moved back" : "DESC_PROD moved back");
  set_models(0.8, 10, 10, 10);
  fetch.req_ready_probability = 1.0;
  int ring = 0;
  unsigned prompt = 0;
  for (int round = 0; round < 60; round++) {
    if (round % 6 == 0) {
      ring = uniform(0, kRings - 1);
      uint64_t base = 0x0700000000ull + (uint64_t(ring) << 24);
      setup_ring(ring, base + 64 * uint64_t(uniform(0, 63)), base + 0x100000,
                 unsigned(uniform(2, 6)), unsigned(uniform(0, 15)));
    }
    Ring& state = rings[ring];
    unsigned size = state.size();

    // Start from a random slot
    unsigned shift = unsigned(uniform(0, int(size) - 1));
    if (shift != 0) {
      post(ring, shift);
      drain({ring});
    }

    // Complete a full ring and hand back its first slots one at a time, so that every value
    // CPL_CONS is moved back to below was written before
    if (completion_index) {
      post(ring, size);
      for (unsigned step = 0; step < std::min(size - 1, 6u); step++) {
        wait_until([&] { return consume(ring, true, 1) != 0; }, 1000, "the next completion");
      }
      drain({ring});
    }

    // Hold one burst and fill the ring
    unsigned beats = hold_burst(ring);
    uint16_t desc_cons = uint16_t(state.fetch_next + beats);
    post(ring, size);
    uint16_t full_prod = state.prod;
    uint16_t full_cons = state.cons;
    uint16_t window_end =
        uint16_t(desc_cons + uniform(0, int(std::min(3u, size - beats - 1))));

    // The held request lies below DESC_CONS, so the model takes the new value from the start
    // of the write
    int release = round % 4;
    size_t held = fetch.log.size();
    if (completion_index) {
      state.cons = uint16_t(window_end - size);
      backward_write(ring, SFEC_RING_CPL_CONS, state.cons, release);
    } else {
      state.prod = window_end;
      backward_write(ring, SFEC_RING_DESC_PROD, state.prod, release);
    }
    wait_until([&] { return int16_t(uint16_t(state.fetch_next - window_end)) >= 0; }, 2000,
               "the fetch up to the new limit");
    wait_cycles(uniform(0, 10));
    if (release >= 2 && fetch.log.size() > held + 1 &&
        fetch.log[held + 1].present_cycle == fetch.release_cycle + 2) {
      prompt++;
    }

    // Restore the index and run every descriptor
    if (completion_index) {
      state.cons = full_cons;
      reg_write(ring_reg(ring, SFEC_RING_CPL_CONS), full_cons);
    } else {
      state.prod = full_prod;
      reg_write(ring_reg(ring, SFEC_RING_DESC_PROD), full_prod);
    }
    drain({ring});
    CHECK(state.fetch_next == full_prod, "ring %d fetched up to %u, posted up to %u", ring,
          state.fetch_next, full_prod);
  }

  // A release inside the hold tests it only if the fetch issues in the cycle after its request
  // is taken, as it does after the hold
  CHECK(prompt >= 10, "next burst issued right after the release in only %u rounds", prompt);
}

void test_reset_in_traffic() {
  for (int trial = 0; trial < 3; trial++) {
    set_phase("reset in traffic");
    setup_four_rings();
    set_models(0.7, 30, 40, 30);
    for (int ring = 0; ring < kRings; ring++) post(ring, 20);
    wait_cycles(uniform(20, 300));
    apply_reset(trial == 0 ? 1 : uniform(2, 6));

    // First cycle after reset: a read and a write are presented at once
    set_phase("first cycle after reset");
    axil.start_read(SFEC_ID, true);
    axil.start_write(SFEC_IRQ_ENABLE, 0x6, true);
    axil.bready_probability = axil.rready_probability = 1.0;
    drive_all();
    top->clk = 0;
    top->eval();
    CHECK(top->s_axil_arready && top->s_axil_awready && top->s_axil_wready,
          "register port not ready in the first cycle after reset");
    wait_until([] { return axil.b_done && axil.r_done; }, 100, "first accesses");
    axil.write_busy = axil.read_busy = false;
    CHECK(axil.r_resp == kRespOkay && axil.r_data == SFEC_ID_VALUE, "ID read %08x after reset",
          axil.r_data);
    CHECK(axil.b_resp == kRespOkay, "first write answered %u", axil.b_resp);
    expect_reg(SFEC_IRQ_ENABLE, 0x6, "IRQ_ENABLE written in the first cycle");
    reg_write(SFEC_IRQ_ENABLE, 0);
    test_reset_values();

    set_phase("traffic after reset");
    setup_four_rings();
    run_traffic({0, 1, 2, 3}, 30, 100000);
    drain({0, 1, 2, 3});
  }
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  top = std::make_unique<Vsfec_host_tb>(context.get());
  uint32_t seed = 1;
  if (const char* argument = context->commandArgsPlusMatch("seed=")) {
    if (argument[0]) seed = uint32_t(std::strtoul(argument + 6, nullptr, 0));
  }
  rng.seed(seed);
  std::printf("host unit test, seed %u\n", seed);

  for (auto ring = 0; ring < kRings; ring++) pipelines[ring].ring = ring;
  top->clk = 0;
  top->rst_n = 0;
  top->desc_ready = 0;
  top->cpl_valid = 0;
  apply_reset(4);

  test_reset_values();
  test_register_fields();
  test_unmapped();
  test_overlapped_access();
  test_status_registers();
  test_traffic();
  test_fetch_error();
  test_interrupts();
  test_disable();
  test_slot_rule();
  test_completion_error(0, true);
  test_completion_error(2, false);
  test_wrr({3, 1, 5, 2});
  test_wrr({0, 7, 2, 4});
  test_index_wrap();
  test_backward_writes(false);
  test_backward_writes(true);
  test_reset_in_traffic();

  top->final();
  sfec_write_coverage(context.get());
  std::printf("%llu cycles, %d errors\n", (unsigned long long)cycle, failures);
  if (failures != 0 || context->gotError()) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
