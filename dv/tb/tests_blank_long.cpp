#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "blank_bench.h"
#include "forked_run.h"
#include "qh_regs.h"
#include "scene_bench.h"

using namespace qh;
using qh_model::BlankDecision;

namespace {

constexpr unsigned kNint = 4096;
constexpr unsigned kPeriod = kNint / 32;
constexpr uint64_t kSettleSpectra = 60;
constexpr unsigned kChannel = 77;
constexpr unsigned kReferenceChannel = 180;
constexpr double kDmeU = -0.35, kDmeV = 0.45;
constexpr double kSuppressionTarget = -40.0;
constexpr double kAgreement = 1.0;   // dB between a run with bursts and the run without

struct LaneFigures {
  unsigned rank = 0;
  std::vector<double> worst_db;   // per steady source, the worst beam
};

// the solve of the window that ends before window_end: rank, committed set, suppression of every steady
// source, and the reference projector on the model's sums
LaneFigures settle_lane(SceneRun& run, unsigned slot, uint64_t window_end, const std::string& name) {
  Harness& h = run.h;
  const SceneRun::Slotted& lane = run.lane(slot);
  LaneFigures figures;
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(slot));
  if (!(result & QH_SLOT_RESULT_VALID_MASK)) fail(name + ": SLOT_RESULT not valid");
  figures.rank = result & QH_SLOT_RESULT_RANK_MASK;

  std::optional<WeightSet> bank = run.probe_bank(slot);
  if (!bank && !run.probes_on(slot, lane.quiescent)) fail(name + ": probe outputs on neither bank nor quiescent set");
  if (bank && figures.rank == 0) fail(name + ": rank 0 but the channel runs on a projected bank");
  const WeightSet committed = bank ? *bank : lane.quiescent;
  if (bank) run.add_version(slot, *bank, window_end);

  std::string line;
  for (const SteadySource& source : lane.lane->spec().steady) {
    const auto ratio = suppression_db(lane.quiescent, committed, steering(source.u, source.v));
    figures.worst_db.push_back(*std::max_element(ratio.begin(), ratio.end()));
    line += " " + fixed(source.inr_db, 0) + " dB: " + fixed(figures.worst_db.back());
  }
  h.log(name + ": rank " + num(figures.rank) + ", worst-beam suppression per steady source" + line + " dB");
  run.evaluate(slot, window_end,
               {4, 4.0, figures.rank, bank, true, int(lane.lane->spec().steady.size()), std::nullopt}, "window0");
  return figures;
}

struct PairFigures {
  LaneFigures pulsed, reference;
  BlankCounts counts;
};

// slot 0 carries the lane with its pulses and slot 1 the same samples without them, one period later so
// that its window holds the same spectra. Solver at four columns, eight iterations and alpha 4.
PairFigures pulsed_pair(Harness& h, const LaneSpec& spec, const qh_model::BlankConfig& blanking, bool reference) {
  // the run without the copy lasts as long, so that its lane draws the same samples
  const uint64_t end0 = kNint, end1 = kPeriod + kNint;
  SceneRun run(h, end1 + kSettleSpectra);
  const SceneRun::Slotted& pulsed = run.add(kChannel, 0, spec, blanking.enable ? "pulsed_on" : "pulsed_off");
  if (reference) run.add_copy(kReferenceChannel, 1, pulsed, kPeriod, "without_pulses");
  unsigned in_window = 0;
  for (uint64_t n : pulsed.lane->bursts()) in_window += n < end0;
  h.log("pulsed lane: " + num(in_window) + " burst spectra in slot 0's window of " + num(kNint));

  write_solver(h, 4, 8, 0, 16, 4 << 8, SolverOrder::alpha_first);
  run.load_weights();
  write_blank(run.bench, blanking);
  run.configure(kNint);
  run.start(end0);
  run.finish();
  run.check_records();

  PairFigures figures;
  figures.counts = check_blank_counters(run.bench);
  figures.pulsed = settle_lane(run, 0, end0, "with pulses");
  if (reference) figures.reference = settle_lane(run, 1, end1, "without pulses");
  run.check_held_outputs();
  return figures;
}

