#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vsfec_ldcore_tb.h"
#include "../../coverage/sfec_coverage.h"
#include "sfec_model.h"
#include "verilated.h"

namespace {

struct Block {
  unsigned bg = 0;
  unsigned z = 0;
  unsigned z_set = 0;
  unsigned rows = 0;
  unsigned max_iter = 0;
  bool early_term = false;
  unsigned crc_sel = 0;
  unsigned k_prime = 0;
  std::vector<int8_t> codeword;  // decoder input, columns 0 .. Kb' + rows - 1
  sfec::DecodeOutcome expected;
  unsigned tag = 0;
  unsigned seen = 0;
};

struct Options {
  std::string cases;
  unsigned seed = 1;
  unsigned repeat = 1;
  double gap = 0.0;
  double stall = 0.0;
  bool measure = false;
  bool expect_pass_over = false;   // a read-out must pass over a segment whose lanes still drain
  bool expect_full_load = false;   // a bank must load while four committed blocks wait
  uint64_t reset_at = 0;  // cycle of a reset in mid-traffic, after which every block is sent again
  uint64_t timeout = 2000000;
  uint64_t progress_limit = 100000;  // cycles without a returned block
};

std::vector<Block> read_cases(const std::string& path) {
  std::ifstream input(path);
  if (!input) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    std::exit(2);
  }
  std::vector<Block> blocks;
  std::string line;
  while (std::getline(input, line)) {
    std::istringstream header(line);
    std::string word;
    header >> word;
    if (word != "block") continue;
    Block block;
    unsigned early = 0;
    header >> block.bg >> block.z >> block.z_set >> block.rows >> block.max_iter >> early >> block.crc_sel >>
        block.k_prime;
    block.early_term = early != 0;
    std::getline(input, line);
    std::istringstream values(line);
    int value = 0;
    while (values >> value) block.codeword.push_back(static_cast<int8_t>(value));
    blocks.push_back(std::move(block));
  }
  return blocks;
}

unsigned info_columns(const Block& block) { return block.bg ? 10u : 22u; }

// One beat of the llr stream
struct Beat {
  unsigned block;
  unsigned column;
  unsigned group;
  bool sop;
  bool eop;
};

class Harness {
 public:
  Harness(const Options& options, std::vector<Block>& blocks, int argc, char** argv)
      : options_(options), blocks_(blocks), random_(options.seed), context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vsfec_ldcore_tb{context_.get()});
  }

  int run();

 private:
  void tick();
  void drive_stream(bool hold);
  void watch_output(unsigned engine);
  void check_block(unsigned engine);
  void reset_in_traffic();

  const Options& options_;
  std::vector<Block>& blocks_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsfec_ldcore_tb> dut_;
  std::vector<Beat> beats_;
  size_t next_beat_ = 0;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  unsigned received_ = 0;
  std::vector<uint64_t> words_[2];
  unsigned busy_cycles_[2] = {0, 0};
  unsigned engine_blocks_[2] = {0, 0};
  unsigned done_pulses_ = 0;
  unsigned packed_cycles_ = 0;
  // Decode span of each engine's current block: first circulant read to last write-back
  uint64_t span_first_[2] = {0, 0};
  uint64_t span_last_[2] = {0, 0};
  uint64_t decode_cycles_ = 0;
  unsigned decode_reads_ = 0;
  uint64_t first_sop_ = 0;
  uint64_t last_eop_ = 0;
  std::map<unsigned, unsigned> by_tag_;
  unsigned pass_over_cycles_ = 0;
  unsigned full_load_cycles_ = 0;
};

void Harness::tick() {
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
}

