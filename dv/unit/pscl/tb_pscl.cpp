#include <algorithm>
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

#include "Vtb_pscl.h"
#include "sfec_model.h"
#include "../../coverage/sfec_coverage.h"
#include "../common/unit_tb.h"
#include "verilated.h"

namespace {

constexpr unsigned kBeatPositions = 32;
constexpr unsigned kLlrBits = 6;
constexpr unsigned kResultBits = 64;
constexpr uint64_t kTargetCycles = 4096;
constexpr uint64_t kIdleLimit = 200000;

struct Codeword {
  std::string name;
  unsigned log2_n = 0;
  unsigned k = 0;
  bool crc11 = false;
  bool has_pc = false;
  bool big = false;
  bool target = false;
  bool saturate = false;  // a survivor's metric must reach 1,023 after a subtraction
  std::vector<uint8_t> kind;
  std::vector<int8_t> lambda;
  sfec::PolarDecodeResult expect;
  uint64_t subtracted = 0;
  uint64_t saturated = 0;  // path metrics held at 1,023 after a subtraction
  unsigned beats() const { return (1u << log2_n) / kBeatPositions; }
  unsigned out_beats() const { return (k + kResultBits - 1) / kResultBits; }
};

class Bench {
 public:
  Bench(Vtb_pscl* top, std::vector<Codeword>& list, std::mt19937_64& random)
      : top_(top), list_(list), random_(random) {}

  uint64_t cycle = 0;
  double gap = 0.0;
  double stall = 0.0;
  uint64_t reset_at = 0;

  void reset(unsigned cycles) {
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    for (unsigned i = 0; i < cycles; ++i) {
      top_->clk = 0;
      top_->eval();
      top_->contextp()->timeInc(1);
      if (i > 0 && (top_->in_ready || top_->out_valid)) {
        fail("in_ready %d and out_valid %d during reset, cycle %u of it", top_->in_ready, top_->out_valid, i);
      }
      top_->clk = 1;
      top_->eval();
      top_->contextp()->timeInc(1);
      ++cycle;
    }
    top_->rst_n = 1;
    holding_ = false;
    beat_ = 0;
    expected_.clear();
    out_beat_ = 0;
  }

  // Sends codewords [first, last), all at once or one at a time, and checks every output
  void run(unsigned first, unsigned last, bool isolated) {
    next_ = first;
    end_ = last;
    isolated_ = isolated;
    done_ = 0;
    const unsigned wanted = last - first;
    uint64_t idle = 0;
    uint64_t done_before = 0;
    while (done_ < wanted) {
      if (reset_at && cycle == reset_at) {
        const unsigned lost = static_cast<unsigned>(expected_.size()) + (holding_ || beat_ ? 1u : 0u);
        const unsigned restart = expected_.empty() ? next_ : expected_.front();
        std::printf("reset at cycle %llu with %u codewords in flight; resending from %s\n",
                    static_cast<unsigned long long>(cycle), lost, list_[restart].name.c_str());
        if (expected_.empty() && beat_ == 0) {
          fail("no codeword inside the decoder at the reset in cycle %llu", static_cast<unsigned long long>(cycle));
        }
        reset(6);
        reset_at = 0;
        next_ = restart;
        first_in_cycle_.clear();
      }
      step();
      idle = done_ == done_before ? idle + 1 : 0;
      done_before = done_;
      if (idle > kIdleLimit) {
        fail("no decoded codeword for %llu cycles; %u of %u done, next to send %u",
             static_cast<unsigned long long>(kIdleLimit), done_, wanted, next_ - first);
        return;
      }
    }
    for (unsigned i = 0; i < 50; ++i) step();
  }

  std::vector<std::pair<unsigned, uint64_t>> latencies;

 private:
  void drive_input() {
    if (!holding_) {
      const bool wait_for_output = isolated_ && beat_ == 0 && !expected_.empty();
      if (next_ < end_ && !wait_for_output && uniform() >= gap) {
        holding_ = true;
        load_beat(list_[next_], beat_);
      } else {
        randomize_payload();
      }
    }
    top_->in_valid = holding_;
  }

  void load_beat(const Codeword& cw, unsigned beat) {
    const uint32_t cw_fields = (uint32_t{cw.log2_n} << 13) | ((cw.k & 0x7FFu) << 2) |
                               (uint32_t{cw.crc11} << 1) | uint32_t{cw.has_pc};
    top_->in_cw = cw_fields;
    uint64_t kinds = 0;
    for (unsigned w = 0; w < 6; ++w) top_->in_llr[w] = 0;
    for (unsigned lane = 0; lane < kBeatPositions; ++lane) {
      const unsigned position = beat * kBeatPositions + lane;
      kinds |= uint64_t{cw.kind[position]} << (2 * lane);
      const uint32_t value = static_cast<uint32_t>(cw.lambda[position]) & 0x3Fu;
      for (unsigned bit = 0; bit < kLlrBits; ++bit) {
        const unsigned index = lane * kLlrBits + bit;
        if ((value >> bit) & 1u) top_->in_llr[index / 32] |= 1u << (index % 32);
      }
    }
    top_->in_kind = kinds;
    top_->in_last = beat + 1 == cw.beats();
  }

