#include <cstdio>
#include <cstring>
#include <string>

#include "env.h"

int main(int argc, char** argv) {
  std::string test;
  std::string cases;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+cases=", 7)) cases = argv[i] + 7;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::stoull(argv[i] + 6);
  }
  Env env(argc, argv, test, seed);
  env.case_dir = cases;
  return run_test(env, test);
}
