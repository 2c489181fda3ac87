// Top-level test cases
#ifndef FM_TESTS_H
#define FM_TESTS_H

#include <functional>
#include <string>
#include <vector>

#include "fm_sim.h"

namespace fmh {

struct Options {
  std::string test;
  uint64_t seed = 1;
  std::string sw_dir = "build/sw";
  std::string random_dir = "build/harness/random";
  std::string waves;
  std::string cover;
};

struct TestCase {
  std::string name;
  bool large_only;
  // Returns the details printed after PASS, throws TestFailure otherwise
  std::function<std::string(Sim &, const Options &)> body;
};

// The case of this name, with random_N and random_errors_N made up on demand
bool find_test(const std::string &name, TestCase &found);
std::vector<std::string> test_names();

}  // namespace fmh

#endif
