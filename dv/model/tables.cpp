#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <mutex>
#include <sstream>
#include <stdexcept>

#include "sfec_model.h"

#ifndef SFEC_BG_DIR
#define SFEC_BG_DIR ""
#endif

namespace sfec {

// LIFTING SIZES
// TS 38.212 table 5.3.2-1: set i holds a_i * 2^j up to 384
static const unsigned kLiftingBase[kNumLiftingSets] = {2, 3, 5, 7, 9, 11, 13, 15};

int lifting_set(unsigned z) {
  for (unsigned set = 0; set < kNumLiftingSets; ++set) {
    for (unsigned value = kLiftingBase[set]; value <= kMaxZ; value *= 2) {
      if (value == z) return static_cast<int>(set);
    }
  }
  return -1;
}

const std::vector<unsigned>& lifting_sizes() {
  static const std::vector<unsigned> sizes = [] {
    std::vector<unsigned> list;
    for (unsigned z = 1; z <= kMaxZ; ++z) {
      if (lifting_set(z) >= 0) list.push_back(z);
    }
    return list;
  }();
  return sizes;
}

// BASE GRAPHS
// The shift coefficients of TS 38.212 tables 5.3.2-2 and 5.3.2-3 are read from the
// py3gpp package's bg1.csv and bg2.csv: row;column;V for sets 0 to 7, row left empty
// when unchanged, two header lines.
std::string base_graph_folder() {
  const char* env = std::getenv("SFEC_BG_DIR");
  if (env != nullptr && env[0] != '\0') return env;
  return SFEC_BG_DIR;
}

namespace {

struct GraphTables {
  BaseGraph graph[2][kNumLiftingSets];
};

void load_graph(GraphTables& tables, unsigned bg) {
  const unsigned rows = bg ? 42 : 46;
  const unsigned columns = bg ? 52 : 68;
  const unsigned entries = bg ? 197 : 316;
  const std::string path = base_graph_folder() + (bg ? "/bg2.csv" : "/bg1.csv");
  std::ifstream file(path);
  if (!file) {
    throw std::runtime_error("sfec model: cannot open base graph table " + path +
                             " (set SFEC_BG_DIR to py3gpp's codes folder)");
  }

  for (unsigned set = 0; set < kNumLiftingSets; ++set) {
    BaseGraph& graph = tables.graph[bg][set];
    graph.rows = rows;
    graph.columns = columns;
    graph.info_columns = bg ? 10 : 22;
    graph.row.assign(rows, {});
  }

  std::string line;
  unsigned line_number = 0;
  unsigned count = 0;
  int row = -1;
  while (std::getline(file, line)) {
    ++line_number;
    if (line_number <= 2) continue;
    if (!line.empty() && line.back() == '\r') line.pop_back();
    if (line.empty()) continue;

    std::vector<std::string> fields;
    std::stringstream stream(line);
    std::string field;
    while (std::getline(stream, field, ';')) fields.push_back(field);
    if (fields.size() < 2 + kNumLiftingSets) {
      throw std::runtime_error("sfec model: malformed line in " + path);
    }

    if (!fields[0].empty()) row = std::stoi(fields[0]);
    const int column = std::stoi(fields[1]);
    if (row < 0 || row >= static_cast<int>(rows) || column < 0 || column >= static_cast<int>(columns)) {
      throw std::runtime_error("sfec model: entry out of range in " + path);
    }
    for (unsigned set = 0; set < kNumLiftingSets; ++set) {
      const int value = std::stoi(fields[2 + set]);
      if (value < 0 || value > 383) throw std::runtime_error("sfec model: bad shift in " + path);
      tables.graph[bg][set].row[row].push_back({static_cast<unsigned>(column), static_cast<unsigned>(value)});
    }
    ++count;
  }

  if (count != entries) {
    throw std::runtime_error("sfec model: " + path + " holds " + std::to_string(count) + " entries, expected " +
                             std::to_string(entries));
  }
  for (unsigned set = 0; set < kNumLiftingSets; ++set) {
    for (const auto& circulants : tables.graph[bg][set].row) {
      for (size_t i = 1; i < circulants.size(); ++i) {
        if (circulants[i].column <= circulants[i - 1].column) {
          throw std::runtime_error("sfec model: columns out of order in " + path);
        }
      }
    }
  }
}

const GraphTables& graph_tables() {
  static GraphTables tables;
  static std::once_flag once;
  std::call_once(once, [] {
    load_graph(tables, 0);
    load_graph(tables, 1);
  });
  return tables;
}

}  // namespace

const BaseGraph& base_graph(unsigned bg, unsigned z_set) {
  if (bg > 1 || z_set >= kNumLiftingSets) throw std::invalid_argument("sfec model: bad base graph or set");
  return graph_tables().graph[bg][z_set];
}

unsigned choose_base_graph(uint32_t tbs, double rate) {
  if (tbs <= 292 || (tbs <= 3824 && rate <= 0.67) || rate <= 0.25) return 1;
  return 0;
}

// CRC
namespace {

struct CrcShape {
  unsigned width;
  uint32_t poly;  // without the x^L term
};

CrcShape crc_shape(CrcKind kind) {
  switch (kind) {
    case CrcKind::Crc6: return {6, 0x21};             // x^6 + x^5 + 1
    case CrcKind::Crc11: return {11, 0x621};          // x^11 + x^10 + x^9 + x^5 + 1
    case CrcKind::Crc16: return {16, 0x1021};         // x^16 + x^12 + x^5 + 1
    case CrcKind::Crc24A: return {24, 0x864CFB};
    case CrcKind::Crc24B: return {24, 0x800063};
    case CrcKind::Crc24C: return {24, 0xB2B117};
  }
  return {0, 0};
}

}  // namespace

unsigned crc_width(CrcKind kind) { return crc_shape(kind).width; }

CrcKind crc_kind(CrcSel sel) {
  switch (sel) {
    case CrcSel::Cb24B: return CrcKind::Crc24B;
    case CrcSel::Tb24A: return CrcKind::Crc24A;
    case CrcSel::Tb16: return CrcKind::Crc16;
  }
  return CrcKind::Crc24B;
}

uint32_t crc_remainder(const uint8_t* bits, size_t count, CrcKind kind, uint32_t init) {
  const CrcShape shape = crc_shape(kind);
  const uint32_t top = 1u << (shape.width - 1);
  const uint32_t mask = (top << 1) - 1;

  // Byte table for the bulk, bit steps for the tail
  struct Table {
    uint32_t entry[256];
  };
  static Table tables[6];
  static std::once_flag once[6];
  const unsigned id = static_cast<unsigned>(kind);
  std::call_once(once[id], [&] {
    for (unsigned byte = 0; byte < 256; ++byte) {
      uint32_t reg = 0;
      for (int bit = 7; bit >= 0; --bit) {
        const uint32_t in = (byte >> bit) & 1u;
        const uint32_t feedback = ((reg & top) != 0) ^ in;
        reg = (reg << 1) & mask;
        if (feedback) reg ^= shape.poly;
      }
      tables[id].entry[byte] = reg;
    }
  });

  uint32_t reg = init & mask;
  size_t i = 0;
  if (shape.width >= 8) {
    for (; i + 8 <= count; i += 8) {
      unsigned byte = 0;
      for (unsigned j = 0; j < 8; ++j) byte = (byte << 1) | (bits[i + j] & 1u);
      const unsigned index = ((reg >> (shape.width - 8)) ^ byte) & 0xFF;
      reg = ((reg << 8) & mask) ^ tables[id].entry[index];
    }
  }
  for (; i < count; ++i) {
    const uint32_t feedback = ((reg & top) != 0) ^ (bits[i] & 1u);
    reg = (reg << 1) & mask;
    if (feedback) reg ^= shape.poly;
  }
  return reg;
}

// MEMORY
void SparseMemory::write(uint64_t addr, const uint8_t* data, size_t count) {
  for (size_t i = 0; i < count;) {
    const uint64_t page = (addr + i) >> kPageBits;
    const size_t offset = (addr + i) & ((1u << kPageBits) - 1);
    const size_t chunk = std::min(count - i, (size_t{1} << kPageBits) - offset);
    auto& storage = pages_[page];
    if (!storage) {
      storage.reset(new uint8_t[size_t{1} << kPageBits]);
      std::memset(storage.get(), 0, size_t{1} << kPageBits);
    }
    std::memcpy(storage.get() + offset, data + i, chunk);
    i += chunk;
  }
}

void SparseMemory::read(uint64_t addr, uint8_t* data, size_t count) const {
  for (size_t i = 0; i < count;) {
    const uint64_t page = (addr + i) >> kPageBits;
    const size_t offset = (addr + i) & ((1u << kPageBits) - 1);
    const size_t chunk = std::min(count - i, (size_t{1} << kPageBits) - offset);
    auto found = pages_.find(page);
    if (found == pages_.end()) {
      std::memset(data + i, 0, chunk);
    } else {
      std::memcpy(data + i, found->second.get() + offset, chunk);
    }
    i += chunk;
  }
}

MemReader SparseMemory::reader() const {
  return [this](uint64_t addr, uint8_t* data, size_t count) { read(addr, data, count); };
}

}  // namespace sfec
