#include <algorithm>
#include <cctype>
#include <fstream>
#include <mutex>
#include <numeric>
#include <sstream>
#include <stdexcept>

#include "sfec_model.h"

namespace sfec {

// RELIABILITY SEQUENCE
// Read at run time from py3gpp's own copy of TS 38.212 table 5.3.1.2-1, which sits in its
// helper module one folder above the base-graph tables.
const std::vector<uint16_t>& polar_reliability() {
  static std::vector<uint16_t> sequence;
  static std::once_flag once;
  std::call_once(once, [] {
    const std::string path = base_graph_folder() + "/../helper.py";
    std::ifstream file(path);
    if (!file) throw std::runtime_error("sfec model: cannot open " + path + " for the polar reliability sequence");
    std::stringstream text;
    text << file.rdbuf();
    const std::string source = text.str();
    const size_t name = source.find("frozen_pos_table");
    const size_t open = source.find('[', name);
    const size_t close = source.find(']', open);
    if (name == std::string::npos || open == std::string::npos || close == std::string::npos) {
      throw std::runtime_error("sfec model: no reliability sequence in " + path);
    }
    unsigned value = 0;
    bool digits = false;
    for (size_t i = open + 1; i <= close; ++i) {
      const char c = source[i];
      if (std::isdigit(static_cast<unsigned char>(c))) {
        value = 10 * value + static_cast<unsigned>(c - '0');
        digits = true;
      } else if (digits) {
        sequence.push_back(static_cast<uint16_t>(value));
        value = 0;
        digits = false;
      }
    }
    std::vector<uint16_t> sorted = sequence;
    std::sort(sorted.begin(), sorted.end());
    bool permutation = sorted.size() == 1024;
    for (unsigned i = 0; permutation && i < 1024; ++i) permutation = sorted[i] == i;
    if (!permutation) throw std::runtime_error("sfec model: reliability sequence in " + path + " is not 0..1023");
  });
  return sequence;
}

// SUB-BLOCK INTERLEAVER (TS 38.212 section 5.4.1.1)
std::vector<uint16_t> polar_subblock_pattern(uint32_t n) {
  static const uint8_t kPattern[32] = {0,  1,  2,  4,  3,  5,  6,  7,  8,  16, 9,  17, 10, 18, 11, 19,
                                       12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31};
  std::vector<uint16_t> j(n);
  for (uint32_t i = 0; i < n; ++i) {
    j[i] = static_cast<uint16_t>(kPattern[32 * i / n] * (n / 32) + i % (n / 32));
  }
  return j;
}

// CHANNEL INTERLEAVER (TS 38.212 section 5.4.1.3)
std::vector<uint32_t> polar_channel_pattern(uint32_t e) {
  uint32_t t = 0;
  while (t * (t + 1) / 2 < e) ++t;
  std::vector<int64_t> v(size_t{t} * t, -1);
  uint32_t k = 0;
  for (uint32_t i = 0; i < t; ++i) {
    for (uint32_t j = 0; j < t - i; ++j) {
      if (k < e) v[size_t{i} * t + j] = k;
      ++k;
    }
  }
  std::vector<uint32_t> out;
  out.reserve(e);
  for (uint32_t j = 0; j < t; ++j) {
    for (uint32_t i = 0; i < t - j; ++i) {
      if (v[size_t{i} * t + j] >= 0) out.push_back(static_cast<uint32_t>(v[size_t{i} * t + j]));
    }
  }
  return out;
}

// CODE CONSTRUCTION (TS 38.212 sections 5.3.1, 5.3.1.2 and 5.4.1.1)
PolarCode polar_construct(uint32_t k, uint32_t e, unsigned n_max, unsigned n_pc, unsigned n_pc_wm) {
  PolarCode code;
  code.k = k;
  code.e = e;
  code.n_pc = n_pc;
  code.n_pc_wm = n_pc_wm;

  unsigned log2_e = 0;
  while ((1u << log2_e) < e) ++log2_e;
  unsigned n1 = log2_e;
  if (log2_e > 0 && 8ull * e <= 9ull * (1u << (log2_e - 1)) && 16ull * k < 9ull * e) n1 = log2_e - 1;
  unsigned n2 = 0;
  while ((1u << n2) < 8ull * k) ++n2;
  code.log2_n = std::max(std::min({n1, n2, n_max}), 5u);
  const uint32_t n = 1u << code.log2_n;
  code.n = n;

  if (e >= n) {
    code.mode = PolarRateMode::Repeat;
  } else if (16ull * k <= 7ull * e) {
    code.mode = PolarRateMode::Puncture;
  } else {
    code.mode = PolarRateMode::Shorten;
  }

  // Pre-frozen positions
  const std::vector<uint16_t> j = polar_subblock_pattern(n);
  std::vector<uint8_t> pre_frozen(n, 0);
  if (code.mode == PolarRateMode::Puncture) {
    for (uint32_t i = 0; i < n - e; ++i) pre_frozen[j[i]] = 1;
    const uint32_t low = 4ull * e >= 3ull * n ? (3 * n - 2 * e + 3) / 4 : (9 * n - 4 * e + 15) / 16;
    for (uint32_t i = 0; i < low && i < n; ++i) pre_frozen[i] = 1;
  } else if (code.mode == PolarRateMode::Shorten) {
    for (uint32_t i = e; i < n; ++i) pre_frozen[j[i]] = 1;
  }

  // Most reliable positions first
  std::vector<uint16_t> candidates;
  const std::vector<uint16_t>& sequence = polar_reliability();
  for (auto it = sequence.rbegin(); it != sequence.rend(); ++it) {
    if (*it < n && !pre_frozen[*it]) candidates.push_back(*it);
  }
  if (candidates.size() < k + n_pc) {
    throw std::runtime_error("sfec model: polar code with K " + std::to_string(k) + " and E " + std::to_string(e) +
                             " has too few positions");
  }
  code.kind.assign(n, PolarKind::Frozen);
  for (uint32_t i = 0; i < k + n_pc; ++i) code.kind[candidates[i]] = PolarKind::Info;

  // Parity-check positions: the least reliable ones, and the exception of smallest row weight
  for (unsigned i = 0; i < n_pc - n_pc_wm; ++i) {
    const uint16_t position = candidates[k + n_pc - 1 - i];
    code.kind[position] = PolarKind::Pc;
    code.pc.push_back(position);
  }
  if (n_pc_wm > 0) {
    int best = -1;
    for (uint32_t i = 0; i < k; ++i) {
      const uint16_t position = candidates[i];
      if (best < 0 || __builtin_popcount(position) < __builtin_popcount(static_cast<unsigned>(best))) best = position;
    }
    code.kind[best] = PolarKind::Pc;
    code.pc.push_back(static_cast<uint16_t>(best));
    code.wm_position = best;
  }
  std::sort(code.pc.begin(), code.pc.end());
  for (uint32_t i = 0; i < n; ++i) {
    if (code.kind[i] == PolarKind::Info) code.info.push_back(static_cast<uint16_t>(i));
  }
  return code;
}

PolarCode polar_construct_uci(uint32_t a, uint32_t k, uint32_t e) {
  const unsigned n_pc = a <= 19 ? 3 : 0;
  const unsigned n_pc_wm = n_pc > 0 && e + 3 > k + 192 ? 1 : 0;
  return polar_construct(k, e, 10, n_pc, n_pc_wm);
}

// ENCODER
void polar_transform(uint8_t* bits, uint32_t n) {
  for (uint32_t half = 1; half < n; half <<= 1) {
    for (uint32_t i = 0; i < n; ++i) {
      if (!(i & half)) bits[i] ^= bits[i | half];
    }
  }
}

std::vector<uint8_t> polar_encode(const PolarCode& code, const uint8_t* c) {
  std::vector<uint8_t> u(code.n, 0);
  uint8_t y[5] = {};
  uint32_t next = 0;
  for (uint32_t i = 0; i < code.n; ++i) {
    const uint8_t first = y[0];
    y[0] = y[1];
    y[1] = y[2];
    y[2] = y[3];
    y[3] = y[4];
    y[4] = first;
    if (code.kind[i] == PolarKind::Info) {
      u[i] = c[next++] & 1;
      y[0] ^= u[i];
    } else if (code.kind[i] == PolarKind::Pc) {
      u[i] = y[0];
    }
  }
  polar_transform(u.data(), code.n);
  return u;
}

std::vector<uint8_t> polar_rate_match(const PolarCode& code, const uint8_t* d, bool channel_interleave) {
  const std::vector<uint16_t> j = polar_subblock_pattern(code.n);
  std::vector<uint8_t> e(code.e);
  for (uint32_t k = 0; k < code.e; ++k) {
    uint32_t position = k;
    if (code.mode == PolarRateMode::Repeat) position = k % code.n;
    if (code.mode == PolarRateMode::Puncture) position = k + code.n - code.e;
    e[k] = d[j[position]];
  }
  if (!channel_interleave) return e;
  const std::vector<uint32_t> pattern = polar_channel_pattern(code.e);
  std::vector<uint8_t> f(code.e);
  for (uint32_t k = 0; k < code.e; ++k) f[k] = e[pattern[k]];
  return f;
}

// RATE RECOVERY
namespace {

int clamp31(int x) { return std::max(-31, std::min(31, x)); }

}  // namespace

std::vector<int8_t> polar_rate_recover(const PolarCode& code, const int8_t* llrs) {
  const uint32_t n = code.n;
  std::vector<int> buffer(n, 0);
  if (code.mode == PolarRateMode::Shorten) {
    for (uint32_t i = code.e; i < n; ++i) buffer[i] = 31;
  }
  const std::vector<uint32_t> pattern = polar_channel_pattern(code.e);
  std::vector<int> e(code.e);
  for (uint32_t t = 0; t < code.e; ++t) e[pattern[t]] = clamp31(llrs[t]);
  for (uint32_t k = 0; k < code.e; ++k) {
    uint32_t position = k;
    if (code.mode == PolarRateMode::Repeat) position = k % n;
    if (code.mode == PolarRateMode::Puncture) position = k + n - code.e;
    buffer[position] = clamp31(buffer[position] + e[k]);
  }
  const std::vector<uint16_t> j = polar_subblock_pattern(n);
  std::vector<int8_t> lambda(n);
  for (uint32_t i = 0; i < n; ++i) lambda[j[i]] = static_cast<int8_t>(buffer[i]);
  return lambda;
}

// SUCCESSIVE-CANCELLATION LIST DECODER
namespace {

constexpr int kTreeMax = 127;
constexpr int kMetricSum = 4095;
constexpr int kMetricMax = 1023;
constexpr unsigned kList = 8;
constexpr unsigned kRateOneSteps = 7;

int sat_tree(int x) { return std::max(-kTreeMax, std::min(kTreeMax, x)); }

int f_node(int a, int b) {
  const int magnitude = std::min(std::abs(a), std::abs(b));
  return ((a < 0) != (b < 0)) ? -magnitude : magnitude;
}

int g_node(int a, int b, uint8_t beta) { return sat_tree(beta ? b - a : b + a); }

uint8_t hard(int x) { return x < 0 ? 1 : 0; }

enum class NodeType { Split, RateZero, RateOne, Leaf };

// Tree levels are stored flat, level d (2^d values) at offset 2^d - 1. The root's inputs are
// common to every path and kept once in the decoder.
struct Path {
  int metric = 0;
  std::vector<int16_t> alpha;  // LLRs of the node being worked at each depth below the root
  std::vector<uint8_t> beta;   // partial sums of the last finished node of each size
  std::vector<uint8_t> left;   // left-child partial sums held by the node of each size
  std::vector<uint8_t> u;
  uint8_t y[5] = {};
  std::vector<uint16_t> order;  // rate-1 flip order of the current node
};

// A fork candidate: its parent path, its decision and its 12-bit metric
struct Candidate {
  unsigned parent;
  uint8_t u;
  int metric;
};

class ListDecoder {
 public:
  ListDecoder(unsigned log2_n, const uint8_t* kind, const int8_t* lambda, bool crc11, unsigned rate_one_max,
              PolarTrace* trace)
      : log2_n_(log2_n), n_(1u << log2_n), kind_(kind, kind + n_), lambda_(lambda, lambda + n_), crc11_(crc11),
        rate_one_max_(rate_one_max), trace_(trace) {
    has_pc_ = std::any_of(kind_.begin(), kind_.end(), [](uint8_t k) { return k == uint8_t(PolarKind::Pc); });
    Path root;
    root.alpha.assign(n_, 0);
    root.beta.assign(2 * n_, 0);
    root.left.assign(2 * n_, 0);
    root.u.assign(n_, 0);
    paths_.push_back(std::move(root));
  }

