#include <algorithm>

#include "sfec_model.h"

namespace sfec {

namespace {

uint32_t word(const uint8_t raw[64], unsigned w) {
  return static_cast<uint32_t>(raw[4 * w]) | (static_cast<uint32_t>(raw[4 * w + 1]) << 8) |
         (static_cast<uint32_t>(raw[4 * w + 2]) << 16) | (static_cast<uint32_t>(raw[4 * w + 3]) << 24);
}

void put_word(std::array<uint8_t, 64>& raw, unsigned w, uint32_t value) {
  for (unsigned i = 0; i < 4; ++i) raw[4 * w + i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t address(const uint8_t raw[64], unsigned w) {
  return static_cast<uint64_t>(word(raw, w)) | (static_cast<uint64_t>(word(raw, w + 1) & 0xFF) << 32);
}

constexpr uint64_t kAddressMask = (uint64_t{1} << 40) - 1;
constexpr uint32_t kTbsMax = 1277992;
constexpr uint32_t kMaxBlocks = 152;

uint64_t ceil_div(uint64_t x, uint64_t y) { return (x + y - 1) / y; }

}  // namespace

// BUILD SIZES
bool BuildSizes::allowed() const {
  unsigned log2_lanes = 0;
  while ((1u << log2_lanes) < pscl_lanes) ++log2_lanes;
  const bool lanes_ok = lanes >= 32 && lanes <= kMaxZ && lanes % 32 == 0;
  const bool pscl_lanes_ok = pscl_lanes == 8 || pscl_lanes == 16 || pscl_lanes == 32 || pscl_lanes == 64;
  const bool log2_n_ok = pscl_max_log2_n >= 7 && pscl_max_log2_n <= 10 && pscl_max_log2_n >= log2_lanes + 2;
  return lanes_ok && pscl_lanes_ok && log2_n_ok;
}

// DESCRIPTOR
DecodeDescriptor DecodeDescriptor::unpack(const uint8_t raw[64]) {
  DecodeDescriptor d;
  d.cookie = static_cast<uint16_t>(word(raw, 0));
  d.tbs = word(raw, 1) & 0x1FFFFF;
  const uint32_t w2 = word(raw, 2);
  d.base_graph = w2 & 1;
  d.qm = (w2 >> 4) & 0xF;
  d.layers = (w2 >> 8) & 0x7;
  d.rv = (w2 >> 12) & 0x3;
  d.max_iter = (w2 >> 16) & 0x1F;
  d.early_term = (w2 >> 24) & 1;
  d.harq_combine = (w2 >> 25) & 1;
  d.harq_writeback = (w2 >> 26) & 1;
  d.lbrm_enable = (w2 >> 27) & 1;
  d.coded_bits = word(raw, 3);
  d.tbs_lbrm = word(raw, 4);
  d.harq_span = static_cast<uint16_t>(word(raw, 5));
  d.llr_addr = address(raw, 6);
  d.out_addr = address(raw, 8);
  d.harq_addr = address(raw, 10);
  return d;
}

std::array<uint8_t, 64> DecodeDescriptor::pack() const {
  std::array<uint8_t, 64> raw{};
  put_word(raw, 0, cookie);
  put_word(raw, 1, tbs & 0x1FFFFF);
  put_word(raw, 2,
           (base_graph & 1) | ((qm & 0xF) << 4) | ((layers & 0x7) << 8) | ((rv & 0x3) << 12) |
               ((max_iter & 0x1F) << 16) | (uint32_t{early_term} << 24) | (uint32_t{harq_combine} << 25) |
               (uint32_t{harq_writeback} << 26) | (uint32_t{lbrm_enable} << 27));
  put_word(raw, 3, coded_bits);
  put_word(raw, 4, tbs_lbrm);
  put_word(raw, 5, harq_span);
  put_word(raw, 6, static_cast<uint32_t>(llr_addr));
  put_word(raw, 7, static_cast<uint32_t>(llr_addr >> 32) & 0xFF);
  put_word(raw, 8, static_cast<uint32_t>(out_addr));
  put_word(raw, 9, static_cast<uint32_t>(out_addr >> 32) & 0xFF);
  put_word(raw, 10, static_cast<uint32_t>(harq_addr));
  put_word(raw, 11, static_cast<uint32_t>(harq_addr >> 32) & 0xFF);
  return raw;
}

// PLANNER
JobPlan plan_decode(const uint8_t raw[64], const BuildSizes& sizes) {
  return plan_decode(DecodeDescriptor::unpack(raw), sizes);
}

JobPlan plan_decode(const DecodeDescriptor& d, const BuildSizes& sizes) {
  JobPlan p;
  p.desc = d;
  auto fail = [&p](const char* reason) {
    p.valid = false;
    p.reason = reason;
    return p;
  };

  // Field checks
  if (d.tbs < 24 || d.tbs > kTbsMax || d.tbs % 8 != 0) return fail("tbs");
  if (d.qm != 1 && d.qm != 2 && d.qm != 4 && d.qm != 6 && d.qm != 8) return fail("qm");
  if (d.layers == 0 || d.layers > 4) return fail("layers");
  if (d.max_iter == 0 || d.max_iter > 20) return fail("max_iter");

  // Segmentation
  p.bg = d.base_graph;
  p.a = d.tbs;
  p.l = p.a > 3824 ? 24 : 16;
  p.tb_crc = p.l == 24 ? CrcKind::Crc24A : CrcKind::Crc16;
  p.b = p.a + p.l;
  const uint32_t kcb = p.bg ? 3840 : 8448;
  p.c = p.b <= kcb ? 1 : static_cast<uint32_t>(ceil_div(p.b, kcb - 24));
  if (p.c > kMaxBlocks) return fail("num_cb");
  if (p.c > 1 && p.b % (8 * p.c) != 0) return fail("segment_alignment");
  p.k_prime = p.c > 1 ? p.b / p.c + 24 : p.b;
  p.crc_sel = p.c > 1 ? CrcSel::Cb24B : (p.l == 24 ? CrcSel::Tb24A : CrcSel::Tb16);

  if (p.bg == 0) {
    p.kb = 22;
  } else if (p.b > 640) {
    p.kb = 10;
  } else if (p.b > 560) {
    p.kb = 9;
  } else if (p.b > 192) {
    p.kb = 8;
  } else {
    p.kb = 6;
  }
  p.kb_graph = p.bg ? 10 : 22;
  for (unsigned z : lifting_sizes()) {
    if (p.kb * z >= p.k_prime) {
      p.z = z;
      break;
    }
  }
  p.z_set = static_cast<uint32_t>(lifting_set(p.z));
  p.k = p.kb_graph * p.z;
  p.f = p.k - p.k_prime;
  p.n = (p.bg ? 50 : 66) * p.z;

  // Coded bits per block
  p.g = d.coded_bits;
  const uint32_t unit = d.layers * d.qm;
  if (p.g == 0 || p.g >= (1u << 24) || p.g % unit != 0) return fail("coded_bits");
  const uint32_t symbols = p.g / unit;
  const uint32_t low_blocks = p.c - 1 - symbols % p.c;
  p.blocks.resize(p.c);
  for (uint32_t r = 0; r < p.c; ++r) {
    BlockPlan& block = p.blocks[r];
    block.index = r;
    block.first = r == 0;
    block.last = r == p.c - 1;
    block.e = unit * (r <= low_blocks ? symbols / p.c : static_cast<uint32_t>(ceil_div(symbols, p.c)));
    if (block.e == 0) return fail("coded_bits_per_block");
  }

  // Circular buffer
  p.ncb = p.n;
  if (d.lbrm_enable) {
    p.nref = static_cast<uint32_t>(3ull * d.tbs_lbrm / (2ull * p.c));
    if (p.nref < p.k - 2 * p.z + 1) return fail("tbs_lbrm");
    p.ncb = std::min(p.n, p.nref);
  }
  if (d.harq_combine && d.harq_span > p.ncb) return fail("harq_span");
  if ((d.harq_combine || d.harq_writeback) && d.harq_addr % 64 != 0) return fail("harq_addr");
  p.stored_span = d.harq_combine ? d.harq_span : 0;

  // Start, reach and span
  static const uint32_t kRvBg1[4] = {0, 17, 33, 56};
  static const uint32_t kRvBg2[4] = {0, 13, 25, 43};
  const uint64_t rv_n = p.bg ? kRvBg2[d.rv] : kRvBg1[d.rv];
  const uint64_t k0 = rv_n * p.ncb / ((p.bg ? 50ull : 66ull) * p.z) * p.z;
  const uint32_t fs = p.filler_begin();
  const uint32_t fe = p.filler_end();
  uint32_t span = 0;
  uint64_t llr = d.llr_addr;
  p.stride_beats = static_cast<uint32_t>(ceil_div(uint64_t{p.ncb} * 6, 512));
  for (auto& block : p.blocks) {
    block.k0 = static_cast<uint32_t>(k0);
    uint64_t end;
    if (block.k0 < fs) {
      end = uint64_t{block.k0} + block.e <= fs ? uint64_t{block.k0} + block.e : uint64_t{fe} + block.e - (fs - block.k0);
    } else if (block.k0 < fe) {
      end = uint64_t{fe} + block.e;
    } else {
      end = uint64_t{block.k0} + block.e;
    }
    block.reach = end > p.ncb ? p.ncb : static_cast<uint32_t>(end);
    span = std::max(span, block.reach);
    block.llr_addr = llr & kAddressMask;
    llr += block.e;
    block.harq_addr = (d.harq_addr + 64ull * block.index * p.stride_beats) & kAddressMask;
  }
  p.new_span = d.harq_combine ? std::max<uint32_t>(span, d.harq_span) : span;
  p.harq_region_end = (d.harq_addr + 64ull * p.c * p.stride_beats) & kAddressMask;

  // Rows
  const int64_t rows = static_cast<int64_t>(ceil_div(uint64_t{p.new_span} + 2 * p.z, p.z)) - p.kb_graph;
  const int64_t max_rows = p.bg ? 42 : 46;
  p.rows = static_cast<uint32_t>(std::clamp<int64_t>(rows, 4, max_rows));

  // Engine width of the build
  if (p.z > sizes.lanes) return fail("lanes");
  p.valid = true;
  return p;
}

}  // namespace sfec
