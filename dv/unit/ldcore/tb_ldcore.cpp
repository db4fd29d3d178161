#include <algorithm>
#include <cstdarg>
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

// Categories of the bypass counts
enum Category : unsigned { kZ2, kZ384, kPackedTwo, kPackedFour, kCategories };
const char* const kCategoryNames[kCategories] = {"z2", "z384", "two", "four"};
const char* const kCategoryLabels[kCategories] = {"Z=2", "Z=384", "packed two", "packed four"};

struct Options {
  std::string cases;
  unsigned seed = 1;
  unsigned repeat = 1;
  double gap = 0.0;
  double stall = 0.0;
  bool measure = false;
  bool expect_pass_over = false;   // a read-out must pass over a segment whose lanes still drain
  bool expect_full_load = false;   // a bank must load while four committed blocks wait
  bool expect_bypass[kCategories] = {};  // every bypass distance 1 to 4 seen in the category
  bool expect_skip_wait = false;   // a read waits for a write that skipped a running segment
  bool expect_wrap = false;        // a read of row 0 bypasses the last row of the iteration before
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

// ENGINE PORT MONITOR
// Field indices of engine_port, as sfec_ldcore_tb assigns them
enum PortField : unsigned {
  kRead,
  kReadColumn,
  kReadShift,
  kReadRow,
  kReadSlot,
  kWrite,
  kWriteColumn,
  kWriteSlot,
  kWriteSegments,
  kSetup,
  kZ,
  kLoad,
  kLoadColumn,
  kLoadGroup,
  kPortFields = 16
};

struct PortSample {
  bool rd_valid = false;
  bool rd_readout = false;
  bool rd_first = false;
  bool rd_fresh = false;
  bool rd_bypass = false;
  unsigned rd_source = 0;
  unsigned rd_column = 0;
  unsigned rd_shift = 0;
  unsigned rd_row = 0;
  unsigned rd_slot = 0;
  bool wr_valid = false;
  unsigned wr_column = 0;
  unsigned wr_slot = 0;
  unsigned wr_segments = 0;
  unsigned decode_bank = 0;
  unsigned pack = 0;
  unsigned z = 0;
  bool load_valid = false;
  unsigned load_bank = 0;
  unsigned load_column = 0;
  unsigned load_group = 0;
};

constexpr unsigned kMaxSegments = 4;
constexpr unsigned kSlots = 3;
constexpr unsigned kBypassDepth = 4;  // a read w + 1 to w + 4 after its write may bypass
constexpr unsigned kBankDelay = 5;    // a read from w + 5 on sees the bank
constexpr unsigned kColumns = 128;
constexpr unsigned kHistory = 8;

struct WriteSeen {
  bool valid = false;
  uint64_t cycle = 0;
  unsigned column = 0;
  unsigned row = 0;
  unsigned iteration = 0;
  unsigned segments = 0;
};

// Blocks of the group in decode, by segment, and where its layers stand
struct Group {
  bool active = false;
  int block[kMaxSegments] = {-1, -1, -1, -1};
  unsigned bg = 0;
  unsigned z = 0;
  unsigned z_set = 0;
  unsigned rows = 0;
  unsigned category_mask = 0;
  unsigned iteration = 0;
  bool slot_known[kSlots] = {};
  unsigned slot_row[kSlots] = {};
  unsigned slot_iteration[kSlots] = {};
};

struct StreamBeat {
  unsigned block;
  unsigned column;
  unsigned group;
};

// Follows both engine ports: which blocks each bank holds, the layers in flight and every
// write, and checks every decode read against the read-after-write rule.
class PortMonitor {
 public:
  PortMonitor(const std::vector<Block>& blocks, unsigned lanes) : blocks_(blocks), lanes_(lanes) { reset(); }

  void reset();
  void stream_beat(unsigned block, unsigned column, unsigned group) { stream_.push_back({block, column, group}); }
  void sample(unsigned engine, const PortSample& port, uint64_t cycle);
  void report() const;
  unsigned check(const Options& options) const;
  unsigned errors() const { return errors_; }

 private:
  struct Engine {
    int bank_block[2][kMaxSegments];
    Group group;
    WriteSeen recent[kHistory];
    WriteSeen last_write[kColumns];
    bool pending[kColumns];
  };