  PolarDecodeResult run() {
    decode(log2_n_, 0);
    PolarDecodeResult result;
    const CrcKind crc = crc11_ ? CrcKind::Crc11 : CrcKind::Crc6;
    int chosen = -1;
    int fallback = 0;
    for (unsigned p = 0; p < paths_.size(); ++p) {
      std::vector<uint8_t> bits = info_bits(paths_[p]);
      const bool ok = crc_remainder(bits.data(), bits.size(), crc) == 0;
      result.path_metrics.push_back(static_cast<uint16_t>(paths_[p].metric));
      result.path_crc_ok.push_back(ok);
      if (ok) {
        ++result.crc_paths;
        if (chosen < 0 || paths_[p].metric < paths_[chosen].metric) chosen = static_cast<int>(p);
      }
      if (paths_[p].metric < paths_[fallback].metric) fallback = static_cast<int>(p);
    }
    result.crc_ok = chosen >= 0;
    const Path& best = paths_[chosen >= 0 ? chosen : fallback];
    result.chosen = chosen >= 0 ? chosen : fallback;
    result.bits = info_bits(best);
    result.metric = static_cast<uint16_t>(best.metric);
    result.u = best.u;
    return result;
  }

 private:
  static size_t level(unsigned depth) { return (size_t{1} << depth) - 1; }
  const int16_t* alpha(const Path& path, unsigned depth) const {
    return depth == log2_n_ ? lambda_.data() : path.alpha.data() + level(depth);
  }
  static int16_t* alpha_out(Path& path, unsigned depth) { return path.alpha.data() + level(depth); }
  static uint8_t* beta(Path& path, unsigned depth) { return path.beta.data() + level(depth); }
  static uint8_t* left(Path& path, unsigned depth) { return path.left.data() + level(depth); }

