#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_tbcrc.h"
#include "../../coverage/sfec_coverage.h"
#include "verilated.h"

namespace {

enum Inject { kInjectNone, kInjectLlr, kInjectHarqRead, kInjectHarqDep, kInjectPayload };
enum Event { kLlrReadError = 0, kHarqReadError = 1, kHarqWriteError = 2, kHarqDepFail = 3,
             kHarqDone = 4 };
enum Status { kOk = 0, kCrcFail = 1, kInvalidParam = 2, kAxiError = 3, kFetchError = 4,
              kHarqDep = 5 };

constexpr int kCommandFields = 20;

struct Command {
  uint64_t field[kCommandFields];
  uint64_t llr_addr;
  uint64_t harq_addr;
  uint64_t region_end;
};

struct Block {
  int index;
  int iterations;
  std::vector<uint64_t> words;
};

struct Job {
  bool fetch_error = false;
  uint32_t ring_index = 0;
  int inject = kInjectNone;
  uint32_t desc[16] = {};
  uint32_t cookie = 0, status = 0, tb_ok = 0, num_cb = 0, iter_max = 0, iter_sum = 0, span = 0;
  uint32_t bitmap[5] = {};
  std::vector<Command> commands;
  std::vector<Block> blocks;
  uint64_t out_addr = 0;
  std::vector<uint8_t> payload;
  int tag = -1;
  size_t commands_seen = 0;
  int bursts_written = 0;
  bool completed = false;
};

struct Beat {
  int job;
  int block;
};

struct Engine {
  bool busy = false;
  int job = 0;
  int block = 0;
  size_t beat = 0;
  bool valid = false;
};

struct Burst {
  uint64_t addr;
  int len;
  int tag;
  int beats = 0;
};

struct Pending {
  uint64_t due;
  int tag;
  int code;
  bool error;
};

struct Settings {
  double desc_rate = 0.5;
  double cb_rate = 0.7;
  double hd_rate = 0.8;
  double aw_rate = 0.6;
  double w_rate = 0.7;
  double cpl_rate = 0.6;
  uint64_t timeout = 3000000;
  uint64_t reset_at = 0;  // reset in mid-traffic at this cycle, then run every job again
};

class Bench {
 public:
  Bench(const std::string &path, uint32_t seed, const Settings &settings)
      : settings_(settings), random_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_tbcrc>(context_.get());
    Load(path);
  }

  int Run() {
    top_->rst_n = 0;
    for (int cycle = 0; cycle < 8; cycle++) Step(false);
    top_->rst_n = 1;
    while (completed_ < jobs_.size() && failures_ < 20) {
      if (cycle_ > settings_.timeout) {
        Fail("timeout with %zu of %zu jobs completed", completed_, jobs_.size());
        break;
      }
      if (settings_.reset_at != 0 && cycle_ == settings_.reset_at) Reset();
      Step(true);
      if (context_->gotFinish()) {
        Fail("simulation stopped by an assertion");
        break;
      }
    }
    top_->final();
    sfec_write_coverage(context_.get());
    if (failures_ == 0) {
      std::printf("PASS: %zu jobs, %zu blocks, %zu payload bytes, %lu cycles\n", jobs_.size(),
                  blocks_done_, bytes_checked_, static_cast<unsigned long>(cycle_));
      return 0;
    }
    std::printf("FAIL: %d failures\n", failures_);
    return 1;
  }

 private:
  template <typename... Args>
  void Fail(const char *format, Args... args) {
    std::printf("[cycle %lu] ", static_cast<unsigned long>(cycle_));
    std::printf(format, args...);
    std::printf("\n");
    failures_++;
  }

  bool Chance(double rate) { return std::uniform_real_distribution<double>(0, 1)(random_) < rate; }
  uint64_t Uniform(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(random_);
  }

