#ifndef QH_MODEL_CHECK_H
#define QH_MODEL_CHECK_H

#include <cstdint>
#include <cstdio>

// shared by the model self-tests, each of which is one translation unit
namespace {

int failures = 0;

#define CHECK(condition, ...)                                   \
  do {                                                          \
    if (!(condition)) {                                         \
      ++failures;                                               \
      std::printf("  FAIL %s:%d: ", __FILE__, __LINE__);       \
      std::printf(__VA_ARGS__);                                 \
      std::printf("\n");                                        \
    }                                                           \
  } while (0)

struct Random {
  uint64_t state;
  explicit Random(uint64_t seed) : state(seed * 0x9e3779b97f4a7c15ull + 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  template <typename Count>
  Count below(Count n) {
    return Count(next() % uint64_t(n));
  }
};

}  // namespace

#endif
