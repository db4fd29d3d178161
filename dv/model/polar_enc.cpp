#include <algorithm>
#include <cctype>
#include <fstream>
#include <mutex>
#include <sstream>
#include <stdexcept>

#include "sfec_model.h"

namespace sfec {

namespace {

constexpr unsigned kMaxLog2N = 9;
constexpr unsigned kMinLog2N = 5;
constexpr unsigned kInterleaverMax = 164;
constexpr unsigned kReliabilityLength = 1024;
constexpr uint32_t kMaxCodedBits = 1728;
constexpr uint32_t kMaxDciBits = 140;
constexpr uint32_t kPbchBits = 32;
constexpr uint32_t kMinDciBits = 12;

// TABLES FROM PY3GPP
// The reliability sequence (TS 38.212 table 5.3.1.2-1), the CRC interleaver pattern (table
// 5.3.1.1-1) and the sub-block interleaver pattern (table 5.4.1.1-1) are read from py3gpp's
// sources, beside the folder the base graphs come from.
std::vector<unsigned> read_table(const std::string& path, const std::string& name, size_t length) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("sfec model: cannot open " + path);
  std::stringstream text;
  text << file.rdbuf();
  const std::string source = text.str();
  size_t at = source.find(name);
  if (at == std::string::npos) throw std::runtime_error("sfec model: no " + name + " in " + path);
  at = source.find('[', at);
  const size_t end = source.find(']', at);
  if (at == std::string::npos || end == std::string::npos) throw std::runtime_error("sfec model: bad " + name);

  std::vector<unsigned> values;
  for (size_t i = at + 1; i < end;) {
    if (std::isdigit(static_cast<unsigned char>(source[i]))) {
      size_t next = i;
      while (next < end && std::isdigit(static_cast<unsigned char>(source[next]))) ++next;
      values.push_back(static_cast<unsigned>(std::stoul(source.substr(i, next - i))));
      i = next;
    } else {
      ++i;
    }
  }
  std::vector<unsigned> sorted = values;
  std::sort(sorted.begin(), sorted.end());
  bool permutation = sorted.size() == length;
  for (size_t i = 0; permutation && i < length; ++i) permutation = sorted[i] == i;
  if (!permutation) throw std::runtime_error("sfec model: " + name + " in " + path + " is not a permutation");
  return values;
}

struct PolarTables {
  std::vector<unsigned> reliability;  // ascending reliability
  std::vector<unsigned> interleaver;
  std::vector<unsigned> subblock;
};

const PolarTables& polar_tables() {
  static PolarTables tables;
  static std::once_flag once;
  std::call_once(once, [] {
    const std::string folder = base_graph_folder() + "/..";
    tables.reliability = read_table(folder + "/helper.py", "frozen_pos_table", kReliabilityLength);
    tables.interleaver = read_table(folder + "/helper.py", "p_IL_max_table", kInterleaverMax);
    tables.subblock = read_table(folder + "/nrRateMatchPolar.py", "perm", 32);
  });
  return tables;
}

unsigned ceil_log2(uint32_t x) {
  unsigned n = 0;
  while ((uint32_t{1} << n) < x) ++n;
  return n;
}

uint32_t word(const uint8_t raw[64], unsigned w) {
  return static_cast<uint32_t>(raw[4 * w]) | (static_cast<uint32_t>(raw[4 * w + 1]) << 8) |
         (static_cast<uint32_t>(raw[4 * w + 2]) << 16) | (static_cast<uint32_t>(raw[4 * w + 3]) << 24);
}

}  // namespace

// DESCRIPTOR
PolarEncodeDescriptor PolarEncodeDescriptor::unpack(const uint8_t raw[64]) {
  PolarEncodeDescriptor d;
  d.cookie = static_cast<uint16_t>(word(raw, 0));
  const uint32_t w1 = word(raw, 1);
  d.payload_bits = w1 & 0xFF;
  d.pbch = (w1 >> 8) & 1;
  d.rnti = static_cast<uint16_t>(w1 >> 16);
  d.coded_bits = word(raw, 2) & 0x7FF;
  for (unsigned k = 0; k < d.payload.size(); ++k) d.payload[k] = (raw[12 + k / 8] >> (7 - k % 8)) & 1u;
  d.out_addr = static_cast<uint64_t>(word(raw, 8)) | (static_cast<uint64_t>(word(raw, 9) & 0xFF) << 32);
  return d;
}

