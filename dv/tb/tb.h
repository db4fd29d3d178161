#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vsfec_top.h"
#include "verilated.h"

// SIMULATION CORE
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive() = 0;
  virtual void sample() = 0;
  virtual void reset() {}
};

class Sim {
 public:
  Sim(int argc, char** argv, uint64_t seed);
  ~Sim();

  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  void apply_reset(int cycles, const std::function<void()>& during = {});
  void add(Agent* agent) { agents_.push_back(agent); }

  [[noreturn]] void fail(const char* format, ...);
  void note(const char* format, ...);

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  uint64_t uniform(uint64_t lo, uint64_t hi) {
    return std::uniform_int_distribution<uint64_t>(lo, hi)(rng);
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vsfec_top> top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t watchdog = 2'000'000;
  bool in_reset = true;
  uint64_t reset_end = 0;
  uint64_t reset_start = 0;
  std::string test_name;

 private:
  std::vector<Agent*> agents_;
};

// DECODE SPANS
// The probe bound into sfec_ldctl of the RTL top reports one at each decode's first read-out.
// Other builds link the same harness without it, so the list stays empty there.
struct DecodeSpan {
  int engine;
  uint32_t cycles;  // first decode read to last write decision, both included
  uint32_t z;
  bool single;  // one unpacked block
};
extern std::vector<DecodeSpan> decode_spans;

// GROUP CLOSES
// The probe bound into the dispatch of the RTL top reports a group when it closes, an
// unpacked block included, as a group of one that closes full.
enum class GroupReason { full, incompatible, hold };
struct GroupClose {
  uint64_t cycle;  // harness cycle in which the dispatch closed the group
  int engine;
  int bank;
  int segments;  // blocks in the group
  int capacity;  // blocks a bank takes at this Z: 1, 2 or 4
  GroupReason reason;
  uint32_t z;
  uint32_t max_iter;
  uint32_t wait;  // cycles from the last beat of its last block to the close, 0 when full
};
extern std::vector<GroupClose> group_closes;

// SPARSE MEMORY
class Memory {
 public:
  uint8_t read(uint64_t address) const;
  void write(uint64_t address, uint8_t value);
  void read_block(uint64_t address, size_t count, uint8_t* out) const;
  void write_block(uint64_t address, size_t count, const uint8_t* data);
  std::vector<uint8_t> bytes(uint64_t address, size_t count) const;
  uint32_t read32(uint64_t address) const;
  void write32(uint64_t address, uint32_t value);
  bool load_image(const std::string& path);
  void copy_from(const Memory& other, uint64_t address, size_t count);

 private:
  using Page = std::array<uint8_t, 4096>;
  std::unordered_map<uint64_t, Page> pages_;
};

struct Range {
  uint64_t lo = 0;
  uint64_t hi = 0;  // one past the end
  bool overlaps(uint64_t a, uint64_t b) const { return a < hi && lo < b; }
  bool contains(uint64_t a, uint64_t b) const { return lo <= a && b <= hi; }
};

// AXI4-LITE MASTER
class AxiLite : public Agent {
 public:
  explicit AxiLite(Sim& sim) : sim_(sim) {}
  uint32_t read(uint32_t address, uint8_t* resp = nullptr);
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xF, uint8_t* resp = nullptr);
  void start_read(uint32_t address);
  void start_write(uint32_t address, uint32_t data, uint8_t strobe);
  bool busy() const { return read_pending_ || write_pending_; }
  void drive() override;
  void sample() override;
  void reset() override;

  double gap_probability = 0.3;
  double ready_probability = 0.7;
  std::function<void(AxiLite&)> pin;  // settings from the command line, over the test's
  bool no_gaps_once = false;
  bool bready_high = false;  // BREADY held high while a write awaits its response
  uint32_t last_rdata = 0;
  uint8_t last_rresp = 0;
  uint8_t last_bresp = 0;
  // First VALID, acceptance and response cycles of the last write
  uint64_t write_presented = 0;
  uint64_t write_accepted = 0;
  uint64_t write_answered = 0;