  void Load(const std::string &path) {
    std::ifstream in(path);
    if (!in) {
      std::printf("cannot open %s\n", path.c_str());
      std::exit(2);
    }
    std::string word;
    size_t count = 0;
    in >> word >> count;
    jobs_.resize(count);
    for (auto &job : jobs_) {
      int flag = 0;
      in >> word >> flag >> job.ring_index >> job.inject;
      job.fetch_error = flag != 0;
      in >> word;
      for (auto &value : job.desc) in >> std::hex >> value >> std::dec;
      in >> word >> job.cookie >> job.status >> job.tb_ok >> job.num_cb >> job.iter_max >>
          job.iter_sum >> job.span;
      for (auto &value : job.bitmap) in >> std::hex >> value >> std::dec;
      size_t commands = 0;
      in >> word >> commands;
      job.commands.resize(commands);
      for (auto &command : job.commands) {
        in >> word;
        for (auto &value : command.field) in >> value;
        in >> std::hex >> command.llr_addr >> command.harq_addr >> command.region_end >> std::dec;
      }
      size_t blocks = 0;
      in >> word >> blocks;
      job.blocks.resize(blocks);
      for (auto &block : job.blocks) {
        size_t words = 0;
        in >> word >> block.index >> block.iterations >> words;
        block.words.resize(words);
        for (auto &value : block.words) in >> std::hex >> value >> std::dec;
      }
      size_t bytes = 0;
      std::string hex;
      in >> word >> std::hex >> job.out_addr >> std::dec >> bytes >> hex;
      for (size_t index = 0; index < bytes; index++) {
        job.payload.push_back(static_cast<uint8_t>(std::stoul(hex.substr(2 * index, 2), nullptr, 16)));
      }
      if (!in) {
        std::printf("malformed case file %s\n", path.c_str());
        std::exit(2);
      }
    }
    for (size_t index = 0; index < jobs_.size(); index++) {
      if (!jobs_[index].commands.empty()) command_order_.push_back(index);
    }
  }

  // Abandons everything in flight, holds reset for a few cycles and offers the first
  // descriptor again in the first cycle after reset
  void Reset() {
    top_->rst_n = 0;
    int cycles = static_cast<int>(Uniform(1, 6));
    for (int cycle = 0; cycle < cycles; cycle++) Step(false);
    top_->rst_n = 1;
    for (auto &job : jobs_) {
      job.tag = -1;
      job.commands_seen = 0;
      job.bursts_written = 0;
      job.completed = false;
    }
    next_desc_ = 0;
    desc_held_ = true;
    next_command_job_ = 0;
    next_completion_ = 0;
    completed_ = 0;
    for (auto &tag : tag_job_) tag = -1;
    pool_.clear();
    for (auto &engine : engines_) engine = Engine();
    bursts_.clear();
    responses_.clear();
    llr_events_.clear();
    harq_events_.clear();
    memory_.clear();
    std::printf("reset at cycle %lu\n", static_cast<unsigned long>(cycle_));
  }

  // INPUTS
  void Drive() {
    // Descriptors
    top_->desc_valid = 0;
    if (next_desc_ < jobs_.size() && (desc_held_ || Chance(settings_.desc_rate))) {
      const Job &job = jobs_[next_desc_];
      top_->desc_valid = 1;
      for (int word = 0; word < 16; word++) top_->desc_data[word] = job.desc[word];
      top_->desc_index = job.ring_index;
      top_->desc_fetch_error = job.fetch_error;
      desc_held_ = true;
    }

    top_->cb_ready = Chance(settings_.cb_rate);
    top_->cpl_ready = Chance(settings_.cpl_rate);
    top_->aw_ready = Chance(settings_.aw_rate);
    top_->w_ready = Chance(settings_.w_rate);

    // Engines
    top_->hd_valid = 0;
    top_->hd_sop = 0;
    top_->hd_eop = 0;
    for (int engine = 0; engine < 2; engine++) {
      Engine &state = engines_[engine];
      if (!state.busy && !pool_.empty() && Chance(0.5)) {
        size_t pick = Uniform(0, pool_.size() - 1);
        state.busy = true;
        state.job = pool_[pick].job;
        state.block = pool_[pick].block;
        state.beat = 0;
        state.valid = false;
        pool_.erase(pool_.begin() + static_cast<long>(pick));
      }
      if (!state.busy) continue;
      if (!state.valid) state.valid = Chance(settings_.hd_rate);
      if (!state.valid) continue;
      const Job &job = jobs_[state.job];
      const Block &block = job.blocks[state.block];
      uint64_t data = block.words[state.beat];
      bool last = state.beat + 1 == block.words.size();
      top_->hd_valid |= 1u << engine;
      top_->hd_sop |= (state.beat == 0) << engine;
      top_->hd_eop |= last << engine;
      top_->hd_data[2 * engine] = static_cast<uint32_t>(data);
      top_->hd_data[2 * engine + 1] = static_cast<uint32_t>(data >> 32);
      top_->hd_job = (top_->hd_job & ~(0xFu << (4 * engine))) | (job.tag << (4 * engine));
      top_->hd_index = (top_->hd_index & ~(0xFFu << (8 * engine))) | (block.index << (8 * engine));
      top_->hd_iterations = (top_->hd_iterations & ~(0x1Fu << (5 * engine))) |
                            (last ? block.iterations << (5 * engine) : 0);
    }

    // Write responses, one a cycle
    top_->b_valid = 0;
    if (!responses_.empty() && responses_.front().due <= cycle_) {
      top_->b_valid = 1;
      top_->b_tag = responses_.front().tag;
      top_->b_error = responses_.front().error;
      responses_.pop_front();
    }

    // Events
    top_->evt_llr_valid = 0;
    top_->evt_harq_valid = 0;
    FireEvent(llr_events_, &top_->evt_llr_valid, &top_->evt_llr_job, &top_->evt_llr_code);
    FireEvent(harq_events_, &top_->evt_harq_valid, &top_->evt_harq_job, &top_->evt_harq_code);
  }