std::array<uint8_t, 64> PolarEncodeDescriptor::pack() const {
  std::array<uint8_t, 64> raw{};
  auto put = [&raw](unsigned w, uint32_t value) {
    for (unsigned i = 0; i < 4; ++i) raw[4 * w + i] = static_cast<uint8_t>(value >> (8 * i));
  };
  put(0, cookie);
  put(1, (payload_bits & 0xFF) | (uint32_t{pbch} << 8) | (uint32_t{rnti} << 16));
  put(2, coded_bits & 0x7FF);
  for (unsigned k = 0; k < payload.size(); ++k) raw[12 + k / 8] |= static_cast<uint8_t>((payload[k] & 1u) << (7 - k % 8));
  put(8, static_cast<uint32_t>(out_addr));
  put(9, static_cast<uint32_t>(out_addr >> 32) & 0xFF);
  return raw;
}

// CODE CONSTRUCTION
static unsigned subblock_index(unsigned n, unsigned size) {
  const std::vector<unsigned>& pattern = polar_tables().subblock;
  return pattern[32 * n / size] * (size / 32) + n % (size / 32);
}

PolarEncodePlan plan_polar_encode(const uint8_t raw[64]) {
  PolarEncodePlan p;
  p.desc = PolarEncodeDescriptor::unpack(raw);
  const PolarEncodeDescriptor& d = p.desc;
  auto fail = [&p](const char* reason) {
    p.valid = false;
    p.reason = reason;
    return p;
  };

  // Checks
  p.a = d.payload_bits;
  if (d.pbch ? p.a != kPbchBits : (p.a == 0 || p.a > kMaxDciBits)) return fail("payload_bits");
  p.a_padded = d.pbch ? p.a : std::max(p.a, kMinDciBits);
  p.k = p.a_padded + 24;
  p.e = d.coded_bits;
  if (p.e < p.k || p.e > kMaxCodedBits) return fail("coded_bits");

  // Mother code size, TS 38.212 section 5.3.1
  const unsigned log2_e = ceil_log2(p.e);
  const bool low = 8 * p.e <= 9 * (uint32_t{1} << (log2_e - 1)) && 16 * p.k < 9 * p.e;
  const unsigned n1 = low ? log2_e - 1 : log2_e;
  const unsigned n2 = ceil_log2(8 * p.k);
  p.log2_n = std::max(std::min({n1, n2, kMaxLog2N}), kMinLog2N);
  p.n = uint32_t{1} << p.log2_n;
  const uint32_t n = p.n;

  // Rate-matching mode
  if (p.e >= n) {
    p.mode = PolarEncodePlan::Repeat;
  } else if (16 * p.k <= 7 * p.e) {
    p.mode = PolarEncodePlan::Puncture;
  } else {
    p.mode = PolarEncodePlan::Shorten;
  }

  // Pre-frozen positions, TS 38.212 section 5.4.1.1
  std::vector<uint8_t> frozen(n, 0);
  if (p.mode == PolarEncodePlan::Puncture) {
    for (uint32_t i = 0; i < n - p.e; ++i) frozen[subblock_index(i, n)] = 1;
    const uint32_t edge = 4 * p.e >= 3 * n ? (3 * n - 2 * p.e + 3) / 4 : (9 * n - 4 * p.e + 15) / 16;
    for (uint32_t i = 0; i < edge; ++i) frozen[i] = 1;
  } else if (p.mode == PolarEncodePlan::Shorten) {
    for (uint32_t i = p.e; i < n; ++i) frozen[subblock_index(i, n)] = 1;
  }
  p.pre_frozen = static_cast<uint32_t>(std::count(frozen.begin(), frozen.end(), 1));

  // Information set, the K most reliable positions that are not pre-frozen
  const std::vector<unsigned>& reliability = polar_tables().reliability;
  for (auto it = reliability.rbegin(); it != reliability.rend() && p.info.size() < p.k; ++it) {
    if (*it < n && !frozen[*it]) p.info.push_back(static_cast<uint16_t>(*it));
  }
  if (p.info.size() < p.k) return fail("information_set");
  std::sort(p.info.begin(), p.info.end());

  p.valid = true;
  return p;
}

