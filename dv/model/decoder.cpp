#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "sfec_model.h"

namespace sfec {

namespace {

constexpr int kAppMax = 127;
constexpr int kMsgMax = 31;
constexpr unsigned kGroup = 32;
constexpr unsigned kMaxDegree = 32;

struct Edge {
  unsigned base;   // first codeword bit of the column
  unsigned shift;  // V mod Z
};

// Eight lanes in 16-bit arithmetic, one SSE2 register of baseline x86-64
constexpr unsigned kVector = 8;
typedef int16_t Lanes __attribute__((vector_size(2 * kVector)));
typedef int8_t LaneBytes __attribute__((vector_size(kVector)));

inline Lanes broadcast(int value) { return Lanes{} + static_cast<int16_t>(value); }

inline Lanes saturate(Lanes x, Lanes high, Lanes low) {
  x = x > high ? high : x;
  return x < low ? low : x;
}

inline Lanes load(const int16_t* p) {
  Lanes x;
  std::memcpy(&x, p, sizeof x);
  return x;
}

inline void store(int16_t* p, Lanes x) { std::memcpy(p, &x, sizeof x); }

}  // namespace

unsigned engine_groups(unsigned z) { return (z + kGroup - 1) / kGroup; }

std::vector<int8_t> to_engine_layout(const int8_t* codeword, unsigned z, unsigned columns) {
  const unsigned lanes = engine_groups(z) * kGroup;
  std::vector<int8_t> engine(size_t{columns} * lanes, 0);
  for (unsigned column = 0; column < columns; ++column) {
    std::memcpy(&engine[size_t{column} * lanes], codeword + size_t{column} * z, z);
  }
  return engine;
}

std::vector<int8_t> from_engine_layout(const int8_t* engine, unsigned z, unsigned columns) {
  const unsigned lanes = engine_groups(z) * kGroup;
  std::vector<int8_t> codeword(size_t{columns} * z);
  for (unsigned column = 0; column < columns; ++column) {
    std::memcpy(&codeword[size_t{column} * z], engine + size_t{column} * lanes, z);
  }
  return codeword;
}

DecodeParams decode_params(const JobPlan& plan) {
  DecodeParams params;
  params.bg = plan.bg;
  params.z = plan.z;
  params.z_set = plan.z_set;
  params.rows = plan.rows;
  params.max_iter = plan.desc.max_iter;
  params.early_term = plan.desc.early_term;
  params.crc_sel = plan.crc_sel;
  params.k_prime = plan.k_prime;
  return params;
}

DecodeOutcome decode_block(const int8_t* engine, const DecodeParams& params) {
  const BaseGraph& graph = base_graph(params.bg, params.z_set);
  const std::vector<int8_t> codeword = from_engine_layout(engine, params.z, graph.info_columns + params.rows);
  return decode_codeword(codeword.data(), params);
}

// LAYERED NORMALIZED MIN-SUM
DecodeOutcome decode_codeword(const int8_t* input, const DecodeParams& params) {
  const unsigned z = params.z;
  if (params.bg > 1 || lifting_set(z) != static_cast<int>(params.z_set)) {
    throw std::invalid_argument("sfec model: Z is not in the given lifting set");
  }
  const BaseGraph& graph = base_graph(params.bg, params.z_set);
  if (params.rows < 1 || params.rows > graph.rows) throw std::invalid_argument("sfec model: bad row count");
  if (params.max_iter < 1 || params.max_iter > 20) throw std::invalid_argument("sfec model: bad iteration limit");
  if (params.k_prime < 1 || params.k_prime > graph.info_columns * z) {
    throw std::invalid_argument("sfec model: bad K'");
  }

  const unsigned columns = graph.info_columns + params.rows;
  const unsigned groups = engine_groups(z);
  const unsigned lanes = groups * kGroup;

  // Rows in use
  std::vector<Edge> edges;
  std::vector<unsigned> row_start(params.rows + 1, 0);
  for (unsigned m = 0; m < params.rows; ++m) {
    row_start[m] = static_cast<unsigned>(edges.size());
    for (const Circulant& circulant : graph.row[m]) {
      if (circulant.column >= columns) throw std::logic_error("sfec model: row reaches an unloaded column");
      edges.push_back({circulant.column * z, circulant.shift % z});
    }
    if (graph.row[m].size() > kMaxDegree) throw std::logic_error("sfec model: row degree");
  }
  row_start[params.rows] = static_cast<unsigned>(edges.size());

  std::vector<int16_t> app(size_t{columns} * z);
  for (size_t k = 0; k < app.size(); ++k) app[k] = input[k];
  const unsigned vectors = lanes / kVector;
  std::vector<LaneBytes> messages(edges.size() * vectors, LaneBytes{});

  // Per-lane row state; signs, parity and changes are masks of 0 or -1
  std::vector<int16_t> old_app(kMaxDegree * lanes);
  std::vector<int16_t> q(kMaxDegree * lanes);
  std::vector<Lanes> min1(vectors), min2(vectors), min_index(vectors), sign(vectors), parity(vectors);
  const Lanes app_max = broadcast(kAppMax);
  const Lanes app_min = broadcast(-kAppMax);
  const Lanes msg_max = broadcast(kMsgMax);
  const Lanes zero{};

  DecodeOutcome outcome;
  outcome.bits.resize(params.k_prime);
  auto hard_decisions = [&] {
    for (unsigned k = 0; k < params.k_prime; ++k) outcome.bits[k] = app[k] < 0;
  };

  for (unsigned iteration = 1; iteration <= params.max_iter; ++iteration) {
    bool syndrome_even = true;
    bool sign_changed = false;

    for (unsigned m = 0; m < params.rows; ++m) {
      const unsigned first = row_start[m];
      const unsigned degree = row_start[m + 1] - first;
      for (unsigned g = 0; g < vectors; ++g) {
        min1[g] = app_max;
        min2[g] = app_max;
        min_index[g] = zero;
        sign[g] = zero;
      }

      // Read, subtract and track two minima
      for (unsigned c = 0; c < degree; ++c) {
        const Edge& edge = edges[first + c];
        int16_t* a = &old_app[size_t{c} * lanes];
        std::memcpy(a, &app[edge.base + edge.shift], sizeof(int16_t) * (z - edge.shift));
        std::memcpy(a + (z - edge.shift), &app[edge.base], sizeof(int16_t) * edge.shift);
        std::fill(a + z, a + lanes, 0);
        const LaneBytes* r = &messages[size_t{first + c} * vectors];
        int16_t* qc = &q[size_t{c} * lanes];
        const Lanes index = broadcast(static_cast<int>(c));
        for (unsigned g = 0; g < vectors; ++g) {
          const Lanes value = saturate(load(a + g * kVector) - __builtin_convertvector(r[g], Lanes), app_max, app_min);
          const Lanes negative = value < zero;
          const Lanes magnitude = negative ? -value : value;
          const Lanes low = min1[g];
          const Lanes second = magnitude > low ? magnitude : low;
          min2[g] = second < min2[g] ? second : min2[g];
          min_index[g] = magnitude < low ? index : min_index[g];
          min1[g] = magnitude < low ? magnitude : low;
          sign[g] ^= negative;
          store(qc + g * kVector, value);
        }
      }

      // Scaled magnitudes
      for (unsigned g = 0; g < vectors; ++g) {
        const Lanes low = (min1[g] * 3) >> 2;
        const Lanes high = (min2[g] * 3) >> 2;
        min1[g] = low > msg_max ? msg_max : low;
        min2[g] = high > msg_max ? msg_max : high;
      }

      // New messages and APP write-back
      for (unsigned g = 0; g < vectors; ++g) parity[g] = zero;
      Lanes changed = zero;
      for (unsigned c = 0; c < degree; ++c) {
        const Edge& edge = edges[first + c];
        const int16_t* a = &old_app[size_t{c} * lanes];
        int16_t* qc = &q[size_t{c} * lanes];
        LaneBytes* r = &messages[size_t{first + c} * vectors];
        const Lanes index = broadcast(static_cast<int>(c));
        for (unsigned g = 0; g < vectors; ++g) {
          const Lanes old_value = load(qc + g * kVector);
          const Lanes magnitude = min_index[g] == index ? min2[g] : min1[g];
          const Lanes negative = sign[g] ^ (old_value < zero);
          const Lanes message = negative ? -magnitude : magnitude;
          const Lanes value = saturate(old_value + message, app_max, app_min);
          r[g] = __builtin_convertvector(message, LaneBytes);
          const Lanes value_negative = value < zero;
          parity[g] ^= value_negative;
          changed |= value_negative ^ (load(a + g * kVector) < zero);
          store(qc + g * kVector, value);
        }
        std::memcpy(&app[edge.base + edge.shift], qc, sizeof(int16_t) * (z - edge.shift));
        std::memcpy(&app[edge.base], qc + (z - edge.shift), sizeof(int16_t) * edge.shift);
      }

      // Lanes at or above Z read zero and keep zero messages, so they never flip or add parity
      Lanes odd = zero;
      for (unsigned g = 0; g < vectors; ++g) odd |= parity[g];
      for (unsigned l = 0; l < kVector; ++l) {
        syndrome_even = syndrome_even && odd[l] == 0;
        sign_changed = sign_changed || changed[l] != 0;
      }
    }

    if (params.trace) params.trace(iteration, app.data());

    outcome.iterations = iteration;
    if (params.early_term && syndrome_even && !sign_changed) {
      hard_decisions();
      if (crc_remainder(outcome.bits.data(), outcome.bits.size(), crc_kind(params.crc_sel)) == 0) {
        outcome.converged = true;
        return outcome;
      }
    }
  }

  hard_decisions();
  return outcome;
}

}  // namespace sfec