  void FireEvent(std::vector<Pending> &queue, uint8_t *valid, uint8_t *job, uint8_t *code) {
    for (size_t index = 0; index < queue.size(); index++) {
      if (queue[index].due <= cycle_) {
        *valid = 1;
        *job = static_cast<uint8_t>(queue[index].tag);
        *code = static_cast<uint8_t>(queue[index].code);
        queue.erase(queue.begin() + static_cast<long>(index));
        return;
      }
    }
  }

  // MONITORS
  void Sample() {
    if (top_->desc_valid && top_->desc_ready) {
      next_desc_++;
      desc_held_ = false;
    }
    if (top_->cb_valid && top_->cb_ready) CheckCommand();
    for (int engine = 0; engine < 2; engine++) {
      Engine &state = engines_[engine];
      if (!((top_->hd_valid >> engine) & 1) || !((top_->hd_ready >> engine) & 1)) continue;
      state.valid = false;
      state.beat++;
      if (state.beat == jobs_[state.job].blocks[state.block].words.size()) {
        state.busy = false;
        blocks_done_++;
      }
    }
    if (top_->aw_valid && top_->aw_ready) {
      Burst burst{top_->aw_addr, top_->aw_len, top_->aw_tag & 0xF};
      if (tag_job_[burst.tag] < 0) Fail("payload burst for unknown tag %d", burst.tag);
      bursts_.push_back(burst);
    }
    if (top_->w_valid && top_->w_ready) CheckWrite();
    if (top_->cpl_valid && top_->cpl_ready) CheckCompletion();
  }

  void CheckCommand() {
    if (next_command_job_ >= command_order_.size()) {
      Fail("unexpected command");
      return;
    }
    size_t index = command_order_[next_command_job_];
    Job &job = jobs_[index];
    const Command &want = job.commands[job.commands_seen];
    uint64_t got[kCommandFields] = {
        top_->cmd_index,       top_->cmd_first,        top_->cmd_last,
        top_->cmd_base_graph,  top_->cmd_z,            top_->cmd_z_set,
        top_->cmd_k_prime,     top_->cmd_k,            top_->cmd_ncb,
        top_->cmd_k0,          top_->cmd_e,            top_->cmd_qm,
        top_->cmd_rows,        top_->cmd_max_iter,     top_->cmd_early_term,
        top_->cmd_crc_sel,     top_->cmd_harq_combine, top_->cmd_harq_writeback,
        top_->cmd_stored_span, top_->cmd_new_span};
    static const char *names[kCommandFields] = {
        "index", "first", "last", "base_graph", "z", "z_set", "k_prime", "k", "ncb", "k0", "e",
        "qm", "rows", "max_iter", "early_term", "crc_sel", "harq_combine", "harq_writeback",
        "stored_span", "new_span"};
    for (int field = 0; field < kCommandFields; field++) {
      if (got[field] != want.field[field]) {
        Fail("job %zu block %zu: %s is %lu, expected %lu", index, job.commands_seen, names[field],
             static_cast<unsigned long>(got[field]), static_cast<unsigned long>(want.field[field]));
      }
    }
    if (top_->cmd_llr_addr != want.llr_addr || top_->cmd_harq_addr != want.harq_addr ||
        top_->cmd_harq_region_end != want.region_end) {
      Fail("job %zu block %zu: addresses %lx %lx %lx, expected %lx %lx %lx", index,
           job.commands_seen, static_cast<unsigned long>(top_->cmd_llr_addr),
           static_cast<unsigned long>(top_->cmd_harq_addr),
           static_cast<unsigned long>(top_->cmd_harq_region_end),
           static_cast<unsigned long>(want.llr_addr), static_cast<unsigned long>(want.harq_addr),
           static_cast<unsigned long>(want.region_end));
    }
    if (top_->cmd_skip != top_->cmd_abort || (job.inject == kInjectNone && top_->cmd_skip)) {
      Fail("job %zu block %zu: skip %d abort %d", index, job.commands_seen, top_->cmd_skip,
           top_->cmd_abort);
    }
    if (job.commands_seen == 0) {
      job.tag = top_->cmd_job;
      if (tag_job_[job.tag] >= 0) Fail("tag %d reused while job %d is open", job.tag,
                                       tag_job_[job.tag]);
      tag_job_[job.tag] = static_cast<int>(index);
      ScheduleErrors(job);
    } else if (top_->cmd_job != job.tag) {
      Fail("job %zu changed tag", index);
    }
    job.commands_seen++;
    if (job.commands_seen == job.commands.size()) {
      for (size_t block = 0; block < job.blocks.size(); block++) {
        pool_.push_back({static_cast<int>(index), static_cast<int>(block)});
      }
      uint64_t due = std::max<uint64_t>(cycle_ + Uniform(0, 400), error_due_[job.tag] + 1);
      Pending done{due, job.tag, kHarqDone, false};
      if (Chance(0.1)) {
        llr_events_.push_back(done);
      } else {
        harq_events_.push_back(done);
      }
      next_command_job_++;
    }
  }

