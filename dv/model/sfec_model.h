#pragma once

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus

#include <array>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

namespace sfec {

// COMPLETION STATUS
enum class Status : uint8_t {
  Ok = 0,
  CrcFail = 1,
  InvalidParam = 2,
  AxiError = 3,
  FetchError = 4,
  HarqDep = 5,
  Unsupported = 6
};

enum Ring : unsigned { RingLdpcDecode = 0, RingLdpcEncode = 1, RingPolarDecode = 2, RingPolarEncode = 3 };

// CRC
enum class CrcKind { Crc6, Crc11, Crc16, Crc24A, Crc24B, Crc24C };

// Same encoding as crc_sel_e of the shared package
enum class CrcSel : uint8_t { Cb24B = 0, Tb24A = 1, Tb16 = 2 };

unsigned crc_width(CrcKind kind);
CrcKind crc_kind(CrcSel sel);

// Remainder of the bit sequence (one bit per byte, bit 0 first) times x^L modulo the
// polynomial, with the register preset to init. A sequence that carries its own parity
// has remainder zero.
uint32_t crc_remainder(const uint8_t* bits, size_t count, CrcKind kind, uint32_t init = 0);

// BUILD SIZES
// Parameters of sfec_top. A smaller build differs from the shipped one only in the largest Z
// of a decode job, the largest polar mother code and the largest rate-1 node.
struct BuildSizes {
  unsigned lanes = 384;
  unsigned pscl_lanes = 64;
  unsigned pscl_max_log2_n = 10;

  bool allowed() const;
  unsigned rate_one_max() const { return pscl_lanes < 64 ? pscl_lanes : 64; }
  uint32_t pscl_max_n() const { return uint32_t{1} << pscl_max_log2_n; }
};

// LIFTING SIZES AND BASE GRAPHS
constexpr unsigned kNumLiftingSets = 8;
constexpr unsigned kMaxZ = 384;

int lifting_set(unsigned z);  // set index i_LS of Z, or -1
const std::vector<unsigned>& lifting_sizes();  // every lifting size, ascending

struct Circulant {
  unsigned column;
  unsigned shift;  // table value V, before the modulo Z
};

struct BaseGraph {
  unsigned rows;
  unsigned columns;
  unsigned info_columns;  // Kb' (22 or 10)
  std::vector<std::vector<Circulant>> row;  // circulants of each row, by column
};

// bg is 0 for BG1 and 1 for BG2, as in the descriptor
const BaseGraph& base_graph(unsigned bg, unsigned z_set);

// Folder the BG1 and BG2 shift tables were read from
std::string base_graph_folder();

// BASE GRAPH CHOICE (TS 38.212 section 7.2.2), for test generators
unsigned choose_base_graph(uint32_t tbs, double rate);

// MEMORY
using MemReader = std::function<void(uint64_t addr, uint8_t* data, size_t count)>;

class SparseMemory {
 public:
  void write(uint64_t addr, const uint8_t* data, size_t count);
  void read(uint64_t addr, uint8_t* data, size_t count) const;  // unwritten bytes read 0
  MemReader reader() const;
  void clear() { pages_.clear(); }

 private:
  static constexpr unsigned kPageBits = 12;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

// RING 0 DESCRIPTOR
struct DecodeDescriptor {
  uint16_t cookie = 0;
  uint32_t tbs = 0;
  unsigned base_graph = 0;
  unsigned qm = 0;
  unsigned layers = 0;
  unsigned rv = 0;
  unsigned max_iter = 0;
  bool early_term = false;
  bool harq_combine = false;
  bool harq_writeback = false;
  bool lbrm_enable = false;
  uint32_t coded_bits = 0;
  uint32_t tbs_lbrm = 0;
  uint16_t harq_span = 0;
  uint64_t llr_addr = 0;
  uint64_t out_addr = 0;
  uint64_t harq_addr = 0;

  static DecodeDescriptor unpack(const uint8_t raw[64]);
  std::array<uint8_t, 64> pack() const;  // reserved fields zero
};

// PLANNER
struct BlockPlan {
  unsigned index = 0;
  bool first = false;
  bool last = false;
  uint32_t e = 0;
  uint32_t k0 = 0;
  uint32_t reach = 0;
  uint64_t llr_addr = 0;   // first LLR byte of the block
  uint64_t harq_addr = 0;  // start of the block's stride
};

struct JobPlan {
  bool valid = false;
  std::string reason;  // failed check, when not valid