  std::vector<uint8_t> info_bits(const Path& path) const {
    std::vector<uint8_t> bits;
    for (uint32_t i = 0; i < n_; ++i) {
      if (kind_[i] == uint8_t(PolarKind::Info)) bits.push_back(path.u[i]);
    }
    return bits;
  }

  NodeType classify(unsigned depth, uint32_t start) const {
    const uint32_t size = 1u << depth;
    bool all_frozen = true;
    bool all_info = true;
    for (uint32_t i = start; i < start + size; ++i) {
      all_frozen = all_frozen && kind_[i] == uint8_t(PolarKind::Frozen);
      all_info = all_info && kind_[i] == uint8_t(PolarKind::Info);
    }
    if (all_frozen) return NodeType::RateZero;
    if (size == 1) return NodeType::Leaf;
    if (all_info && !has_pc_ && size <= rate_one_max_) return NodeType::RateOne;
    return NodeType::Split;
  }

  void decode(unsigned depth, uint32_t start) {
    switch (classify(depth, start)) {
      case NodeType::RateZero:
        rate_zero(depth, start);
        return;
      case NodeType::Leaf:
        leaf(start);
        return;
      case NodeType::RateOne:
        rate_one(depth, start);
        return;
      case NodeType::Split:
        break;
    }
    const uint32_t half = 1u << (depth - 1);
    for (Path& path : paths_) {
      const int16_t* a = alpha(path, depth);
      int16_t* child = alpha_out(path, depth - 1);
      for (uint32_t i = 0; i < half; ++i) child[i] = static_cast<int16_t>(f_node(a[i], a[i + half]));
    }
    decode(depth - 1, start);
    for (Path& path : paths_) {
      const int16_t* a = alpha(path, depth);
      int16_t* child = alpha_out(path, depth - 1);
      uint8_t* held = left(path, depth);
      std::copy(beta(path, depth - 1), beta(path, depth - 1) + half, held);
      for (uint32_t i = 0; i < half; ++i) child[i] = static_cast<int16_t>(g_node(a[i], a[i + half], held[i]));
    }
    decode(depth - 1, start + half);
    for (Path& path : paths_) {
      uint8_t* out = beta(path, depth);
      const uint8_t* held = left(path, depth);
      const uint8_t* right = beta(path, depth - 1);
      for (uint32_t i = 0; i < half; ++i) {
        out[i] = held[i] ^ right[i];
        out[i + half] = right[i];
      }
    }
  }