// A beat once offered stays until it is taken
void Harness::drive_stream(bool hold) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  if (next_beat_ >= beats_.size() || (!hold && uniform(random_) < options_.gap)) {
    dut_->llr_valid = 0;
    return;
  }
  const Beat& beat = beats_[next_beat_];
  const Block& block = blocks_[beat.block];
  dut_->llr_valid = 1;
  dut_->llr_sop = beat.sop;
  dut_->llr_eop = beat.eop;
  dut_->cmd_job = (block.tag >> 8) & 0xf;
  dut_->cmd_index = block.tag & 0xff;
  dut_->cmd_base_graph = block.bg;
  dut_->cmd_z = block.z;
  dut_->cmd_z_set = block.z_set;
  dut_->cmd_k_prime = block.k_prime;
  dut_->cmd_rows = block.rows;
  dut_->cmd_max_iter = block.max_iter;
  dut_->cmd_early_term = block.early_term;
  dut_->cmd_crc_sel = block.crc_sel;
  dut_->llr_column = beat.column;
  dut_->llr_group = beat.group;
  for (unsigned word = 0; word < 6; ++word) dut_->llr_data[word] = 0;
  for (unsigned lane = 0; lane < 32; ++lane) {
    const unsigned offset = beat.group * 32 + lane;
    int value = 0;
    if (offset < block.z) value = block.codeword[size_t{beat.column} * block.z + offset];
    const unsigned bits = static_cast<unsigned>(value) & 0x3f;
    const unsigned position = lane * 6;
    dut_->llr_data[position / 32] |= bits << (position % 32);
    if (position % 32 > 26) dut_->llr_data[position / 32 + 1] |= bits >> (32 - position % 32);
  }
}

void Harness::check_block(unsigned engine) {
  const unsigned job = engine ? dut_->hd1_job : dut_->hd0_job;
  const unsigned index = engine ? dut_->hd1_index : dut_->hd0_index;
  const unsigned iterations = engine ? dut_->hd1_iterations : dut_->hd0_iterations;
  const bool converged = (dut_->hd_converged >> engine) & 1;
  const unsigned tag = (job << 8) | index;
  auto found = by_tag_.find(tag);
  if (found == by_tag_.end()) {
    std::printf("ERROR engine %u: unknown block tag %u\n", engine, tag);
    ++errors_;
    return;
  }
  Block& block = blocks_[found->second];
  ++block.seen;
  ++received_;
  ++engine_blocks_[engine];
  const unsigned beats = (block.k_prime + 63) / 64;
  bool bits_ok = words_[engine].size() == beats;
  for (unsigned k = 0; bits_ok && k < beats * 64; ++k) {
    const unsigned bit = (words_[engine][k / 64] >> (63 - k % 64)) & 1;
    const unsigned want = k < block.k_prime ? block.expected.bits[k] : 0;
    if (bit != want) {
      std::printf("ERROR block %u bit %u: got %u want %u\n", found->second, k, bit, want);
      bits_ok = false;
    }
  }
  if (!bits_ok || iterations != block.expected.iterations || converged != block.expected.converged) {
    std::printf("ERROR block %u (BG%u Z=%u rows=%u max_iter=%u et=%u): beats %zu/%u bits %s, iterations %u/%u, "
                "converged %u/%u\n",
                found->second, block.bg + 1, block.z, block.rows, block.max_iter, block.early_term,
                words_[engine].size(), beats, bits_ok ? "ok" : "BAD", iterations, block.expected.iterations,
                converged, block.expected.converged);
    ++errors_;
  }
  if (block.seen > 1) {
    std::printf("ERROR block %u returned %u times\n", found->second, block.seen);
    ++errors_;
  }
}

void Harness::watch_output(unsigned engine) {
  const bool valid = (dut_->hd_valid >> engine) & 1;
  const bool ready = (dut_->hd_ready >> engine) & 1;
  if (!valid || !ready) return;
  const bool sop = (dut_->hd_sop >> engine) & 1;
  const bool eop = (dut_->hd_eop >> engine) & 1;
  if (sop) {
    if (!words_[engine].empty()) {
      std::printf("ERROR engine %u: sop inside a block\n", engine);
      ++errors_;
    }
    words_[engine].clear();
  }
  words_[engine].push_back(engine ? dut_->hd1_data : dut_->hd0_data);
  if (eop) {
    check_block(engine);
    words_[engine].clear();
    last_eop_ = cycle_;
  }
}

