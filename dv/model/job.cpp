#include <algorithm>

#include "sfec_model.h"

namespace sfec {

// POISON TABLE
namespace {

bool overlaps(const Region& x, const Region& y) { return x.begin < y.end && y.begin < x.end; }

}  // namespace

bool HarqState::blocks_combine(const Region& region) const {
  if (sticky_) return true;
  return std::any_of(regions_.begin(), regions_.end(), [&](const Region& entry) { return overlaps(entry, region); });
}

void HarqState::poison(const Region& region) {
  if (regions_.size() < kEntries) {
    regions_.push_back(region);
  } else if (!sticky_) {
    sticky_ = true;
    sticky_region_ = region;
    sticky_entry_ = region;
  }
}

void HarqState::release_covered(const Region& region) {
  // Splits take the entries free before this release, so a drop in the same release frees
  // nothing for them.
  size_t free_entries = kEntries - regions_.size();
  std::vector<Region> kept;
  std::vector<Region> upper_parts;
  for (const Region& entry : regions_) {
    if (!overlaps(entry, region)) {
      kept.push_back(entry);
    } else if (region.begin <= entry.begin && entry.end <= region.end) {
      continue;
    } else if (region.begin <= entry.begin) {
      kept.push_back({region.end, entry.end});
    } else if (entry.end <= region.end) {
      kept.push_back({entry.begin, region.begin});
    } else if (free_entries > 0) {
      --free_entries;
      kept.push_back({entry.begin, region.begin});
      upper_parts.push_back({region.end, entry.end});
    } else {
      kept.push_back(entry);
      if (!sticky_) {
        sticky_ = true;
        sticky_region_ = region;
        sticky_entry_ = entry;
      }
    }
  }
  kept.insert(kept.end(), upper_parts.begin(), upper_parts.end());
  regions_ = std::move(kept);
}

void HarqState::clear() {
  regions_.clear();
  sticky_ = false;
  sticky_region_ = sticky_entry_ = {0, 0};
}

bool HarqState::sticky_unordered(const Region& region) const {
  return sticky_ && !overlaps(region, sticky_region_) && !overlaps(region, sticky_entry_);
}

HarqState HarqState::without_sticky() const {
  HarqState state = *this;
  state.sticky_ = false;
  state.sticky_region_ = state.sticky_entry_ = {0, 0};
  return state;
}

void HarqState::keep_sticky(const HarqState& from) {
  if (!from.sticky_) return;
  sticky_ = true;
  sticky_region_ = from.sticky_region_;
  sticky_entry_ = from.sticky_entry_;
}

// COMPLETION RECORD
std::array<uint8_t, 64> completion_record(uint16_t cookie, Status status, uint16_t index,
                                          const uint32_t* result_words) {
  uint32_t words[16] = {};
  words[0] = cookie | (static_cast<uint32_t>(status) << 16);
  words[1] = index;
  if (result_words != nullptr) {
    for (unsigned w = 0; w < 8; ++w) words[2 + w] = result_words[w];
  }
  std::array<uint8_t, 64> record{};
  for (unsigned w = 0; w < 16; ++w) {
    for (unsigned i = 0; i < 4; ++i) record[4 * w + i] = static_cast<uint8_t>(words[w] >> (8 * i));
  }
  return record;
}

// LDPC DECODE JOB
JobResult run_decode_job(const uint8_t desc[64], uint16_t index, const MemReader& memory, HarqState& harq,
                         const JobErrors& errors, const BuildSizes& sizes) {
  JobResult result;
  result.plan = plan_decode(desc, sizes);
  const JobPlan& p = result.plan;
  const DecodeDescriptor& d = p.desc;

  if (!p.valid) {
    result.status = Status::InvalidParam;
    result.record = completion_record(d.cookie, result.status, index, nullptr);
    return result;
  }

  const Region region{d.harq_addr, d.harq_addr + 64ull * p.c * p.stride_beats};
  const bool harq_dep = d.harq_combine && harq.blocks_combine(region);
  const bool axi_error = errors.llr_read || errors.harq_read || errors.harq_write || errors.payload_write;

  // Blocks
  if (!harq_dep) {
    const DecodeParams params = decode_params(p);
    result.blocks.resize(p.c);
    std::vector<int8_t> llrs;
    std::vector<uint8_t> stored_bytes(64 * harq_beats(p.stored_span));
    for (uint32_t r = 0; r < p.c; ++r) {
      const BlockPlan& block = p.blocks[r];
      BlockResult& out = result.blocks[r];
      llrs.resize(block.e);
      memory(block.llr_addr, reinterpret_cast<uint8_t*>(llrs.data()), block.e);
      std::vector<int8_t> stored;
      if (d.harq_combine) {
        memory(block.harq_addr, stored_bytes.data(), stored_bytes.size());
        stored = harq_unpack(stored_bytes.data(), p.stored_span);
      }
      out.input = rate_recover_block(p, r, llrs.data(), d.harq_combine ? stored.data() : nullptr);
      out.decode = decode_codeword(out.input.data(), params);
      out.crc_ok = crc_remainder(out.decode.bits.data(), p.k_prime, crc_kind(p.crc_sel)) == 0;
      result.iter_max = std::max(result.iter_max, out.decode.iterations);
      result.iter_sum += out.decode.iterations;
    }

    // Desegmentation
    std::vector<uint8_t> tb_bits;
    tb_bits.reserve(p.b);
    const uint32_t per_block = p.c > 1 ? p.k_prime - 24 : p.k_prime;
    for (const BlockResult& block : result.blocks) {
      tb_bits.insert(tb_bits.end(), block.decode.bits.begin(), block.decode.bits.begin() + per_block);
    }
    result.tb_crc_ok = crc_remainder(tb_bits.data(), tb_bits.size(), p.tb_crc) == 0;

    MemWrite payload{MemWrite::Kind::Payload, d.out_addr, std::vector<uint8_t>((p.a + 7) / 8, 0)};
    for (uint32_t bit = 0; bit < p.a; ++bit) {
      payload.data[bit / 8] |= static_cast<uint8_t>(tb_bits[bit] << (7 - bit % 8));
    }
    result.writes.push_back(std::move(payload));

    if (d.harq_writeback) {
      for (uint32_t r = 0; r < p.c; ++r) {
        result.writes.push_back({MemWrite::Kind::Harq, p.blocks[r].harq_addr, harq_image(p, result.blocks[r].input)});
      }
    }
  }

  // Status in precedence order
  const bool crc_ok = result.tb_crc_ok && std::all_of(result.blocks.begin(), result.blocks.end(),
                                                      [](const BlockResult& b) { return b.crc_ok; });
  if (axi_error) {
    result.status = Status::AxiError;
  } else if (harq_dep) {
    result.status = Status::HarqDep;
  } else if (!crc_ok) {
    result.status = Status::CrcFail;
  } else {
    result.status = Status::Ok;
  }
  result.result_defined = !axi_error && !harq_dep;
  result.writes_exact = !axi_error;

  // Poisoning and clearing
  // Decided at the last HARQ write acknowledgement, so a payload error counts only through the
  // blocks that skipped their write-back. A HARQ_DEP job writes nothing by its status, which is
  // not a skip.
  const bool damaged = errors.llr_read || errors.harq_read || errors.harq_write ||
                       (errors.writeback_incomplete && !harq_dep);
  result.poisoned = d.harq_writeback && damaged;
  result.released = d.harq_writeback && !damaged && !d.harq_combine;
  apply_decision(harq, result);

  // Result words
  uint32_t words[8] = {};
  if (!harq_dep) {
    words[0] = (result.tb_crc_ok ? 1u : 0u) | ((p.c & 0xFF) << 8) | ((result.iter_max & 0x1F) << 16);
    words[1] = result.iter_sum;
    words[2] = p.new_span & 0x7FFF;
    for (uint32_t r = 0; r < p.c; ++r) {
      if (result.blocks[r].crc_ok) words[3 + r / 32] |= 1u << (r % 32);
    }
  }
  result.record = completion_record(d.cookie, result.status, index, words);
  return result;
}

void apply_decision(HarqState& harq, const JobResult& result) {
  const JobPlan& p = result.plan;
  const Region region{p.desc.harq_addr, p.desc.harq_addr + 64ull * p.c * p.stride_beats};
  if (result.poisoned) {
    harq.poison(region);
  } else if (result.released) {
    harq.release_covered(region);
  }
}

// MODEL
JobResult Model::run_job(unsigned ring, const uint8_t desc[64], uint16_t index, const JobErrors& errors) {
  JobResult result;
  if (ring == RingLdpcDecode) {
    result = run_decode_job(desc, index, memory.reader(), harq, errors, sizes);
  } else if (ring == RingPolarDecode) {
    result = run_polar_decode_job(desc, index, memory.reader(), errors, sizes).job;
  } else if (ring == RingLdpcEncode) {
    result = run_ldpc_encode_job(desc, index, memory.reader(), errors);
  } else if (ring == RingPolarEncode) {
    result = run_polar_encode_job(desc, index, errors);
  } else {
    const uint16_t cookie = static_cast<uint16_t>(desc[0] | (desc[1] << 8));
    result.status = Status::Unsupported;
    result.record = completion_record(cookie, result.status, index, nullptr);
  }
  apply(result);
  return result;
}

JobResult Model::fetch_error(unsigned, uint16_t index) {
  JobResult result;
  result.status = Status::FetchError;
  result.record = completion_record(0, result.status, index, nullptr);
  return result;
}

void Model::apply(const JobResult& result) {
  for (const MemWrite& write : result.writes) memory.write(write.addr, write.data.data(), write.data.size());
}

}  // namespace sfec