  static void rotate(Path& path) {
    const uint8_t first = path.y[0];
    path.y[0] = path.y[1];
    path.y[1] = path.y[2];
    path.y[2] = path.y[3];
    path.y[3] = path.y[4];
    path.y[4] = first;
  }

  // Subtracts the smallest 12-bit sum from every path and saturates at 10 bits
  void normalize() {
    int low = kMetricSum;
    for (const Path& path : paths_) low = std::min(low, path.metric);
    for (Path& path : paths_) path.metric = std::min(kMetricMax, path.metric - low);
    if (trace_ != nullptr) {
      trace_->subtracted += static_cast<uint64_t>(low);
      std::vector<uint16_t> metrics;
      for (const Path& path : paths_) metrics.push_back(static_cast<uint16_t>(path.metric));
      trace_->metrics.push_back(std::move(metrics));
    }
  }

  static int add_cost(int metric, int64_t cost) {
    return static_cast<int>(std::min<int64_t>(kMetricSum, metric + cost));
  }

  void rate_zero(unsigned depth, uint32_t start) {
    const uint32_t size = 1u << depth;
    for (Path& path : paths_) {
      const int16_t* a = alpha(path, depth);
      uint8_t* out = beta(path, depth);
      int64_t cost = 0;
      for (uint32_t i = 0; i < size; ++i) {
        if (a[i] < 0) cost += -a[i];
        out[i] = 0;
        path.u[start + i] = 0;
        rotate(path);
      }
      path.metric = add_cost(path.metric, cost);
    }
    normalize();
  }