// Reset in mid-traffic: nothing may be taken or offered while rst_n is low, and every block is
// sent again from the first cycle after reset and must come back exactly once.
void Harness::reset_in_traffic() {
  dut_->rst_n = 0;
  dut_->llr_valid = 1;
  dut_->hd_ready = 3;
  for (int i = 0; i < 3; ++i) {
    dut_->clk = 0;
    dut_->eval();
    if (dut_->llr_ready || dut_->hd_valid) {
      std::printf("ERROR transfer offered or taken during reset\n");
      ++errors_;
    }
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }
  dut_->rst_n = 1;
  for (Block& block : blocks_) block.seen = 0;
  for (auto& words : words_) words.clear();
  received_ = 0;
  done_pulses_ = 0;
  engine_blocks_[0] = engine_blocks_[1] = 0;
  next_beat_ = 0;
  std::printf("reset at cycle %lu, all blocks sent again\n", static_cast<unsigned long>(cycle_));
}

int Harness::run() {
  for (unsigned n = 0; n < blocks_.size(); ++n) {
    Block& block = blocks_[n];
    // Job tag from the low bits, so every tag field carries changing values
    block.tag = ((n % 16) << 8) | ((n * 53 + 7) & 0xff);
    if (!by_tag_.emplace(block.tag, n).second) {
      std::printf("ERROR more than 256 blocks, job tag and index repeat\n");
      return 1;
    }
    const unsigned columns = info_columns(block) + block.rows;
    const unsigned groups = (block.z + 31) / 32;
    for (unsigned column = 0; column < columns; ++column) {
      for (unsigned group = 0; group < groups; ++group) {
        beats_.push_back({n, column, group, column == 0 && group == 0,
                          column == columns - 1 && group == groups - 1});
      }
    }
  }

  dut_->rst_n = 0;
  dut_->llr_valid = 0;
  dut_->hd_ready = 0;
  for (int i = 0; i < 5; ++i) tick();
  dut_->rst_n = 1;

  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  drive_stream(false);
  bool reset_done = options_.reset_at == 0;
  while (received_ < blocks_.size() && cycle_ < options_.timeout &&
         cycle_ - last_eop_ < options_.progress_limit) {
    if (!reset_done && cycle_ >= options_.reset_at) {
      reset_in_traffic();
      reset_done = true;
      drive_stream(false);
    }
    unsigned ready = 0;
    for (unsigned engine = 0; engine < 2; ++engine) {
      if (uniform(random_) >= options_.stall) ready |= 1u << engine;
    }
    dut_->hd_ready = ready;
    dut_->clk = 0;
    dut_->eval();
    const bool accepted = dut_->llr_valid && dut_->llr_ready;
    if (accepted && beats_[next_beat_].sop && first_sop_ == 0) first_sop_ = cycle_;
    for (unsigned engine = 0; engine < 2; ++engine) {
      watch_output(engine);
      if ((dut_->engine_read >> engine) & 1) {
        if (span_first_[engine] == 0) span_first_[engine] = cycle_;
        ++decode_reads_;
      }
      if ((dut_->engine_write >> engine) & 1) span_last_[engine] = cycle_;
      if (!((dut_->engine_busy >> engine) & 1) && span_first_[engine] != 0) {
        decode_cycles_ += span_last_[engine] - span_first_[engine] + 1;
        span_first_[engine] = 0;
      }
      if ((dut_->engine_busy >> engine) & 1) {
        ++busy_cycles_[engine];
        if ((dut_->engine_packed >> engine) & 1) ++packed_cycles_;
      }
    }
    done_pulses_ += dut_->blocks_done;
    pass_over_cycles_ += __builtin_popcount(dut_->readout_pass_over);
    full_load_cycles_ += __builtin_popcount(dut_->load_queue_full);
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    const bool hold = dut_->llr_valid && !accepted;
    if (accepted) ++next_beat_;
    drive_stream(hold);
  }
  for (int i = 0; i < 4; ++i) {
    dut_->clk = 0;
    dut_->eval();
    done_pulses_ += dut_->blocks_done;
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
  }
  dut_->final();
  sfec_write_coverage(context_.get());

  if (received_ < blocks_.size()) {
    std::printf("ERROR timeout after %lu cycles, %lu since the last returned block: %u of %zu blocks returned\n",
                static_cast<unsigned long>(cycle_), static_cast<unsigned long>(cycle_ - last_eop_), received_,
                blocks_.size());
    ++errors_;
  }
  if (done_pulses_ != received_) {
    std::printf("ERROR blocks_done pulsed %u times for %u blocks\n", done_pulses_, received_);
    ++errors_;
  }
  if (options_.expect_pass_over && pass_over_cycles_ == 0) {
    std::printf("ERROR no read-out passed over a segment whose lanes were still draining\n");
    ++errors_;
  }
  if (options_.expect_full_load && full_load_cycles_ == 0) {
    std::printf("ERROR no bank loaded while four committed blocks waited for the output\n");
    ++errors_;
  }
  unsigned converged = 0;
  unsigned iterations = 0;
  for (const Block& block : blocks_) {
    converged += block.expected.converged;
    iterations += block.expected.iterations;
  }
  std::printf("%zu blocks, %u converged early, %u iterations, %lu cycles, engine blocks %u/%u, %u packed busy cycles\n",
              blocks_.size(), converged, iterations, static_cast<unsigned long>(cycle_), engine_blocks_[0],
              engine_blocks_[1], packed_cycles_);
  std::printf("%u read-outs passed over a draining segment, %u load cycles with four committed blocks waiting\n",
              pass_over_cycles_, full_load_cycles_);
  if (options_.measure) {
    const double span = static_cast<double>(last_eop_ - first_sop_);
    const double per_block = (busy_cycles_[0] + busy_cycles_[1]) / static_cast<double>(received_);
    std::printf("measure: busy %.1f cycles per block; decode %.1f cycles per iteration for %.1f circulant reads; "
                "engine busy %.1f%% / %.1f%%; %.1f cycles per block per engine over the run\n",
                per_block, static_cast<double>(decode_cycles_) / iterations,
                static_cast<double>(decode_reads_) / iterations, 100.0 * busy_cycles_[0] / span,
                100.0 * busy_cycles_[1] / span, 2.0 * span / received_);
  }
  std::printf("%s\n", errors_ ? "FAIL" : "PASS");
  return errors_ ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&](const char* name) { return arg.substr(std::string(name).size()); };
    if (arg.rfind("--cases=", 0) == 0) options.cases = value("--cases=");
    else if (arg.rfind("--seed=", 0) == 0) options.seed = std::stoul(value("--seed="));
    else if (arg.rfind("--gap=", 0) == 0) options.gap = std::stod(value("--gap="));
    else if (arg.rfind("--stall=", 0) == 0) options.stall = std::stod(value("--stall="));
    else if (arg.rfind("--timeout=", 0) == 0) options.timeout = std::stoull(value("--timeout="));
    else if (arg.rfind("--progress-limit=", 0) == 0) options.progress_limit = std::stoull(value("--progress-limit="));
    else if (arg == "--measure") options.measure = true;
    else if (arg == "--expect-pass-over") options.expect_pass_over = true;
    else if (arg == "--expect-full-load") options.expect_full_load = true;
    else if (arg.rfind("--reset-at=", 0) == 0) options.reset_at = std::stoull(value("--reset-at="));
  }
  std::vector<Block> blocks = read_cases(options.cases);
  if (blocks.empty()) {
    std::printf("ERROR no cases in %s\nFAIL\n", options.cases.c_str());
    return 1;
  }
  for (Block& block : blocks) {
    sfec::DecodeParams params;
    params.bg = block.bg;
    params.z = block.z;
    params.z_set = block.z_set;
    params.rows = block.rows;
    params.max_iter = block.max_iter;
    params.early_term = block.early_term;
    params.crc_sel = static_cast<sfec::CrcSel>(block.crc_sel);
    params.k_prime = block.k_prime;
    block.expected = sfec::decode_codeword(block.codeword.data(), params);
  }
  Harness harness(options, blocks, argc, argv);
  return harness.run();
}