void hold_agreement(Harness& h, const std::string& name, double with, double without) {
  h.measure(name, with - without, "within " + fixed(kAgreement) + " dB", std::abs(with - without) <= kAgreement);
}

}  // namespace

// One steady interferer at 25 dB and DME at 40 dB, about 2,700 pairs a second, at the reset threshold
// (T = 8). The run with blanking disabled follows a reset and is printed beside.
QH_TEST(blank_dme_one_steady, 11000000) {
  LaneSpec spec;
  spec.steady = {{0.02, 0.58, 25}};
  spec.pulses = {{kDmeU, kDmeV, 40}};
  spec.seed = 51;

  const PairFigures on = pulsed_pair(h, spec, enabled_blanking(), true);
  h.reset();
  const PairFigures off = pulsed_pair(h, spec, qh_model::BlankConfig{}, false);

  const std::string test = h.options().test;
  h.measure(test + ".rank", on.pulsed.rank, "1", on.pulsed.rank == 1);
  h.measure(test + ".suppression_db", on.pulsed.worst_db[0], fixed(kSuppressionTarget, 0),
            on.pulsed.worst_db[0] <= kSuppressionTarget);
  hold_agreement(h, test + ".against_no_pulses_db", on.pulsed.worst_db[0], on.reference.worst_db[0]);
  report(h, test + ".no_pulses_suppression_db", on.reference.worst_db[0]);
  report(h, test + ".blanked", double(on.counts.blanked));
  report(h, test + ".off_rank", off.pulsed.rank, "blanking disabled");
  report(h, test + ".off_suppression_db", off.pulsed.worst_db[0], "blanking disabled");
}

// Four steady interferers at 10 to 40 dB and DME at 40 dB. Their total power is 1.1 times the burst's,
// so the threshold is T = 1.5, which the steady mix, of constant modulus, never reaches by itself.
QH_TEST(blank_dme_four_steady, 5200000) {
  LaneSpec spec;
  spec.steady = {{0.5, -0.06, 40}, {-0.5, -0.06, 30}, {0.74, -0.02, 20}, {-0.74, -0.02, 10}};
  spec.pulses = {{kDmeU, kDmeV, 40}};
  spec.seed = 52;
  const PairFigures on = pulsed_pair(h, spec, enabled_blanking(0x18), true);

  const std::string test = h.options().test;
  h.measure(test + ".rank", on.pulsed.rank, "4", on.pulsed.rank == 4);
  for (size_t k = 0; k < spec.steady.size(); ++k) {
    const std::string source = test + ".source" + num(k);
    report(h, source + "_suppression_db", on.pulsed.worst_db[k], fixed(spec.steady[k].inr_db, 0) + " dB INR");
    hold_agreement(h, source + "_against_no_pulses_db", on.pulsed.worst_db[k], on.reference.worst_db[k]);
  }
  report(h, test + ".no_pulses_rank", on.reference.rank);
  report(h, test + ".blanked", double(on.counts.blanked));
}

// Steady sources at 40, 20, 15 and 10 dB with a 30 dB DME at the reset threshold. The burst lifts the
// total power by about 10% and is not blanked, so this run measures the detection limit.
QH_TEST(blank_weak_dme_beside_steady, 5200000) {
  LaneSpec spec;
  spec.steady = {{0.5, -0.06, 40}, {-0.5, -0.06, 20}, {0.74, -0.02, 15}, {-0.74, -0.02, 10}};
  spec.pulses = {{kDmeU, kDmeV, 30}};
  spec.seed = 53;
  const PairFigures on = pulsed_pair(h, spec, enabled_blanking(), true);

  const std::string test = h.options().test;
  report(h, test + ".rank", on.pulsed.rank);
  report(h, test + ".no_pulses_rank", on.reference.rank);
  report(h, test + ".blanked", double(on.counts.blanked));
  for (size_t k = 0; k < spec.steady.size(); ++k) {
    const std::string source = test + ".source" + num(k);
    report(h, source + "_suppression_db", on.pulsed.worst_db[k], fixed(spec.steady[k].inr_db, 0) + " dB INR");
    report(h, source + "_no_pulses_suppression_db", on.reference.worst_db[k]);
  }
}