  // Keeps the best min(2P, 8) candidates 2p + u, lower number first on equal sums. Each
  // survivor is its parent's state with the candidate's decision applied by apply().
  template <typename Apply>
  void select(const std::vector<Candidate>& candidates, Apply apply) {
    std::vector<unsigned> rank(candidates.size());
    std::iota(rank.begin(), rank.end(), 0u);
    std::stable_sort(rank.begin(), rank.end(),
                     [&](unsigned x, unsigned y) { return candidates[x].metric < candidates[y].metric; });
    const size_t keep = std::min<size_t>(candidates.size(), kList);
    std::vector<unsigned> uses(paths_.size(), 0);
    for (size_t i = 0; i < keep; ++i) ++uses[candidates[rank[i]].parent];
    std::vector<Path> survivors(keep);
    for (size_t i = 0; i < keep; ++i) {
      const Candidate& c = candidates[rank[i]];
      survivors[i] = --uses[c.parent] == 0 ? std::move(paths_[c.parent]) : paths_[c.parent];
      survivors[i].metric = c.metric;
      apply(survivors[i], c);
    }
    if (trace_ != nullptr) {
      std::vector<uint16_t> chosen(rank.begin(), rank.begin() + keep);
      trace_->forks.push_back(std::move(chosen));
    }
    paths_ = std::move(survivors);
  }

