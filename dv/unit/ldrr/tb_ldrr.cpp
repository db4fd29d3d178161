#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_ldrr.h"
#include "../../coverage/sfec_coverage.h"
#include "../common/unit_tb.h"
#include "sfec_model.h"
#include "verilated.h"

namespace {

// COMMAND FIELDS
// cb_cmd_t of the shared package, first field at the most significant end
struct Field {
  const char* name;
  unsigned width;
};

constexpr Field kFields[] = {
    {"job", 4},          {"index", 8},          {"first", 1},         {"last", 1},
    {"skip", 1},         {"abort", 1},          {"base_graph", 1},    {"z", 9},
    {"z_set", 3},        {"k_prime", 14},       {"k", 14},            {"ncb", 15},
    {"k0", 15},          {"e", 24},             {"qm", 4},            {"rows", 6},
    {"max_iter", 5},     {"early_term", 1},     {"crc_sel", 2},       {"harq_combine", 1},
    {"harq_writeback", 1}, {"stored_span", 15}, {"new_span", 15},     {"llr_addr", 40},
    {"harq_addr", 40},   {"harq_region_end", 40},
};
constexpr unsigned kNumFields = sizeof(kFields) / sizeof(kFields[0]);

enum FieldIndex : unsigned {
  kJob, kIndex, kFirst, kLast, kSkip, kAbort, kBaseGraph, kZ, kZSet, kKPrime, kK, kNcb, kK0, kE,
  kQm, kRows, kMaxIter, kEarlyTerm, kCrcSel, kHarqCombine, kHarqWriteback, kStoredSpan,
  kNewSpan, kLlrAddr, kHarqAddr, kHarqRegionEnd
};

using Command = std::array<uint64_t, kNumFields>;

unsigned field_lsb(unsigned index) {
  unsigned lsb = 0;
  for (unsigned i = index + 1; i < kNumFields; ++i) lsb += kFields[i].width;
  return lsb;
}

template <typename Wide>
void pack(Wide& wide, const Command& command) {
  for (unsigned w = 0; w < 9; ++w) wide[w] = 0;
  for (unsigned i = 0; i < kNumFields; ++i) {
    const unsigned lsb = field_lsb(i);
    for (unsigned bit = 0; bit < kFields[i].width; ++bit) {
      if ((command[i] >> bit) & 1) wide[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
    }
  }
}

template <typename Wide>
Command unpack(const Wide& wide) {
  Command command{};
  for (unsigned i = 0; i < kNumFields; ++i) {
    const unsigned lsb = field_lsb(i);
    for (unsigned bit = 0; bit < kFields[i].width; ++bit) {
      command[i] |= uint64_t{(wide[(lsb + bit) / 32] >> ((lsb + bit) % 32)) & 1u} << bit;
    }
  }
  return command;
}

// CASES
struct Block {
  Command cmd{};
  std::vector<int8_t> llrs;
  std::vector<std::string> reference;  // py3gpp circular buffer, empty when not compared
  unsigned job = 0;
};

struct IssuedBeat {
  unsigned block;
  uint64_t beat;
  bool error;
};

struct Job {
  unsigned tag = 0;
  uint64_t error_addr = 0;
  bool perf = false;
  std::vector<unsigned> blocks;
  uint64_t begin = 0;
  uint64_t end = 0;
  std::vector<std::pair<unsigned, uint64_t>> expected_beats;  // block, beat address
  std::vector<IssuedBeat> issued;
  int64_t error_cycle = -1;
  unsigned events = 0;
};

struct Response {
  uint64_t ready_cycle;
  uint64_t beat;
  unsigned beats;
  bool error;
};

// The model's plan of a block's rate recovery, as a job of one block
sfec::JobPlan plan_of(const Block& block) {
  sfec::JobPlan plan;
  plan.valid = true;
  plan.c = 1;
  plan.bg = static_cast<unsigned>(block.cmd[kBaseGraph]);
  plan.desc.qm = static_cast<unsigned>(block.cmd[kQm]);
  plan.z = static_cast<uint32_t>(block.cmd[kZ]);
  plan.k_prime = static_cast<uint32_t>(block.cmd[kKPrime]);
  plan.k = static_cast<uint32_t>(block.cmd[kK]);
  plan.ncb = static_cast<uint32_t>(block.cmd[kNcb]);
  sfec::BlockPlan block_plan;
  block_plan.e = static_cast<uint32_t>(block.cmd[kE]);
  block_plan.k0 = static_cast<uint32_t>(block.cmd[kK0]);
  plan.blocks.push_back(block_plan);
  return plan;
}

// Testbench of one run through the case list
class Bench {
 public:
  Bench(Vtb_ldrr* top, std::vector<Block>& blocks, std::vector<Job>& jobs, std::mt19937_64& random)
      : top_(top), blocks_(blocks), jobs_(jobs), random_(random) {}

  sfec::SparseMemory memory;
  uint64_t cycle = 0;
  bool perf = false;
  std::vector<uint64_t> sop_cycles;

  void reset(unsigned cycles) {
    top_->rst_n = 0;
    top_->cb_valid = 0;
    top_->rsp_valid = 0;
    for (unsigned i = 0; i < cycles; ++i) {
      top_->clk = 0;
      top_->eval();
      if (i > 1 && (top_->cb_ready || top_->req_valid || top_->rsp_ready || top_->llr_valid ||
                    top_->evt_valid)) {
        fail("a port is active during reset (cycle %llu)", static_cast<unsigned long long>(cycle));
      }
      top_->clk = 1;
      top_->eval();
      ++cycle;
    }
    top_->rst_n = 1;
    responses_.clear();
    beat_in_burst_ = 0;
    cb_holding_ = false;
    rsp_holding_ = false;
  }

  // Runs blocks [first, last) of the list; stops early after stop_after cycles when nonzero
  bool run(unsigned first, unsigned last, uint64_t stop_after) {
    next_cb_ = first;
    next_out_ = first;
    end_ = last;
    beat_index_ = 0;
    std::fill(std::begin(tag_busy_), std::end(tag_busy_), -1);
    for (unsigned j = 0; j < jobs_.size(); ++j) {
      jobs_[j].issued.clear();
      jobs_[j].error_cycle = -1;
      jobs_[j].events = 0;
    }
    const uint64_t start = cycle;
    while (next_out_ < end_) {
      if (stop_after && cycle - start >= stop_after) return false;
      if (cycle - start > 4000000) {
        fail("time-out with block %u of %u not out", next_out_, end_);
        return false;
      }
      step();
    }
    for (unsigned i = 0; i < 400; ++i) step();
    if (!responses_.empty()) fail("responses left over after the last block");
    return true;
  }

  void check_events(unsigned first_job, unsigned last_job) {
    for (unsigned j = first_job; j < last_job; ++j) {
      const Job& job = jobs_[j];
      bool errored = false;
      for (const IssuedBeat& beat : job.issued) errored |= beat.error;
      if (job.events != (errored ? 1u : 0u)) {
        fail("job %u: %u read-error events, expected %u", j, job.events, errored ? 1u : 0u);
      }
    }
  }

 private:
  Vtb_ldrr* top_;
  std::vector<Block>& blocks_;
  std::vector<Job>& jobs_;
  std::mt19937_64& random_;
  std::deque<Response> responses_;
  unsigned beat_in_burst_ = 0;
  unsigned next_cb_ = 0;
  unsigned next_out_ = 0;
  unsigned end_ = 0;
  unsigned beat_index_ = 0;
  int tag_busy_[16];
  bool cb_holding_ = false;
  bool rsp_holding_ = false;
  uint64_t request_since_ = 0;
  bool request_seen_ = false;
  uint64_t last_ready_ = 0;
  std::vector<int8_t> expected_;
  Command expected_cmd_{};

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(random_) < p; }

  Job* job_of_beat(uint64_t beat) {
    for (Job& job : jobs_) {
      if (beat * 64 + 63 >= job.begin && beat * 64 < job.end) return &job;
    }
    return nullptr;
  }

  void drive_inputs() {
    // Block commands, a job's first block only once its tag is free
    if (!cb_holding_ && next_cb_ < end_ && chance(perf ? 1.0 : 0.6)) {
      const Block& block = blocks_[next_cb_];
      const int busy = tag_busy_[block.cmd[kJob]];
      if (!block.cmd[kFirst] || busy < 0 || busy == static_cast<int>(block.job)) {
        pack(top_->cb_cmd, block.cmd);
        cb_holding_ = true;
      }
    }
    top_->cb_valid = cb_holding_;

    top_->req_ready = chance(perf ? 1.0 : 0.7);
    top_->llr_ready = chance(perf ? 1.0 : 0.8);

    // Read data, in request order
    if (!rsp_holding_ && !responses_.empty() && responses_.front().ready_cycle <= cycle &&
        chance(perf ? 1.0 : 0.85)) {
      const Response& response = responses_.front();
      const uint64_t beat = response.beat + beat_in_burst_;
      uint8_t data[64];
      if (response.error) {
        for (uint8_t& byte : data) byte = static_cast<uint8_t>(random_());
      } else {
        memory.read(beat * 64, data, 64);
      }
      for (unsigned w = 0; w < 16; ++w) {
        uint32_t word = 0;
        for (unsigned b = 0; b < 4; ++b) word |= uint32_t{data[4 * w + b]} << (8 * b);
        top_->rsp_data[w] = word;
      }
      top_->rsp_last = (beat_in_burst_ + 1 == response.beats);
      top_->rsp_error = response.error;
      rsp_holding_ = true;
    }
    top_->rsp_valid = rsp_holding_;
  }

  void on_request() {
    const uint64_t addr = top_->req_addr;
    const unsigned beats = top_->req_len + 1u;
    if ((addr & 63) + beats > 64) fail("burst at beat 0x%llx crosses 4 KB", static_cast<unsigned long long>(addr));
    Job* job = job_of_beat(addr);
    if (!job) {
      fail("request for beat 0x%llx outside every job", static_cast<unsigned long long>(addr));
      return;
    }
    if (job->error_cycle >= 0 && request_since_ > static_cast<uint64_t>(job->error_cycle) + 2) {
      fail("job tag %u: read offered %llu cycles after its error response", job->tag,
           static_cast<unsigned long long>(request_since_ - job->error_cycle));
    }
    bool error = false;
    for (unsigned i = 0; i < beats; ++i) {
      const uint64_t beat = addr + i;
      error |= job->error_addr && (job->error_addr >> 6) == beat;
    }
    for (unsigned i = 0; i < beats; ++i) {
      const size_t n = job->issued.size();
      if (n >= job->expected_beats.size() || job->expected_beats[n].second != addr + i) {
        fail("job tag %u: beat %zu requested at 0x%llx out of order", job->tag, n,
             static_cast<unsigned long long>(addr + i));
        return;
      }
      job->issued.push_back({job->expected_beats[n].first, addr + i, error});
    }
    std::uniform_int_distribution<uint64_t> latency(20, 260);
    uint64_t ready = cycle + (perf ? 200 : latency(random_));
    ready = std::max(ready, last_ready_);
    last_ready_ = ready;
    responses_.push_back({ready, addr, beats, error});
  }

  // Decoder input of a block as the read bursts delivered it
  void expect_block(unsigned index) {
    const Block& block = blocks_[index];
    const Job& job = jobs_[block.job];
    const uint64_t e = block.cmd[kE];
    const uint64_t addr = block.cmd[kLlrAddr];
    std::vector<int8_t> llrs(e, 0);
    bool errored = false;
    uint64_t first_beat = 0;
    std::vector<const IssuedBeat*> beats;
    for (const IssuedBeat& beat : job.issued) {
      if (beat.block > index) continue;
      errored |= beat.error;
      if (beat.block == index) beats.push_back(&beat);
    }
    if (!block.cmd[kSkip]) {
      first_beat = addr >> 6;
      for (uint64_t x = 0; x < e; ++x) {
        const uint64_t slot = ((addr + x) >> 6) - first_beat;
        if (slot < beats.size() && !beats[slot]->error) llrs[x] = block.llrs[x];
      }
    }

    sfec::JobPlan plan = plan_of(block);
    plan.kb_graph = plan.bg ? 10 : 22;
    plan.rows = static_cast<uint32_t>(block.cmd[kRows]);
    plan.blocks[0].first = plan.blocks[0].last = true;
    const std::vector<int8_t> input = sfec::rate_recover_block(plan, 0, llrs.data(), nullptr);
    expected_ = sfec::to_engine_layout(input.data(), plan.z, plan.columns());

    // py3gpp holds positions 0 .. N-1, the whole circular buffer
    if (!block.reference.empty()) {
      for (size_t p = 0; p < block.reference.size(); ++p) {
        const int value = input[p + 2 * plan.z];
        const std::string& want = block.reference[p];
        if (want == "F" ? value != 31 : value != std::stoi(want)) {
          fail("block %u: model differs from py3gpp at position %zu (%d, py3gpp %s)", index, p, value,
               want.c_str());
          break;
        }
      }
    }

    expected_cmd_ = block.cmd;
    expected_cmd_[kAbort] = block.cmd[kAbort] || errored;
  }

  void on_output() {
    if (next_out_ >= end_) {
      fail("beat after the last block");
      return;
    }
    const Block& block = blocks_[next_out_];
    const unsigned z = static_cast<unsigned>(block.cmd[kZ]);
    const unsigned groups = (z + 31) / 32;
    const unsigned columns = (block.cmd[kBaseGraph] ? 10u : 22u) + static_cast<unsigned>(block.cmd[kRows]);
    const unsigned column = beat_index_ / groups;
    const unsigned group = beat_index_ % groups;
    const bool sop = beat_index_ == 0;
    const bool eop = beat_index_ + 1 == columns * groups;

    if (sop) {
      expect_block(next_out_);
      sop_cycles.push_back(cycle);
      const Command cmd = unpack(top_->llr_cmd);
      for (unsigned i = 0; i < kNumFields; ++i) {
        if (cmd[i] != expected_cmd_[i]) {
          fail("block %u: command field %s is %llu, expected %llu", next_out_, kFields[i].name,
               static_cast<unsigned long long>(cmd[i]), static_cast<unsigned long long>(expected_cmd_[i]));
        }
      }
    }
    if (top_->llr_sop != sop || top_->llr_eop != eop || top_->llr_column != column ||
        top_->llr_group != group) {
      fail("block %u beat %u: sop %u eop %u column %u group %u, expected %u %u %u %u", next_out_, beat_index_,
           top_->llr_sop, top_->llr_eop, top_->llr_column, top_->llr_group, sop, eop, column, group);
    }
    for (unsigned lane = 0; lane < 32; ++lane) {
      const unsigned bit = 6 * lane;
      unsigned raw = (top_->llr_data[bit / 32] >> (bit % 32)) & 0x3F;
      if (bit % 32 > 26) raw = (raw | (top_->llr_data[bit / 32 + 1] << (32 - bit % 32))) & 0x3F;
      const int value = raw >= 32 ? static_cast<int>(raw) - 64 : static_cast<int>(raw);
      const int want = expected_[beat_index_ * 32 + lane];
      if (value != want) {
        fail("block %u column %u group %u lane %u: %d, expected %d", next_out_, column, group, lane, value, want);
        break;
      }
    }
    if (eop) {
      if (block.cmd[kLast]) tag_busy_[block.cmd[kJob]] = -1;
      beat_index_ = 0;
      ++next_out_;
    } else {
      ++beat_index_;
    }
  }

  void step() {
    drive_inputs();
    top_->clk = 0;
    top_->eval();

    const bool cb_fire = top_->cb_valid && top_->cb_ready;
    const bool req_fire = top_->req_valid && top_->req_ready;
    const bool rsp_fire = top_->rsp_valid && top_->rsp_ready;
    const bool llr_fire = top_->llr_valid && top_->llr_ready;
    if (top_->req_valid && !request_seen_) {
      request_seen_ = true;
      request_since_ = cycle;
    }
    if (req_fire) on_request();
    if (llr_fire) on_output();
    if (top_->evt_valid) {
      const int busy = tag_busy_[top_->evt_job];
      if (top_->evt_code != 0 || busy < 0) {
        fail("event code %u for tag %u without an active job", top_->evt_code, top_->evt_job);
      } else {
        ++jobs_[busy].events;
      }
    }

    top_->clk = 1;
    top_->eval();
    ++cycle;

    if (cb_fire) {
      const Block& block = blocks_[next_cb_];
      if (block.cmd[kFirst]) tag_busy_[block.cmd[kJob]] = static_cast<int>(block.job);
      cb_holding_ = false;
      ++next_cb_;
    }
    if (req_fire) request_seen_ = false;
    if (rsp_fire) {
      Response& response = responses_.front();
      if (response.error) {
        Job* job = job_of_beat(response.beat);
        if (job && job->error_cycle < 0) job->error_cycle = static_cast<int64_t>(cycle);
      }
      rsp_holding_ = false;
      if (++beat_in_burst_ == response.beats) {
        beat_in_burst_ = 0;
        responses_.pop_front();
      }
    }
  }
};

// Repetitions summed in e-index order instead of the specified order
std::vector<int> plain_order_sums(const Block& block) {
  const unsigned qm = static_cast<unsigned>(block.cmd[kQm]);
  const uint64_t e = block.cmd[kE];
  const uint64_t rows = e / qm;
  const uint32_t z = static_cast<uint32_t>(block.cmd[kZ]);
  const uint32_t ncb = static_cast<uint32_t>(block.cmd[kNcb]);
  const uint32_t fs = static_cast<uint32_t>(block.cmd[kKPrime]) - 2 * z;
  const uint32_t fe = static_cast<uint32_t>(block.cmd[kK]) - 2 * z;
  std::vector<int> sums(ncb, 0);
  uint32_t position = static_cast<uint32_t>(block.cmd[kK0]);
  for (uint64_t index = 0; index < e; ++index) {
    while (position >= ncb || (position >= fs && position < fe)) position = position >= ncb ? 0 : position + 1;
    const uint64_t t = (index % rows) * qm + index / rows;
    const int llr = std::clamp<int>(block.llrs[t], -31, 31);
    sums[position] = std::clamp(sums[position] + llr, -31, 31);
    ++position;
  }
  return sums;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_ldrr>(context.get());

  const char* path = nullptr;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg[0] != '+') path = argv[i];
  }
  if (!path) {
    std::fprintf(stderr, "usage: Vtb_ldrr [+verilator args] cases.txt\n");
    return 2;
  }
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "cannot open %s\n", path);
    return 2;
  }

  // CASE LIST
  std::vector<Block> blocks;
  std::vector<Job> jobs;
  unsigned order_job = 0;
  unsigned perf_block = 0;
  unsigned perf_job = 0;
  bool perf = false;
  std::string line;
  while (std::getline(file, line)) {
    const std::vector<std::string> words = split(line);
    if (words.empty()) continue;
    if (words[0] == "O") {
      order_job = static_cast<unsigned>(std::stoul(words[1]));
    } else if (words[0] == "P") {
      perf = true;
      perf_block = static_cast<unsigned>(blocks.size());
      perf_job = static_cast<unsigned>(jobs.size());
    } else if (words[0] == "J") {
      Job job;
      job.tag = static_cast<unsigned>(std::stoul(words[1]));
      job.error_addr = std::stoull(words[2], nullptr, 16);
      job.perf = perf;
      jobs.push_back(job);
    } else if (words[0] == "B") {
      Block block;
      block.job = static_cast<unsigned>(jobs.size() - 1);
      for (size_t w = 1; w < words.size(); ++w) {
        const size_t equals = words[w].find('=');
        const std::string name = words[w].substr(0, equals);
        for (unsigned i = 0; i < kNumFields; ++i) {
          if (name == kFields[i].name) block.cmd[i] = std::stoull(words[w].substr(equals + 1));
        }
      }
      jobs.back().blocks.push_back(static_cast<unsigned>(blocks.size()));
      blocks.push_back(block);
    } else if (words[0] == "L") {
      const std::string& hex = words.size() > 1 ? words[1] : std::string();
      append_llrs(blocks.back().llrs, hex);
    } else if (words[0] == "R") {
      blocks.back().reference.assign(words.begin() + 1, words.end());
    }
  }
  if (!perf || blocks.empty()) {
    std::fprintf(stderr, "case list incomplete\n");
    return 2;
  }

  // Address ranges and expected beat order of every job
  for (Job& job : jobs) {
    job.begin = blocks[job.blocks.front()].cmd[kLlrAddr];
    const Block& last = blocks[job.blocks.back()];
    job.end = last.cmd[kLlrAddr] + last.cmd[kE];
    for (unsigned index : job.blocks) {
      const Block& block = blocks[index];
      if (block.llrs.size() != block.cmd[kE]) {
        std::fprintf(stderr, "block %u: %zu LLRs for E = %llu\n", index, block.llrs.size(),
                     static_cast<unsigned long long>(block.cmd[kE]));
        return 2;
      }
      if (block.cmd[kSkip]) continue;
      const uint64_t first = block.cmd[kLlrAddr] >> 6;
      const uint64_t last_beat = (block.cmd[kLlrAddr] + block.cmd[kE] - 1) >> 6;
      for (uint64_t beat = first; beat <= last_beat; ++beat) job.expected_beats.push_back({index, beat});
    }
  }

  // The repetition-order case must separate the specified order from plain e-index order
  {
    const Block& block = blocks[jobs[order_job].blocks.front()];
    const sfec::JobPlan plan = plan_of(block);
    const std::vector<int8_t> sums = sfec::accumulate_block(plan, 0, block.llrs.data());
    const std::vector<int> plain = plain_order_sums(block);
    unsigned differ = 0;
    for (size_t p = 0; p < sums.size(); ++p) differ += sums[p] != plain[p];
    std::printf("repetition-order case: %u of %zu positions depend on the summation order\n", differ,
                sums.size());
    if (differ == 0) fail("the repetition-order case does not depend on the order");
  }

  std::mt19937_64 random(seed);
  Bench bench(top.get(), blocks, jobs, random);
  for (const Block& block : blocks) {
    std::vector<uint8_t> bytes(block.llrs.begin(), block.llrs.end());
    bench.memory.write(block.cmd[kLlrAddr], bytes.data(), bytes.size());
  }

  // RESET IN MID-TRAFFIC, THEN THE WHOLE LIST
  bench.reset(8);
  bench.run(0, perf_block, 6000);
  bench.reset(4);
  bench.run(0, perf_block, 0);
  bench.check_events(0, perf_job);

  // THROUGHPUT
  bench.perf = true;
  bench.sop_cycles.clear();
  bench.run(perf_block, static_cast<unsigned>(blocks.size()), 0);
  bench.check_events(perf_job, static_cast<unsigned>(jobs.size()));
  // Steady-state spacing of block starts, per run of equal blocks, the first two left out
  const std::vector<uint64_t>& sops = bench.sop_cycles;
  for (size_t first = 0; first < sops.size();) {
    const uint64_t e = blocks[perf_block + first].cmd[kE];
    size_t last = first;
    while (last + 1 < sops.size() && blocks[perf_block + last + 1].cmd[kE] == e) ++last;
    if (last < first + 3) {
      fail("throughput run of E = %llu is too short to measure", static_cast<unsigned long long>(e));
      break;
    }
    const double spacing = static_cast<double>(sops[last] - sops[first + 2]) / static_cast<double>(last - first - 2);
    const Block& block = blocks[perf_block + first];
    const unsigned readout = ((block.cmd[kBaseGraph] ? 10u : 22u) + static_cast<unsigned>(block.cmd[kRows])) *
                             ((static_cast<unsigned>(block.cmd[kZ]) + 31) / 32);
    const unsigned runs = static_cast<unsigned>((e + 31) / 32);
    const double budget = 1.04 * std::max(readout, runs) + 8;
    std::printf("throughput: E = %llu, %u runs, %u read-out beats: %.1f cycles per block (budget %.1f)\n",
                static_cast<unsigned long long>(e), runs, readout, spacing, budget);
    if (spacing > budget) fail("%.1f cycles per block over the budget of %.1f", spacing, budget);
    first = last + 1;
  }

  std::printf("%zu blocks in %zu jobs, %zu cycles\n", blocks.size(), jobs.size(), static_cast<size_t>(bench.cycle));
  top->final();
  sfec_write_coverage(context.get());
  if (failures) {
    std::printf("ldrr seed %llu: FAILED with %d errors\n", static_cast<unsigned long long>(seed), failures);
    return 1;
  }
  std::printf("ldrr seed %llu: PASSED\n", static_cast<unsigned long long>(seed));
  return 0;
}