  DecodeDescriptor desc;
  unsigned bg = 0;
  uint32_t a = 0;
  uint32_t l = 0;  // TB CRC length, 16 or 24
  uint32_t b = 0;
  uint32_t c = 0;
  uint32_t k_prime = 0;
  uint32_t kb = 0;          // Kb of the segmentation rule (6, 8, 9, 10 or 22)
  uint32_t kb_graph = 0;    // Kb' of the graph (22 or 10)
  uint32_t z = 0;
  uint32_t z_set = 0;
  uint32_t k = 0;
  uint32_t f = 0;
  uint32_t n = 0;
  uint32_t nref = 0;        // floor(3 TBS_LBRM / 2C), when lbrm_enable
  uint32_t ncb = 0;
  uint32_t g = 0;
  uint32_t stored_span = 0;
  uint32_t new_span = 0;
  uint32_t rows = 0;
  uint32_t stride_beats = 0;
  uint64_t harq_region_end = 0;
  CrcKind tb_crc = CrcKind::Crc16;
  CrcSel crc_sel = CrcSel::Tb16;
  std::vector<BlockPlan> blocks;

  unsigned columns() const { return kb_graph + rows; }
  uint32_t codeword_bits() const { return (kb_graph + (bg ? 42u : 46u)) * z; }  // N + 2Z
  uint32_t filler_begin() const { return k_prime - 2 * z; }  // circular-buffer positions
  uint32_t filler_end() const { return k - 2 * z; }
};

JobPlan plan_decode(const DecodeDescriptor& desc, const BuildSizes& sizes = {});
JobPlan plan_decode(const uint8_t raw[64], const BuildSizes& sizes = {});

// RATE RECOVERY AND HARQ
// Sums of block r's clamped LLRs over its circular buffer, positions 0 .. Ncb-1, in the
// specified repetition order. llrs holds the block's E channel LLRs.
std::vector<int8_t> accumulate_block(const JobPlan& plan, unsigned r, const int8_t* llrs);

// Decoder input of block r for codeword bits 0 .. N+2Z-1. stored holds the harq_span
// values read from the HARQ buffer when combining, else it is ignored.
std::vector<int8_t> rate_recover_block(const JobPlan& plan, unsigned r, const int8_t* llrs,
                                       const int8_t* stored);

// HARQ buffer packing, 6 bits per position, bit 6p of the stream first
std::vector<int8_t> harq_unpack(const uint8_t* bytes, size_t positions);
std::vector<uint8_t> harq_pack(const int8_t* values, size_t positions);  // whole beats
uint32_t harq_beats(uint32_t positions);

// Write-back image of one block: ceil(span*6/512) beats holding the decoder input at
// positions below the new span and zeros after it
std::vector<uint8_t> harq_image(const JobPlan& plan, const std::vector<int8_t>& input);

// DECODER
struct DecodeParams {
  unsigned bg = 0;
  unsigned z = 0;
  unsigned z_set = 0;
  unsigned rows = 0;
  unsigned max_iter = 0;
  bool early_term = false;
  CrcSel crc_sel = CrcSel::Cb24B;
  unsigned k_prime = 0;
  // Called after every iteration with the APP values of codeword bits 0 .. columns*Z-1
  std::function<void(unsigned iteration, const int16_t* app)> trace;
};

struct DecodeOutcome {
  std::vector<uint8_t> bits;  // hard decisions of codeword bits 0 .. K'-1
  unsigned iterations = 0;
  bool converged = false;     // stopped on syndrome, no sign change and CRC
};

unsigned engine_groups(unsigned z);  // ceil(Z/32)

// Engine layout: column by column, ceil(Z/32) groups of 32 lanes, lanes at or above Z zero
std::vector<int8_t> to_engine_layout(const int8_t* codeword, unsigned z, unsigned columns);
std::vector<int8_t> from_engine_layout(const int8_t* engine, unsigned z, unsigned columns);

// Input in codeword order, (Kb' + rows) * Z values in -31..31
DecodeOutcome decode_codeword(const int8_t* input, const DecodeParams& params);
// Input in engine layout
DecodeOutcome decode_block(const int8_t* engine, const DecodeParams& params);

DecodeParams decode_params(const JobPlan& plan);

// POLAR CODES
enum class PolarKind : uint8_t { Frozen = 0, Info = 1, Pc = 2 };  // as polar_kind_e
enum class PolarRateMode : uint8_t { Repeat, Puncture, Shorten };

struct PolarCode {
  uint32_t k = 0;  // payload and CRC bits, PC bits excluded
  uint32_t e = 0;
  unsigned log2_n = 0;
  uint32_t n = 0;
  unsigned n_pc = 0;
  unsigned n_pc_wm = 0;
  int wm_position = -1;
  PolarRateMode mode = PolarRateMode::Repeat;
  std::vector<PolarKind> kind;  // kind of every u position
  std::vector<uint16_t> info;   // information positions, increasing
  std::vector<uint16_t> pc;     // PC positions, increasing
};

const std::vector<uint16_t>& polar_reliability();  // TS 38.212 table 5.3.1.2-1, least reliable first
std::vector<uint16_t> polar_subblock_pattern(uint32_t n);  // J(n) of section 5.4.1.1
std::vector<uint32_t> polar_channel_pattern(uint32_t e);   // f_k = e_pattern[k], section 5.4.1.3

PolarCode polar_construct(uint32_t k, uint32_t e, unsigned n_max, unsigned n_pc, unsigned n_pc_wm);
PolarCode polar_construct_uci(uint32_t a, uint32_t k, uint32_t e);

// u = x·G_N in place (the transform is its own inverse)
void polar_transform(uint8_t* bits, uint32_t n);
// Codeword of the K bits c, with PC bits from the length-5 register
std::vector<uint8_t> polar_encode(const PolarCode& code, const uint8_t* c);
std::vector<uint8_t> polar_rate_match(const PolarCode& code, const uint8_t* d, bool channel_interleave);
// Decoder input λ of codeword bits 0 .. N-1 from E channel LLRs in transmission order
std::vector<int8_t> polar_rate_recover(const PolarCode& code, const int8_t* llrs);

struct PolarDecodeResult {
  std::vector<uint8_t> bits;  // K information bits of the chosen path
  bool crc_ok = false;
  uint16_t metric = 0;        // final metric of the chosen path
  unsigned crc_paths = 0;     // surviving paths whose CRC passes
  unsigned chosen = 0;
  std::vector<uint16_t> path_metrics;
  std::vector<uint8_t> path_crc_ok;
  std::vector<uint8_t> u;     // u vector of the chosen path
};

// Survivor lists and metrics after every fork and metric update, for debugging
struct PolarTrace {
  std::vector<std::vector<uint16_t>> forks;    // candidate numbers kept, in rank order
  std::vector<std::vector<uint16_t>> metrics;  // path metrics after each subtraction
  uint64_t subtracted = 0;                      // sum of the subtracted minima
};

// kind holds a PolarKind per position, lambda the 6-bit decoder inputs
PolarDecodeResult polar_decode_scl(unsigned log2_n, const uint8_t* kind, const int8_t* lambda, bool crc11,
                                   PolarTrace* trace = nullptr, const BuildSizes& sizes = {});

// RING 2 DESCRIPTOR AND PLAN
struct PolarDecodeDescriptor {
  uint16_t cookie = 0;
  uint32_t payload_bits = 0;
  uint32_t coded_bits = 0;
  uint64_t llr_addr = 0;
  uint64_t out_addr = 0;