  // Streamed writes, presented back to back with BREADY high. stream_next gives the next one as
  // soon as the last one's address and data are both taken, or returns false to present none
  // in this cycle. Responses must be OKAY and are passed in order to stream_answered. A blocking
  // write must not overlap them.
  std::function<bool(uint32_t& address, uint32_t& data)> stream_next;
  std::function<void(uint32_t address, uint32_t data)> stream_answered;
  bool stream_busy() const { return stream_aw_ || stream_w_ || !stream_open_.empty(); }
  uint64_t stream_writes = 0;  // answered

 private:
  Sim& sim_;
  bool stream_aw_ = false;
  bool stream_w_ = false;
  uint32_t stream_address_ = 0;
  uint32_t stream_data_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> stream_open_;  // taken, awaiting B
  bool read_pending_ = false;
  bool ar_done_ = false;
  bool write_pending_ = false;
  bool aw_done_ = false;
  bool w_done_ = false;
  uint32_t ar_address_ = 0;
  uint32_t aw_address_ = 0;
  uint32_t w_data_ = 0;
  uint8_t w_strobe_ = 0;
  bool arvalid_ = false;
  bool awvalid_ = false;
  bool wvalid_ = false;
  bool rready_ = false;
  bool bready_ = false;
};

// AXI4 MEMORY SLAVE
struct ErrorRule {
  bool write = false;
  int id = -1;
  Range range{0, ~0ull};
  int skip = 0;     // matching bursts passed before the first error
  int count = 1;    // bursts that get an error, -1 for all
  uint8_t resp = 2;
  int owner = -1;   // job charged with the error, -1 to find it by address
  int matched = 0;
  int hits = 0;
};

struct Trap {
  Range range;
  int id = -1;
  bool reads = true;
  bool writes = true;
  std::string what;
};

// B responses of writes to the range are held until the release condition turns true.
// Later bursts of the same ID wait behind a held one, as AXI orders B responses per ID.
struct BHold {
  Range range;
  int id = -1;
  std::function<bool()> release;
  bool released = false;
  uint64_t held = 0;  // cycles in which a ready burst waited
  uint64_t release_cycle = 0;
};

struct WriteWindow {
  Range range;
  int id = 0;
  int owner = 0;
};

struct ReadBurst {
  int id = 0;
  uint64_t address = 0;
  int beats = 0;
  int sent = 0;
  uint64_t ready_cycle = 0;
  uint8_t resp = 0;
  std::vector<uint8_t> data;
};

struct WriteBurst {
  int id = 0;
  uint64_t address = 0;
  int beats = 0;
  uint64_t issue_cycle = 0;  // AW or first W beat taken, whichever came first
  uint64_t ready_cycle = 0;
  uint64_t done_cycle = 0;  // B response taken
  uint8_t resp = 0;
  std::vector<std::array<uint8_t, 64>> data;
  std::vector<uint64_t> strobe;
};

// What an AW that waits for W needs before AWREADY. Once a beat of its own burst has been
// taken, the AW waits no longer, since the master may have no more W to offer.
enum class AwWait : uint8_t {
  any_w,     // WVALID high in the cycle
  own_w,     // the first beat of its own burst offered in the cycle
  own_beat,  // a beat of its own burst taken in an earlier cycle
};

struct MemoryConfig {
  uint64_t read_latency_min = 10;
  uint64_t read_latency_max = 60;
  uint64_t write_latency_min = 2;
  uint64_t write_latency_max = 40;
  double arready = 0.7;
  double awready = 0.7;
  double wready = 0.7;
  double rvalid = 0.8;
  double bvalid = 0.8;
  bool interleave = true;
  bool reorder = true;
  double aw_wait = 0.0;  // share of AWs whose AWREADY waits for W
  std::vector<AwWait> aw_wait_modes{AwWait::any_w, AwWait::own_w, AwWait::own_beat};  // drawn per AW
};

// Write channel counts of the memory, for tests that must show that W ran ahead of AW
struct WriteOrderCounts {
  uint64_t aw_waited = 0;             // AWs taken that had to wait for W
  uint64_t aw_waited_cycles = 0;      // cycles with AWVALID high and AWREADY held back for W
  uint64_t w_beats_ahead = 0;         // W beats taken before their AW
  uint64_t w_cycles_ahead = 0;        // cycles with WVALID high and its AW not yet taken
  std::array<uint64_t, 16> aw_by_id{};  // AWs taken, by ID
};

class AxiMemory : public Agent {
 public:
  AxiMemory(Sim& sim, Memory& memory) : sim_(sim), mem_(memory) {}
  void drive() override;
  void sample() override;

