#include <algorithm>
#include <chrono>
#include <ctime>
#include <cstdio>
#include <random>

#include "sfec_model.h"

namespace {

int failures = 0;
int passes = 0;

void check(bool condition, const char* what) {
  if (condition) {
    ++passes;
  } else {
    ++failures;
    std::printf("FAIL: %s\n", what);
  }
}

// All-zero codeword seen through Gaussian noise, clamped to 6 bits
std::vector<int8_t> noisy_zero_codeword(unsigned length, unsigned z, double mean, double sigma, unsigned seed) {
  std::mt19937 generator(seed);
  std::normal_distribution<double> noise(mean, sigma);
  std::vector<int8_t> input(length);
  for (unsigned k = 0; k < length; ++k) {
    const long value = std::lround(noise(generator));
    input[k] = static_cast<int8_t>(std::clamp<long>(value, -31, 31));
  }
  std::fill(input.begin(), input.begin() + 2 * z, 0);
  return input;
}

// Table contents as a sorted list, so that checks do not depend on entry order
std::vector<std::pair<uint64_t, uint64_t>> table(const sfec::HarqState& harq) {
  std::vector<std::pair<uint64_t, uint64_t>> entries;
  for (const sfec::Region& entry : harq.regions()) entries.emplace_back(entry.begin, entry.end);
  std::sort(entries.begin(), entries.end());
  return entries;
}

using Entries = std::vector<std::pair<uint64_t, uint64_t>>;

void check_poison_table() {
  using sfec::HarqState;
  using sfec::Region;

  // Drop, trims and split
  HarqState harq;
  harq.poison({0x1000, 0x2000});
  harq.poison({0x3000, 0x4000});
  harq.poison({0x5000, 0x6000});
  harq.poison({0x7000, 0x8000});
  harq.release_covered({0x0F00, 0x2100});
  check(table(harq) == Entries{{0x3000, 0x4000}, {0x5000, 0x6000}, {0x7000, 0x8000}}, "clean drops an entry inside it");
  harq.release_covered({0x2F00, 0x3400});
  check(table(harq) == Entries{{0x3400, 0x4000}, {0x5000, 0x6000}, {0x7000, 0x8000}}, "clean trims an entry's start");
  harq.release_covered({0x5C00, 0x6100});
  check(table(harq) == Entries{{0x3400, 0x4000}, {0x5000, 0x5C00}, {0x7000, 0x8000}}, "clean trims an entry's end");
  harq.release_covered({0x7400, 0x7800});
  check(table(harq) == Entries{{0x3400, 0x4000}, {0x5000, 0x5C00}, {0x7000, 0x7400}, {0x7800, 0x8000}},
        "clean strictly inside splits an entry");
  check(!harq.sticky(), "trims and a split with room leave the flag clear");

  // Combining checks against trimmed entries
  check(!harq.blocks_combine({0x3000, 0x3400}), "trimmed start no longer blocks");
  check(harq.blocks_combine({0x33C0, 0x3440}), "one byte of overlap blocks");
  check(!harq.blocks_combine({0x7400, 0x7800}), "the split's gap does not block");
  check(harq.blocks_combine({0x7800, 0x7840}), "the split's upper part blocks");
  check(!harq.blocks_combine({0x4000, 0x5000}), "touching regions do not overlap");

  // Equal region drops, identical entries go together
  harq.poison({0x9000, 0x9400});
  harq.poison({0x9000, 0x9400});
  harq.release_covered({0x9000, 0x9400});
  check(table(harq).size() == 4, "a clean of the same region drops both identical entries");

  // Split without a free entry
  HarqState full;
  for (uint64_t i = 0; i < HarqState::kEntries; ++i) full.poison({0x10000 * i, 0x10000 * i + 0x1000});
  check(full.regions().size() == HarqState::kEntries && !full.sticky(), "eight entries fill the table");
  full.release_covered({0x30400, 0x30800});
  check(full.sticky(), "a split with the table full sets the flag");
  check(table(full).size() == HarqState::kEntries && table(full)[3] == std::make_pair<uint64_t, uint64_t>(0x30000, 0x31000),
        "the entry that could not split stays whole");
  check(full.blocks_combine({0x90000, 0x91000}), "the flag blocks every combining job");

  // Combining jobs not ordered against the decision that set the flag
  check(full.sticky_unordered({0x90000, 0x91000}), "a region clear of the split and its entry is not ordered");
  check(!full.sticky_unordered({0x30800, 0x30900}), "a region inside the unsplit entry is ordered");
  check(!full.sticky_unordered({0x2F000, 0x30500}), "a region over the split is ordered");
  HarqState unordered = full.without_sticky();
  check(!unordered.blocks_combine({0x90000, 0x91000}) && unordered.blocks_combine({0x50000, 0x50100}),
        "without the flag the table still blocks its own entries");
  unordered.release_covered({0x90000, 0x91000});
  unordered.keep_sticky(full);
  check(unordered.sticky() && unordered.sticky_unordered({0x90000, 0x91000}) && !unordered.sticky_unordered({0x30000, 0x30100}),
        "the flag and its cause come back after an unordered job");
  full.clear();
  check(!full.sticky() && full.regions().empty(), "HARQ_CTRL[0] empties the table and clears the flag");
  check(!full.blocks_combine({0x30000, 0x31000}), "nothing blocks after the clear");

  // A split finds room left by a trim of the same clean only if the entry was free before
  HarqState seven;
  for (uint64_t i = 0; i < 7; ++i) seven.poison({0x10000 * i, 0x10000 * i + 0x1000});
  seven.release_covered({0x20400, 0x20800});
  check(!seven.sticky() && seven.regions().size() == HarqState::kEntries, "the eighth entry takes the upper part");

  // Overflow by a ninth poisoning
  HarqState overflow;
  for (uint64_t i = 0; i < HarqState::kEntries + 1; ++i) overflow.poison({0x10000 * i, 0x10000 * i + 0x1000});
  check(overflow.sticky() && overflow.regions().size() == HarqState::kEntries, "a ninth region is not recorded");
  check(!overflow.sticky_unordered({0x80800, 0x80900}) && overflow.sticky_unordered({0x90000, 0x90100}),
        "only a region over the unrecorded one is ordered against the overflow");
  overflow.clear();
  check(!overflow.sticky_unordered({0x90000, 0x90100}), "no unordered check after the clear");
}

void check_write_back_poisoning() {
  using namespace sfec;

  // BG1 Z=16, one block of 832 HARQ bytes, inside a larger poisoned region
  Model block;
  DecodeDescriptor desc;
  desc.tbs = 320;
  desc.base_graph = 0;
  desc.qm = 4;
  desc.layers = 1;
  desc.max_iter = 2;
  desc.harq_writeback = true;
  desc.coded_bits = 1200;
  desc.llr_addr = 0x1000;
  desc.out_addr = 0x8000;
  desc.harq_addr = 0x100000;
  const std::vector<int8_t> llrs(desc.coded_bits, 20);
  block.memory.write(desc.llr_addr, reinterpret_cast<const uint8_t*>(llrs.data()), llrs.size());
  const Region own{0x100000, 0x100000 + 832};

  JobErrors aborted;
  aborted.llr_read = true;
  const auto first = desc.pack();
  JobResult result = block.run_job(RingLdpcDecode, first.data(), 0, aborted);
  check(result.status == Status::AxiError && result.poisoned, "an aborted write-back job poisons its region");
  check(table(block.harq) == Entries{{own.begin, own.end}}, "the aborted job's region is its whole stride");

  DecodeDescriptor retransmission = desc;
  retransmission.rv = 2;
  retransmission.harq_combine = true;
  retransmission.harq_span = 1056;
  const auto second = retransmission.pack();
  result = block.run_job(RingLdpcDecode, second.data(), 1);
  check(result.status == Status::HarqDep && result.writes.empty() && !result.poisoned,
        "a retransmission on the poisoned region is HARQ_DEP and writes nothing");
  check(table(block.harq).size() == 1, "a HARQ_DEP job changes no entry");

  // A combining write-back without errors leaves the table alone
  block.harq.clear();
  block.harq.poison({0x0FF000, 0x100040});
  DecodeDescriptor other = retransmission;
  other.harq_addr = 0x100400;
  const auto third = other.pack();
  result = block.run_job(RingLdpcDecode, third.data(), 2);
  check(result.status != Status::HarqDep && !result.poisoned && table(block.harq).size() == 1,
        "a clean combining write-back neither poisons nor clears");

  // A clean first transmission trims the larger region around it
  block.harq.poison({0x0FF000, 0x120000});
  result = block.run_job(RingLdpcDecode, first.data(), 3);
  check(result.status != Status::AxiError && !result.poisoned, "the clean first transmission does not poison");
  check(table(block.harq) == Entries{{0x0FF000, own.begin}, {0x0FF000, own.begin}, {own.end, 0x120000}},
        "the clean job trims the small region and splits the larger one");
  result = block.run_job(RingLdpcDecode, second.data(), 4);
  check(result.status != Status::HarqDep, "the retransmission then combines");
}

}  // namespace