  void randomize_payload() {
    top_->in_cw = static_cast<uint32_t>(random_()) & 0x1FFFFu;
    for (unsigned w = 0; w < 6; ++w) top_->in_llr[w] = static_cast<uint32_t>(random_());
    top_->in_kind = random_();
    top_->in_last = random_() & 1;
  }

  void step() {
    drive_input();
    top_->out_ready = uniform() >= stall;
    top_->clk = 0;
    top_->eval();
    top_->contextp()->timeInc(1);
    const bool in_fire = top_->in_valid && top_->in_ready;
    const bool out_fire = top_->out_valid && top_->out_ready;
    if (out_fire) check_output();
    if (in_fire) {
      if (beat_ == 0) first_in_cycle_.push_back(cycle);
      holding_ = false;
      if (++beat_ == list_[next_].beats()) {
        expected_.push_back(next_);
        ++next_;
        beat_ = 0;
      }
    }
    top_->clk = 1;
    top_->eval();
    top_->contextp()->timeInc(1);
    ++cycle;
  }

  void check_output() {
    if (expected_.empty()) {
      fail("output beat with no codeword sent (cycle %llu)", static_cast<unsigned long long>(cycle));
      return;
    }
    const Codeword& cw = list_[expected_.front()];
    const bool last = out_beat_ + 1 == cw.out_beats();
    uint64_t want = 0;
    for (unsigned j = 0; j < kResultBits; ++j) {
      const unsigned index = out_beat_ * kResultBits + j;
      if (index < cw.k && cw.expect.bits[index]) want |= uint64_t{1} << j;
    }
    const uint64_t got = top_->out_bits;
    if (got != want) {
      fail("%s: output beat %u is 0x%016llx, the model gives 0x%016llx (chosen path %u, metric %u)", cw.name.c_str(),
           out_beat_, static_cast<unsigned long long>(got), static_cast<unsigned long long>(want), cw.expect.chosen,
           cw.expect.metric);
    }
    if (bool(top_->out_last) != last) fail("%s: out_last is %d on beat %u of %u", cw.name.c_str(), top_->out_last,
                                           out_beat_, cw.out_beats());
    if (!last) {
      ++out_beat_;
      return;
    }
    if (bool(top_->out_crc_ok) != cw.expect.crc_ok || top_->out_metric != cw.expect.metric ||
        top_->out_crc_paths != cw.expect.crc_paths) {
      fail("%s: crc_ok %d, metric %u, crc_paths %u; the model gives %d, %u, %u", cw.name.c_str(), top_->out_crc_ok,
           top_->out_metric, top_->out_crc_paths, cw.expect.crc_ok, cw.expect.metric, cw.expect.crc_paths);
    }
    latencies.emplace_back(expected_.front(), cycle - first_in_cycle_.front() + 1);
    first_in_cycle_.pop_front();
    expected_.pop_front();
    out_beat_ = 0;
    ++done_;
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(random_); }

  Vtb_pscl* top_;
  std::vector<Codeword>& list_;
  std::mt19937_64& random_;
  unsigned next_ = 0;
  unsigned end_ = 0;
  unsigned beat_ = 0;
  bool holding_ = false;
  bool isolated_ = false;
  unsigned done_ = 0;
  std::deque<unsigned> expected_;
  std::deque<uint64_t> first_in_cycle_;
  unsigned out_beat_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_pscl>(context.get());

