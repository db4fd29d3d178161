#include <cstring>

#include "sfec_model.h"

namespace sfec {

// RING 2 DESCRIPTOR
namespace {

uint32_t word(const uint8_t raw[64], unsigned w) {
  uint32_t value;
  std::memcpy(&value, raw + 4 * w, 4);
  return value;
}

void put_word(std::array<uint8_t, 64>& raw, unsigned w, uint32_t value) {
  for (unsigned b = 0; b < 4; ++b) raw[4 * w + b] = static_cast<uint8_t>(value >> (8 * b));
}

}  // namespace

PolarDecodeDescriptor PolarDecodeDescriptor::unpack(const uint8_t raw[64]) {
  PolarDecodeDescriptor d;
  d.cookie = static_cast<uint16_t>(word(raw, 0));
  d.payload_bits = word(raw, 1) & 0x7FF;
  d.coded_bits = word(raw, 2) & 0x7FFF;
  d.llr_addr = word(raw, 3) | (uint64_t{word(raw, 4) & 0xFF} << 32);
  d.out_addr = word(raw, 5) | (uint64_t{word(raw, 6) & 0xFF} << 32);
  return d;
}

std::array<uint8_t, 64> PolarDecodeDescriptor::pack() const {
  std::array<uint8_t, 64> raw{};
  put_word(raw, 0, cookie);
  put_word(raw, 1, payload_bits & 0x7FF);
  put_word(raw, 2, coded_bits & 0x7FFF);
  put_word(raw, 3, static_cast<uint32_t>(llr_addr));
  put_word(raw, 4, static_cast<uint32_t>(llr_addr >> 32) & 0xFF);
  put_word(raw, 5, static_cast<uint32_t>(out_addr));
  put_word(raw, 6, static_cast<uint32_t>(out_addr >> 32) & 0xFF);
  return raw;
}

// SEGMENTATION AND CHECKS
PolarPlan plan_polar_decode(const uint8_t raw[64], const BuildSizes& sizes) {
  PolarPlan p;
  p.desc = PolarDecodeDescriptor::unpack(raw);
  p.a = p.desc.payload_bits;
  const uint32_t e = p.desc.coded_bits;
  if (p.a < 12 || p.a > 1706) {
    p.reason = "payload_bits outside 12..1706";
    return p;
  }
  p.c = (p.a >= 1013 || (p.a >= 360 && e >= 1088)) ? 2 : 1;
  p.a_prime = p.c * ((p.a + p.c - 1) / p.c);
  p.l = p.a <= 19 ? 6 : 11;
  p.k = p.a_prime / p.c + p.l;
  p.e = e / p.c;
  p.n_pc = p.a <= 19 ? 3 : 0;
  if (p.e < p.k + p.n_pc) {
    p.reason = "E_r below K_r + n_PC";
    return p;
  }
  p.code = polar_construct_uci(p.a, p.k, p.e);
  if (p.code.n > sizes.pscl_max_n()) {
    p.reason = "N above the build's largest mother code";
    return p;
  }
  p.valid = true;
  return p;
}

// POLAR DECODE JOB
PolarJobResult run_polar_decode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory,
                                    const JobErrors& errors, const BuildSizes& sizes) {
  PolarJobResult out;
  out.plan = plan_polar_decode(desc, sizes);
  const PolarPlan& p = out.plan;
  JobResult& result = out.job;

  if (!p.valid) {
    result.status = Status::InvalidParam;
    result.record = completion_record(p.desc.cookie, result.status, index, nullptr);
    return out;
  }

  std::vector<uint8_t> kind(p.code.n);
  for (uint32_t i = 0; i < p.code.n; ++i) kind[i] = static_cast<uint8_t>(p.code.kind[i]);
  std::vector<uint8_t> joined;
  std::vector<int8_t> llrs(p.e);
  bool crc_ok = true;
  for (uint32_t r = 0; r < p.c; ++r) {
    memory(p.desc.llr_addr + uint64_t{r} * p.e, reinterpret_cast<uint8_t*>(llrs.data()), p.e);
    out.inputs.push_back(polar_rate_recover(p.code, llrs.data()));
    out.segments.push_back(
        polar_decode_scl(p.code.log2_n, kind.data(), out.inputs.back().data(), p.l == 11, nullptr, sizes));
    const PolarDecodeResult& segment = out.segments.back();
    joined.insert(joined.end(), segment.bits.begin(), segment.bits.begin() + p.a_prime / p.c);
    crc_ok = crc_ok && segment.crc_ok;
  }

  // Payload without the zero in front of an odd two-segment payload
  MemWrite payload{MemWrite::Kind::Payload, p.desc.out_addr, std::vector<uint8_t>((p.a + 7) / 8, 0)};
  const uint32_t skip = p.a_prime - p.a;
  for (uint32_t bit = 0; bit < p.a; ++bit) {
    payload.data[bit / 8] |= static_cast<uint8_t>(joined[skip + bit] << (7 - bit % 8));
  }
  result.writes.push_back(std::move(payload));

  const bool axi_error = errors.llr_read || errors.payload_write;
  result.status = axi_error ? Status::AxiError : (crc_ok ? Status::Ok : Status::CrcFail);
  result.result_defined = !axi_error;
  result.writes_exact = !axi_error;
  result.tb_crc_ok = crc_ok;

  uint32_t words[8] = {};
  words[0] = p.c | (p.code.log2_n << 8);
  for (uint32_t r = 0; r < p.c; ++r) {
    const PolarDecodeResult& segment = out.segments[r];
    if (segment.crc_ok) words[0] |= 1u << (4 + r);
    words[1 + r] = (segment.metric & 0x3FFu) | ((segment.crc_paths & 0xFu) << 16) | ((p.k & 0x7FFu) << 20);
  }
  result.record = completion_record(p.desc.cookie, result.status, index, words);
  return out;
}

}  // namespace sfec
