#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cov_bench.h"
#include "qh_regs.h"

using namespace qh;

namespace {

constexpr unsigned kSpareColumns = 16;
constexpr unsigned kColumns = 32 + kSpareColumns;
constexpr unsigned kClipLimit = 16;

// a matvec alone takes 2,133 cycles at d = 4, and a whole iteration 2,924, so 47 iterations keep the
// solver busy for more than 64 and less than 96 nominal-rate spectra after a solved close
constexpr unsigned kLongSolveIterations = 47;
constexpr uint64_t kBusySpectra = 80;

// slot k's channel, with columns from 32 up kept as spare channels for remaps
unsigned channel_of(unsigned column) { return (37 * column + 11) % kChannels; }

char outcome_letter(qh_model::Outcome outcome) {
  switch (outcome) {
    case qh_model::Outcome::solved: return 'V';
    case qh_model::Outcome::unmapped: return 'U';
    case qh_model::Outcome::short_window: return 'S';
    case qh_model::Outcome::clipped: return 'C';
    case qh_model::Outcome::overrun: return 'O';
  }
  return '?';
}

// generator samples halved so that no sample clips, and a clipping sample on every snapshot of the
// channels listed
std::function<Vector(uint64_t, unsigned)> close_samples(Harness& h, uint64_t spectra, const std::string& test,
                                                        const std::vector<unsigned>& clipping_channels) {
  const std::string folder = scenario_dir();
  const std::string name = test + "_" + std::to_string(h.seed());
  run_python("dv/scenarios/qh_scenarios.py", "cov --seed " + std::to_string(31000 + h.seed()) + " --spectra " +
                                                 std::to_string(spectra + 8) + " --channels " +
                                                 std::to_string(kColumns) + " --out " + folder + " --name " + name);
  auto samples = std::make_shared<SampleFile>();
  samples->load(folder + "/" + name + ".samples", kColumns);
  std::vector<int> column(kChannels, -1);
  for (unsigned c = 0; c < kColumns; ++c) column[channel_of(c)] = int(c);
  std::vector<bool> clipping(kChannels, false);
  for (unsigned channel : clipping_channels) clipping[channel] = true;
  return [samples, column, clipping](uint64_t spectrum, unsigned channel) {
    Vector x{};
    if (column[channel] < 0) return x;
    x = samples->vector(unsigned(spectrum), unsigned(column[channel]));
    for (Complex& sample : x) sample = {sample.re / 2, sample.im / 2};
    if (clipping[channel]) x[5].re = 127;
    return x;
  };
}

// the model's solver is busy for a fixed span after every solved close
void follow_solver(CovBench& bench) {
  auto busy_until = std::make_shared<uint64_t>(0);
  bench.on_model_boundary = [&bench, busy_until](uint64_t boundary) {
    for (const qh_model::Close& close : bench.model.closes())
      if (close.outcome == qh_model::Outcome::solved) *busy_until = boundary + kBusySpectra;
    bench.model.set_solver_busy(boundary < *busy_until);
  };
}

}  // namespace

// one close of every slot, planned so that every outcome pair not met by the other tests follows
// another: V solved, U unmapped, S remapped in the window, G remapped at the boundary after the
// window's last spectrum, C clipped, O overrun
QH_TEST(close_outcome_pairs, 2200000) {
  const std::string plan = "VUOVGOUVOOCGUGCSSGVSOGGSUCVCOSCU";
  constexpr uint64_t kShortRemap = 1000;
  const uint64_t spectra = 31 * 32 + 1024 + 4;

  std::vector<unsigned> clipping;
  for (unsigned slot = 0; slot < 32; ++slot)
    if (plan[slot] == 'C') clipping.push_back(channel_of(slot));
  CovBench bench(h);
  bench.sample = close_samples(h, spectra, "close_outcome_pairs", clipping);
  bench.either_generation = true;
  follow_solver(bench);

  // setup
  h.axil.write(QH_SOLVER_MAX_ITER, kLongSolveIterations);
  h.axil.write(QH_SOLVER_TOLERANCE, 0);
  bench.clip_limit(kClipLimit);
  bench.stale_limit(0);
  bench.export_setup(kExportBase, 0xffffffff, 1);
  for (unsigned slot = 0; slot < 32; ++slot)
    if (plan[slot] != 'U') bench.map(channel_of(slot), slot);
  bench.commit_table();
  bench.enable(true);

  // remaps, each placed one spectrum ahead of the boundary where it takes effect
  std::map<uint64_t, std::vector<unsigned>> remaps;
  for (unsigned slot = 0; slot < 32; ++slot) {
    if (plan[slot] == 'S') remaps[kShortRemap].push_back(slot);
    if (plan[slot] == 'G') remaps[1024 + 32 * slot].push_back(slot);
  }
  // before the first remap only the first and last spectrum of each window need to be captured
  for (uint64_t s = 1; s < 960; ++s)
    if (s % 32 != 0 && s % 32 != 31) bench.aborts[s] = {Abort::early_sos, 1};
  bench.start(SourceRate::nominal_regular, spectra);
  unsigned spare = 32;
  for (const auto& [boundary, slots] : remaps) {
    if (!bench.wait_boundaries(boundary, 4000000)) fail("stream stalled before spectrum " + std::to_string(boundary));
    h.step(64);
    for (unsigned slot : slots) {
      bench.unmap(channel_of(slot));
      bench.map(channel_of(spare++), slot);
    }
    bench.commit_table();
    if (bench.boundaries() != boundary) fail("remap for boundary " + std::to_string(boundary) + " came too late");
  }
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  // a remap at the boundary after the window shows in the model as a short close
  std::string seen, expected;
  for (const qh_model::Close& close : bench.closes) seen += outcome_letter(close.outcome);
  for (char letter : plan) expected += letter == 'G' ? 'S' : letter;
  h.log("model close outcomes " + seen + ", planned " + plan);
  if (seen != expected) fail("model close outcomes differ from the plan, so the pairs were not all reached");

  // the design against the model
  bench.check_outcome_counters();
  for (unsigned slot = 0; slot < 32; ++slot) {
    const uint32_t status = h.axil.read(QH_SLOT_STATUS(slot));
    const unsigned last = (status & QH_SLOT_STATUS_LAST_OUTCOME_MASK) >> QH_SLOT_STATUS_LAST_OUTCOME_SHIFT;
    const unsigned model_outcome = unsigned(bench.closes.at(slot).outcome);
    if (last != model_outcome)
      fail("slot " + std::to_string(slot) + " LAST_OUTCOME " + std::to_string(last) + ", model " +
           std::to_string(model_outcome));
  }
  expect_register(h, QH_CNT_EXPORT_DONE, summary.complete + summary.truncated, "CNT_EXPORT_DONE");
  expect_register(h, QH_CNT_EXPORT_SKIPPED, summary.unmatched_due, "CNT_EXPORT_SKIPPED");
  expect_register(h, QH_CNT_ACM_OVERRUN, 0, "CNT_ACM_OVERRUN");
  if (summary.complete != 32) fail(std::to_string(summary.complete) + " complete records, expected 32");
}
