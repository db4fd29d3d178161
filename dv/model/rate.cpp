#include <algorithm>
#include <stdexcept>

#include "sfec_model.h"

namespace sfec {

namespace {

constexpr int kLlrMax = 31;

int clamp31(int x) { return std::clamp(x, -kLlrMax, kLlrMax); }

}  // namespace

// ACCUMULATION
std::vector<int8_t> accumulate_block(const JobPlan& p, unsigned r, const int8_t* llrs) {
  if (!p.valid || r >= p.c) throw std::invalid_argument("sfec model: accumulate_block on a bad plan or block");
  const BlockPlan& block = p.blocks[r];
  const uint32_t qm = p.desc.qm;
  const uint32_t symbols = block.e / qm;

  // Non-filler positions in order from position 0, wrapping at Ncb
  const uint32_t fs = std::min(p.filler_begin(), p.ncb);
  const uint32_t fe = std::min(p.filler_end(), p.ncb);
  const uint32_t fillers = fe - fs;
  const uint32_t period = p.ncb - fillers;
  uint32_t start;
  if (block.k0 < fs) {
    start = block.k0;
  } else if (block.k0 < fe) {
    start = fs;
  } else {
    start = block.k0 - fillers;
  }

  std::vector<int8_t> sums(p.ncb, 0);
  auto add = [&](uint64_t e_bit, int llr) {
    const uint32_t index = static_cast<uint32_t>((start + e_bit) % period);
    const uint32_t position = index < fs ? index : index + fillers;
    sums[position] = static_cast<int8_t>(clamp31(sums[position] + clamp31(llr)));
  };

  // Group of 32 symbols, then bit of the symbol, then symbol
  for (uint32_t group = 0; group < symbols; group += 32) {
    const uint32_t group_end = std::min(symbols, group + 32);
    for (uint32_t i = 0; i < qm; ++i) {
      for (uint32_t j = group; j < group_end; ++j) {
        add(uint64_t{i} * symbols + j, llrs[uint64_t{j} * qm + i]);
      }
    }
  }
  return sums;
}

// DECODER INPUT
std::vector<int8_t> rate_recover_block(const JobPlan& p, unsigned r, const int8_t* llrs, const int8_t* stored) {
  const std::vector<int8_t> sums = accumulate_block(p, r, llrs);
  const uint32_t bits = p.codeword_bits();
  const bool combine = p.desc.harq_combine && stored != nullptr;
  std::vector<int8_t> input(bits, 0);
  for (uint32_t k = 2 * p.z; k < bits; ++k) {
    if (k >= p.k_prime && k < p.k) {
      input[k] = kLlrMax;
      continue;
    }
    const uint32_t position = k - 2 * p.z;
    if (position >= p.ncb) continue;
    int value = sums[position];
    if (combine && position < p.stored_span) value = clamp31(stored[position] + value);
    input[k] = static_cast<int8_t>(value);
  }
  return input;
}

// HARQ BUFFERS
uint32_t harq_beats(uint32_t positions) { return (positions * 6 + 511) / 512; }

std::vector<int8_t> harq_unpack(const uint8_t* bytes, size_t positions) {
  std::vector<int8_t> values(positions);
  for (size_t p = 0; p < positions; ++p) {
    unsigned value = 0;
    for (unsigned bit = 0; bit < 6; ++bit) {
      const size_t b = 6 * p + bit;
      value |= ((bytes[b / 8] >> (b % 8)) & 1u) << bit;
    }
    values[p] = static_cast<int8_t>(value >= 32 ? static_cast<int>(value) - 64 : static_cast<int>(value));
  }
  return values;
}

std::vector<uint8_t> harq_pack(const int8_t* values, size_t positions) {
  std::vector<uint8_t> bytes(64 * harq_beats(static_cast<uint32_t>(positions)), 0);
  for (size_t p = 0; p < positions; ++p) {
    const unsigned value = static_cast<unsigned>(values[p]) & 0x3F;
    for (unsigned bit = 0; bit < 6; ++bit) {
      const size_t b = 6 * p + bit;
      bytes[b / 8] |= static_cast<uint8_t>(((value >> bit) & 1u) << (b % 8));
    }
  }
  return bytes;
}

std::vector<uint8_t> harq_image(const JobPlan& p, const std::vector<int8_t>& input) {
  std::vector<int8_t> values(p.new_span);
  for (uint32_t position = 0; position < p.new_span; ++position) values[position] = input.at(position + 2 * p.z);
  return harq_pack(values.data(), values.size());
}

}  // namespace sfec
