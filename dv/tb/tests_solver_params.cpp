#include <cmath>
#include <complex>
#include <map>
#include <optional>
#include <string>

#include "qh_regs.h"
#include "scene_bench.h"

using namespace qh;

namespace {

constexpr unsigned kSettleSpectra = 60;
constexpr uint32_t kFieldMax = 0xFFFF;
constexpr uint32_t kCollapse = 16;       // 2^-12
constexpr uint32_t kAlpha = 4 << 8;      // 4.0

struct Result {
  unsigned rank = 0, iterations = 0, kept = 0;
  bool valid = false;
};

Result decode(uint32_t word) {
  return {word & QH_SLOT_RESULT_RANK_MASK, (word & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT,
          (word & QH_SLOT_RESULT_KEPT_MASK) >> QH_SLOT_RESULT_KEPT_SHIFT, bool(word & QH_SLOT_RESULT_VALID_MASK)};
}

Result log_result(Harness& h, unsigned slot, uint32_t word, const std::string& when) {
  const Result result = decode(word);
  h.log("slot " + num(slot) + " " + when + ": SLOT_RESULT rank " + num(result.rank) + " iterations " +
        num(result.iterations) + " kept " + num(result.kept) + (result.valid ? "" : " (not valid)"));
  return result;
}

void expect_result(const Result& seen, unsigned rank, unsigned iterations, unsigned kept, const std::string& name) {
  if (!seen.valid) fail(name + ": SLOT_RESULT not valid");
  if (seen.rank != rank || seen.iterations != iterations || seen.kept != kept)
    fail(name + ": rank " + num(seen.rank) + ", " + num(seen.iterations) + " iterations, kept " + num(seen.kept) +
         ", expected rank " + num(rank) + ", " + num(iterations) + " iterations, kept " + num(kept));
}

// a written warm-start column has unit norm, while the words of a column never written keep their
// random contents from reset
bool warm_column_written(Harness& h, unsigned slot, unsigned column) {
  double norm = 0;
  for (unsigned i = 0; i < kInputs; ++i) {
    const uint32_t word = h.axil.read(QH_WARM_Q_BASE + 4 * (slot * 128 + column * 32 + i));
    const double re = int16_t(word & 0xffff) / 16384.0, im = int16_t(word >> 16) / 16384.0;
    norm += re * re + im * im;
  }
  return std::abs(std::sqrt(norm) - 1.0) <= 0.01;
}

LaneSpec one_source(double inr_db, uint64_t seed) {
  LaneSpec spec;
  spec.steady.push_back({0.02, 0.58, inr_db});
  spec.seed = seed;
  return spec;
}

}  // namespace

// With one column the first iteration starts from a dropped column, so it cannot converge. The second
// ends the loop once lambda has moved by less than 65535/65536 of itself, which a Rayleigh quotient
// that grows from the basis vector's always meets.
QH_TEST(solver_tolerance_max, 1600000) {
  SceneRun run(h, 1024 + kSettleSpectra);
  run.add(77, 0, one_source(25, 31), "inr25");
  write_solver(h, 1, 8, kFieldMax, kCollapse, kAlpha, SolverOrder::alpha_first);
  run.load_weights();
  run.configure();
  run.start(1024);
  run.finish();
  run.check_records();

  const Result result = log_result(h, 0, h.axil.read(QH_SLOT_RESULT(0)), "after the solve");
  expect_result(result, 1, 2, 1, "TOLERANCE 0xFFFF with one column");
  const auto projected = run.probe_bank(0);
  if (!projected) fail("no projected bank reproduces the probe outputs");
  run.add_version(0, *projected, 1024);
  run.check_held_outputs();
  run.evaluate(0, 1024, {1, 4.0, result.rank, projected, true, -1, 1}, "window0");
}

// COLLAPSE 0xFFFF keeps a column only while its residual is all but 2^-16 of its norm. Column 0 has
// nothing to be projected off and is always kept. Every other column is dropped: in the first
// iteration its product with R leans on the dominant direction as column 0's does, and afterwards its
// basis vector overlaps the dominant eigenvector by far more than 2^-8 in amplitude. So each solve
// keeps column 0 alone through all eight iterations and the rank is 1, for a near-dependent pair
// (slot 0) and for an exactly orthogonal one (slot 2, u = 0.5 and -0.5 on the rows of eight).
QH_TEST(solver_collapse_max, 1600000) {
  constexpr uint64_t kLastEnd = 1088;
  SceneRun run(h, kLastEnd + kSettleSpectra);
  LaneSpec near;
  near.steady = {{0.02, 0.58, 30}, {0.04, 0.595, 24}};
  near.seed = 32;
  LaneSpec orthogonal;
  orthogonal.steady = {{0.5, -0.06, 30}, {-0.5, -0.06, 24}};
  orthogonal.seed = 33;
  const Steering first = steering(0.5, -0.06), second = steering(-0.5, -0.06);
  std::complex<double> overlap = 0;
  for (unsigned i = 0; i < kInputs; ++i) overlap += std::conj(first[i]) * second[i];
  if (std::abs(overlap) > 1e-9) fail("the orthogonal pair overlaps by " + std::to_string(std::abs(overlap)));

  run.add(77, 0, near, "near_pair");
  run.add(180, 2, orthogonal, "orthogonal_pair");
  write_solver(h, 4, 8, 0, kFieldMax, kAlpha, SolverOrder::alpha_first);
  run.load_weights();
  run.configure();
  run.start(1024);
  run.finish();
  run.check_records();
  expect_register(h, QH_CNT_OUTCOME_SOLVED, 2, "CNT_OUTCOME_SOLVED");

  std::map<unsigned, WeightSet> banks;
  for (unsigned slot : {0u, 2u}) {
    const std::string name = slot ? "orthogonal pair" : "near-dependent pair";
    const Result result = log_result(h, slot, h.axil.read(QH_SLOT_RESULT(slot)), name);
    expect_result(result, 1, 8, 1, name);
    if (!warm_column_written(h, slot, 0)) fail(name + ": warm-start column 0 was not written");
    for (unsigned column = 1; column < 4; ++column)
      if (warm_column_written(h, slot, column))
        fail(name + ": warm-start column " + num(column) + " was written, so it was kept");
    const auto projected = run.probe_bank(slot);
    if (!projected) fail(name + ": no projected bank reproduces the probe outputs");
    banks[slot] = *projected;
    run.add_version(slot, *projected, slot ? kLastEnd : 1024);
  }
  run.check_held_outputs();

  // the reference takes the dominant eigenvector alone, as the rule keeps one column
  run.evaluate(0, 1024, {1, 4.0, 1, banks[0], true, 1, 1}, "window0");
  run.evaluate(2, kLastEnd, {1, 4.0, 1, banks[2], true, 1, 1}, "window0");
}

// ALPHA 0xFFFF is 255.996 sigma^2. An interferer of INR x per element gives lambda / sigma^2 of about
// 32 x + 1, so the rule keeps 40 dB and 10 dB (about 330) and rejects 3 dB (about 65). Slot 0 takes
// 40 dB and then 3 dB, so its second commit is of rank 0 and returns it to quiescent weights. Slot 4
// takes 10 dB, and its rank is the reference's. Slot 4's next close falls after the stream ends.
QH_TEST(solver_alpha_max, 3000000) {
  constexpr uint64_t kSecondEnd = 2048, kSlot4End = 4 * 32 + 1024;
  SceneRun run(h, kSecondEnd + kSettleSpectra);
  LaneSpec stepped;
  stepped.steady = {{0.02, 0.58, 40, false, 0, 1023}, {0.02, 0.58, 3, false, 1024}};
  stepped.seed = 34;
  LaneSpec weak = one_source(10, 35);
  weak.steady[0].last = kSlot4End - 1;
  run.add(77, 0, stepped, "inr40_inr3");
  run.add(180, 4, weak, "inr10");
  write_solver(h, 4, 8, 0, kCollapse, kFieldMax, SolverOrder::alpha_first);
  const double alpha = kFieldMax / 256.0;
  run.load_weights();
  run.configure();
  run.start(1024);

  const Result strong = log_result(h, 0, run.wait_solve(0, 1, 1300000), "40 dB window");
  expect_result(strong, 1, 8, strong.kept, "40 dB window");
  const Result ten = log_result(h, 4, run.wait_solve(4, 2, 300000), "10 dB window");
  if (!ten.valid || ten.iterations != 8) fail("10 dB window: SLOT_RESULT not valid or not eight iterations");
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(0));
  if (!(status & QH_SLOT_STATUS_USE_PROJECTED_MASK) || !(status & QH_SLOT_STATUS_ACTIVE_BANK_MASK))
    fail("slot 0 is not on projected bank 1 after its rank-1 commit, SLOT_STATUS " + hex(status));
  const WeightSet first_bank = read_bank(h, 1, 0);