// ENCODER
std::vector<uint8_t> polar_crc_block(const PolarEncodePlan& p) {
  const PolarEncodeDescriptor& d = p.desc;
  std::vector<uint8_t> block(p.k, 0);
  std::copy(d.payload.begin(), d.payload.begin() + p.a, block.begin());

  std::vector<uint8_t> message;
  if (!d.pbch) message.assign(24, 1);
  message.insert(message.end(), block.begin(), block.begin() + p.a_padded);
  uint32_t parity = crc_remainder(message.data(), message.size(), CrcKind::Crc24C);
  if (!d.pbch) parity ^= d.rnti;
  for (unsigned k = 0; k < 24; ++k) block[p.a_padded + k] = (parity >> (23 - k)) & 1u;
  return block;
}

std::vector<uint8_t> polar_encode_bits(const PolarEncodePlan& p) {
  const std::vector<uint8_t> block = polar_crc_block(p);

  // CRC interleaver, TS 38.212 section 5.3.1.1
  const std::vector<unsigned>& pattern = polar_tables().interleaver;
  std::vector<uint8_t> interleaved;
  interleaved.reserve(p.k);
  for (unsigned entry : pattern) {
    if (entry >= kInterleaverMax - p.k) interleaved.push_back(block[entry - (kInterleaverMax - p.k)]);
  }

  // Kernel
  std::vector<uint8_t> u(p.n, 0);
  for (uint32_t k = 0; k < p.k; ++k) u[p.info[k]] = interleaved[k];
  for (uint32_t half = 1; half < p.n; half *= 2) {
    for (uint32_t i = 0; i < p.n; ++i) {
      if (!(i & half)) u[i] ^= u[i | half];
    }
  }

  // Sub-block interleaver and bit selection, TS 38.212 sections 5.4.1.1 and 5.4.1.2
  std::vector<uint8_t> y(p.n);
  for (uint32_t i = 0; i < p.n; ++i) y[i] = u[subblock_index(i, p.n)];
  std::vector<uint8_t> e(p.e);
  for (uint32_t k = 0; k < p.e; ++k) {
    if (p.mode == PolarEncodePlan::Repeat) {
      e[k] = y[k % p.n];
    } else if (p.mode == PolarEncodePlan::Puncture) {
      e[k] = y[k + p.n - p.e];
    } else {
      e[k] = y[k];
    }
  }
  return e;
}

// POLAR ENCODE JOB
JobResult run_polar_encode_job(const uint8_t desc[64], uint16_t index, const JobErrors& errors) {
  JobResult result;
  const PolarEncodePlan p = plan_polar_encode(desc);
  if (!p.valid) {
    result.status = Status::InvalidParam;
    result.record = completion_record(p.desc.cookie, result.status, index, nullptr);
    return result;
  }

  const std::vector<uint8_t> bits = polar_encode_bits(p);
  MemWrite out{MemWrite::Kind::Payload, p.desc.out_addr, std::vector<uint8_t>((p.e + 7) / 8, 0)};
  for (uint32_t k = 0; k < p.e; ++k) out.data[k / 8] |= static_cast<uint8_t>(bits[k] << (7 - k % 8));
  result.writes.push_back(std::move(out));

  const bool axi_error = errors.payload_write;
  result.status = axi_error ? Status::AxiError : Status::Ok;
  result.result_defined = !axi_error;
  result.writes_exact = !axi_error;
  uint32_t words[8] = {};
  words[0] = (p.log2_n & 0xF) | ((p.k & 0xFF) << 16);
  result.record = completion_record(p.desc.cookie, result.status, index, words);
  return result;
}

}  // namespace sfec
