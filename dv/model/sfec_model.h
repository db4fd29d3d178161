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

JobPlan plan_decode(const DecodeDescriptor& desc);
JobPlan plan_decode(const uint8_t raw[64]);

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
  void release_covered(const Region& region);
  void clear();  // HARQ_CTRL[0]

 private:
  std::vector<Region> regions_;
  bool sticky_ = false;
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
};

std::array<uint8_t, 64> completion_record(uint16_t cookie, Status status, uint16_t index,
                                          const uint32_t* result_words /* 8 words or null */);

JobResult run_decode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory,
                         HarqState& harq, const JobErrors& errors = {});

// Whole-block model: memory, poison table and every ring, in ring order per ring
class Model {
 public:
  SparseMemory memory;
  HarqState harq;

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

// plan: blocks may be null; at most max_blocks are filled
int sfec_plan(const uint8_t desc[64], sfec_plan_t* plan, sfec_block_t* blocks, uint32_t max_blocks,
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
uint32_t sfec_harq_sticky(const sfec_model* model);
uint32_t sfec_harq_regions(const sfec_model* model, uint64_t* begin_end, uint32_t max_regions);

#ifdef __cplusplus
}
#endif
