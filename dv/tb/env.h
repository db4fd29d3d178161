#pragma once

#include <set>

#include "sfec_model.h"
#include "tb.h"

// AXI IDS OF THE ENCODE AND POLAR CLIENTS
constexpr int kEncodeId = 3;
constexpr int kPolarDecodeId = 4;
constexpr int kPolarEncodeWriteId = 5;

// Buffers of an invalid job are trapped over this span
constexpr uint64_t kTrapSize = 0x10'0000ull;

using Fields = std::map<std::string, std::string>;

// JOBS
struct Job {
  int id = 0;
  std::string name;
  int ring = 0;
  std::array<uint32_t, 16> desc{};
  Fields keys;  // manifest fields
  bool trap = false;
  bool sync_before = false;
  bool encode = false;  // ring 1 or 3 job checked against the encoder models
  bool polar = false;   // ring 2 job checked against the polar decode model

  int expect_status = -1;     // status the test requires, -1 to take the model's alone
  bool harq_intact = false;   // HARQ writes all acknowledged before the job's error
  bool expect_ok = false;

  bool posted = false;
  bool done = false;
  uint16_t index = 0;
  uint64_t post_cycle = 0;
  uint64_t rung_cycle = 0;    // first check after the doorbell that covers it
  uint64_t record_cycle = 0;  // completion record reached the memory (its AW or an earlier W beat)
  uint64_t done_cycle = 0;
  bool sticky_unordered = false;  // may combine or fail against the sticky flag
  bool combined_unordered = false;
  uint64_t fetch_cycle = 0;       // descriptor read accepted
  uint64_t first_harq_read = 0;   // first HARQ read that no other in-flight job can own
  bool harq_read_shared = false;  // its first HARQ read could belong to another job too
  uint64_t last_harq_ack = 0;     // last B response of its HARQ write-back
  uint64_t decision_lo = 0;       // bounds on when its poison decision took effect
  uint64_t decision_hi = 0;
  bool decides = false;           // write-back job that poisons or is clean
  uint64_t error_response = 0;    // first error response charged to it
  // Order of its combining check and its decision against a HARQ_CTRL[0] write in flight
  enum ClearOrder : uint8_t { ClearNone, ClearBefore, ClearAfter, ClearUnordered };
  ClearOrder check_order = ClearNone;
  ClearOrder decision_order = ClearNone;
  sfec::JobErrors errors;
  bool fetch_error = false;
  sfec::JobPlan plan;
  std::vector<Range> write_ranges;
  Range harq_region;
  // HARQ write-back seen on the bus, per block and beat of the new span
  enum BeatState : uint8_t { BeatNone, BeatOkay, BeatError };
  std::vector<std::vector<uint8_t>> harq_beats;
  std::array<uint32_t, 16> record{};
  // Coded-bit writes of an encode job seen on the bus
  uint32_t writes_awaiting_response = 0;
  uint64_t last_coded_response = 0;  // cycle of the last B response of its coded-bit writes
  bool completion_issued = false;
  std::vector<uint32_t> byte_writes;  // strobed writes per byte of the output buffer
  uint64_t bytes_before_completion = 0;
  uint64_t byte_writes_before_completion = 0;

  uint64_t key(const std::string& name, uint64_t fallback = 0) const;
};

class Env {
 public:
  Env(int argc, char** argv, const std::string& test, uint64_t seed);

  // Set-up
  void boot(int reset_cycles = 20);
  void setup_rings(int size_log2 = 4);
  void load_case(const std::string& dir);
  void read_manifest(const std::function<void(const std::string& kind, const Fields& fields)>& line);
  Job& add_job(const Fields& fields);
  Job& add_invalid(int ring, uint16_t cookie);
  Job& job(const std::string& name);
  void set_memory_fast();
  void set_memory_throughput();
  void set_memory_hostile();

  // Traffic
  void post(Job& job);
  void run(uint64_t timeout);
  void run_jobs(std::vector<Job*> list, uint64_t timeout);
  void service_all();
  void drain(uint64_t timeout);
  void finish();

  // Resets under traffic
  void abandon_in_flight();

  // HARQ_CTRL[0], with or without ring 0 jobs in flight
  void clear_poison_table();
  bool clear_pending() const { return clear_.active; }
  uint64_t clear_presented() const { return clear_.presented; }
  uint64_t clear_begin() const { return clear_.begin; }
  uint64_t clear_end() const { return clear_.end; }
  uint64_t decision_start(const Job& job, uint64_t last_ack) const;
  uint64_t decision_bound(const Job& job, uint64_t last_ack, size_t* others = nullptr) const;

