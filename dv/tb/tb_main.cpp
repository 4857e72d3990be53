#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"

int main(int argc, char** argv) {
  qh::Options options;
  bool list = false;
  bool list_cycles = false;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--test") && n + 1 < argc) options.test = argv[++n];
    else if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) options.seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--trace") && n + 1 < argc) options.trace = argv[++n];
    else if (!std::strcmp(argv[n], "--verbose")) options.verbose = true;
    else if (!std::strcmp(argv[n], "--list")) list = true;
    else if (!std::strcmp(argv[n], "--list-cycles")) list_cycles = true;
  }

  if (list) {
    for (const auto& test : qh::test_registry()) std::printf("%s\n", test.name.c_str());
    return 0;
  }
  if (list_cycles) {
    for (const auto& test : qh::test_registry())
      std::printf("%s %llu\n", test.name.c_str(), (unsigned long long)test.watchdog);
    return 0;
  }

  const qh::TestCase* test = nullptr;
  for (const auto& candidate : qh::test_registry())
    if (candidate.name == options.test) test = &candidate;
  if (!test) {
    std::printf("TEST FAILED %s: no such test\n", options.test.c_str());
    return 2;
  }

  std::printf("running %s seed %llu\n", test->name.c_str(), (unsigned long long)options.seed);
  std::string reason;
  try {
    qh::Harness harness(options, argc, argv);
    harness.set_watchdog(test->watchdog);
    harness.reset();
    test->body(harness);

    // an open match would leave the deliveries behind it unchecked
    qh::require(!harness.checker.undecided(),
                "a flagged spectrum was still matched to several copies at the end, so later deliveries went unchecked");
    if (!harness.misses().empty()) {
      reason = "missed target";
      for (const auto& miss : harness.misses()) reason += " " + miss;
    }
  } catch (const qh::TestFailure& failure) {
    reason = failure.what();
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }

  if (!reason.empty()) {
    std::printf("TEST FAILED %s: %s\n", test->name.c_str(), reason.c_str());
    return 1;
  }
  std::printf("TEST PASSED %s\n", test->name.c_str());
  return 0;
}