  static PolarDecodeDescriptor unpack(const uint8_t raw[64]);
  std::array<uint8_t, 64> pack() const;
};

struct PolarPlan {
  bool valid = false;
  std::string reason;
  PolarDecodeDescriptor desc;
  uint32_t a = 0;
  uint32_t c = 0;
  uint32_t a_prime = 0;
  uint32_t l = 0;    // CRC length, 6 or 11
  uint32_t k = 0;    // K_r
  uint32_t e = 0;    // E_r
  unsigned n_pc = 0;
  PolarCode code;    // the same for both segments
};

PolarPlan plan_polar_decode(const uint8_t raw[64], const BuildSizes& sizes = {});

// HARQ POISON TABLE
struct Region {
  uint64_t begin;
  uint64_t end;  // one past the last byte
};

class HarqState {
 public:
  static constexpr unsigned kEntries = 8;

  bool sticky() const { return sticky_; }
  const std::vector<Region>& regions() const { return regions_; }
  bool blocks_combine(const Region& region) const;  // sticky, or overlaps a poisoned region
  void poison(const Region& region);
  void release_covered(const Region& region);  // clean write-back drops, trims or splits
  void clear();  // HARQ_CTRL[0]

  // A combining job on a region that overlaps neither the region of the decision that set the
  // flag nor the entry it could not split is not ordered against that decision.
  bool sticky_unordered(const Region& region) const;
  HarqState without_sticky() const;    // the table such a job may be checked against
  void keep_sticky(const HarqState& from);  // flag and its cause back after such a job

