#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vformal.h"
#include "verilated.h"

namespace {

uint64_t plusarg(int argc, char** argv, const std::string& name, uint64_t fallback) {
  const std::string prefix = "+" + name + "=";
  for (int index = 1; index < argc; index++) {
    const std::string argument = argv[index];
    if (argument.rfind(prefix, 0) == 0) return std::stoull(argument.substr(prefix.size()));
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto model = std::make_unique<Vformal>(context.get());
  const uint64_t cycles = plusarg(argc, argv, "cycles", 200000);
  std::mt19937_64 random(plusarg(argc, argv, "seed", 1));

  // Free inputs change every cycle. Their ones density changes every 400 cycles, so that
  // both full and empty states are reached, and the chosen values change only in reset.
  uint64_t reset_left = 4;
  int density = 0;
  model->choice = random();
  for (uint64_t cycle = 0; cycle < cycles && !context->gotFinish(); cycle++) {
    if (cycle % 400 == 0) density = static_cast<int>(random() % 3);
    if (cycle % 25000 == 24999) {
      reset_left = 1 + random() % 3;
      model->choice = random();
    }
    uint64_t free = random();
    if (density == 1) free &= random();
    if (density == 2) free |= random();
    model->free = free;
    model->rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    model->clk = 0;
    model->eval();
    context->timeInc(1);
    model->clk = 1;
    model->eval();
    context->timeInc(1);
  }
  model->final();
  std::printf("%llu cycles without a failed assertion\n", static_cast<unsigned long long>(cycles));
  return 0;
}