  void ScheduleErrors(const Job &job) {
    error_due_[job.tag] = 0;
    uint64_t due = cycle_ + Uniform(0, 60);
    switch (job.inject) {
      case kInjectLlr:
        llr_events_.push_back({due, job.tag, kLlrReadError, false});
        break;
      case kInjectHarqRead:
        harq_events_.push_back({due, job.tag, Chance(0.5) ? kHarqReadError : kHarqWriteError,
                                false});
        break;
      case kInjectHarqDep:
        harq_events_.push_back({due, job.tag, kHarqDepFail, false});
        break;
      default:
        return;
    }
    error_due_[job.tag] = due;
  }

  void CheckWrite() {
    if (bursts_.empty()) {
      Fail("write data without an address");
      return;
    }
    Burst &burst = bursts_.front();
    int index = tag_job_[burst.tag];
    uint64_t base = (burst.addr + burst.beats) << 6;
    bool last = burst.beats == burst.len;
    if (top_->w_last != last) Fail("w_last %d at beat %d of %d", top_->w_last, burst.beats,
                                   burst.len + 1);
    if (index >= 0) {
      Job &job = jobs_[index];
      for (int lane = 0; lane < 64; lane++) {
        if (!((top_->w_strb >> lane) & 1)) continue;
        uint64_t addr = base + lane;
        uint8_t value = static_cast<uint8_t>(top_->w_data[lane / 4] >> (8 * (lane % 4)));
        if (addr < job.out_addr || addr >= job.out_addr + job.payload.size()) {
          Fail("job %d writes byte %lx outside its payload", index, static_cast<unsigned long>(addr));
          continue;
        }
        if (memory_.count(addr)) Fail("job %d writes byte %lx twice", index,
                                      static_cast<unsigned long>(addr));
        memory_[addr] = value;
      }
    }
    burst.beats++;
    if (last) {
      bool error = false;
      if (index >= 0) {
        Job &job = jobs_[index];
        error = job.inject == kInjectPayload && job.bursts_written == 0;
        job.bursts_written++;
      }
      uint64_t due = cycle_ + Uniform(1, 80);
      if (!responses_.empty()) due = std::max(due, responses_.back().due);
      responses_.push_back({due, burst.tag, 0, error});
      bursts_.pop_front();
    }
  }