namespace {

constexpr uint64_t kWarmUp = 1024;

struct FalseBlanks {
  uint64_t all = 0;       // CNT_BLANKED, as the model has it
  uint64_t settled = 0;   // blanked snapshots from spectrum kWarmUp on
  uint64_t reseeds = 0;
};

// 32 lanes of 4,096 spectra with the window schedule stopped, so only the detectors act. Hold 0 makes
// every blanked snapshot a detection. The specification's rates hold for a settled mean, so the rate is
// taken from spectrum 1,024 on, once the shift has reached a, and the whole run is printed beside it.
FalseBlanks false_blank_run(Harness& h, const LaneSpec& spec, unsigned threshold) {
  constexpr uint64_t kSpectra = 4096;
  SceneRun run(h, kSpectra);
  for (unsigned slot = 0; slot < kSlots; ++slot) {
    LaneSpec lane = spec;
    lane.seed = spec.seed + slot;
    run.add(8 + 7 * slot, slot, lane, "lane" + num(slot));
  }
  write_blank(run.bench, enabled_blanking(threshold, 0));
  run.configure(1024, false);
  CounterWatch watch(run.bench, 2000);
  run.bench.start(SourceRate::full, kSpectra, true);
  run.finish();
  FalseBlanks counts;
  const BlankCounts seen = check_blank_counters(run.bench);
  watch.check();
  counts.all = seen.blanked;
  counts.reseeds = seen.reseeds;
  for (const BlankSeen& decision : run.bench.blank_log)
    counts.settled += decision.decision == BlankDecision::blanked && decision.boundary >= kWarmUp;
  return counts;
}

// the measured share against the specification's probability, within four standard deviations
void hold_rate(Harness& h, const std::string& name, uint64_t count, uint64_t snapshots, double rate) {
  const double expected = rate * double(snapshots);
  const double spread = 4 * std::sqrt(expected) + 1;
  h.log(name + ": " + num(count) + " of " + num(snapshots) + " snapshots blanked, " + fixed(expected, 1) +
        " expected at " + std::to_string(rate));
  h.measure(name, double(count) / double(snapshots), std::to_string(rate), std::abs(double(count) - expected) <= spread);
}

}  // namespace

void report_false_blanks(Harness& h, const FalseBlanks& counts, double rate) {
  const std::string test = h.options().test;
  hold_rate(h, test + ".rate", counts.settled, kSlots * (4096 - kWarmUp), rate);
  report(h, test + ".rate_whole_run", double(counts.all) / double(kSlots * 4095), "first snapshots included");
  report(h, test + ".reseeds", double(counts.reseeds));
}

// noise alone at T = 1.5, where the specification gives 6.3e-3 with the mean over kept snapshots
QH_TEST(blank_false_noise, 5000000) {
  LaneSpec spec;
  spec.seed = 54;
  report_false_blanks(h, false_blank_run(h, spec, 0x18), 6.3e-3);
}

// One dominant noise-like source at 30 dB at the reset threshold T = 8, where the specification gives
// 3.4e-4. Its rms is set to 37, so that P reaches 12 times its mean without clipping, because a
// clipped P could not exceed about 3 times its mean and nothing would be detected.
QH_TEST(blank_false_steady, 5000000) {
  LaneSpec spec;
  spec.steady = {{0.02, 0.58, 30, true}};
  spec.noise_power = 1.35;
  spec.seed = 55;
  report_false_blanks(h, false_blank_run(h, spec, 0x80), 3.4e-4);
}

