#include <algorithm>
#include <map>
#include <mutex>
#include <stdexcept>

#include "sfec_model.h"

namespace sfec {

namespace {

constexpr unsigned kCoreRows = 4;

using BitRow = std::vector<uint64_t>;

bool get_bit(const BitRow& row, unsigned i) { return (row[i / 64] >> (i % 64)) & 1u; }
void flip_bit(BitRow& row, unsigned i) { row[i / 64] ^= uint64_t{1} << (i % 64); }

// CORE INVERSE
// The 4Z x 4Z core of rows 0 to 3 over columns Kb' to Kb'+3 is inverted once per graph and
// Z by Gauss-Jordan elimination, so the model relies on no particular core structure.
struct CoreInverse {
  unsigned size = 0;
  std::vector<BitRow> rows;
};

CoreInverse invert_core(unsigned bg, unsigned z_set, unsigned z) {
  const BaseGraph& graph = base_graph(bg, z_set);
  const unsigned kb = graph.info_columns;
  const unsigned size = kCoreRows * z;
  const unsigned words = (size + 63) / 64;

  std::vector<BitRow> matrix(size, BitRow(words, 0));
  std::vector<BitRow> inverse(size, BitRow(words, 0));
  for (unsigned m = 0; m < kCoreRows; ++m) {
    for (const Circulant& circulant : graph.row[m]) {
      if (circulant.column < kb || circulant.column >= kb + kCoreRows) continue;
      const unsigned shift = circulant.shift % z;
      for (unsigned lane = 0; lane < z; ++lane) {
        flip_bit(matrix[m * z + lane], (circulant.column - kb) * z + (lane + shift) % z);
      }
    }
  }
  for (unsigned i = 0; i < size; ++i) flip_bit(inverse[i], i);

  for (unsigned column = 0; column < size; ++column) {
    unsigned pivot = column;
    while (pivot < size && !get_bit(matrix[pivot], column)) ++pivot;
    if (pivot == size) throw std::runtime_error("sfec model: singular LDPC core");
    std::swap(matrix[pivot], matrix[column]);
    std::swap(inverse[pivot], inverse[column]);
    for (unsigned row = 0; row < size; ++row) {
      if (row == column || !get_bit(matrix[row], column)) continue;
      for (unsigned w = 0; w < words; ++w) {
        matrix[row][w] ^= matrix[column][w];
        inverse[row][w] ^= inverse[column][w];
      }
    }
  }
  return {size, std::move(inverse)};
}

const CoreInverse& core_inverse(unsigned bg, unsigned z_set, unsigned z) {
  static std::mutex lock;
  static std::map<std::pair<unsigned, unsigned>, CoreInverse> cache;
  std::lock_guard<std::mutex> guard(lock);
  auto key = std::make_pair(bg, z);
  auto found = cache.find(key);
  if (found == cache.end()) found = cache.emplace(key, invert_core(bg, z_set, z)).first;
  return found->second;
}

// Parity of row m, lane l over the codeword bits already known, skipping one column
unsigned row_parity(const std::vector<Circulant>& circulants, const std::vector<uint8_t>& codeword, unsigned z,
                    unsigned lane, unsigned skip_from, unsigned skip_to) {
  unsigned parity = 0;
  for (const Circulant& circulant : circulants) {
    if (circulant.column >= skip_from && circulant.column < skip_to) continue;
    parity ^= codeword[circulant.column * z + (lane + circulant.shift % z) % z];
  }
  return parity & 1u;
}

}  // namespace

// PLAN
// The decode planner applies once max_iter and the HARQ fields, reserved on ring 1, are set
// to values that pass its checks.
JobPlan plan_encode(const uint8_t raw[64]) {
  DecodeDescriptor d = DecodeDescriptor::unpack(raw);
  d.max_iter = 1;
  d.early_term = false;
  d.harq_combine = false;
  d.harq_writeback = false;
  d.harq_span = 0;
  d.harq_addr = 0;
  return plan_decode(d);
}

// BLOCK ENCODER
std::vector<uint8_t> ldpc_encode_block(const JobPlan& p, const uint8_t* info) {
  const BaseGraph& graph = base_graph(p.bg, p.z_set);
  const unsigned z = p.z;
  const unsigned kb = graph.info_columns;
  std::vector<uint8_t> codeword(size_t{graph.columns} * z, 0);
  for (uint32_t k = 0; k < p.k_prime; ++k) codeword[k] = info[k] & 1u;

  // Core parities
  const CoreInverse& inverse = core_inverse(p.bg, p.z_set, z);
  BitRow syndrome((inverse.size + 63) / 64, 0);
  for (unsigned m = 0; m < kCoreRows; ++m) {
    for (unsigned lane = 0; lane < z; ++lane) {
      if (row_parity(graph.row[m], codeword, z, lane, kb, graph.columns)) flip_bit(syndrome, m * z + lane);
    }
  }
  for (unsigned i = 0; i < inverse.size; ++i) {
    unsigned parity = 0;
    for (size_t w = 0; w < syndrome.size(); ++w) parity ^= __builtin_popcountll(inverse.rows[i][w] & syndrome[w]);
    codeword[kb * z + i] = parity & 1u;
  }

  // Extension parities, one degree-one column per row
  for (unsigned m = kCoreRows; m < graph.rows; ++m) {
    const unsigned column = kb + m;
    const Circulant* own = nullptr;
    for (const Circulant& circulant : graph.row[m]) {
      if (circulant.column == column) {
        own = &circulant;
      } else if (circulant.column >= kb + kCoreRows) {
        throw std::runtime_error("sfec model: extension row with two parity columns");
      }
    }
    if (own == nullptr) throw std::runtime_error("sfec model: extension row without its parity column");
    const unsigned shift = own->shift % z;
    for (unsigned lane = 0; lane < z; ++lane) {
      codeword[column * z + (lane + shift) % z] = static_cast<uint8_t>(row_parity(graph.row[m], codeword, z, lane, column, column + 1));
    }
  }
  return codeword;
}

// RATE MATCHING
std::vector<uint8_t> rate_match_block(const JobPlan& p, unsigned r, const uint8_t* codeword) {
  const BlockPlan& block = p.blocks.at(r);
  const uint32_t fs = p.filler_begin();
  const uint32_t fe = p.filler_end();
  std::vector<uint8_t> selected;
  selected.reserve(block.e);
  uint32_t position = block.k0;
  while (selected.size() < block.e) {
    if (position < fs || position >= fe) selected.push_back(codeword[position + 2 * p.z]);
    position = position + 1 == p.ncb ? 0 : position + 1;
  }

  const uint32_t qm = p.desc.qm;
  const uint32_t columns = block.e / qm;
  std::vector<uint8_t> channel(block.e);
  for (uint32_t i = 0; i < qm; ++i) {
    for (uint32_t j = 0; j < columns; ++j) channel[i + j * qm] = selected[i * columns + j];
  }
  return channel;
}

// LDPC ENCODE JOB
JobResult run_ldpc_encode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory,
                              const JobErrors& errors) {
  JobResult result;
  result.plan = plan_encode(desc);
  const JobPlan& p = result.plan;
  const DecodeDescriptor& d = p.desc;

  if (!p.valid) {
    result.status = Status::InvalidParam;
    result.record = completion_record(d.cookie, result.status, index, nullptr);
    return result;
  }

  // Transport block and its CRC
  std::vector<uint8_t> bytes(p.a / 8);
  memory(d.llr_addr, bytes.data(), bytes.size());
  std::vector<uint8_t> tb(p.b);
  for (uint32_t k = 0; k < p.a; ++k) tb[k] = (bytes[k / 8] >> (7 - k % 8)) & 1u;
  const uint32_t tb_parity = crc_remainder(tb.data(), p.a, p.tb_crc);
  for (uint32_t k = 0; k < p.l; ++k) tb[p.a + k] = (tb_parity >> (p.l - 1 - k)) & 1u;

  // Blocks
  std::vector<uint8_t> coded;
  coded.reserve(p.g);
  const uint32_t per_block = p.c > 1 ? p.k_prime - 24 : p.k_prime;
  std::vector<uint8_t> info(p.k_prime);
  for (uint32_t r = 0; r < p.c; ++r) {
    std::copy(tb.begin() + size_t{r} * per_block, tb.begin() + size_t{r + 1} * per_block, info.begin());
    if (p.c > 1) {
      const uint32_t parity = crc_remainder(info.data(), per_block, CrcKind::Crc24B);
      for (uint32_t k = 0; k < 24; ++k) info[per_block + k] = (parity >> (23 - k)) & 1u;
    }
    const std::vector<uint8_t> codeword = ldpc_encode_block(p, info.data());
    const std::vector<uint8_t> channel = rate_match_block(p, r, codeword.data());
    coded.insert(coded.end(), channel.begin(), channel.end());
  }

  MemWrite out{MemWrite::Kind::Payload, d.out_addr, std::vector<uint8_t>((p.g + 7) / 8, 0)};
  for (uint32_t k = 0; k < p.g; ++k) out.data[k / 8] |= static_cast<uint8_t>(coded[k] << (7 - k % 8));
  result.writes.push_back(std::move(out));

  const bool axi_error = errors.llr_read || errors.payload_write;
  result.status = axi_error ? Status::AxiError : Status::Ok;
  result.result_defined = !axi_error;
  result.writes_exact = !axi_error;
  uint32_t words[8] = {};
  words[0] = (p.c & 0xFF) << 8;
  result.record = completion_record(d.cookie, result.status, index, words);
  return result;
}

}  // namespace sfec