  const Result third = log_result(h, 0, run.wait_solve(0, 3, 1200000), "3 dB window");
  run.finish();
  run.check_records();
  expect_result(third, 0, 8, third.kept, "3 dB window");
  const uint32_t after = h.axil.read(QH_SLOT_STATUS(0));
  h.log("slot 0 SLOT_STATUS after the rank-0 commit " + hex(after));
  if (after & QH_SLOT_STATUS_USE_PROJECTED_MASK) fail("slot 0 still uses projected weights after a rank-0 commit");
  if (!(after & QH_SLOT_STATUS_ACTIVE_BANK_MASK)) fail("the rank-0 commit changed ACTIVE_BANK");
  expect_register(h, QH_CNT_COMMITS_APPLIED, 3, "CNT_COMMITS_APPLIED");
  if (!run.probes_on(0, run.lane(0).quiescent)) fail("channel 77 is not back on its quiescent set");

  std::optional<WeightSet> ten_bank;
  if (ten.rank > 0) {
    ten_bank = run.probe_bank(4);
    if (!ten_bank) fail("10 dB window: no projected bank reproduces the probe outputs");
    run.add_version(4, *ten_bank, kSlot4End);
  } else if (!run.probes_on(4, run.lane(4).quiescent)) {
    fail("10 dB window: rank 0, but channel 180 is not on its quiescent set");
  }
  run.add_version(0, first_bank, 1024);
  run.add_version(0, run.lane(0).quiescent, kSecondEnd);
  run.check_held_outputs();

  // each rank against the reference under the same alpha
  run.evaluate(0, 1024, {4, alpha, strong.rank, first_bank, false, 1, 1}, "window0");
  run.evaluate(0, kSecondEnd, {4, alpha, third.rank, std::nullopt, true, 1, 0}, "window1");
  run.evaluate(4, kSlot4End, {4, alpha, ten.rank, ten_bank, true, 1, std::nullopt}, "window0");
}