  unsigned capacity(unsigned z) const;
  unsigned running(const Group& group, unsigned iteration) const;
  unsigned taking(const Group& group, unsigned row, unsigned iteration) const;
  unsigned table_shift(const Group& group, unsigned row, unsigned column) const;
  void load(unsigned engine, const PortSample& port, uint64_t cycle);
  void start_group(unsigned engine, const PortSample& port, uint64_t cycle);
  void write(unsigned engine, const PortSample& port, uint64_t cycle);
  void read(unsigned engine, const PortSample& port, uint64_t cycle);
  void error(uint64_t cycle, unsigned engine, const char* format, ...);

  const std::vector<Block>& blocks_;
  unsigned lanes_;
  std::deque<StreamBeat> stream_;
  Engine engine_[2];
  unsigned errors_ = 0;
  unsigned decode_reads_ = 0;
  unsigned bypassed_ = 0;
  unsigned bypass_count_[kCategories][kBypassDepth] = {};
  unsigned skip_waits_ = 0;
  unsigned wraps_ = 0;
};

void PortMonitor::reset() {
  stream_.clear();
  for (Engine& engine : engine_) {
    for (auto& bank : engine.bank_block)
      for (int& block : bank) block = -1;
    engine.group = Group();
    for (WriteSeen& seen : engine.recent) seen = WriteSeen();
    for (WriteSeen& seen : engine.last_write) seen = WriteSeen();
    for (bool& pending : engine.pending) pending = false;
  }
}

void PortMonitor::error(uint64_t cycle, unsigned engine, const char* format, ...) {
  if (++errors_ > 20) return;
  std::printf("ERROR cycle %lu engine %u: ", static_cast<unsigned long>(cycle), engine);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

// Blocks in a bank: four at Z up to a quarter of the lanes, two up to half
unsigned PortMonitor::capacity(unsigned z) const {
  if (lanes_ % 128 == 0 && z <= lanes_ / 4) return 4;
  if (lanes_ % 64 == 0 && z <= lanes_ / 2) return 2;
  return 1;
}

// A segment runs until its block commits, after the model's iteration count
unsigned PortMonitor::running(const Group& group, unsigned iteration) const {
  unsigned mask = 0;
  for (unsigned k = 0; k < kMaxSegments; ++k) {
    if (group.block[k] >= 0 && iteration <= blocks_[group.block[k]].expected.iterations) mask |= 1u << k;
  }
  return mask;
}

unsigned PortMonitor::taking(const Group& group, unsigned row, unsigned iteration) const {
  unsigned mask = running(group, iteration);
  for (unsigned k = 0; k < kMaxSegments; ++k) {
    if (group.block[k] >= 0 && row >= blocks_[group.block[k]].rows) mask &= ~(1u << k);
  }
  return mask;
}

unsigned PortMonitor::table_shift(const Group& group, unsigned row, unsigned column) const {
  const sfec::BaseGraph& graph = sfec::base_graph(group.bg, group.z_set);
  if (row < graph.row.size()) {
    for (const sfec::Circulant& circulant : graph.row[row]) {
      if (circulant.column == column) return circulant.shift % group.z;
    }
  }
  return ~0u;
}

// Load beats follow the stream beats in order, segment k at group k * groups / capacity
void PortMonitor::load(unsigned engine, const PortSample& port, uint64_t cycle) {
  if (stream_.empty()) {
    error(cycle, engine, "load beat without an accepted stream beat");
    return;
  }
  const StreamBeat beat = stream_.front();
  stream_.pop_front();
  const Block& block = blocks_[beat.block];
  const unsigned per_segment = lanes_ / 32 / capacity(block.z);
  if (per_segment == 0) {
    error(cycle, engine, "lane count %u leaves no 32-lane group for a segment", lanes_);
    return;
  }
  const unsigned segment = port.load_group / per_segment;
  if (port.load_column != beat.column || port.load_group % per_segment != beat.group || segment >= kMaxSegments) {
    error(cycle, engine, "load of block %u column %u group %u arrives as column %u group %u", beat.block, beat.column,
          beat.group, port.load_column, port.load_group);
    return;
  }
  int& holder = engine_[engine].bank_block[port.load_bank & 1][segment];
  if (holder >= 0 && holder != static_cast<int>(beat.block)) {
    error(cycle, engine, "block %u loaded into bank %u segment %u, which holds block %d", beat.block, port.load_bank,
          segment, holder);
  }
  holder = static_cast<int>(beat.block);
}

void PortMonitor::start_group(unsigned engine, const PortSample& port, uint64_t cycle) {
  Engine& state = engine_[engine];
  Group group;
  group.active = true;
  group.iteration = 1;
  int first = -1;
  for (unsigned k = 0; k < kMaxSegments; ++k) {
    group.block[k] = state.bank_block[port.decode_bank][k];
    state.bank_block[port.decode_bank][k] = -1;
    if (group.block[k] < 0) continue;
    const Block& block = blocks_[group.block[k]];
    if (first < 0) {
      first = group.block[k];
      group.bg = block.bg;
      group.z = block.z;
      group.z_set = block.z_set;
    } else if (block.bg != group.bg || block.z != group.z || block.max_iter != blocks_[first].max_iter) {
      error(cycle, engine, "blocks %d and %d share a bank with different graph, Z or limit", first, group.block[k]);
    }
    group.rows = std::max(group.rows, block.rows);
  }
  if (first < 0) {
    error(cycle, engine, "decode of bank %u, into which no block was loaded", port.decode_bank);
    state.group = Group();
    return;
  }
  const unsigned packing = capacity(group.z);
  const unsigned pack_code = packing == 4 ? 2 : packing == 2 ? 1 : 0;
  if (port.z != group.z || port.pack != pack_code) {
    error(cycle, engine, "decode set-up Z %u pack %u for blocks of Z %u (pack %u)", port.z, port.pack, group.z,
          pack_code);
  }
  if (group.z == 2) group.category_mask |= 1u << kZ2;
  if (group.z == 384) group.category_mask |= 1u << kZ384;
  if (packing == 2) group.category_mask |= 1u << kPackedTwo;
  if (packing == 4) group.category_mask |= 1u << kPackedFour;
  state.group = group;
  for (WriteSeen& seen : state.recent) seen = WriteSeen();
  for (WriteSeen& seen : state.last_write) seen = WriteSeen();
  for (bool& pending : state.pending) pending = false;
}

// Every row updates exactly the running segments that have it
void PortMonitor::write(unsigned engine, const PortSample& port, uint64_t cycle) {
  Engine& state = engine_[engine];
  const Group& group = state.group;
  if (!group.active) {
    error(cycle, engine, "write of column %u outside a decode", port.wr_column);
    return;
  }
  if (port.wr_slot >= kSlots || !group.slot_known[port.wr_slot]) {
    error(cycle, engine, "write of column %u in slot %u, where no layer was read", port.wr_column, port.wr_slot);
    return;
  }
  WriteSeen seen;
  seen.valid = true;
  seen.cycle = cycle;
  seen.column = port.wr_column % kColumns;
  seen.row = group.slot_row[port.wr_slot];
  seen.iteration = group.slot_iteration[port.wr_slot];
  seen.segments = port.wr_segments;
  const unsigned want = taking(group, seen.row, seen.iteration);
  if (port.wr_segments != want) {
    error(cycle, engine, "write of row %u column %u iteration %u updates segments %x, want %x", seen.row,
          seen.column, seen.iteration, port.wr_segments, want);
  }
  if (!state.pending[seen.column]) {
    error(cycle, engine, "write of row %u column %u without a read of it", seen.row, seen.column);
  }
  state.pending[seen.column] = false;
  state.recent[cycle % kHistory] = seen;
  state.last_write[seen.column] = seen;
}

void PortMonitor::read(unsigned engine, const PortSample& port, uint64_t cycle) {
  Engine& state = engine_[engine];
  if (port.rd_fresh && port.rd_first && port.rd_row == 0) {
    start_group(engine, port, cycle);
  } else if (port.rd_first && port.rd_row == 0 && state.group.active) {
    ++state.group.iteration;
  }
  Group& group = state.group;
  if (!group.active) {
    error(cycle, engine, "read of row %u column %u outside a decode", port.rd_row, port.rd_column);
    return;
  }
  ++decode_reads_;
  const unsigned column = port.rd_column % kColumns;
  if (port.rd_first && port.rd_slot < kSlots) {
    group.slot_known[port.rd_slot] = true;
    group.slot_row[port.rd_slot] = port.rd_row;
    group.slot_iteration[port.rd_slot] = group.iteration;
  }
  if (port.rd_row >= group.rows) {
    error(cycle, engine, "read of row %u in a group of %u rows", port.rd_row, group.rows);
  }
  if (state.pending[column]) {
    error(cycle, engine, "read of row %u column %u while its last read waits for the write", port.rd_row, column);
  }
  state.pending[column] = true;

  const unsigned run = running(group, group.iteration);
  const unsigned s_read = table_shift(group, port.rd_row, column);
  const WriteSeen& last = state.last_write[column];
  if (port.rd_bypass) {
    ++bypassed_;
    const unsigned distance = port.rd_source + 1;
    const WriteSeen& named = state.recent[(cycle - distance) % kHistory];
    if (!named.valid || named.cycle != cycle - distance || named.column != column) {
      error(cycle, engine, "bypassed read of row %u column %u names a write %u cycles back, which is %s", port.rd_row,
            column, distance, named.valid && named.cycle == cycle - distance ? "of another column" : "missing");
      return;
    }
    if (last.cycle != named.cycle) {
      error(cycle, engine, "bypassed read of column %u names a write older than the last one", column);
    }
    if ((named.segments & run) != run) {
      error(cycle, engine, "bypassed read of row %u column %u: write of row %u updated segments %x, running %x",
            port.rd_row, column, named.row, named.segments, run);
    }
    const unsigned s_write = table_shift(group, named.row, column);
    const unsigned want = (s_read + group.z - s_write) % group.z;
    if (s_read == ~0u || s_write == ~0u || port.rd_shift != want) {
      error(cycle, engine, "bypassed read of row %u column %u after row %u: shift %u, want %u", port.rd_row, column,
            named.row, port.rd_shift, want);
    }
    for (unsigned c = 0; c < kCategories; ++c) {
      if ((group.category_mask >> c) & 1) ++bypass_count_[c][distance - 1];
    }
    if (port.rd_row == 0 && named.row == group.rows - 1 && named.iteration + 1 == group.iteration) ++wraps_;
    return;
  }

  if (s_read == ~0u || port.rd_shift != s_read) {
    error(cycle, engine, "read of row %u column %u: shift %u, want %u", port.rd_row, column, port.rd_shift, s_read);
  }
  if (!last.valid) return;
  const uint64_t distance = cycle - last.cycle;
  if (distance < kBankDelay) {
    error(cycle, engine, "read of row %u column %u %lu cycles after its write, not bypassed", port.rd_row, column,
          static_cast<unsigned long>(distance));
  } else if (distance == kBankDelay && (last.segments & run) != run) {
    ++skip_waits_;
  }
}

void PortMonitor::sample(unsigned engine, const PortSample& port, uint64_t cycle) {
  if (port.load_valid) load(engine, port, cycle);
  if (port.wr_valid) write(engine, port, cycle);
  if (port.rd_valid && port.rd_readout && port.rd_bypass) {
    error(cycle, engine, "hard-decision read of column %u marked as bypassed", port.rd_column);
  }
  if (port.rd_valid && !port.rd_readout) read(engine, port, cycle);
}

void PortMonitor::report() const {
  std::printf("bypassed reads at distance 1/2/3/4:");
  for (unsigned c = 0; c < kCategories; ++c) {
    std::printf(" %s %u/%u/%u/%u%s", kCategoryLabels[c], bypass_count_[c][0], bypass_count_[c][1],
                bypass_count_[c][2], bypass_count_[c][3], c + 1 < kCategories ? "," : "");
  }
  std::printf("\n%u of %u decode reads bypassed, %u waited for a write that skipped a running segment, "
              "%u bypassed the last row of the iteration before\n",
              bypassed_, decode_reads_, skip_waits_, wraps_);
}

// Required counts
unsigned PortMonitor::check(const Options& options) const {
  unsigned failed = 0;
  for (unsigned c = 0; c < kCategories; ++c) {
    if (!options.expect_bypass[c]) continue;
    for (unsigned d = 0; d < kBypassDepth; ++d) {
      if (bypass_count_[c][d] == 0) {
        std::printf("ERROR no bypassed read at distance %u with %s\n", d + 1, kCategoryLabels[c]);
        ++failed;
      }
    }
  }
  if (options.expect_skip_wait && skip_waits_ == 0) {
    std::printf("ERROR no read waited for a write that skipped a running segment\n");
    ++failed;
  }
  if (options.expect_wrap && wraps_ == 0) {
    std::printf("ERROR no read of row 0 bypassed the last row of the iteration before\n");
    ++failed;
  }
  return failed;
}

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
    dut_->eval();
    monitor_.reset(new PortMonitor(blocks, dut_->lane_count));
  }