  const char* path = nullptr;
  uint64_t seed = 1;
  double gap = 0.3;
  double stall = 0.3;
  uint64_t reset_at = 0;
  bool measure = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg.rfind("--gap=", 0) == 0) gap = std::stod(arg.substr(6));
    if (arg.rfind("--stall=", 0) == 0) stall = std::stod(arg.substr(8));
    if (arg.rfind("--reset-at=", 0) == 0) reset_at = std::stoull(arg.substr(11));
    if (arg.rfind("--cases=", 0) == 0) path = argv[i] + 8;
    if (arg == "--measure") measure = true;
  }
  std::ifstream file(path ? path : "");
  if (!file) {
    std::fprintf(stderr, "usage: Vtb_pscl --cases=FILE [--seed=S --gap=P --stall=P --reset-at=C --measure]\n");
    return 2;
  }

  // CASE LIST
  // The model takes the decoder's sizes from the list's S line, shipped without one
  std::vector<Codeword> list;
  sfec::BuildSizes sizes;
  unsigned perf_first = 0;
  bool perf = false;
  std::string line;
  while (std::getline(file, line)) {
    const std::vector<std::string> words = split(line);
    if (words.empty()) continue;
    if (words[0] == "S" && words.size() == 3) {
      sizes.pscl_lanes = static_cast<unsigned>(std::stoul(words[1]));
      sizes.pscl_max_log2_n = static_cast<unsigned>(std::stoul(words[2]));
    } else if (words[0] == "P") {
      perf = true;
      perf_first = static_cast<unsigned>(list.size());
    } else if (words[0] == "C" && words.size() == 7) {
      Codeword cw;
      cw.name = words[1];
      cw.log2_n = static_cast<unsigned>(std::stoul(words[2]));
      cw.k = static_cast<unsigned>(std::stoul(words[3]));
      cw.crc11 = words[4] == "1";
      cw.has_pc = words[5] == "1";
      cw.big = words[6] == "big";
      cw.target = words[6] == "target";
      cw.saturate = words[6] == "saturate";
      list.push_back(cw);
    } else if (words[0] == "K" && words.size() == 2) {
      for (char c : words[1]) list.back().kind.push_back(static_cast<uint8_t>(c - '0'));
    } else if (words[0] == "L" && words.size() == 2) {
      append_llrs(list.back().lambda, words[1]);
    }
  }
  if (!perf || list.empty()) {
    std::fprintf(stderr, "case list incomplete\n");
    return 2;
  }
  if (!sizes.allowed()) {
    std::fprintf(stderr, "case list for %u lanes and N up to 2^%u, which no build has\n", sizes.pscl_lanes,
                 sizes.pscl_max_log2_n);
    return 2;
  }
  std::printf("model of %u lanes per path, N up to %u, rate-1 nodes up to %u positions\n", sizes.pscl_lanes,
              sizes.pscl_max_n(), sizes.rate_one_max());

  // EXPECTED RESULTS FROM THE MODEL
  for (Codeword& cw : list) {
    const size_t n = size_t{1} << cw.log2_n;
    if (cw.log2_n > sizes.pscl_max_log2_n) {
      std::fprintf(stderr, "%s: N = %zu is above the decoder's largest code\n", cw.name.c_str(), n);
      return 2;
    }
    if (cw.kind.size() != n || cw.lambda.size() != n) {
      std::fprintf(stderr, "%s: %zu kinds and %zu LLRs for N = %zu\n", cw.name.c_str(), cw.kind.size(),
                   cw.lambda.size(), n);
      return 2;
    }
    sfec::PolarTrace trace;
    cw.expect = sfec::polar_decode_scl(cw.log2_n, cw.kind.data(), cw.lambda.data(), cw.crc11, &trace, sizes);
    cw.subtracted = trace.subtracted;
    for (const auto& metrics : trace.metrics)
      for (uint16_t metric : metrics) cw.saturated += metric == 1023;
    if (cw.expect.bits.size() != cw.k) {
      std::fprintf(stderr, "%s: %zu information positions for K = %u\n", cw.name.c_str(), cw.expect.bits.size(), cw.k);
      return 2;
    }
    if (cw.big) {
      std::printf("%s: the model subtracts %llu in total from its metrics, and %llu path metrics sit at 1,023\n",
                  cw.name.c_str(), static_cast<unsigned long long>(cw.subtracted),
                  static_cast<unsigned long long>(cw.saturated));
    }
    if (cw.saturate && cw.saturated == 0) {
      fail("%s: no path metric of the model reaches 1,023 after a subtraction", cw.name.c_str());
    }
    if (cw.big && cw.subtracted <= 1023) {
      fail("%s: the chosen path's metric without subtraction is only %llu", cw.name.c_str(),
           static_cast<unsigned long long>(cw.subtracted));
    }
  }
  unsigned passing = 0;
  for (unsigned i = 0; i < perf_first; ++i) passing += list[i].expect.crc_ok;
  std::printf("%u codewords, %u of them decode with a passing CRC in the model\n", perf_first, passing);

  std::mt19937_64 random(seed);
  Bench bench(top.get(), list, random);
  bench.reset(8);

  if (!measure) {
    bench.gap = gap;
    bench.stall = stall;
    bench.reset_at = reset_at;
    bench.run(0, perf_first, false);
    if (bench.reset_at) {
      fail("the run ended in cycle %llu, before the reset in cycle %llu", static_cast<unsigned long long>(bench.cycle),
           static_cast<unsigned long long>(reset_at));
    }
  } else {
    bench.run(perf_first, static_cast<unsigned>(list.size()), true);
    for (const auto& [index, cycles] : bench.latencies) {
      std::printf("%s: N = %u, K = %u, %llu cycles from the first input beat to the last output beat "
                  "(target %llu)\n",
                  list[index].name.c_str(), 1u << list[index].log2_n, list[index].k,
                  static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(kTargetCycles));
      if (cycles > kTargetCycles) fail("%s takes %llu cycles, above the target of %llu", list[index].name.c_str(),
                                       static_cast<unsigned long long>(cycles),
                                       static_cast<unsigned long long>(kTargetCycles));
    }
  }

  top->final();
  sfec_write_coverage(context.get());
  std::printf("pscl seed %llu: %zu codewords out, %llu cycles\n", static_cast<unsigned long long>(seed),
              bench.latencies.size(), static_cast<unsigned long long>(bench.cycle));
  if (failures) {
    std::printf("pscl seed %llu: FAILED with %d errors\n", static_cast<unsigned long long>(seed), failures);
    return 1;
  }
  std::printf("pscl seed %llu: PASSED\n", static_cast<unsigned long long>(seed));
  return 0;
}