  MemoryConfig config;
  std::function<void(MemoryConfig&)> pin;  // settings from the command line, over the test's
  bool trace = false;                       // print every AR, AW and B
  std::vector<ErrorRule> errors;
  std::vector<Trap> traps;
  std::vector<WriteWindow> windows;
  std::vector<WriteWindow> read_windows;
  std::vector<BHold> b_holds;
  std::function<void(const ErrorRule&, bool write, int id, uint64_t address, int beats)> on_error;
  // AW taken, with the cycle in which the burst reached the memory (its AW or an earlier W beat)
  std::function<void(int id, uint64_t address, int beats, uint64_t issue_cycle)> on_write_issue;
  std::function<void(int id, uint64_t address, int beats)> on_read_issue;
  std::function<void(const WriteBurst& burst)> on_write_done;
  std::function<void(int id, uint64_t address)> on_read_error;  // first beat of a failed read taken

  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  WriteOrderCounts order;
  size_t outstanding() const { return outstanding_reads() + outstanding_writes(); }
  size_t outstanding_reads() const;   // bursts taken on AR whose last R beat is not taken
  size_t outstanding_writes() const;  // bursts begun on AW or W whose B response is not taken
  bool read_due() const;              // an R beat may be offered in this cycle
  bool response_due() const;          // a B response that no hold keeps back may be offered
  std::string write_state() const;  // the write channels, for a test that stalls
  std::string in_flight() const;    // bursts outstanding by direction and ID

 private:
  uint8_t inject(bool write, int id, uint64_t address, int beats);
  void check_traps(bool write, int id, uint64_t lo, uint64_t hi);
  void check_windows(const WriteBurst& burst);
  void match_writes();
  bool b_held(const WriteBurst& burst);
  bool own_w_started() const;
  bool aw_may_go() const;
  void clear();

  Sim& sim_;
  Memory& mem_;
  std::map<int, std::deque<ReadBurst>> read_queues_;
  std::map<int, std::deque<WriteBurst>> write_queues_;
  std::deque<WriteBurst> aw_pending_;
  // W bursts taken whole, and the one being taken, each with the cycle of its first beat.
  // Bursts pair with AWs in AW order, so only one of aw_pending_ and w_bursts_ is ever
  // non-empty.
  struct WData {
    std::vector<std::pair<std::array<uint8_t, 64>, uint64_t>> beats;
    uint64_t first_cycle = 0;
  };
  std::deque<WData> w_bursts_;
  WData w_current_;
  bool aw_gated_ = false;  // the next AW waits for W
  AwWait aw_mode_ = AwWait::any_w;
  bool aw_gate_drawn_ = false;
  uint64_t aw_since_ = 0;  // cycle the AW now presented was first seen
  bool aw_gate_w_ = false;  // WVALID as the gate saw it
  bool arready_ = false;
  bool awready_ = false;
  bool wready_ = false;
  bool rvalid_ = false;
  bool bvalid_ = false;
  int r_id_ = 0;
  int b_id_ = 0;
};

// AXI4 PROTOCOL AND HAZARD MONITOR
class AxiMonitor : public Agent {
 public:
  explicit AxiMonitor(Sim& sim) : sim_(sim) {}
  void drive() override {}
  void sample() override;
  void reset() override;

  // HARQ regions of posted jobs, by owner, for the read-after-write interlock check
  struct HarqRegion {
    Range range;
    uint64_t stride = 64;
    uint64_t read_bytes = 0;   // stored span of each block
    uint64_t write_bytes = 0;  // new span of each block
    bool combine = false;
    bool writeback = false;
    std::set<uint64_t> read_beats;     // beats the job alone could have read, once taken
    std::set<uint64_t> written_beats;  // beats the job alone could have written, once taken
  };
  std::map<int, HarqRegion> harq_regions;
  std::vector<int> read_ids{0, 1, 2};
  std::vector<int> write_ids{0, 1, 2};
  std::function<void(int id, uint64_t address, int beats)> on_read;  // AR accepted
  uint64_t harq_reads_checked = 0;
  uint64_t harq_reads_while_writing = 0;
  bool harq_write_outstanding(const Range& range) const {
    for (auto& write : harq_writes_)
      if (range.overlaps(write.range.lo, write.range.hi)) return true;
    return false;
  }

