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

  std::printf("%d passed, %d failed\n", passes, failures);
  return failures == 0 ? 0 : 1;
}
