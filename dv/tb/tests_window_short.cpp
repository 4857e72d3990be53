#include <map>
#include <string>

#include "blank_bench.h"
#include "qh_regs.h"

using namespace qh;

// Slots 1 and 2 lose the spectra of their window starts (32 and 64) to cut spectra, so both starts
// wait for the first captured half, spectrum 1,040. Slot 1 is moved from channel 40 to channel 41 at
// boundary 200, after its window's first spectrum and before its close, which makes the window short
// (specification, section Solve and commit, rule 2, and schedule unit document, section Short windows)
// although its start is carried out after the move. Slot 2 is not moved and is solved.
QH_TEST(cov_remap_start_pending, 400000) {
  constexpr uint64_t kRemap = 200, kWhole = 1040;
  CovBench bench(h);
  bench.sample = [&h](uint64_t spectrum, unsigned channel) {
    return channel >= 40 && channel <= 50 ? noise_vector(h.seed(), spectrum, channel, 20) : Vector{};
  };
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 0x6, 1);
  bench.map(40, 1);
  bench.map(50, 2);
  bench.commit_table();
  bench.enable(true);
  for (uint64_t s = 1; s < kWhole; ++s) bench.aborts[s] = {Abort::early_sos, 8};
  SosGate gate(h);
  bench.start(SourceRate::full, 1090);
  if (!bench.wait_boundaries(kRemap, 400000)) fail("stream stalled");
  gate.hold();
  bench.unmap(40);
  bench.map(41, 1);
  bench.commit_table();
  gate.open();
  bench.finish();

  const RecordSummary summary = bench.check_records(true);
  if (summary.complete != 2) fail("expected two complete records");
  std::map<int, const qh_model::Close*> closes;
  for (const qh_model::Close& close : bench.closes) closes[close.slot] = &close;
  for (int slot : {1, 2})
    if (!closes.count(slot)) fail("the model has no close of slot " + num(slot));
  h.log("model: " + qh_model::describe(*closes[1]) + "; " + qh_model::describe(*closes[2]));
  const auto outcome = [&h](unsigned slot) {
    return (h.axil.read(QH_SLOT_STATUS(slot)) & QH_SLOT_STATUS_LAST_OUTCOME_MASK) >> QH_SLOT_STATUS_LAST_OUTCOME_SHIFT;
  };
  const unsigned seen1 = outcome(1), seen2 = outcome(2);
  h.log("LAST_OUTCOME of slot 1 " + num(seen1) + ", of slot 2 " + num(seen2));
  if (seen1 != QH_OUTCOME_SHORT || seen2 != QH_OUTCOME_SOLVED)
    fail("the design did not close slot 1 short and solve slot 2");
  if (closes[1]->outcome != qh_model::Outcome::short_window || closes[2]->outcome != qh_model::Outcome::solved)
    fail("the model did not close slot 1 short and solve slot 2");
  bench.check_outcome_counters();
}