  void leaf(uint32_t position) {
    if (kind_[position] == uint8_t(PolarKind::Pc)) {
      for (Path& path : paths_) {
        rotate(path);
        const int a = alpha(path, 0)[0];
        const uint8_t u = path.y[0];
        if (u != hard(a)) path.metric = add_cost(path.metric, std::abs(a));
        path.u[position] = u;
        beta(path, 0)[0] = u;
      }
      normalize();
      return;
    }
    std::vector<Candidate> candidates;
    candidates.reserve(2 * paths_.size());
    for (unsigned p = 0; p < paths_.size(); ++p) {
      const int a = alpha(paths_[p], 0)[0];
      for (uint8_t u = 0; u < 2; ++u) {
        candidates.push_back({p, u, u != hard(a) ? add_cost(paths_[p].metric, std::abs(a)) : paths_[p].metric});
      }
    }
    select(candidates, [&](Path& path, const Candidate& c) {
      rotate(path);
      path.u[position] = c.u;
      beta(path, 0)[0] = c.u;
      path.y[0] ^= c.u;
    });
    normalize();
  }

  void rate_one(unsigned depth, uint32_t start) {
    const uint32_t size = 1u << depth;
    for (Path& path : paths_) {
      const int16_t* a = alpha(path, depth);
      uint8_t* out = beta(path, depth);
      for (uint32_t i = 0; i < size; ++i) out[i] = hard(a[i]);
      path.order.resize(size);
      std::iota(path.order.begin(), path.order.end(), uint16_t{0});
      std::stable_sort(path.order.begin(), path.order.end(),
                       [&](uint16_t x, uint16_t y) { return std::abs(a[x]) < std::abs(a[y]); });
    }
    const unsigned steps = std::min<unsigned>(kRateOneSteps, size);
    for (unsigned t = 0; t < steps; ++t) {
      std::vector<Candidate> candidates;
      candidates.reserve(2 * paths_.size());
      for (unsigned p = 0; p < paths_.size(); ++p) {
        const Path& path = paths_[p];
        candidates.push_back({p, 0, path.metric});
        candidates.push_back({p, 1, add_cost(path.metric, std::abs(alpha(path, depth)[path.order[t]]))});
      }
      select(candidates, [&](Path& path, const Candidate& c) {
        if (c.u) beta(path, depth)[path.order[t]] ^= 1;
      });
      normalize();
    }
    for (Path& path : paths_) {
      std::vector<uint8_t> u(beta(path, depth), beta(path, depth) + size);
      polar_transform(u.data(), size);
      for (uint32_t i = 0; i < size; ++i) {
        path.u[start + i] = u[i];
        rotate(path);
        path.y[0] ^= u[i];
      }
    }
  }

  unsigned log2_n_;
  uint32_t n_;
  std::vector<uint8_t> kind_;
  std::vector<int16_t> lambda_;
  bool crc11_;
  unsigned rate_one_max_;
  bool has_pc_ = false;
  PolarTrace* trace_;
  std::vector<Path> paths_;
};

}  // namespace

PolarDecodeResult polar_decode_scl(unsigned log2_n, const uint8_t* kind, const int8_t* lambda, bool crc11,
                                   PolarTrace* trace, const BuildSizes& sizes) {
  if (!sizes.allowed()) throw std::runtime_error("sfec model: build sizes outside the allowed ones");
  if (log2_n < 1 || log2_n > sizes.pscl_max_log2_n) throw std::runtime_error("sfec model: polar log2 N out of range");
  ListDecoder decoder(log2_n, kind, lambda, crc11, sizes.rate_one_max(), trace);
  return decoder.run();
}

}  // namespace sfec