  Sim sim;
  sfec::BuildSizes sizes;  // of the design under test, from +lanes, +pscl_lanes and +pscl_max_log2n
  bool sizes_given = false;
  Memory memory;  // what the design sees
  Memory shadow;  // what the model computes, in ring order
  AxiLite regs;
  AxiMemory axi;
  AxiMonitor monitor;
  std::array<std::unique_ptr<RingDriver>, 4> rings;
  sfec::HarqState harq;
  std::vector<std::unique_ptr<Job>> jobs;
  std::string case_dir;
  bool use_irq = true;
  bool trace = false;  // print every completion
  uint32_t doorbell_batch = 3;
  uint64_t compared_bytes = 0;
  uint64_t deferred_bytes = 0;
  uint64_t payload_matches = 0;
  std::function<void(Job&)> on_complete;
  std::array<bool, 4> halted{};
  uint64_t stall_limit = 0;  // cycles without a completion while jobs are in flight, 0 for no limit
  std::map<int, std::deque<Job*>> coded_writes;  // owners of coded-bit bursts awaiting B, per ID

 private:
  void grant(Job& job);
  void revoke(Job& job, bool keep_completion = false);
  void complete(int ring, const Completion& completion);
  void check_completion(int ring, Job& job, const Completion& completion);
  void settle_harq_reads();
  void check_decode(Job& job, const Completion& completion);
  void compare(const Job& job, const Range& range, const char* what);
  int owner_of_error(const ErrorRule& rule, bool write, int id, uint64_t address, int beats);
  void completion_write(int id, uint64_t address, uint8_t resp, bool issue, uint64_t issue_cycle);
  void claim_harq_writes(Job& job, const sfec::HarqState& state);
  bool sticky_unordered(const Job& job) const;
  void read_accepted(int id, uint64_t address, int beats);
  bool reads_beat(const Job& job, uint64_t beat) const;
  std::vector<uint64_t> stored_beats(const Job& job) const;
  void tally_harq_reads(const Job& job, int status);
  sfec::HarqState* clear_check_state(Job& job, uint32_t got_status);
  void clear_decision(Job& job, const sfec::JobResult& result);
  void error_answered(bool write, int id, uint64_t address);

  std::map<int, std::deque<Job*>> in_flight_;
  std::array<uint16_t, 4> cpl_issued_{};
  std::array<uint64_t, 4> halt_cycle_{};
  std::vector<std::pair<int, Range>> deferred_;
  uint64_t last_completion_ = 0;
  int sticky_setter_ = -1;  // job whose decision set the model's sticky flag
  std::deque<WriteBurst> harq_log_;  // acknowledged ID 1 bursts no completed job has claimed
  std::vector<std::pair<uint64_t, Range>> harq_responses_;  // every ID 1 B response, by cycle
  std::map<std::pair<bool, int>, std::deque<std::pair<uint64_t, int>>> error_owners_;  // per direction and ID

  // HARQ reads per beat, against the beats that completed combining jobs were to read
  std::map<uint64_t, uint32_t> harq_reads_;
  std::map<uint64_t, uint32_t> harq_expected_;
  std::set<uint64_t> harq_inexact_;  // beats of jobs in error, which may skip reads

  // A clear written while ring 0 jobs were in flight. The ring-order table (harq) goes on
  // as if there were no clear, for checks taken before it. after holds the emptied table
  // with the decisions taken after the clear, for checks taken after it.
  struct PoisonClear {
    bool active = false;
    uint64_t presented = 0;
    uint64_t begin = 0;  // register write accepted, AW and W both taken
    uint64_t end = 0;    // its response taken
    std::set<int> jobs;  // ring 0 jobs in flight at the write
    sfec::HarqState after;
  } clear_;
};

// ENCODE RINGS (encode.cpp)
void load_encode_jobs(Env& env);
void grant_encode(Env& env, Job& job);
void check_encode(Env& env, Job& job, const Completion& completion);
void encode_write_issued(Env& env, int id, uint64_t address, int beats);
void encode_write_done(Env& env, const WriteBurst& burst);
void encode_completion_issued(Env& env, Job& job, uint64_t issue_cycle);

// CASES AND TEST HELPERS (jobs.cpp)
// Jobs a test loads from its case besides those of ring 0
enum CaseJobs : unsigned { kDecodeJobs = 0, kEncodeJobs = 1, kPolarJobs = 2 };

void start_case(Env& env, int size_log2 = 4, unsigned kinds = kDecodeJobs);
void run_case(Env& env, unsigned kinds, bool hostile = false);
void allow_ids(Env& env, std::initializer_list<int> read_ids, std::initializer_list<int> write_ids);
std::vector<Job*> all_jobs(Env& env);
Job& repost_copy(Env& env, const Job& job);
std::vector<Job*> repost_after_reset(Env& env, const std::vector<Job*>& list);
void reset_and_access(Env& env, int cycles, bool write, bool held);
void add_error(Env& env, bool write, int id, Range range, int owner, int skip = 0, uint8_t resp = 2);
void require_hit(Env& env);
void run_with_error(Env& env, Job& victim, bool write, int id, Range range, int skip, uint8_t resp);
std::vector<uint8_t> read_case_file(Env& env, const std::string& name);
std::array<uint8_t, 64> desc_bytes(const std::array<uint32_t, 16>& words);

struct TestEntry {
  const char* name;
  std::function<void(Env&)> run;
  uint64_t watchdog;
};

bool run_entry(Env& env, const std::vector<TestEntry>& table, const std::string& name);

int run_test(Env& env, const std::string& name);
bool run_harq_test(Env& env, const std::string& name);  // harq_tests.cpp