 private:
  std::vector<Region> regions_;
  bool sticky_ = false;
  Region sticky_region_{0, 0};  // region of the decision that set the flag
  Region sticky_entry_{0, 0};   // entry it could not split, or its own unrecorded region
};

// JOBS
struct JobErrors {
  bool llr_read = false;
  bool harq_read = false;
  bool harq_write = false;
  bool payload_write = false;
  // Some block of a write-back job left a beat of the new span unwritten or unacknowledged.
  // It depends on timing, so the harness reads it from the traffic.
  bool writeback_incomplete = false;
};

struct MemWrite {
  enum class Kind { Payload, Harq };
  Kind kind;
  uint64_t addr;
  std::vector<uint8_t> data;
};

struct BlockResult {
  std::vector<int8_t> input;  // decoder input, N+2Z codeword bits
  DecodeOutcome decode;
  bool crc_ok = false;
};

struct JobResult {
  std::array<uint8_t, 64> record{};
  Status status = Status::Ok;
  bool result_defined = true;  // result words fixed by the record (not after AXI_ERROR, HARQ_DEP)
  bool writes_exact = true;    // false after AXI_ERROR: memory may hold any mix
  std::vector<MemWrite> writes;  // payload first, then HARQ blocks in order
  JobPlan plan;
  std::vector<BlockResult> blocks;
  bool tb_crc_ok = false;
  uint32_t iter_max = 0;
  uint32_t iter_sum = 0;
  bool poisoned = false;  // this job poisoned its region
  bool released = false;  // clean write-back without combining, removes what its region covers
};

std::array<uint8_t, 64> completion_record(uint16_t cookie, Status status, uint16_t index,
                                          const uint32_t* result_words /* 8 words or null */);

JobResult run_decode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory,
                         HarqState& harq, const JobErrors& errors = {}, const BuildSizes& sizes = {});

// The job's poison decision alone, for a caller that takes the combining check against one
// table and applies the decision to another (HARQ_CTRL[0] written while the job is in flight)
void apply_decision(HarqState& harq, const JobResult& result);

// Ring 2. Of the errors only llr_read and payload_write apply.
struct PolarJobResult {
  JobResult job;  // record, status and payload write
  PolarPlan plan;
  std::vector<PolarDecodeResult> segments;
  std::vector<std::vector<int8_t>> inputs;  // decoder input of each segment
};

PolarJobResult run_polar_decode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory,
                                    const JobErrors& errors = {}, const BuildSizes& sizes = {});

// RING 1, LDPC ENCODE
// Of the errors, llr_read stands for the payload read and payload_write for the coded-bit write.
JobPlan plan_encode(const uint8_t raw[64]);  // the decode plan, in_addr in desc.llr_addr
// Codeword bits 0 .. N+2Z-1 of the K' block bits (fillers zero)
std::vector<uint8_t> ldpc_encode_block(const JobPlan& plan, const uint8_t* info);
// E_r channel bits of block r, selected and interleaved
std::vector<uint8_t> rate_match_block(const JobPlan& plan, unsigned r, const uint8_t* codeword);
JobResult run_ldpc_encode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory,
                              const JobErrors& errors = {});

// RING 3, POLAR ENCODE
struct PolarEncodeDescriptor {
  uint16_t cookie = 0;
  uint32_t payload_bits = 0;
  bool pbch = false;
  uint16_t rnti = 0;
  uint32_t coded_bits = 0;
  std::array<uint8_t, 160> payload{};  // one bit per byte
  uint64_t out_addr = 0;

  static PolarEncodeDescriptor unpack(const uint8_t raw[64]);
  std::array<uint8_t, 64> pack() const;
};