// Eight slots with one noise-like source at 25 dB and DME from 27 to 45 dB at T = 8, whose detection
// limit is (T - 1) times the steady power, 33.5 dB. The channels are not loaded, so every solve commits
// quiescent weights and the output stays zero.
QH_TEST(blank_level_sweep, 6000000) {
  const std::vector<double> levels = {27, 30, 33, 35, 37, 40, 43, 45};
  const uint64_t last_end = (levels.size() - 1) * kPeriod + kNint;
  SceneRun run(h, last_end + 2);
  for (unsigned slot = 0; slot < levels.size(); ++slot) {
    LaneSpec spec;
    spec.steady = {{0.02, 0.58, 25, true}};
    spec.pulses = {{kDmeU, kDmeV, levels[slot]}};
    spec.seed = 56 + slot;
    run.add(40 + 9 * slot, slot, spec, "dme" + fixed(levels[slot], 0));
  }
  write_blank(run.bench, enabled_blanking());
  run.configure(kNint);
  run.start(kNever);
  run.finish();
  run.check_records();
  check_blank_counters(run.bench);

  const std::string test = h.options().test;
  for (unsigned slot = 0; slot < levels.size(); ++slot) {
    const uint64_t first = slot * kPeriod, end = first + kNint;
    unsigned bursts = 0;
    for (uint64_t n : run.lane(slot).lane->bursts()) bursts += n >= first && n < end;
    const qh_model::Close& close = run.close_of(slot, end);
    unsigned caught = 0;
    for (uint64_t n : close.blanked_spectra) caught += run.lane(slot).lane->bursts().count(n);
    h.log("DME " + fixed(levels[slot], 0) + " dB against 25 dB steady: " + num(caught) + " of " + num(bursts) +
          " burst snapshots blanked, " + num(close.blanked - caught) + " other snapshots blanked");
    report(h, test + ".dme" + fixed(levels[slot], 0) + "_bursts_blanked", bursts ? double(caught) / bursts : 0.0,
           num(bursts) + " bursts");
  }
}

namespace {

struct OnsetFigures {
  unsigned rank = 0;
  double worst_db = 0;
};

}  // namespace

// A 30 dB interferer switches on at spectrum 3,968 of the first window with blanking on at the reset
// values. Its first L snapshots are blanked and the next re-seeds the detector. A run forked just before
// the onset disables blanking, and the next window's suppression must agree with it. Only spectrum 0
// and the spectra from 3,840 on are whole; the others are cut after channel 0 and never reach the
// detector.
QH_TEST(blank_onset, 9800000) {
  constexpr uint64_t kOnset = 3968, kWhole = 3840, kEnd = 2 * kNint;
  SceneRun run(h, kEnd + kSettleSpectra);
  LaneSpec spec;
  spec.steady = {{0.02, 0.58, 30, false, kOnset}};
  spec.seed = 57;
  run.add(kChannel, 0, spec, "onset");
  for (uint64_t n = 1; n < kWhole; ++n) run.bench.aborts[n] = {Abort::early_sos, 1};

  write_solver(h, 4, 8, 0, 16, 4 << 8, SolverOrder::alpha_first);
  run.load_weights();
  const qh_model::BlankConfig blanking = enabled_blanking();
  write_blank(run.bench, blanking);
  run.configure(kNint);
  run.start(kNint);

  // the first window's commit, read once it has applied
  if (!run.bench.wait_boundaries(kOnset - 32, 1000000)) fail("stream stalled before the onset");
  const OnsetFigures unblanked = run_forked<OnsetFigures>(h, "run without blanking", [&] {
    qh_model::BlankConfig off = blanking;
    off.enable = false;
    write_blank(run.bench, off);
    run.finish();
    const LaneFigures figures = settle_lane(run, 0, kEnd, "next window without blanking");
    return OnsetFigures{figures.rank, figures.worst_db[0]};
  });

  if (!run.bench.wait_boundaries(kNint + 40, 1000000)) fail("stream stalled before the first commit");
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(0));
  if (!(status & QH_SLOT_STATUS_USE_PROJECTED_MASK)) fail("the onset window did not commit projected weights");
  const unsigned first_bank = (status & QH_SLOT_STATUS_ACTIVE_BANK_MASK) >> QH_SLOT_STATUS_ACTIVE_BANK_SHIFT;
  run.add_version(0, read_bank(h, first_bank, 0), kNint);
  run.finish();
  run.check_records();
  const BlankCounts counts = check_blank_counters(run.bench);
  const LaneFigures figures = settle_lane(run, 0, kEnd, "next window with blanking");
  run.check_held_outputs();

  const std::string test = h.options().test;
  h.measure(test + ".blanked", double(counts.blanked), "at most " + num(blanking.run_limit), counts.blanked <= blanking.run_limit);
  h.measure(test + ".reseeds", double(counts.reseeds), "1", counts.reseeds == 1);
  h.measure(test + ".rank", figures.rank, num(unblanked.rank), figures.rank == unblanked.rank);
  hold_agreement(h, test + ".against_unblanked_db", figures.worst_db[0], unblanked.worst_db);
  report(h, test + ".suppression_db", figures.worst_db[0]);
  report(h, test + ".unblanked_suppression_db", unblanked.worst_db);
}

