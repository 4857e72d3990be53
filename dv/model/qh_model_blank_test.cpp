#include <cstdint>
#include <cstdio>
#include <initializer_list>

#include "qh_model_blank.h"
#include "qh_model_check.h"
#include "qh_model_cov.h"

using namespace qh_model;

namespace {

BlankConfig enabled(unsigned threshold, unsigned shift, unsigned hold, unsigned run_limit, uint32_t floor) {
  BlankConfig config;
  config.enable = true;
  config.threshold = threshold;
  config.shift = shift;
  config.hold = hold;
  config.run_limit = run_limit;
  config.floor = floor;
  return config;
}

Detector state(uint64_t mean, unsigned kept, unsigned hold = 0, unsigned run = 0) {
  Detector detector;
  detector.mean = mean;
  detector.kept = kept;
  detector.hold = hold;
  detector.run = run;
  detector.seeded = true;
  return detector;
}

const char* name(BlankDecision decision) { return decision_name(decision); }

void expect(const char* step, const Detector& detector, BlankDecision decision, BlankDecision want, uint64_t mean,
            unsigned kept, unsigned hold, unsigned run) {
  CHECK(decision == want && detector.mean == mean && detector.kept == kept && detector.hold == hold &&
            detector.run == run && detector.seeded,
        "%s: %s mean %llu kept %u hold %u run %u, expected %s mean %llu kept %u hold %u run %u", step, name(decision),
        (unsigned long long)detector.mean, detector.kept, detector.hold, detector.run, name(want),
        (unsigned long long)mean, kept, hold, run);
}

void test_power_and_registers() {
  std::printf("snapshot power, bit length and register fields\n");
  Snapshot x{};
  for (Sample& sample : x) sample = {3, 4};
  CHECK(snapshot_power(x) == 800, "power of 32 inputs at 3+4j is %u", snapshot_power(x));
  for (Sample& sample : x) sample = {-128, -128};
  CHECK(snapshot_power(x) == 1u << 20, "full-scale power %u", snapshot_power(x));
  x = Snapshot{};
  x[31] = {-7, 0};
  CHECK(snapshot_power(x) == 49, "power of one input %u", snapshot_power(x));

  const unsigned values[] = {0, 1, 2, 3, 4, 7, 8, 32767, 32768};
  const unsigned lengths[] = {0, 1, 2, 2, 3, 3, 4, 15, 16};
  for (int n = 0; n < 9; ++n)
    CHECK(bit_length(values[n]) == lengths[n], "bit length of %u is %u", values[n], bit_length(values[n]));

  const BlankConfig reset = BlankConfig::from_registers(kBlankControlReset, kBlankRunReset, kBlankFloorReset);
  CHECK(!reset.enable && reset.threshold == 0x80 && reset.shift == 10 && reset.hold == 1 && reset.run_limit == 8 &&
            reset.floor == 0,
        "reset fields enable %d T 0x%x a %u H %u L %u floor %u", reset.enable, reset.threshold, reset.shift,
        reset.hold, reset.run_limit, reset.floor);
  CHECK(reset == BlankConfig{}, "reset values differ from the default configuration");
  const BlankConfig fields = BlankConfig::from_registers(0xF5F3A5C1u, 0xFFFFFF07u, 0xFFFFFFFFu);
  CHECK(fields.enable && fields.threshold == 0xA5 && fields.shift == 3 && fields.hold == 5 &&
            fields.run_limit == 7 && fields.floor == 0x1FFFFF,
        "fields of all-ones registers: T 0x%x a %u H %u L %u floor 0x%x", fields.threshold, fields.shift,
        fields.hold, fields.run_limit, fields.floor);
  CHECK(fields.control() == 0x0503A501u, "control word 0x%08x", fields.control());
}

void test_seed() {
  std::printf("seed\n");
  Detector detector;
  const BlankDecision decision = detector.step(800, enabled(0x80, 10, 1, 8, 0));
  expect("seed on 800", detector, decision, BlankDecision::seeded, 26214400, 1, 0, 0);

  Detector idle = state(1000ull << 15, 7, 2, 3);
  const Detector before = idle;
  BlankConfig off = enabled(0x80, 10, 1, 8, 0);
  off.enable = false;
  CHECK(idle.step(1u << 20, off) == BlankDecision::off && idle == before, "a disabled detector changed");
  Detector unseeded;
  CHECK(unseeded.step(5000, off) == BlankDecision::off && !unseeded.seeded, "a disabled detector seeded");
}

void test_shift_growth() {
  std::printf("averaging shift 1, 2, 2, 3, ... up to a\n");
  // floor at its largest, so that nothing is detected
  const uint64_t full[] = {16777216, 20971520, 24117248, 25296896, 26329088, 27232256, 28022528, 28368272};
  Detector detector;
  detector.step(0, enabled(0x10, 15, 0, 8, 0x1FFFFF));
  for (int n = 0; n < 8; ++n) {
    const BlankDecision decision = detector.step(1024, enabled(0x10, 15, 0, 8, 0x1FFFFF));
    expect("a = 15", detector, decision, BlankDecision::kept, full[n], unsigned(n) + 2, 0, 0);
  }

  const uint64_t capped[] = {16777216, 20971520, 24117248, 26476544, 28246016};
  detector.unseed();
  detector.step(0, enabled(0x10, 2, 0, 8, 0x1FFFFF));
  for (int n = 0; n < 5; ++n) {
    const BlankDecision decision = detector.step(1024, enabled(0x10, 2, 0, 8, 0x1FFFFF));
    expect("a = 2", detector, decision, BlankDecision::kept, capped[n], unsigned(n) + 2, 0, 0);
  }

  detector.unseed();
  detector.step(0, enabled(0x10, 0, 0, 8, 0x1FFFFF));
  for (int n = 0; n < 3; ++n) {
    const BlankDecision decision = detector.step(1024, enabled(0x10, 0, 0, 8, 0x1FFFFF));
    expect("a = 0", detector, decision, BlankDecision::kept, 33554432, unsigned(n) + 2, 0, 0);
  }

  // a falling mean shifts a negative difference, which rounds towards minus infinity (-771.75 to -772)
  const uint64_t falling[] = {16384, 12288, 9216, 8064, 7056, 6174, 5402};
  detector.unseed();
  detector.step(1, enabled(0x80, 15, 0, 8, 0));
  for (int n = 0; n < 7; ++n) {
    const BlankDecision decision = detector.step(0, enabled(0x80, 15, 0, 8, 0));
    expect("falling mean", detector, decision, BlankDecision::kept, falling[n], unsigned(n) + 2, 0, 0);
  }
}

void test_threshold_edge() {
  std::printf("detection on the edge of T x mean[35:12] and of the floor\n");
  // T = 1.0 and mean[35:12] = 16, so the product is 256: P = 2 gives 256, not above it
  Detector detector = state(65536, 100);
  BlankDecision decision = detector.step(2, enabled(0x10, 10, 0, 8, 0));
  CHECK(decision == BlankDecision::kept, "P 2^7 equal to the product: %s", name(decision));
  detector = state(65536, 100);
  decision = detector.step(3, enabled(0x10, 10, 0, 8, 0));
  expect("P one above the edge", detector, decision, BlankDecision::blanked, 65536, 100, 0, 1);

  // T = 17/16 and mean = 65535, so mean[35:12] = 15 and the product is 255: P 2^7 = 256 is one above it,
  // though T x mean in full precision is 2.12
  detector = state(65535, 100);
  decision = detector.step(2, enabled(0x11, 10, 0, 8, 0));
  expect("P 2^7 one above the product", detector, decision, BlankDecision::blanked, 65535, 100, 0, 1);

  // T = 8.0 on a mean of 1000: P 8000 equals 8 x mean, 8001 is above it
  detector = state(1000ull << 15, 40);
  decision = detector.step(8000, enabled(0x80, 10, 0, 8, 0));
  CHECK(decision == BlankDecision::kept, "P = 8 x mean: %s", name(decision));
  detector = state(1000ull << 15, 40);
  decision = detector.step(8001, enabled(0x80, 10, 0, 8, 0));
  CHECK(decision == BlankDecision::blanked, "P = 8 x mean + 1: %s", name(decision));

  // T = 2.0 on a mean of 1000 detects above 2000, and a floor of 5000 holds it off up to 5000
  detector = state(1000ull << 15, 40);
  decision = detector.step(5000, enabled(0x20, 10, 0, 8, 5000));
  CHECK(decision == BlankDecision::kept, "P at the floor: %s", name(decision));
  detector = state(1000ull << 15, 40);
  decision = detector.step(5001, enabled(0x20, 10, 0, 8, 5000));
  CHECK(decision == BlankDecision::blanked, "P one above the floor: %s", name(decision));
  detector = state(1000ull << 15, 40);
  decision = detector.step(2000, enabled(0x20, 10, 0, 8, 0));
  CHECK(decision == BlankDecision::kept, "P = 2 x mean with no floor: %s", name(decision));
}

void test_hold() {
  std::printf("hold countdown and reload\n");
  const BlankConfig config = enabled(0x80, 10, 3, 255, 0);
  const uint64_t mean = 1000ull << 15;
  Detector detector;
  detector.step(1000, config);
  BlankDecision decision = detector.step(20000, config);
  expect("detection", detector, decision, BlankDecision::blanked, mean, 1, 3, 1);
  decision = detector.step(1000, config);
  expect("hold 3", detector, decision, BlankDecision::blanked, mean, 1, 2, 2);
  decision = detector.step(20000, config);
  expect("detection reloads hold", detector, decision, BlankDecision::blanked, mean, 1, 3, 3);
  for (unsigned hold = 3; hold > 0; --hold) {
    decision = detector.step(1000, config);
    expect("hold countdown", detector, decision, BlankDecision::blanked, mean, 1, hold - 1, 6 - hold + 1);
  }
  decision = detector.step(1000, config);
  expect("kept after the hold", detector, decision, BlankDecision::kept, mean, 2, 0, 0);

  const BlankConfig no_hold = enabled(0x80, 10, 0, 255, 0);
  detector = state(mean, 2);
  decision = detector.step(20000, no_hold);
  expect("H = 0", detector, decision, BlankDecision::blanked, mean, 2, 0, 1);
  decision = detector.step(1000, no_hold);
  expect("kept after H = 0", detector, decision, BlankDecision::kept, mean, 3, 0, 0);
}

void test_run_limit() {
  std::printf("run limit, re-seed and L = 0\n");
  const BlankConfig config = enabled(0x80, 10, 0, 2, 0);
  Detector detector;
  detector.step(1000, config);
  BlankDecision decision = detector.step(20000, config);
  expect("run 1", detector, decision, BlankDecision::blanked, 1000ull << 15, 1, 0, 1);
  decision = detector.step(20000, config);
  expect("run 2", detector, decision, BlankDecision::blanked, 1000ull << 15, 1, 0, 2);
  decision = detector.step(20000, config);
  expect("re-seed at L = 2", detector, decision, BlankDecision::reseeded, 20000ull << 15, 1, 0, 0);
  decision = detector.step(20000, config);
  expect("kept on the new level", detector, decision, BlankDecision::kept, 20000ull << 15, 2, 0, 0);

  // a hold snapshot alone at the run limit re-seeds too, on its own power
  const BlankConfig held = enabled(0x80, 10, 5, 2, 0);
  detector.unseed();
  detector.step(1000, held);
  detector.step(20000, held);
  decision = detector.step(900, held);
  expect("hold after one detection", detector, decision, BlankDecision::blanked, 1000ull << 15, 1, 4, 2);
  decision = detector.step(900, held);
  expect("hold at the run limit", detector, decision, BlankDecision::reseeded, 900ull << 15, 1, 0, 0);

  const BlankConfig zero = enabled(0x80, 10, 3, 0, 0);
  detector.unseed();
  detector.step(1000, zero);
  decision = detector.step(20000, zero);
  expect("L = 0 re-seeds", detector, decision, BlankDecision::reseeded, 20000ull << 15, 1, 0, 0);
  decision = detector.step(400000, zero);
  expect("L = 0 re-seeds again", detector, decision, BlankDecision::reseeded, 400000ull << 15, 1, 0, 0);

  Blanker blanker;
  blanker.write_control(enabled(0x80, 10, 3, 0, 0).control());
  blanker.write_run(0);
  blanker.boundary();
  Random random(3);
  for (int n = 0; n < 2000; ++n) blanker.snapshot(n % 32, random.below(1u << 20) + 1);
  CHECK(blanker.blanked() == 0 && blanker.reseeds() > 0, "L = 0: %llu blanked, %llu re-seeds",
        (unsigned long long)blanker.blanked(), (unsigned long long)blanker.reseeds());
}

void test_zero_input() {
  std::printf("all-zero input\n");
  const BlankConfig config = enabled(0x80, 10, 1, 8, 0);
  Detector detector;
  CHECK(detector.step(0, config) == BlankDecision::seeded, "first zero snapshot not a seed");
  for (int n = 0; n < 100; ++n) {
    const BlankDecision decision = detector.step(0, config);
    if (decision != BlankDecision::kept) {
      CHECK(false, "zero snapshot %d %s", n, name(decision));
      break;
    }
  }
  expect("after 101 zero snapshots", detector, BlankDecision::kept, BlankDecision::kept, 0, 101, 0, 0);

  // on a zero mean any power above the floor is a detection
  Detector copy = detector;
  CHECK(copy.step(1, config) == BlankDecision::blanked, "P = 1 on a zero mean not blanked");
  copy = detector;
  CHECK(copy.step(1, enabled(0x80, 10, 1, 8, 1)) == BlankDecision::kept, "P = 1 at a floor of 1 blanked");
}

void test_kept_saturation() {
  std::printf("kept saturates at 2^15\n");
  const BlankConfig config = enabled(0x80, 15, 0, 8, 0);
  // kept 32767 has bit length 15, so s = 15: (2000 - 1000) 2^15 >> 15 = 1000
  Detector detector = state(1000ull << 15, 32767);
  BlankDecision decision = detector.step(2000, config);
  expect("kept 32767", detector, decision, BlankDecision::kept, 32769000, 32768, 0, 0);
  // (65536000 - 32769000) >> 15 = 999
  decision = detector.step(2000, config);
  expect("kept at 2^15", detector, decision, BlankDecision::kept, 32769999, 32768, 0, 0);

  Detector counting;
  counting.step(500, config);
  for (int n = 0; n < 33000; ++n) counting.step(500, config);
  CHECK(counting.kept == kBlankKeptMax && counting.mean == 500ull << 15, "after 33001 snapshots kept %u mean %llu",
        counting.kept, (unsigned long long)counting.mean);
}

// the specification's table of kept snapshots at a steady power S that must follow a seed on a burst of
// r S before a second such burst is detected, at FLOOR 0 and for a of 7 or more
void test_seed_recovery() {
  std::printf("recovery from a seed on a burst, against the specification's table\n");
  const unsigned thresholds[] = {4, 6, 8, 12}, ratios[] = {10, 30, 100, 1000};
  const int table[4][4] = {{7, 5, 5, 4}, {24, 10, 8, 7}, {96, 17, 13, 12}, {-1, 40, 24, 21}};
  for (unsigned shift : {7u, 10u, 15u}) {
    for (int t = 0; t < 4; ++t) {
      for (int r = 0; r < 4; ++r) {
        const uint32_t steady = 1000, burst = ratios[r] * steady;
        const BlankConfig config = enabled(16 * thresholds[t], shift, 0, 255, 0);
        Detector detector;
        detector.step(burst, config);
        int kept = -1;
        for (int n = 0; n <= 1000 && kept < 0; ++n) {
          if (detector.detects(burst, config)) kept = n;
          else if (detector.step(steady, config) != BlankDecision::kept) break;
        }
        CHECK(kept == table[t][r], "a %u T %u r %u: %d kept snapshots, table %d", shift, thresholds[t], ratios[r],
              kept, table[t][r]);
      }
    }
  }
}

// the same rules written over again with divisions, on random states and parameters
void test_against_divisions() {
  std::printf("random steps against a second form of the rules\n");
  Random random(17);
  unsigned steps = 0, blanked = 0, reseeded = 0;
  for (int trial = 0; trial < 2000; ++trial) {
    const BlankConfig config = enabled(random.below(256), random.below(16), random.below(16), random.below(256),
                                       random.below(4) ? 0 : random.below(1u << 21));
    Detector detector;
    uint64_t level = 1 + random.below(1u << 16);
    for (int n = 0; n < 300; ++n, ++steps) {
      if (random.below(50) == 0) level = 1 + random.below(1u << 16);
      uint32_t power = uint32_t(level * (random.below(4000) + 1) / 1000);
      if (random.below(20) == 0) power *= 1 + random.below(40);
      if (power > 1u << 20) power = 1u << 20;

      const Detector before = detector;
      const BlankDecision decision = detector.step(power, config);
      Detector want = before;
      BlankDecision expected;
      if (!before.seeded) {
        want = state(uint64_t(power) * 32768, 1);
        expected = BlankDecision::seeded;
      } else {
        const uint64_t bar = uint64_t(config.threshold) * (before.mean / 4096) / 128;
        const bool detect = power > bar && power > config.floor;
        if ((detect || before.hold > 0) && before.run >= config.run_limit) {
          want = state(uint64_t(power) * 32768, 1);
          expected = BlankDecision::reseeded;
        } else if (detect || before.hold > 0) {
          want.hold = detect ? config.hold : before.hold - 1;
          want.run = before.run + 1;
          expected = BlankDecision::blanked;
        } else {
          unsigned length = 0;
          while ((1u << length) <= before.kept) ++length;
          const unsigned s = length < config.shift ? length : config.shift;
          const int64_t target = int64_t(power) * 32768, divisor = int64_t(1) << s;
          int64_t step = (target - int64_t(before.mean)) / divisor;
          if ((target - int64_t(before.mean)) % divisor < 0) --step;
          want.mean = uint64_t(int64_t(before.mean) + step);
          want.kept = before.kept + 1 > 32768 ? 32768 : before.kept + 1;
          want.run = 0;
          expected = BlankDecision::kept;
        }
      }
      blanked += expected == BlankDecision::blanked;
      reseeded += expected == BlankDecision::reseeded;
      if (decision != expected || detector != want) {
        CHECK(false, "trial %d step %d power %u: %s mean %llu kept %u hold %u run %u, expected %s mean %llu", trial,
              n, power, name(decision), (unsigned long long)detector.mean, detector.kept, detector.hold,
              detector.run, name(expected), (unsigned long long)want.mean);
        return;
      }
    }
  }
  std::printf("  %u steps, %u blanked, %u re-seeded\n", steps, blanked, reseeded);
  CHECK(blanked > 1000 && reseeded > 100, "too few blanks or re-seeds to mean much");
}

void test_blanker() {
  std::printf("register sampling, unseeding and counters\n");
  Blanker blanker;
  const uint32_t on = enabled(0x80, 10, 0, 2, 0).control();

  // a write is seen from the next boundary
  blanker.boundary();
  blanker.write_control(on);
  blanker.write_run(2);
  CHECK(blanker.snapshot(0, 1000) == BlankDecision::off, "enable seen before its boundary");
  blanker.boundary();
  CHECK(blanker.config().enable && blanker.config().run_limit == 2, "enable not sampled at the boundary");
  CHECK(blanker.snapshot(0, 1000) == BlankDecision::seeded, "slot 0 not seeded");
  CHECK(blanker.snapshot(1, 1000) == BlankDecision::seeded, "slot 1 not seeded");
  CHECK(blanker.snapshot(0, 9000) == BlankDecision::blanked, "slot 0 burst not blanked");
  blanker.write_control(enabled(0xF0, 10, 0, 2, 0).control());
  CHECK(blanker.snapshot(0, 9000) == BlankDecision::blanked, "threshold changed inside a spectrum");
  blanker.boundary();
  CHECK(blanker.snapshot(1, 9000) == BlankDecision::kept, "new threshold not sampled");

  // the same enabled value at later boundaries unseeds nothing, a remap unseeds its own slot
  blanker.write_control(on);
  blanker.boundary();
  CHECK(blanker.detector(0).seeded && blanker.detector(1).seeded, "a held enable unseeded");
  blanker.boundary(1u << 1);
  CHECK(blanker.detector(0).seeded && !blanker.detector(1).seeded, "remap of slot 1 unseeded the wrong detectors");
  CHECK(blanker.snapshot(1, 5000) == BlankDecision::seeded, "remapped slot not seeded again");

  // disable keeps the state, and the enable that follows unseeds every slot
  blanker.write_control(on & ~1u);
  blanker.boundary();
  const Detector kept = blanker.detector(0);
  CHECK(blanker.snapshot(0, 1u << 20) == BlankDecision::off && blanker.detector(0) == kept,
        "disabled detector changed");
  blanker.write_control(on);
  CHECK(blanker.detector(0).seeded, "state lost before the enable's boundary");
  blanker.boundary();
  CHECK(!blanker.detector(0).seeded && !blanker.detector(1).seeded, "enable did not unseed");

  // counters: two blanked then a re-seed at L = 2
  Blanker counting;
  counting.write_control(on);
  counting.write_run(2);
  counting.boundary();
  for (uint32_t power : {1000u, 9000u, 9000u, 9000u, 9000u}) counting.snapshot(5, power);
  CHECK(counting.blanked() == 2 && counting.reseeds() == 1, "counters %llu blanked, %llu re-seeds",
        (unsigned long long)counting.blanked(), (unsigned long long)counting.reseeds());
  counting.reset();
  CHECK(counting.blanked() == 0 && !counting.detector(5).seeded && !counting.config().enable, "reset");
}

}  // namespace

int main() {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  test_power_and_registers();
  test_seed();
  test_shift_growth();
  test_threshold_edge();
  test_hold();
  test_run_limit();
  test_zero_input();
  test_kept_saturation();
  test_seed_recovery();
  test_against_divisions();
  test_blanker();
  std::printf(failures ? "qh_model_blank_test: FAIL (%d)\n" : "qh_model_blank_test: PASS\n", failures);
  return failures ? 1 : 0;
}
