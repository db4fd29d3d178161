#include <algorithm>
#include <cstdio>
#include <cstring>
#include <exception>

#include "sfec_model.h"

struct sfec_model {
  sfec::Model model;
  sfec::JobResult last;
  sfec::PolarJobResult last_polar;
};

namespace {

// Exceptions must not cross into C callers
template <typename Body>
int guarded(Body body) {
  try {
    return body();
  } catch (const std::exception& error) {
    std::fprintf(stderr, "%s\n", error.what());
    return -1;
  }
}

}  // namespace

extern "C" {

const char* sfec_base_graph_folder(void) {
  static std::string folder;
  folder = sfec::base_graph_folder();
  return folder.c_str();
}

int sfec_lifting_set(uint32_t z) { return sfec::lifting_set(z); }

uint32_t sfec_crc(const uint8_t* bits, size_t count, uint32_t kind, uint32_t init) {
  return sfec::crc_remainder(bits, count, static_cast<sfec::CrcKind>(kind), init);
}

uint32_t sfec_choose_base_graph(uint32_t tbs, double rate) { return sfec::choose_base_graph(tbs, rate); }

int sfec_shift(uint32_t bg, uint32_t z_set, uint32_t row, uint32_t column) {
  int shift = -1;
  const int status = guarded([&] {
    const sfec::BaseGraph& graph = sfec::base_graph(bg, z_set);
    if (row < graph.rows) {
      for (const auto& circulant : graph.row[row]) {
        if (circulant.column == column) shift = static_cast<int>(circulant.shift);
      }
    }
    return 0;
  });
  return status < 0 ? -2 : shift;
}

int sfec_plan(const uint8_t desc[64], uint32_t lanes, sfec_plan_t* plan, sfec_block_t* blocks, uint32_t max_blocks,
              char* reason, size_t reason_size) {
  return guarded([&] {
    sfec::BuildSizes sizes;
    sizes.lanes = lanes;
    const sfec::JobPlan p = sfec::plan_decode(desc, sizes);
    sfec_plan_t out{};
    out.valid = p.valid;
    out.bg = p.bg;
    out.a = p.a;
    out.l = p.l;
    out.b = p.b;
    out.c = p.c;
    out.k_prime = p.k_prime;
    out.kb = p.kb;
    out.kb_graph = p.kb_graph;
    out.z = p.z;
    out.z_set = p.z_set;
    out.k = p.k;
    out.f = p.f;
    out.n = p.n;
    out.nref = p.nref;
    out.ncb = p.ncb;
    out.g = p.g;
    out.stored_span = p.stored_span;
    out.new_span = p.new_span;
    out.rows = p.rows;
    out.stride_beats = p.stride_beats;
    out.crc_sel = static_cast<uint32_t>(p.crc_sel);
    out.harq_region_end = p.harq_region_end;
    *plan = out;
    if (blocks != nullptr) {
      for (uint32_t r = 0; r < max_blocks && r < p.blocks.size(); ++r) {
        const sfec::BlockPlan& b = p.blocks[r];
        blocks[r] = {b.index, b.first, b.last, b.e, b.k0, b.reach, b.llr_addr, b.harq_addr};
      }
    }
    if (reason != nullptr && reason_size > 0) std::snprintf(reason, reason_size, "%s", p.reason.c_str());
    return 0;
  });
}

int sfec_accumulate_block(const uint8_t desc[64], uint32_t r, const int8_t* llrs, int8_t* sums) {
  return guarded([&] {
    const sfec::JobPlan p = sfec::plan_decode(desc);
    const std::vector<int8_t> out = sfec::accumulate_block(p, r, llrs);
    std::memcpy(sums, out.data(), out.size());
    return 0;
  });
}

int sfec_rate_recover_block(const uint8_t desc[64], uint32_t r, const int8_t* llrs, const int8_t* stored,
                            int8_t* input) {
  return guarded([&] {
    const sfec::JobPlan p = sfec::plan_decode(desc);
    const std::vector<int8_t> out = sfec::rate_recover_block(p, r, llrs, stored);
    std::memcpy(input, out.data(), out.size());
    return 0;
  });
}

int sfec_harq_image(const uint8_t desc[64], const int8_t* input, uint8_t* image, size_t image_size) {
  return guarded([&] {
    const sfec::JobPlan p = sfec::plan_decode(desc);
    if (!p.valid) return -1;
    const std::vector<int8_t> values(input, input + p.codeword_bits());
    const std::vector<uint8_t> out = sfec::harq_image(p, values);
    if (out.size() > image_size) return -1;
    std::memcpy(image, out.data(), out.size());
    return static_cast<int>(out.size());
  });
}

int sfec_decode_many(const int8_t* input, uint32_t count, uint32_t bg, uint32_t z, uint32_t z_set, uint32_t rows,
                     uint32_t max_iter, uint32_t early_term, uint32_t crc_sel, uint32_t k_prime, uint8_t* bits,
                     uint32_t* iterations, uint32_t* converged) {
  return guarded([&] {
    sfec::DecodeParams params;
    params.bg = bg;
    params.z = z;
    params.z_set = z_set;
    params.rows = rows;
    params.max_iter = max_iter;
    params.early_term = early_term != 0;
    params.crc_sel = static_cast<sfec::CrcSel>(crc_sel);
    params.k_prime = k_prime;
    const size_t length = size_t{(bg ? 10u : 22u) + rows} * z;
    for (uint32_t i = 0; i < count; ++i) {
      const sfec::DecodeOutcome outcome = sfec::decode_codeword(input + i * length, params);
      std::memcpy(bits + size_t{i} * k_prime, outcome.bits.data(), k_prime);
      iterations[i] = outcome.iterations;
      converged[i] = outcome.converged;
    }
    return 0;
  });
}

int sfec_decode_codeword(const int8_t* input, uint32_t bg, uint32_t z, uint32_t z_set, uint32_t rows,
                         uint32_t max_iter, uint32_t early_term, uint32_t crc_sel, uint32_t k_prime, uint8_t* bits,
                         uint32_t* iterations, uint32_t* converged) {
  return sfec_decode_many(input, 1, bg, z, z_set, rows, max_iter, early_term, crc_sel, k_prime, bits, iterations,
                          converged);
}

sfec_model* sfec_model_create(void) { return new sfec_model; }

void sfec_model_destroy(sfec_model* model) { delete model; }

int sfec_model_set_sizes(sfec_model* model, uint32_t lanes, uint32_t pscl_lanes, uint32_t pscl_max_log2_n) {
  sfec::BuildSizes sizes;
  sizes.lanes = lanes;
  sizes.pscl_lanes = pscl_lanes;
  sizes.pscl_max_log2_n = pscl_max_log2_n;
  if (!sizes.allowed()) return -1;
  model->model.sizes = sizes;
  return 0;
}

void sfec_mem_write(sfec_model* model, uint64_t addr, const uint8_t* data, size_t count) {
  model->model.memory.write(addr, data, count);
}

void sfec_mem_read(const sfec_model* model, uint64_t addr, uint8_t* data, size_t count) {
  model->model.memory.read(addr, data, count);
}

int sfec_run_job(sfec_model* model, uint32_t ring, const uint8_t desc[64], uint16_t index, uint32_t errors,
                 uint8_t record[64], sfec_job_info_t* info) {
  return guarded([&] {
    if (errors & 0x10) {
      model->last = model->model.fetch_error(ring, index);
    } else {
      sfec::JobErrors job_errors;
      job_errors.llr_read = errors & 1;
      job_errors.harq_read = errors & 2;
      job_errors.harq_write = errors & 4;
      job_errors.payload_write = errors & 8;
      job_errors.writeback_incomplete = errors & 0x20;
      if (ring == sfec::RingPolarDecode) {
        model->last_polar =
            sfec::run_polar_decode_job(desc, index, model->model.memory.reader(), job_errors, model->model.sizes);
        model->last = model->last_polar.job;
        model->model.apply(model->last);
      } else {
        model->last = model->model.run_job(ring, desc, index, job_errors);
      }
    }
    const sfec::JobResult& r = model->last;
    std::memcpy(record, r.record.data(), 64);
    if (info != nullptr) {
      info->status = static_cast<uint32_t>(r.status);
      info->result_defined = r.result_defined;
      info->writes_exact = r.writes_exact;
      info->tb_crc_ok = r.tb_crc_ok;
      info->iter_max = r.iter_max;
      info->iter_sum = r.iter_sum;
      info->poisoned = r.poisoned;
      info->num_writes = static_cast<uint32_t>(r.writes.size());
    }
    return 0;
  });
}

int sfec_job_write(const sfec_model* model, uint32_t i, uint64_t* addr, uint32_t* count, uint32_t* kind,
                   uint8_t* data, size_t data_size) {
  const auto& writes = model->last.writes;
  if (i >= writes.size()) return -1;
  *addr = writes[i].addr;
  *count = static_cast<uint32_t>(writes[i].data.size());
  *kind = writes[i].kind == sfec::MemWrite::Kind::Harq;
  if (data != nullptr) {
    if (data_size < writes[i].data.size()) return -1;
    std::memcpy(data, writes[i].data.data(), writes[i].data.size());
  }
  return 0;
}

int sfec_job_block(const sfec_model* model, uint32_t r, uint32_t* iterations, uint32_t* converged,
                   uint32_t* crc_ok) {
  const auto& blocks = model->last.blocks;
  if (r >= blocks.size()) return -1;
  *iterations = blocks[r].decode.iterations;
  *converged = blocks[r].decode.converged;
  *crc_ok = blocks[r].crc_ok;
  return 0;
}

void sfec_harq_clear(sfec_model* model) { model->model.harq.clear(); }

void sfec_polar_reliability(uint16_t* sequence) {
  guarded([&] {
    const auto& table = sfec::polar_reliability();
    std::copy(table.begin(), table.end(), sequence);
    return 0;
  });
}

void sfec_polar_subblock(uint32_t n, uint16_t* pattern) {
  const auto table = sfec::polar_subblock_pattern(n);
  std::copy(table.begin(), table.end(), pattern);
}

int sfec_polar_channel(uint32_t e, uint32_t* pattern) {
  const auto table = sfec::polar_channel_pattern(e);
  std::copy(table.begin(), table.end(), pattern);
  return 0;
}

namespace {

int polar_code_out(const sfec::PolarCode& code, uint8_t* kind, uint32_t* mode) {
  for (uint32_t i = 0; i < code.n; ++i) kind[i] = static_cast<uint8_t>(code.kind[i]);
  if (mode != nullptr) *mode = static_cast<uint32_t>(code.mode);
  return static_cast<int>(code.log2_n);
}

}  // namespace

int sfec_polar_construct(uint32_t k, uint32_t e, uint32_t n_max, uint32_t n_pc, uint32_t n_pc_wm, uint8_t* kind,
                         uint32_t* mode) {
  return guarded([&] { return polar_code_out(sfec::polar_construct(k, e, n_max, n_pc, n_pc_wm), kind, mode); });
}

int sfec_polar_construct_uci(uint32_t a, uint32_t k, uint32_t e, uint8_t* kind, uint32_t* mode) {
  return guarded([&] { return polar_code_out(sfec::polar_construct_uci(a, k, e), kind, mode); });
}

int sfec_polar_encode_uci(uint32_t a, uint32_t k, uint32_t e, const uint8_t* c, uint8_t* codeword, uint8_t* channel) {
  return guarded([&] {
    const sfec::PolarCode code = sfec::polar_construct_uci(a, k, e);
    const std::vector<uint8_t> d = sfec::polar_encode(code, c);
    const std::vector<uint8_t> f = sfec::polar_rate_match(code, d.data(), true);
    std::memcpy(codeword, d.data(), d.size());
    std::memcpy(channel, f.data(), f.size());
    return static_cast<int>(code.log2_n);
  });
}

int sfec_polar_rate_recover_uci(uint32_t a, uint32_t k, uint32_t e, const int8_t* llrs, int8_t* lambda) {
  return guarded([&] {
    const sfec::PolarCode code = sfec::polar_construct_uci(a, k, e);
    const std::vector<int8_t> out = sfec::polar_rate_recover(code, llrs);
    std::memcpy(lambda, out.data(), out.size());
    return static_cast<int>(code.log2_n);
  });
}

int sfec_polar_decode_many(uint32_t log2_n, const uint8_t* kind, const int8_t* lambda, uint32_t count,
                           uint32_t crc11, uint32_t pscl_lanes, uint32_t pscl_max_log2_n, uint8_t* bits,
                           uint32_t* crc_ok, uint32_t* metric, uint32_t* crc_paths) {
  return guarded([&] {
    sfec::BuildSizes sizes;
    sizes.pscl_lanes = pscl_lanes;
    sizes.pscl_max_log2_n = pscl_max_log2_n;
    const size_t n = size_t{1} << log2_n;
    size_t offset = 0;
    for (uint32_t i = 0; i < count; ++i) {
      const sfec::PolarDecodeResult r =
          sfec::polar_decode_scl(log2_n, kind, lambda + i * n, crc11 != 0, nullptr, sizes);
      std::memcpy(bits + offset, r.bits.data(), r.bits.size());
      offset += r.bits.size();
      crc_ok[i] = r.crc_ok;
      metric[i] = r.metric;
      crc_paths[i] = r.crc_paths;
    }
    return 0;
  });
}

int sfec_polar_job_segment(const sfec_model* model, uint32_t s, int8_t* lambda, uint8_t* bits, uint32_t* metric,
                           uint32_t* crc_paths, uint32_t* crc_ok) {
  const auto& last = model->last_polar;
  if (s >= last.segments.size()) return -1;
  if (lambda != nullptr) std::memcpy(lambda, last.inputs[s].data(), last.inputs[s].size());
  const auto& segment = last.segments[s];
  if (bits != nullptr) std::memcpy(bits, segment.bits.data(), segment.bits.size());
  *metric = segment.metric;
  *crc_paths = segment.crc_paths;
  *crc_ok = segment.crc_ok;
  return 0;
}

uint32_t sfec_harq_sticky(const sfec_model* model) { return model->model.harq.sticky(); }

uint32_t sfec_harq_regions(const sfec_model* model, uint64_t* begin_end, uint32_t max_regions) {
  const auto& regions = model->model.harq.regions();
  for (uint32_t i = 0; i < max_regions && i < regions.size(); ++i) {
    begin_end[2 * i] = regions[i].begin;
    begin_end[2 * i + 1] = regions[i].end;
  }
  return static_cast<uint32_t>(regions.size());
}

int sfec_ldenc_block(const uint8_t desc[64], const uint8_t* info, uint8_t* codeword, size_t size) {
  return guarded([&] {
    const sfec::JobPlan p = sfec::plan_encode(desc);
    if (!p.valid) return -1;
    const std::vector<uint8_t> out = sfec::ldpc_encode_block(p, info);
    if (out.size() > size) return -1;
    std::memcpy(codeword, out.data(), out.size());
    return static_cast<int>(out.size());
  });
}

int sfec_ldenc_rate_match(const uint8_t desc[64], uint32_t r, const uint8_t* codeword, uint8_t* bits, size_t size) {
  return guarded([&] {
    const sfec::JobPlan p = sfec::plan_encode(desc);
    if (!p.valid || r >= p.c) return -1;
    const std::vector<uint8_t> out = sfec::rate_match_block(p, r, codeword);
    if (out.size() > size) return -1;
    std::memcpy(bits, out.data(), out.size());
    return static_cast<int>(out.size());
  });
}

int sfec_penc_plan(const uint8_t desc[64], sfec_penc_plan_t* plan, uint16_t* info, uint32_t max_info) {
  return guarded([&] {
    const sfec::PolarEncodePlan p = sfec::plan_polar_encode(desc);
    *plan = {p.valid, p.a_padded, p.k, p.e, p.log2_n, p.n, static_cast<uint32_t>(p.mode), p.pre_frozen};
    if (info != nullptr) std::copy_n(p.info.begin(), std::min<size_t>(max_info, p.info.size()), info);
    return 0;
  });
}

int sfec_penc_crc_block(const uint8_t desc[64], uint8_t* bits, size_t size) {
  return guarded([&] {
    const sfec::PolarEncodePlan p = sfec::plan_polar_encode(desc);
    if (!p.valid) return -1;
    const std::vector<uint8_t> out = sfec::polar_crc_block(p);
    if (out.size() > size) return -1;
    std::memcpy(bits, out.data(), out.size());
    return static_cast<int>(out.size());
  });
}

int sfec_penc_bits(const uint8_t desc[64], uint8_t* bits, size_t size) {
  return guarded([&] {
    const sfec::PolarEncodePlan p = sfec::plan_polar_encode(desc);
    if (!p.valid) return -1;
    const std::vector<uint8_t> out = sfec::polar_encode_bits(p);
    if (out.size() > size) return -1;
    std::memcpy(bits, out.data(), out.size());
    return static_cast<int>(out.size());
  });
}

}  // extern "C"