  void CheckCompletion() {
    if (next_completion_ >= jobs_.size()) {
      Fail("completion beyond the last job");
      return;
    }
    Job &job = jobs_[next_completion_];
    uint32_t word[16];
    for (int index = 0; index < 16; index++) word[index] = top_->cpl_record[index];
    uint32_t cookie = word[0] & 0xFFFF;
    uint32_t status = (word[0] >> 16) & 0xFF;
    uint32_t desc_index = word[1] & 0xFFFF;
    if (cookie != job.cookie || status != job.status || desc_index != job.ring_index ||
        (word[0] >> 24) || (word[1] >> 16)) {
      Fail("job %zu completion cookie %u status %u index %u, expected %u %u %u", next_completion_,
           cookie, status, desc_index, job.cookie, job.status, job.ring_index);
    }
    for (int index = 10; index < 16; index++) {
      if (word[index]) Fail("job %zu completion word %d is not zero", next_completion_, index);
    }
    if (job.status == kFetchError || job.status == kInvalidParam) {
      for (int index = 2; index < 10; index++) {
        if (word[index]) Fail("job %zu result word %d is not zero", next_completion_, index);
      }
    }
    if (job.status == kOk || job.status == kCrcFail) {
      uint32_t want2 = job.tb_ok | job.num_cb << 8 | job.iter_max << 16;
      bool bad = word[2] != want2 || word[3] != job.iter_sum || word[4] != job.span;
      for (int index = 0; index < 5; index++) bad |= word[5 + index] != job.bitmap[index];
      if (bad) {
        Fail("job %zu result %08x %08x %08x %08x.%08x.%08x.%08x.%08x, expected %08x %08x %08x "
             "%08x.%08x.%08x.%08x.%08x",
             next_completion_, word[2], word[3], word[4], word[9], word[8], word[7], word[6],
             word[5], want2, job.iter_sum, job.span, job.bitmap[4], job.bitmap[3], job.bitmap[2],
             job.bitmap[1], job.bitmap[0]);
      }
      for (size_t offset = 0; offset < job.payload.size(); offset++) {
        auto found = memory_.find(job.out_addr + offset);
        if (found == memory_.end()) {
          Fail("job %zu payload byte %zu not written", next_completion_, offset);
          break;
        }
        if (found->second != job.payload[offset]) {
          Fail("job %zu payload byte %zu at %lx is %02x, expected %02x", next_completion_, offset,
               static_cast<unsigned long>(job.out_addr + offset), found->second,
               job.payload[offset]);
          break;
        }
      }
      bytes_checked_ += job.payload.size();
    }
    if (job.tag >= 0) tag_job_[job.tag] = -1;
    job.completed = true;
    next_completion_++;
    completed_++;
  }

  void Step(bool active) {
    top_->clk = 0;
    top_->eval();
    if (active) {
      Drive();
    } else {
      top_->desc_valid = 0;
      top_->hd_valid = 0;
      top_->b_valid = 0;
      top_->evt_llr_valid = 0;
      top_->evt_harq_valid = 0;
      top_->cb_ready = Chance(0.5);
      top_->cpl_ready = Chance(0.5);
      top_->aw_ready = Chance(0.5);
      top_->w_ready = Chance(0.5);
    }
    top_->eval();
    if (active) Sample();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  Settings settings_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_tbcrc> top_;
  std::vector<Job> jobs_;
  std::vector<size_t> command_order_;
  size_t next_desc_ = 0;
  bool desc_held_ = false;
  size_t next_command_job_ = 0;
  size_t next_completion_ = 0;
  size_t completed_ = 0;
  size_t blocks_done_ = 0;
  size_t bytes_checked_ = 0;
  int tag_job_[16] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  uint64_t error_due_[16] = {};
  std::vector<Beat> pool_;
  Engine engines_[2];
  std::deque<Burst> bursts_;
  std::deque<Pending> responses_;
  std::vector<Pending> llr_events_;
  std::vector<Pending> harq_events_;
  std::map<uint64_t, uint8_t> memory_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string cases;
  uint32_t seed = 1;
  Settings settings;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+cases=", 0) == 0) cases = arg.substr(7);
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(6)));
    if (arg.rfind("+reset=", 0) == 0) settings.reset_at = std::stoull(arg.substr(7));
    if (arg == "+slow") {
      settings.aw_rate = 0.05;
      settings.w_rate = 0.04;
    }
    if (arg == "+fast") {
      settings.desc_rate = settings.cb_rate = settings.hd_rate = 1.0;
      settings.aw_rate = settings.w_rate = settings.cpl_rate = 1.0;
    }
  }
  if (cases.empty()) {
    std::printf("usage: %s +cases=<file> [+seed=<n>] [+fast | +slow] [+reset=<cycle>]\n", argv[0]);
    return 2;
  }
  Bench bench(cases, seed, settings);
  return bench.Run();
}