struct PolarEncodePlan {
  enum Mode { Repeat, Puncture, Shorten };
  bool valid = false;
  std::string reason;
  PolarEncodeDescriptor desc;
  uint32_t a = 0;
  uint32_t a_padded = 0;
  uint32_t k = 0;
  uint32_t e = 0;
  unsigned log2_n = 0;
  uint32_t n = 0;
  Mode mode = Repeat;
  uint32_t pre_frozen = 0;      // number of pre-frozen positions
  std::vector<uint16_t> info;   // information positions, increasing
};

PolarEncodePlan plan_polar_encode(const uint8_t raw[64]);
std::vector<uint8_t> polar_crc_block(const PolarEncodePlan& plan);  // K bits, payload then CRC
std::vector<uint8_t> polar_encode_bits(const PolarEncodePlan& plan);  // E coded bits
// Of the errors only payload_write applies, standing for the coded-bit write
JobResult run_polar_encode_job(const uint8_t desc[64], uint16_t index, const JobErrors& errors = {});

// Whole-block model: memory, poison table and every ring, in ring order per ring
class Model {
 public:
  SparseMemory memory;
  HarqState harq;
  BuildSizes sizes;

  // Runs one fetched descriptor and applies its writes to memory
  JobResult run_job(unsigned ring, const uint8_t desc[64], uint16_t index, const JobErrors& errors = {});
  JobResult fetch_error(unsigned ring, uint16_t index);
  void apply(const JobResult& result);
};

}  // namespace sfec