int main() {
  using namespace sfec;

  // DECODER SPEED, BG1 Z=384, all 46 rows, 8 iterations
  DecodeParams params;
  params.bg = 0;
  params.z = 384;
  params.z_set = static_cast<unsigned>(lifting_set(384));
  params.rows = 46;
  params.max_iter = 8;
  params.early_term = false;
  params.crc_sel = CrcSel::Cb24B;
  params.k_prime = 8448;
  const unsigned length = (22 + params.rows) * params.z;
  const std::vector<int8_t> input = noisy_zero_codeword(length, params.z, 4.0, 6.0, 1);

  double best_ms = 1e9;
  DecodeOutcome outcome;
  for (int run = 0; run < 5; ++run) {
    // Processor time, so that other jobs on a loaded machine do not count
    const std::clock_t start = std::clock();
    outcome = decode_codeword(input.data(), params);
    const std::clock_t stop = std::clock();
    best_ms = std::min(best_ms, 1000.0 * double(stop - start) / CLOCKS_PER_SEC);
  }
  std::printf("BG1 Z=384 46 rows 8 iterations: %.2f ms\n", best_ms);
  check(best_ms < 10.0, "BG1 Z=384 8-iteration decode under 10 ms");
  check(outcome.iterations == 8 && !outcome.converged, "ET off runs max_iter");

  // High-rate case of the throughput target, 5 rows
  params.rows = 5;
  const std::vector<int8_t> short_input = noisy_zero_codeword((22 + 5) * 384, 384, 12.0, 4.0, 2);
  auto start = std::chrono::steady_clock::now();
  outcome = decode_codeword(short_input.data(), params);
  auto stop = std::chrono::steady_clock::now();
  std::printf("BG1 Z=384 5 rows 8 iterations: %.2f ms\n", std::chrono::duration<double, std::milli>(stop - start).count());
  check(outcome.iterations == 8, "ET off, 5 rows, runs max_iter");
  check(std::all_of(outcome.bits.begin(), outcome.bits.end(), [](uint8_t b) { return b == 0; }),
        "clean 5-row input decodes to zeros");

  // ET on a clean all-zero codeword stops after one iteration
  params.early_term = true;
  params.max_iter = 20;
  std::vector<int8_t> clean((22 + 5) * 384, 31);
  std::fill(clean.begin(), clean.begin() + 2 * 384, 0);
  outcome = decode_codeword(clean.data(), params);
  check(outcome.converged && outcome.iterations == 1, "ET stops a clean codeword after iteration 1");

  // Engine layout gives the same result
  const std::vector<int8_t> engine = to_engine_layout(short_input.data(), 384, 27);
  params.early_term = false;
  params.max_iter = 3;
  const DecodeOutcome by_codeword = decode_codeword(short_input.data(), params);
  const DecodeOutcome by_engine = decode_block(engine.data(), params);
  check(by_codeword.bits == by_engine.bits && by_codeword.iterations == by_engine.iterations,
        "engine layout and codeword order agree");

  // Job level: an all-zero TB has zero CRCs, so the all-zero codeword decodes to it
  Model block;
  DecodeDescriptor desc;
  desc.cookie = 0x5A5A;
  desc.tbs = 19992;
  desc.base_graph = 0;
  desc.qm = 4;
  desc.layers = 2;
  desc.max_iter = 6;
  desc.early_term = true;
  desc.harq_writeback = true;
  desc.coded_bits = 30000;
  desc.llr_addr = 0x1001;
  desc.out_addr = 0x200003;
  desc.harq_addr = 0x400000;
  const std::vector<int8_t> llrs(desc.coded_bits, 12);
  block.memory.write(desc.llr_addr, reinterpret_cast<const uint8_t*>(llrs.data()), llrs.size());
  const auto raw = desc.pack();
  const JobResult result = block.run_job(RingLdpcDecode, raw.data(), 7);
  check(result.status == Status::Ok && result.plan.c == 3, "all-zero TB decodes in three blocks");
  check(result.record[0] == 0x5A && result.record[1] == 0x5A && result.record[2] == 0 && result.record[4] == 7,
        "record cookie, status and index");
  check(result.writes.size() == 4 && result.writes[0].data.size() == desc.tbs / 8, "payload and three HARQ writes");
  check(result.writes.size() == 4 && result.writes[1].addr == desc.harq_addr &&
            result.writes[2].addr == desc.harq_addr + 64ull * result.plan.stride_beats,
        "HARQ block addresses");
  uint8_t payload[8];
  block.memory.read(desc.out_addr + desc.tbs / 8 - 4, payload, 8);
  check(payload[3] == 0 && payload[4] == 0 && payload[5] == 0, "payload bytes written, nothing after them");

  check_poison_table();
  check_write_back_poisoning();

  std::printf("%d passed, %d failed\n", passes, failures);
  return failures == 0 ? 0 : 1;
}