// The release 1.0 rate and latency targets with blanking on and bursts on every mapped channel.
// Latency: four interferers at 20 to 35 dB and DME at 40 dB at T = 2.5, rank 4 at eight iterations, one
// beat a cycle up to spectrum 1,000 and the nominal rate from there. Rate: 32 slots with bursts, 1,000
// spectra at the nominal rate with output ready at 80% random.
QH_TEST(blank_release_targets, 3600000) {
  const std::string test = h.options().test;
  {
    SceneRun run(h, 1024 + kSettleSpectra);
    LaneSpec spec;
    spec.steady = {{0.02, 0.58, 30}, {0.04, 0.595, 24}, {-0.45, 0.62, 20}, {0.72, 0.31, 35}};
    spec.pulses = {{kDmeU, kDmeV, 40}};
    spec.seed = 58;
    run.add(kChannel, 0, spec, "four_dme");
    run.bench.rate_at[1000] = SourceRate::nominal_regular;
    write_solver(h, 4, 8, 0, 16, 4 << 8, SolverOrder::alpha_first);
    run.load_weights();
    write_blank(run.bench, enabled_blanking(0x28));
    run.configure();
    run.start(1024);
    run.finish();
    run.check_records();
    check_blank_counters(run.bench);

    const uint32_t result = h.axil.read(QH_SLOT_RESULT(0));
    const unsigned rank = result & QH_SLOT_RESULT_RANK_MASK;
    const unsigned iterations = (result & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT;
    if (rank != 4 || iterations != 8)
      fail("latency measured at rank " + num(rank) + " and " + num(iterations) + " iterations, the target is for 4 and 8");
    const auto first = run.first_new_spectrum(0);
    if (!first) fail("channel " + num(kChannel) + " never left its quiescent set");
    const uint64_t cycles = run.bench.boundary_cycle(*first) - run.bench.boundary_cycle(1024);
    h.log("first spectrum on new weights " + num(*first) + ", " + num(cycles) + " cycles after the window-end boundary");
    h.measure(test + ".close_to_commit_cycles", double(cycles), "40000", cycles <= 40000);
    settle_lane(run, 0, 1024, "four with DME");
    run.check_held_outputs();
  }

  h.reset();
  {
    SceneRun run(h, 1000);
    for (unsigned slot = 0; slot < kSlots; ++slot) {
      LaneSpec spec;
      spec.steady = {{0.02, 0.58, 20, true}};
      spec.pulses = {{kDmeU, kDmeV, 40}};
      spec.seed = 60 + slot;
      run.add(3 + 8 * slot, slot, spec, "lane" + num(slot));
    }
    run.load_weights();
    write_blank(run.bench, enabled_blanking());
    run.configure(1024, false);
    h.sink.set_duty(0.8);
    run.bench.start(SourceRate::nominal_regular, 1000);
    run.finish();
    if (!h.drain(400000)) fail("output did not drain");
    const BlankCounts counts = check_blank_counters(run.bench);
    const uint32_t dropped = h.axil.read(QH_CNT_SPECTRA_DROPPED);
    h.measure(test + ".drops_random_ready_80", dropped, "0", dropped == 0 && h.checker.dropped() == 0);
    h.measure(test + ".spectra_random_ready_80", double(h.checker.matched()), "1000", h.checker.matched() == 1000);
    report(h, test + ".blanked", double(counts.blanked));
  }
}