 private:
  struct Channel {
    bool pending = false;
    uint64_t address = 0;
    uint32_t len = 0, size = 0, burst = 0, id = 0;
    uint64_t since = 0;  // cycle VALID rose
  };
  using Owners = std::vector<std::pair<int, Range>>;
  struct HarqWrite {
    Range range;
    uint64_t presented = 0;
    uint64_t accepted = 0;
    Owners writers;
  };
  Owners owners(const Range& burst, bool write) const;
  void mark(const Owners& owners, const Range& burst, bool write);
  void check_request(const char* name, const Channel& now, uint64_t address, uint32_t id,
                     uint32_t len, uint32_t size, uint32_t burst, bool write);
  void check_harq_read(uint64_t address, uint32_t len, bool first, bool accepted);
  void check_harq_write_ahead(const Range& range, const Owners& writers, uint64_t first_beat);

  Sim& sim_;
  Channel ar_, aw_;
  bool w_pending_ = false;
  std::array<uint32_t, 16> w_data_hold_{};
  uint64_t w_strobe_hold_ = 0;
  bool w_last_hold_ = false;
  std::deque<uint32_t> aw_lengths_;  // AWs whose W burst has not ended
  std::deque<uint32_t> w_counts_;    // W bursts ended ahead of their AW
  uint32_t w_beats_ = 0;
  std::deque<uint64_t> w_first_;  // first-beat cycles of W bursts begun ahead of their AW
  uint64_t aw_taken_ = 0;         // since reset
  uint64_t w_begun_ = 0;          // W bursts with a beat taken, since reset
  std::vector<HarqWrite> harq_writes_;  // accepted on AW or on an earlier W beat, awaiting B
  struct AwEntry {
    int id;
    Range range;
    bool written;  // WLAST taken
  };
  std::deque<AwEntry> aw_order_;
  uint32_t w_ended_ahead_ = 0;  // W bursts ended whose AW is still to come
  // HARQ reads presented since the oldest W burst begun ahead of its AW, for the write that
  // burst turns out to be
  struct HarqRead {
    Range range;
    Owners readers;
    uint64_t presented;
    uint64_t accepted;  // 0 while pending
  };
  std::deque<HarqRead> harq_read_log_;
  bool ar_valid_before_ = false;
};

// DESCRIPTOR RINGS
struct Completion {
  uint16_t index = 0;
  std::array<uint32_t, 16> words{};
};

class RingDriver {
 public:
  RingDriver(Sim& sim, AxiLite& regs, Memory& memory, int ring)
      : sim_(sim), regs_(regs), mem_(memory), ring_(ring) {}

  void setup(uint64_t desc_base, uint64_t cpl_base, int size_log2, int weight);
  uint32_t reg(uint32_t offset);
  void write_reg(uint32_t offset, uint32_t value);
  int size() const { return 1 << size_log2_; }
  bool room() const { return uint16_t(posted_ - consumed_) < size(); }
  uint16_t post(const std::array<uint32_t, 16>& desc);
  void doorbell();
  std::vector<Completion> service();
  void consume(uint16_t count);
  uint16_t posted() const { return posted_; }
  uint16_t rung() const { return rung_; }
  uint16_t completed() const { return completed_; }
  uint16_t consumed() const { return consumed_; }
  void record_doorbell(uint16_t index) { rung_ = index; }  // DESC_PROD written outside doorbell()
  uint64_t desc_slot(uint16_t index) const { return desc_base_ + 64ull * (index % size()); }
  uint64_t cpl_slot(uint16_t index) const { return cpl_base_ + 64ull * (index % size()); }
  Range cpl_ring() const { return {cpl_base_, cpl_base_ + 64ull * size()}; }
  Range desc_ring() const { return {desc_base_, desc_base_ + 64ull * size()}; }
  void restart();

  bool lazy_consume = true;
  uint16_t cpl_writes = 0;  // completion records written, in index order

 private:
  Sim& sim_;
  AxiLite& regs_;
  Memory& mem_;
  int ring_;
  int size_log2_ = 1;
  uint64_t desc_base_ = 0;
  uint64_t cpl_base_ = 0;
  uint16_t posted_ = 0;
  uint16_t rung_ = 0;
  uint16_t completed_ = 0;
  uint16_t consumed_ = 0;
};