extern "C" {
#endif

// C INTERFACE
// Arrays of bits hold one bit per byte. Every function returns 0 on success.

typedef struct sfec_model sfec_model;

typedef struct {
  int32_t valid;
  uint32_t bg, a, l, b, c, k_prime, kb, kb_graph, z, z_set, k, f, n, nref, ncb, g;
  uint32_t stored_span, new_span, rows, stride_beats, crc_sel;
  uint64_t harq_region_end;
} sfec_plan_t;

typedef struct {
  uint32_t index, first, last, e, k0, reach;
  uint64_t llr_addr, harq_addr;
} sfec_block_t;

typedef struct {
  uint32_t status;
  uint32_t result_defined;
  uint32_t writes_exact;
  uint32_t tb_crc_ok;
  uint32_t iter_max;
  uint32_t iter_sum;
  uint32_t poisoned;
  uint32_t num_writes;
} sfec_job_info_t;

const char* sfec_base_graph_folder(void);
int sfec_lifting_set(uint32_t z);
uint32_t sfec_crc(const uint8_t* bits, size_t count, uint32_t kind, uint32_t init);
uint32_t sfec_choose_base_graph(uint32_t tbs, double rate);
int sfec_shift(uint32_t bg, uint32_t z_set, uint32_t row, uint32_t column);  // -1 when empty

// plan: blocks may be null; at most max_blocks are filled. lanes is the build's Lanes.
int sfec_plan(const uint8_t desc[64], uint32_t lanes, sfec_plan_t* plan, sfec_block_t* blocks, uint32_t max_blocks,
              char* reason, size_t reason_size);
int sfec_accumulate_block(const uint8_t desc[64], uint32_t r, const int8_t* llrs, int8_t* sums);
int sfec_rate_recover_block(const uint8_t desc[64], uint32_t r, const int8_t* llrs, const int8_t* stored,
                            int8_t* input);
int sfec_harq_image(const uint8_t desc[64], const int8_t* input, uint8_t* image, size_t image_size);
int sfec_decode_codeword(const int8_t* input, uint32_t bg, uint32_t z, uint32_t z_set, uint32_t rows,
                         uint32_t max_iter, uint32_t early_term, uint32_t crc_sel, uint32_t k_prime,
                         uint8_t* bits, uint32_t* iterations, uint32_t* converged);
// count codewords of equal parameters, input and bits laid out one after another
int sfec_decode_many(const int8_t* input, uint32_t count, uint32_t bg, uint32_t z, uint32_t z_set,
                     uint32_t rows, uint32_t max_iter, uint32_t early_term, uint32_t crc_sel,
                     uint32_t k_prime, uint8_t* bits, uint32_t* iterations, uint32_t* converged);

sfec_model* sfec_model_create(void);
void sfec_model_destroy(sfec_model* model);
// Build sizes of the model's jobs; fails on sizes the specification does not allow
int sfec_model_set_sizes(sfec_model* model, uint32_t lanes, uint32_t pscl_lanes, uint32_t pscl_max_log2_n);
void sfec_mem_write(sfec_model* model, uint64_t addr, const uint8_t* data, size_t count);
void sfec_mem_read(const sfec_model* model, uint64_t addr, uint8_t* data, size_t count);
// errors: bit 0 LLR read, 1 HARQ read, 2 HARQ write, 3 payload write, 4 descriptor fetch,
// 5 write-back incomplete
int sfec_run_job(sfec_model* model, uint32_t ring, const uint8_t desc[64], uint16_t index, uint32_t errors,
                 uint8_t record[64], sfec_job_info_t* info);
int sfec_job_write(const sfec_model* model, uint32_t i, uint64_t* addr, uint32_t* count, uint32_t* kind,
                   uint8_t* data, size_t data_size);
int sfec_job_block(const sfec_model* model, uint32_t r, uint32_t* iterations, uint32_t* converged,
                   uint32_t* crc_ok);
void sfec_harq_clear(sfec_model* model);

// Polar codes. kind holds one PolarKind per position (N entries, at most 1,024).
void sfec_polar_reliability(uint16_t* sequence);
void sfec_polar_subblock(uint32_t n, uint16_t* pattern);
int sfec_polar_channel(uint32_t e, uint32_t* pattern);
// mode: 0 repeat, 1 puncture, 2 shorten; returns log2 N
int sfec_polar_construct(uint32_t k, uint32_t e, uint32_t n_max, uint32_t n_pc, uint32_t n_pc_wm, uint8_t* kind,
                         uint32_t* mode);
int sfec_polar_construct_uci(uint32_t a, uint32_t k, uint32_t e, uint8_t* kind, uint32_t* mode);
// UCI segment of A payload bits: K bits c (payload and CRC) to N codeword bits and E channel bits
int sfec_polar_encode_uci(uint32_t a, uint32_t k, uint32_t e, const uint8_t* c, uint8_t* codeword, uint8_t* channel);
int sfec_polar_rate_recover_uci(uint32_t a, uint32_t k, uint32_t e, const int8_t* llrs, int8_t* lambda);
// count codewords of one code; lambda, bits (K each) and the summaries laid out one after another.
// pscl_lanes and pscl_max_log2_n are the build's sizes.
int sfec_polar_decode_many(uint32_t log2_n, const uint8_t* kind, const int8_t* lambda, uint32_t count,
                           uint32_t crc11, uint32_t pscl_lanes, uint32_t pscl_max_log2_n, uint8_t* bits,
                           uint32_t* crc_ok, uint32_t* metric, uint32_t* crc_paths);
// Last job's segment s: decoder input (N values) and chosen path
int sfec_polar_job_segment(const sfec_model* model, uint32_t s, int8_t* lambda, uint8_t* bits, uint32_t* metric,
                           uint32_t* crc_paths, uint32_t* crc_ok);
uint32_t sfec_harq_sticky(const sfec_model* model);
uint32_t sfec_harq_regions(const sfec_model* model, uint64_t* begin_end, uint32_t max_regions);

// LDPC encode: one block of the ring 1 descriptor's plan. info holds K' bits, codeword gets
// N+2Z bits and bits E_r bits; both return the count written.
int sfec_ldenc_block(const uint8_t desc[64], const uint8_t* info, uint8_t* codeword, size_t size);
int sfec_ldenc_rate_match(const uint8_t desc[64], uint32_t r, const uint8_t* codeword, uint8_t* bits, size_t size);

// Polar encode: plan of a ring 3 descriptor (mode 0 repeat, 1 puncture, 2 shorten), info gets
// the K information positions; sfec_penc_bits writes E coded bits and returns E.
typedef struct {
  int32_t valid;
  uint32_t a_padded, k, e, log2_n, n, mode, pre_frozen;
} sfec_penc_plan_t;

int sfec_penc_plan(const uint8_t desc[64], sfec_penc_plan_t* plan, uint16_t* info, uint32_t max_info);
int sfec_penc_crc_block(const uint8_t desc[64], uint8_t* bits, size_t size);
int sfec_penc_bits(const uint8_t desc[64], uint8_t* bits, size_t size);

#ifdef __cplusplus
}
#endif