  int run();

 private:
  void tick();
  void drive_stream(bool hold);
  void watch_output(unsigned engine);
  void check_block(unsigned engine);
  void reset_in_traffic();
  unsigned port_field(unsigned engine, PortField field) const;
  PortSample engine_port(unsigned engine) const;

  const Options& options_;
  std::vector<Block>& blocks_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsfec_ldcore_tb> dut_;
  std::unique_ptr<PortMonitor> monitor_;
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

unsigned Harness::port_field(unsigned engine, PortField field) const {
  const unsigned bit = (engine * kPortFields + field) * 16;
  return (dut_->engine_port[bit / 32] >> (bit % 32)) & 0xffff;
}

PortSample Harness::engine_port(unsigned engine) const {
  PortSample port;
  const unsigned read = port_field(engine, kRead);
  port.rd_valid = read & 1;
  port.rd_readout = (read >> 1) & 1;
  port.rd_first = (read >> 2) & 1;
  port.rd_fresh = (read >> 4) & 1;
  port.rd_bypass = (read >> 5) & 1;
  port.rd_source = (read >> 6) & 3;
  port.rd_column = port_field(engine, kReadColumn);
  port.rd_shift = port_field(engine, kReadShift);
  port.rd_row = port_field(engine, kReadRow);
  port.rd_slot = port_field(engine, kReadSlot);
  port.wr_valid = port_field(engine, kWrite) & 1;
  port.wr_column = port_field(engine, kWriteColumn);
  port.wr_slot = port_field(engine, kWriteSlot);
  port.wr_segments = port_field(engine, kWriteSegments);
  const unsigned setup = port_field(engine, kSetup);
  port.decode_bank = setup & 1;
  port.pack = (setup >> 1) & 3;
  port.z = port_field(engine, kZ);
  const unsigned load = port_field(engine, kLoad);
  port.load_valid = load & 1;
  port.load_bank = (load >> 1) & 1;
  port.load_column = port_field(engine, kLoadColumn);
  port.load_group = port_field(engine, kLoadGroup);
  return port;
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

// Reset in mid-traffic: no hard decision may be offered after the first reset cycle, and every
// block is sent again from the first cycle after reset and must come back exactly once.
void Harness::reset_in_traffic() {
  dut_->rst_n = 0;
  dut_->llr_valid = 1;
  dut_->hd_ready = 3;
  for (int i = 0; i < 3; ++i) {
    dut_->clk = 0;
    dut_->eval();
    if (i > 0 && dut_->hd_valid) {
      std::printf("ERROR hard decision offered after the first reset cycle\n");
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
  monitor_->reset();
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
    if (accepted) {
      const Beat& beat = beats_[next_beat_];
      monitor_->stream_beat(beat.block, beat.column, beat.group);
    }
    for (unsigned engine = 0; engine < 2; ++engine) {
      monitor_->sample(engine, engine_port(engine), cycle_);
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
  errors_ += monitor_->errors() + monitor_->check(options_);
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
  monitor_->report();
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
    else if (arg == "--expect-skip-wait") options.expect_skip_wait = true;
    else if (arg == "--expect-wrap") options.expect_wrap = true;
    else if (arg.rfind("--expect-bypass=", 0) == 0) {
      std::istringstream list(value("--expect-bypass="));
      std::string name;
      while (std::getline(list, name, ',')) {
        const auto found = std::find(std::begin(kCategoryNames), std::end(kCategoryNames), name);
        if (found == std::end(kCategoryNames)) {
          std::printf("ERROR unknown bypass category %s\nFAIL\n", name.c_str());
          return 1;
        }
        options.expect_bypass[found - std::begin(kCategoryNames)] = true;
      }
    } else if (arg.rfind("--", 0) == 0) {
      std::printf("ERROR unknown option %s\nFAIL\n", arg.c_str());
      return 1;
    }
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
