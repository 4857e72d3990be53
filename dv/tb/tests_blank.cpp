#include <algorithm>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vqh_top.h"
#include "blank_bench.h"
#include "forked_run.h"
#include "qh_regs.h"

using namespace qh;
using qh_model::BlankDecision;

namespace {

constexpr unsigned kNint = 1024;
constexpr int kQuiet = 12;
constexpr int kBurst = 100;

// quiet noise on the channels given, and exact vectors or bursts where placed
class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : seed_(seed) {}
  void quiet(unsigned channel, int amplitude = kQuiet) { quiet_[channel] = amplitude; }
  void steady(unsigned channel, const Vector& x) { steady_[channel] = x; }
  void burst(uint64_t spectrum, unsigned channel) { bursts_.insert({spectrum, channel}); }
  void set(uint64_t spectrum, unsigned channel, const Vector& x) { exact_[{spectrum, channel}] = x; }
  bool is_burst(uint64_t spectrum, unsigned channel) const { return bursts_.count({spectrum, channel}) > 0; }

  Vector at(uint64_t spectrum, unsigned channel) const {
    auto exact = exact_.find({spectrum, channel});
    if (exact != exact_.end()) return exact->second;
    if (is_burst(spectrum, channel)) return noise_vector(seed_ + 1, spectrum, channel, kBurst);
    auto steady = steady_.find(channel);
    if (steady != steady_.end()) return steady->second;
    auto quiet = quiet_.find(channel);
    return quiet == quiet_.end() ? Vector{} : noise_vector(seed_, spectrum, channel, quiet->second);
  }

  void attach(CovBench& bench) const {
    bench.sample = [this](uint64_t spectrum, unsigned channel) { return at(spectrum, channel); };
  }

 private:
  uint64_t seed_;
  std::map<unsigned, int> quiet_;
  std::map<unsigned, Vector> steady_;
  std::set<std::pair<uint64_t, unsigned>> bursts_;
  std::map<std::pair<uint64_t, unsigned>, Vector> exact_;
};

// spectra that only fill windows are cut by an early sos after their first channels
void cut(CovBench& bench, uint64_t first, uint64_t last, unsigned channels = 1) {
  for (uint64_t s = first; s <= last; ++s) bench.aborts[s] = {Abort::early_sos, channels};
}

// clip limit off, the given slots exported on every close
void common_setup(CovBench& bench, uint32_t exported) {
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, exported, 1);
}

void count_decisions(const CovBench& bench, const std::string& name) {
  std::map<BlankDecision, unsigned> counts;
  for (const BlankSeen& seen : bench.blank_log) ++counts[seen.decision];
  std::string line;
  for (const auto& [decision, count] : counts) line += " " + std::string(qh_model::decision_name(decision)) + " " + num(count);
  bench.h.log(name + ": model decisions" + line);
}

// records exact and complete, the outcome and blanking counters, and the counter reads
RecordSummary final_checks(CovBench& bench, CounterWatch* watch, const std::string& name) {
  const RecordSummary summary = bench.check_records(true);
  bench.h.log(name + ": " + num(summary.complete) + " records exact, " + num(summary.truncated) + " truncated, " +
              num(summary.unmatched_due) + " missing");
  if (summary.truncated || summary.unmatched_due || summary.abandoned) fail(name + ": an export was not complete");
  bench.check_outcome_counters();
  if (watch) watch->check();
  count_decisions(bench, name);
  return summary;
}

const BlankSeen* decision_of(const CovBench& bench, uint64_t boundary, unsigned channel) {
  for (const BlankSeen& seen : bench.blank_log)
    if (seen.boundary == boundary && seen.channel == channel) return &seen;
  return nullptr;
}

}  // namespace

// Channel 255 on slot 0 alone at one beat a cycle, so each decision arrives after its half has been
// handed over and the ACM reads the slot's blanked bit at its first row. Bursts fall on random spectra
// of the first 200, whose snapshots close into slot 0's window with the whole spectra before the close.
QH_TEST(blank_last_channel_peak, 600000) {
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 1);
  stimulus.quiet(255);
  unsigned bursts = 0;
  for (uint64_t s = 1; s < 200; ++s)
    if (h.uniform() < 0.15) stimulus.burst(s, 255), ++bursts;
  stimulus.attach(bench);

  common_setup(bench, 1);
  write_blank(bench, enabled_blanking());
  bench.map(255, 0);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 200, kNint - 9);
  CounterWatch watch(bench);
  bench.start(SourceRate::full, kNint + 2);
  bench.finish();
  final_checks(bench, &watch, "blank_last_channel_peak");

  const qh_model::Close& close = bench.closes.front();
  h.log("slot 0 window: " + qh_model::describe(close) + ", " + num(bursts) + " bursts placed");
  if (close.blanked == 0 || close.snapshots + close.blanked != 208)
    fail("the window did not take the planned snapshots and blanks");
}

// 32 slots at one beat a cycle, so that every other boundary finds no free half. A blanked snapshot
// shortens the pass by a slot, so bursts fall on 3% of the snapshots, about one a spectrum, which keeps
// the pass longer than a spectrum. With hold 0 a burst is blanked alone. The bursts put a blanked
// captured snapshot before a quiet uncaptured one, and a quiet captured one before a blanked uncaptured
// one, in the windows of slots 0 to 3, whose records must be exact.
QH_TEST(blank_across_overrun, 900000) {
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 2);
  auto channel_of = [](unsigned slot) { return 8 + 7 * slot; };
  std::vector<std::pair<uint64_t, uint64_t>> whole = {{0, 127}, {992, 1130}};
  for (unsigned slot = 0; slot < kSlots; ++slot) {
    stimulus.quiet(channel_of(slot));
    for (const auto& [first, last] : whole)
      for (uint64_t s = first; s <= last; ++s)
        if (h.uniform() < 0.03) stimulus.burst(s, channel_of(slot));
  }
  stimulus.attach(bench);

  common_setup(bench, 0xf);
  write_blank(bench, enabled_blanking(0x80, 0));
  for (unsigned slot = 0; slot < kSlots; ++slot) bench.map(channel_of(slot), slot);
  bench.commit_table();
  bench.enable(true);
  // the overrun poll needs about 25 cycles of every spectrum, so the cut ones keep eight channels
  cut(bench, 128, 991, 8);
  CounterWatch watch(bench, 600);
  bench.start(SourceRate::full, 1131, true);
  bench.finish();
  final_checks(bench, &watch, "blank_across_overrun");

  // the planned meetings, in the windows whose records were compared
  unsigned blanked_then_quiet = 0, quiet_then_blanked = 0;
  for (unsigned slot = 0; slot < 4; ++slot)
    for (const auto& [first, last] : whole)
      for (uint64_t s = std::max<uint64_t>(first, 32 * slot); s < last && s + 1 < 32 * slot + kNint; ++s) {
        if (bench.overrun_at(s) || !bench.overrun_at(s + 1)) continue;
        const bool now = stimulus.is_burst(s, channel_of(slot)), next = stimulus.is_burst(s + 1, channel_of(slot));
        blanked_then_quiet += now && !next;
        quiet_then_blanked += !now && next;
      }
  h.log("captured burst before a quiet overrun spectrum: " + num(blanked_then_quiet) +
        ", captured quiet before a burst in an overrun spectrum: " + num(quiet_then_blanked));
  if (!blanked_then_quiet || !quiet_then_blanked) fail("the overrun meetings were not reached");
}

// Slot 0 moves between channel 255, quiet, and channel 200, 36 times stronger in power, at the boundary
// right after channel 255's beat 3. A write-back of channel 255's snapshot that survived the unseed
// would make channel 200's first snapshot a detection, where the unseeded detector seeds on it.
QH_TEST(blank_remap_after_beat3, 700000) {
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 3);
  stimulus.quiet(255, 10);
  stimulus.quiet(200, 60);
  for (uint64_t s = 1; s < 120; ++s)
    if (h.uniform() < 0.3) stimulus.burst(s, 255);
  stimulus.attach(bench);

  common_setup(bench, 1);
  write_blank(bench, enabled_blanking());
  bench.map(255, 0);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 121, kNint - 9);
  CounterWatch watch(bench, 200);
  bench.start(SourceRate::full, kNint + 2);

  unsigned channel = 255, critical = 0;
  for (uint64_t boundary = 6; boundary < 120; boundary += 6) {
    if (!bench.wait_boundaries(boundary, 200000)) fail("stream stalled");
    h.step(300);
    const unsigned next = channel == 255 ? 200 : 255;
    critical += channel == 255;
    bench.unmap(channel);
    bench.map(next, 0);
    bench.commit_table();
    channel = next;
  }
  bench.finish();
  final_checks(bench, &watch, "blank_remap_after_beat3");

  // every remap from channel 255 must leave channel 200's first snapshot seeding the detector
  unsigned seeded = 0;
  for (uint64_t boundary = 6; boundary < 120; boundary += 12) {
    const BlankSeen* first = decision_of(bench, boundary, 200);
    if (!first) fail("no decision for channel 200 at boundary " + num(boundary));
    seeded += first->decision == BlankDecision::seeded;
  }
  h.log(num(critical) + " remaps at the boundary after channel 255's beat 3, " + num(seeded) +
        " first snapshots of channel 200 seeded in the model");
  if (seeded != critical) fail("the model did not seed on every first snapshot after a remap");
}

// Slots 0 and 1 on channels 0 and 1. Spectra 1 to 300 are cut by an early sos after channel 0, so slot
// 0's snapshots come 4 cycles apart, the closest two of one slot can be. From 301 to 600 they are cut
// after channel 1, and seven times the two channels swap slots at the restart one cycle after channel
// 1's beat 3, so the slot that held channel 1 takes channel 0 four cycles later and must seed.
QH_TEST(blank_restart_same_slot, 500000) {
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 4);
  for (unsigned channel : {0u, 1u}) {
    stimulus.quiet(channel, 10);
    for (uint64_t s = 1; s <= 600; ++s)
      if (h.uniform() < 0.3) stimulus.burst(s, channel);
  }
  stimulus.attach(bench);

  common_setup(bench, 0x3);
  write_blank(bench, enabled_blanking());
  bench.map(0, 0);
  bench.map(1, 1);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 1, 300, 1);
  cut(bench, 301, 600, 2);
  // slot 1's window starts in a captured spectrum
  bench.aborts.erase(32);
  cut(bench, 601, kNint - 9, 1);
  CounterWatch watch(bench, 40);
  SosGate gate(h);
  bench.start(SourceRate::full, 1061);

  std::vector<std::pair<uint64_t, unsigned>> swaps;   // spectrum whose end remaps, slot that held channel 1
  bool swapped = false;
  for (uint64_t spectrum = 320; spectrum < 600; spectrum += 40) {
    if (!bench.wait_boundaries(spectrum - 2, 200000)) fail("stream stalled");
    gate.hold();
    const uint64_t held = bench.boundaries();
    bench.unmap(0);
    bench.unmap(1);
    bench.map(0, swapped ? 0 : 1);
    bench.map(1, swapped ? 1 : 0);
    const uint64_t open = h.cycle() + 12;
    TimedWrite commit(bench, QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK, open + 4, open + 5,
                      [](qh_model::CovModel& m) { m.commit_shadow(); }, [&h] { h.model.slot_commit(); });
    gate.open_at(open);
    if (!bench.wait_boundaries(held + 2, 2000)) fail("stream stalled after the remap");
    commit.check();
    if (bench.boundary_cycle(held) != open || bench.boundary_cycle(held + 1) != open + 8)
      fail("the restart after spectrum " + num(held) + " did not follow channel 1's beat 3 at once");
    swaps.push_back({held, swapped ? 0u : 1u});
    swapped = !swapped;
  }
  gate.open();
  bench.finish();
  final_checks(bench, &watch, "blank_restart_same_slot");

  for (const auto& [held, slot] : swaps) {
    const BlankSeen* first = decision_of(bench, held + 1, 0);
    if (!first || first->slot != int(slot) || first->decision != BlankDecision::seeded)
      fail("the model did not seed slot " + num(slot) + " on channel 0 after the remap at boundary " + num(held + 1));
  }
  h.log(num(swaps.size()) + " remaps at a restart one cycle after the slot's beat 3");
}

namespace {

// exact powers: S = 800 and multiples
const Vector kSteady = flat_vector(3, 4);       // 800
const Vector kFour = flat_vector(6, 8);         // 3200
const Vector kTen = flat_vector(9, 13);         // 8000

// T = 8, a = 10, H = 0, L = 8, FLOOR 0
qh_model::BlankConfig baseline() { return enabled_blanking(0x80, 0); }

struct ParamTrial {
  std::string name;
  uint32_t address;
  std::function<uint32_t(const qh_model::BlankConfig&)> value;
  std::function<void(qh_model::CovModel&, uint32_t)> model;
  bool start_disabled = false;
  std::vector<Vector> snapshots;   // channel 0 from the trial's spectrum on
  unsigned critical = 0;           // which of them tells the two placements apart
  BlankDecision seen, unseen;
};

std::vector<ParamTrial> param_trials() {
  auto control = [](qh_model::BlankConfig config) { return config.control(); };
  auto write_control = [](qh_model::CovModel& m, uint32_t value) { m.write_blank_control(value); };
  std::vector<ParamTrial> trials;
  trials.push_back({"THRESHOLD 8 to 2", QH_BLANK_CONTROL,
                    [control](qh_model::BlankConfig c) { c.threshold = 0x20; return control(c); }, write_control, false,
                    {kFour}, 0, BlankDecision::blanked, BlankDecision::kept});
  trials.push_back({"FLOOR 0 to 9000", QH_BLANK_FLOOR, [](const qh_model::BlankConfig&) { return 9000u; },
                    [](qh_model::CovModel& m, uint32_t value) { m.write_blank_floor(value); }, false, {kTen}, 0,
                    BlankDecision::kept, BlankDecision::blanked});
  trials.push_back({"HOLD 0 to 3", QH_BLANK_CONTROL,
                    [control](qh_model::BlankConfig c) { c.hold = 3; return control(c); }, write_control, false,
                    {kTen, kSteady}, 1, BlankDecision::blanked, BlankDecision::kept});
  trials.push_back({"RUN 8 to 0", QH_BLANK_RUN, [](const qh_model::BlankConfig&) { return 0u; },
                    [](qh_model::CovModel& m, uint32_t value) { m.write_blank_run(value); }, false, {kTen}, 0,
                    BlankDecision::reseeded, BlankDecision::blanked});
  trials.push_back({"SHIFT 10 to 0", QH_BLANK_CONTROL,
                    [control](qh_model::BlankConfig c) { c.shift = 0; return control(c); }, write_control, false,
                    {kFour, kTen}, 1, BlankDecision::kept, BlankDecision::blanked});
  trials.push_back({"ENABLE 1 to 0", QH_BLANK_CONTROL,
                    [control](qh_model::BlankConfig c) { c.enable = false; return control(c); }, write_control, false,
                    {kTen}, 0, BlankDecision::off, BlankDecision::blanked});
  trials.push_back({"ENABLE 0 to 1", QH_BLANK_CONTROL,
                    [control](qh_model::BlankConfig c) { c.enable = true; return control(c); }, write_control, true,
                    {kSteady, kTen}, 1,
                    BlankDecision::blanked, BlankDecision::seeded});
  return trials;
}

}  // namespace

// Channel 0 on slot 0 starts its snapshot at each boundary, and channel 255 on slot 2 has one in flight
// there. Each field is changed by a write that takes effect in the cycle of a boundary's sos, which
// that boundary must see, and again one cycle later, which only the next boundary may see. Each trial's snapshots make the two placements decide one
// snapshot differently. Then THRESHOLD is changed between beats 1 and 2 of channel 100 on slot 1,
// whose snapshot must still use the value sampled at its boundary.
QH_TEST(blank_param_change_boundary, 900000) {
  const std::vector<ParamTrial> trials = param_trials();
  constexpr uint64_t kFirst = 16, kSpacing = 16, kSettle = 8;
  static_assert(kSettle + 4 < kSpacing, "a trial's snapshots must end before the next settles");
  Stimulus stimulus(h.seed() * 100 + 5);
  const uint64_t mid_spectrum = kFirst + 2 * trials.size() * kSpacing;
  stimulus.steady(0, kSteady);
  stimulus.steady(100, kSteady);
  stimulus.steady(255, kSteady);
  for (size_t n = 0; n < 2 * trials.size(); ++n)
    for (size_t k = 0; k < trials[n / 2].snapshots.size(); ++k) stimulus.set(kFirst + n * kSpacing + k, 0, trials[n / 2].snapshots[k]);
  stimulus.set(mid_spectrum, 100, kFour);
  stimulus.set(mid_spectrum + 1, 100, kFour);

  CovBench bench(h);
  stimulus.attach(bench);
  common_setup(bench, 0x3);
  write_blank(bench, baseline());
  bench.map(0, 0);
  bench.map(100, 1);
  bench.map(255, 2);
  bench.commit_table();
  bench.enable(true);
  cut(bench, mid_spectrum + 8, kNint - 9, 1);
  CounterWatch watch(bench, 300);
  SosGate gate(h);
  bench.start(SourceRate::full, kNint + 40);

  std::vector<std::pair<uint64_t, const ParamTrial*>> placed;
  for (size_t n = 0; n < 2 * trials.size(); ++n) {
    const ParamTrial& trial = trials[n / 2];
    const bool seen = n % 2 == 0;
    const uint64_t spectrum = kFirst + n * kSpacing;

    // Blanking off and on again ahead of the settling spectra, so every trial starts from a detector
    // seeded on S, whatever the one before left.
    qh_model::BlankConfig start = baseline();
    for (uint64_t hold : {spectrum - kSettle - 1, spectrum - kSettle}) {
      if (!bench.wait_boundaries(hold, 400000)) fail("stream stalled");
      gate.hold();
      start.enable = hold == spectrum - kSettle && !trial.start_disabled;
      write_blank(bench, start);
      gate.open();
    }

    if (!bench.wait_boundaries(spectrum, 400000)) fail("stream stalled");
    gate.hold();
    if (bench.boundaries() != spectrum) fail("held at boundary " + num(bench.boundaries()) + ", planned " + num(spectrum));
    const uint32_t value = trial.value(start);
    const uint64_t open = h.cycle() + 12;
    const uint64_t effect = seen ? open : open + 1;
    auto model = trial.model;
    TimedWrite write(bench, trial.address, value, effect, effect, [model, value](qh_model::CovModel& m) { model(m, value); });
    gate.open_at(open);
    if (!h.wait([&] { return write.done(); }, 200)) fail(trial.name + ": write not answered");
    if (!bench.wait_boundaries(spectrum + 1, 4000)) fail("stream stalled after the write");
    write.check();
    if (bench.boundary_cycle(spectrum) != open) fail("boundary " + num(spectrum) + " not at the planned cycle");
    h.log(trial.name + (seen ? " in the cycle of the sos" : " one cycle after the sos") + " of boundary " + num(spectrum));
    placed.push_back({spectrum, &trial});
  }

  // THRESHOLD to 2 between beats 1 and 2 of channel 100
  if (!bench.wait_boundaries(mid_spectrum, 400000)) fail("stream stalled");
  gate.hold();
  write_blank(bench, baseline());
  const uint64_t open = h.cycle() + 12;
  qh_model::BlankConfig lower = baseline();
  lower.threshold = 0x20;
  const uint32_t lowered = lower.control();
  TimedWrite mid(bench, QH_BLANK_CONTROL, lowered, open + 4 * 100 + 2, open + 4 * 100 + 2,
                 [lowered](qh_model::CovModel& m) { m.write_blank_control(lowered); });
  gate.open_at(open);
  if (!bench.wait_boundaries(mid_spectrum + 2, 4000)) fail("stream stalled after the write");
  if (!h.wait([&] { return mid.done(); }, 200)) fail("the write inside channel 100 was not answered");
  mid.check();
  gate.open();
  bench.finish();
  final_checks(bench, &watch, "blank_param_change_boundary");

  // the model's own decisions must show that each placement mattered
  for (size_t n = 0; n < placed.size(); ++n) {
    const auto& [spectrum, trial] = placed[n];
    const BlankDecision want = n % 2 == 0 ? trial->seen : trial->unseen;
    const BlankSeen* seen = decision_of(bench, spectrum + trial->critical, 0);
    const BlankDecision got = seen ? seen->decision : BlankDecision::off;
    if (got != want)
      fail(trial->name + (n % 2 == 0 ? " at the sos" : " after the sos") + ": model decision " +
           qh_model::decision_name(got) + ", planned " + qh_model::decision_name(want));
  }
  const BlankSeen* inside = decision_of(bench, mid_spectrum, 100);
  const BlankSeen* after = decision_of(bench, mid_spectrum + 1, 100);
  if (!inside || inside->decision != BlankDecision::kept || !after || after->decision != BlankDecision::blanked)
    fail("the write inside channel 100's snapshot did not act from the next boundary in the model");
}

namespace {

const Vector kBurstHundred = flat_vector(30, 40);   // 80000, 100 S

// kept snapshots of power S after a seed on r S before a burst of r S is detected, from the model's detector
unsigned fewest_kept(const qh_model::BlankConfig& config, uint32_t steady, uint32_t burst) {
  qh_model::Detector detector;
  detector.seed(burst);
  for (unsigned kept = 0; kept < 4096; ++kept) {
    if (detector.detects(burst, config)) return kept;
    if (detector.step(steady, config) != BlankDecision::kept) fail("the steady power is itself a candidate");
  }
  fail("a burst is never detected after a seed on a burst");
}

enum class Seed { enable, remap, reseed };

struct SeedCase {
  Seed kind;
  unsigned kept;   // steady snapshots between the seed and the probing burst
  uint64_t seed_spectrum = 0;
  int slot = 0;
};

}  // namespace

// A seed taken on a burst of 100 S, by an enable, a remap and a re-seed at the run limit, each followed
// by k snapshots of S and a second burst. At T = 8 the specification gives 13 as the fewest kept
// snapshots after which the burst is detected, so the burst after 12 must be kept and the one after 13
// blanked. Channel 1 carries the cases on slots 0 and 1, and spectra are cut after channel 1.
QH_TEST(blank_seed_on_burst, 700000) {
  const qh_model::BlankConfig config = baseline();
  const unsigned figure = fewest_kept(config, 800, 80000);
  h.log("fewest kept snapshots of S after a seed on 100 S before a burst of 100 S is detected, at T = 8: " + num(figure) +
        " by the model's detector, 13 in the specification");
  if (figure != 13) fail("the model's detector gives " + num(figure) + " where the specification gives 13");

  std::vector<SeedCase> cases = {{Seed::enable, 12}, {Seed::enable, 13}, {Seed::remap, 12},
                                 {Seed::remap, 13},  {Seed::reseed, 12}, {Seed::reseed, 13}};
  qh_model::BlankConfig off = config;
  off.enable = false;

  // the spectra of each case, and the register actions, each taken while the stream waits at an sos
  Stimulus stimulus(h.seed() * 100 + 6);
  stimulus.steady(1, kSteady);
  std::map<uint64_t, std::function<void(CovBench&)>> actions;
  uint64_t spectrum = 8;
  int slot = 0;
  for (SeedCase& c : cases) {
    if (c.kind == Seed::reseed) {
      // settled on S, then L blanked bursts and the one that re-seeds
      spectrum += 24;
      for (unsigned n = 0; n <= config.run_limit; ++n) stimulus.set(spectrum++, 1, kBurstHundred);
      c.seed_spectrum = spectrum - 1;
    } else {
      c.seed_spectrum = spectrum;
      stimulus.set(spectrum++, 1, kBurstHundred);
    }
    if (c.kind == Seed::enable) {
      actions[c.seed_spectrum - 4] = [off](CovBench& bench) { write_blank(bench, off); };
      actions[c.seed_spectrum] = [config](CovBench& bench) { write_blank(bench, config); };
    } else if (c.kind == Seed::remap) {
      slot = 1 - slot;
      actions[c.seed_spectrum] = [slot](CovBench& bench) {
        bench.unmap(1);
        bench.map(1, unsigned(slot));
        bench.commit_table();
      };
    }
    c.slot = slot;
    spectrum += c.kept;
    stimulus.set(spectrum, 1, kBurstHundred);
    spectrum += 8;
  }

  CovBench bench(h);
  stimulus.attach(bench);
  common_setup(bench, 0x3);
  write_blank(bench, off);
  bench.map(1, 0);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 0, kNint - 9, 2);
  // the windows of slots 0 and 1 start in captured spectra, ahead of every remap
  bench.aborts.erase(0);
  bench.aborts.erase(32);
  CounterWatch watch(bench, 50);
  SosGate gate(h);
  bench.start(SourceRate::full, kNint + 40);
  for (const auto& [boundary, action] : actions) {
    if (!bench.wait_boundaries(boundary, 200000)) fail("stream stalled");
    gate.hold();
    if (bench.boundaries() != boundary) fail("held at boundary " + num(bench.boundaries()) + ", planned " + num(boundary));
    action(bench);
    gate.open();
  }
  bench.finish();
  final_checks(bench, &watch, "blank_seed_on_burst");

  for (const SeedCase& c : cases) {
    const char* kind = c.kind == Seed::enable ? "enable" : c.kind == Seed::remap ? "remap" : "re-seed";
    const BlankSeen* seed = decision_of(bench, c.seed_spectrum, 1);
    const BlankDecision want_seed = c.kind == Seed::reseed ? BlankDecision::reseeded : BlankDecision::seeded;
    if (!seed || seed->decision != want_seed || seed->slot != c.slot)
      fail(std::string(kind) + " case: the burst at boundary " + num(c.seed_spectrum) + " did not seed slot " + num(c.slot));
    const BlankSeen* probe = decision_of(bench, c.seed_spectrum + 1 + c.kept, 1);
    const BlankDecision want = c.kept >= figure ? BlankDecision::blanked : BlankDecision::kept;
    if (!probe || probe->decision != want)
      fail(std::string(kind) + " case: the burst after " + num(c.kept) + " kept snapshots was " +
           (probe ? qh_model::decision_name(probe->decision) : "not decided") + ", expected " + qh_model::decision_name(want));
    h.log(std::string(kind) + " on a burst at boundary " + num(c.seed_spectrum) + ", slot " + num(c.slot) +
          ": burst after " + num(c.kept) + " kept snapshots " + qh_model::decision_name(probe->decision));
  }
  report(h, h.options().test + ".kept_before_detection", figure, "T = 8, bursts of 100 S");
}

namespace {

constexpr uint64_t kMeasureFrom = 991;
constexpr uint64_t kMeasureSpectra = 68;   // past slot 0's close and hand-over

unsigned shortest_channel(unsigned slot) { return 8 + 7 * slot; }

// spectrum period in cycles, from one sos to the next
void set_period(Harness& h, CovBench& bench, uint64_t period) {
  h.source.sos_gate = [&bench, period](Harness& harness) {
    return bench.boundaries() == 0 || harness.cycle() >= bench.boundary_cycle(bench.boundaries() - 1) + period;
  };
}

}  // namespace

// 32 slots at N_int 1024. Spectra up to 990 are cut after eight channels, which carry no mapped
// channel. From 991 on every spectrum is whole, with its sos a fixed period after the one before.
// Runs forked at 991 with blanking disabled find, by a binary search over 68 spectra that take slot 0's
// close and its export, the shortest period that no boundary finds without a free half. The run
// itself then enables blanking, with bursts on every slot, and goes on at that period through the
// closes of slots 0 to 2, which must see no ACM overrun.
QH_TEST(blank_shortest_spectrum_32_slots, 2400000) {
  Stimulus stimulus(h.seed() * 100 + 7);
  for (unsigned slot = 0; slot < kSlots; ++slot) {
    stimulus.quiet(shortest_channel(slot));
    for (uint64_t s = kMeasureFrom; s < kMeasureFrom + 140; ++s)
      if (h.uniform() < 0.1) stimulus.burst(s, shortest_channel(slot));
  }
  CovBench bench(h);
  stimulus.attach(bench);
  common_setup(bench, 0x7);
  for (unsigned slot = 0; slot < kSlots; ++slot) bench.map(shortest_channel(slot), slot);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 1, kMeasureFrom - 1, 8);
  SosGate gate(h);
  bench.start(SourceRate::full, kMeasureFrom + 140, true);
  if (!bench.wait_boundaries(kMeasureFrom, 400000)) fail("stream stalled");
  gate.hold();
  if (bench.boundaries() != kMeasureFrom) fail("held at boundary " + num(bench.boundaries()));

  auto overruns_at = [&](uint64_t period) {
    return run_forked<uint32_t>(h, "run at a period of " + num(period), [&] {
      const uint32_t before = h.axil.read(QH_CNT_ACM_OVERRUN);
      set_period(h, bench, period);
      if (!bench.wait_boundaries(kMeasureFrom + kMeasureSpectra, 200000)) fail("stream stalled");
      return h.axil.read(QH_CNT_ACM_OVERRUN) - before;
    });
  };
  uint64_t failing = kBeatsPerSpectrum, passing = 1536;
  if (overruns_at(passing) != 0) fail("ACM overruns at the nominal period of 1,536 cycles");
  if (overruns_at(failing) == 0) fail("no ACM overrun at one beat a cycle, so the search has no lower end");
  while (passing - failing > 1) {
    const uint64_t period = (passing + failing) / 2;
    const uint32_t overruns = overruns_at(period);
    h.log("period " + num(period) + " cycles, blanking disabled: " + num(overruns) + " ACM overruns in " +
          num(kMeasureSpectra) + " spectra");
    (overruns ? failing : passing) = period;
  }
  h.log("shortest period without an ACM overrun, blanking disabled: " + num(passing) + " cycles");

  write_blank(bench, enabled_blanking());
  const uint32_t before = h.axil.read(QH_CNT_ACM_OVERRUN);
  set_period(h, bench, passing);
  CounterWatch watch(bench, 400);
  bench.finish();
  h.source.sos_gate = nullptr;
  final_checks(bench, &watch, "blank_shortest_spectrum_32_slots");
  const uint32_t overruns = h.axil.read(QH_CNT_ACM_OVERRUN) - before;
  if (bench.model.counters().snapshots_blanked == 0) fail("no snapshot was blanked");
  h.measure(h.options().test + ".acm_overruns", overruns, "0 at a period of " + num(passing), overruns == 0);
  report(h, h.options().test + ".shortest_period_cycles", double(passing), "blanking disabled");
}

namespace {

// enable toggled and every field changed inside the windows of slots 0 and 1, each write clear of a
// boundary in a whole spectrum, with bursts on a quarter of the snapshots
void mode_changes_mid_window(Harness& h) {
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 8);
  for (unsigned channel : {20u, 21u}) {
    stimulus.quiet(channel);
    for (uint64_t s = 1; s < 300; ++s)
      if (h.uniform() < 0.25) stimulus.burst(s, channel);
  }
  stimulus.attach(bench);
  common_setup(bench, 0x3);
  write_blank(bench, enabled_blanking());
  bench.map(20, 0);
  bench.map(21, 1);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 300, kNint - 9, 8);
  CounterWatch watch(bench, 500);
  bench.start(SourceRate::full, kNint + 36);

  qh_model::BlankConfig config = enabled_blanking();
  std::vector<std::pair<uint64_t, std::function<void()>>> changes = {
      {30, [&] { config.enable = false; }},  {50, [&] { config.enable = true; }},
      {70, [&] { config.threshold = 0x30; }}, {90, [&] { config.shift = 3; }},
      {110, [&] { config.hold = 4; }},       {130, [&] { config.run_limit = 3; }},
      {150, [&] { config.floor = 3000; }},   {170, [&] { config.enable = false; }},
      {190, [&] { config.enable = true; }},  {210, [&] { config = enabled_blanking(); }},
  };
  for (auto& [spectrum, change] : changes) {
    if (!bench.wait_boundaries(spectrum, 400000)) fail("stream stalled");
    h.step(200);
    change();
    write_blank(bench, config);
  }
  // BLANK_LIMIT below the blanked count of slot 0's window, then back before its close
  if (!bench.wait_boundaries(230, 400000)) fail("stream stalled");
  h.step(200);
  bench.blank_limit(2);
  if (!bench.wait_boundaries(250, 400000)) fail("stream stalled");
  h.step(200);
  bench.blank_limit(QH_BLANK_LIMIT_VALUE_MASK);
  bench.finish();
  final_checks(bench, &watch, "mode changes mid-window");
}

// Slot 1's close spectrum is aborted after its snapshot, so the close rides with the next window's start
// on a burst, which must close the old window with its own counts and leave the new one empty with one
// blanked snapshot. Slot 2's close spectrum carries a burst, which counts in the closing window. Hold
// is 0, so each burst is blanked alone.
void close_and_start_on_blanked(Harness& h) {
  constexpr uint64_t kClose1 = 32 + kNint - 1, kClose2 = 64 + kNint - 1, kNextClose1 = kClose1 + kNint;
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 9);
  stimulus.quiet(30);
  stimulus.quiet(40);
  stimulus.burst(kClose1 + 1, 30);
  stimulus.burst(kClose2, 40);
  stimulus.attach(bench);
  common_setup(bench, 0x6);
  write_blank(bench, enabled_blanking(0x80, 0));
  bench.map(30, 1);
  bench.map(40, 2);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 64, kClose1 - 24, 8);
  bench.aborts[kClose1] = {Abort::channel_error, 100};
  cut(bench, kClose2 + 2, kNextClose1 - 8, 8);
  bench.start(SourceRate::full, kNextClose1 + 4);
  bench.finish();
  final_checks(bench, nullptr, "close and start on blanked snapshots");

  const qh_model::Close* old_window = nullptr;
  const qh_model::Close* new_window = nullptr;
  const qh_model::Close* closing = nullptr;
  for (const qh_model::Close& close : bench.closes) {
    if (close.slot == 1 && close.window_last == kClose1) old_window = &close;
    if (close.slot == 1 && close.window_last == kNextClose1) new_window = &close;
    if (close.slot == 2 && close.window_last == kClose2) closing = &close;
  }
  if (!old_window || !new_window || !closing) fail("the model lacks one of the three closes");
  h.log("slot 1: " + qh_model::describe(*old_window) + "; next " + qh_model::describe(*new_window) + "; slot 2: " +
        qh_model::describe(*closing));
  if (old_window->blanked != 0 || new_window->blanked != 1 || new_window->blanked_spectra.front() != kClose1 + 1)
    fail("the blanked start snapshot did not count in the new window alone");
  if (closing->blanked != 1 || closing->blanked_spectra.back() != kClose2)
    fail("the blanked close snapshot did not count in the closing window");
}

// Slots 3 and 4 take only bursts in their windows, seven and eight of them, so each window reads as
// zero. BLANK_LIMIT is 3 at slot 3's close (outcome blanked) and exactly 8 at slot 4's (solved, rank 0).
// Slot 5 carries zeros, which never make a detection from a mean of zero, and a nonzero snapshot in its
// close spectrum, which does.
void fully_blanked_windows(Harness& h) {
  constexpr uint64_t kClose3 = 96 + kNint - 1, kClose4 = 128 + kNint - 1, kClose5 = 160 + kNint - 1;
  CovBench bench(h);
  Stimulus stimulus(h.seed() * 100 + 10);
  stimulus.quiet(50);
  stimulus.quiet(60);
  for (uint64_t s = 140; s < 146; ++s) stimulus.burst(s, 50), stimulus.burst(s, 60);
  for (uint64_t s : {kClose3, kClose4}) stimulus.burst(s, 50), stimulus.burst(s, 60);
  stimulus.set(kClose5, 70, noise_vector(h.seed(), kClose5, 70, kQuiet));
  stimulus.attach(bench);
  common_setup(bench, 0x38);
  write_blank(bench, enabled_blanking());
  bench.blank_limit(3);
  bench.map(50, 3);
  bench.map(60, 4);
  bench.map(70, 5);
  bench.commit_table();
  bench.enable(true);
  // whole spectra: 0 to 31 seed the detectors outside the windows, then the bursts and the three closes
  cut(bench, 32, 139, 8);
  cut(bench, 146, kClose3 - 1, 8);
  cut(bench, kClose3 + 1, kClose4 - 1, 8);
  cut(bench, kClose4 + 1, kClose5 - 1, 8);
  SosGate gate(h);
  bench.start(SourceRate::full, kClose5 + 4);
  // slot 3's close is judged within a pass of its hand-over, long before this
  if (!bench.wait_boundaries(kClose3 + 24, 400000)) fail("stream stalled");
  gate.hold();
  bench.blank_limit(8);
  gate.open();
  bench.finish();
  final_checks(bench, nullptr, "fully blanked windows");

  std::map<int, const qh_model::Close*> closes;
  for (const qh_model::Close& close : bench.closes) closes[close.slot] = &close;
  for (int slot : {3, 4, 5})
    if (!closes.count(slot)) fail("the model has no close of slot " + num(slot));
  h.log("slot 3: " + qh_model::describe(*closes[3]) + "; slot 4: " + qh_model::describe(*closes[4]) + "; slot 5: " +
        qh_model::describe(*closes[5]));
  if (closes[3]->outcome != qh_model::Outcome::blanked || closes[3]->snapshots != 0 || closes[3]->blanked != 7)
    fail("slot 3's window of seven blanked snapshots was not rejected as blanked");
  if (closes[4]->outcome != qh_model::Outcome::solved || closes[4]->snapshots != 0 || closes[4]->blanked != 8)
    fail("slot 4's window of eight blanked snapshots was not solved");
  if (closes[5]->outcome != qh_model::Outcome::solved || closes[5]->blanked != 1)
    fail("slot 5's zero window with one blanked snapshot was not solved");
  for (unsigned slot : {4u, 5u}) {
    const uint32_t result = h.axil.read(QH_SLOT_RESULT(slot));
    if (result != QH_SLOT_RESULT_VALID_MASK)
      fail("slot " + num(slot) + " SLOT_RESULT " + hex(result) + ", expected a valid rank 0 with no iteration");
  }
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(3));
  if ((status & QH_SLOT_STATUS_LAST_OUTCOME_MASK) >> QH_SLOT_STATUS_LAST_OUTCOME_SHIFT != QH_OUTCOME_BLANKED)
    fail("slot 3 LAST_OUTCOME is not blanked, SLOT_STATUS " + hex(status));
}

}  // namespace

// three runs from reset: mode changes inside windows, a close and a start on blanked snapshots, and
// windows blanked whole under each BLANK_LIMIT outcome beside an all-zero window
QH_TEST(blank_mode_changes, 4000000) {
  mode_changes_mid_window(h);
  h.reset();
  close_and_start_on_blanked(h);
  h.reset();
  fully_blanked_windows(h);
}

// Slot 0 on channel 10 at one beat a cycle, with bursts on every spectrum from 20, so that its detector
// is inside a blanked run when rst_n falls at beat 2 of channel 10 in spectrum 24, for 16 cycles. In the
// first cycle after reset BLANK_CONTROL is written and BLANK_RUN read, both taken in that cycle. The
// registers must read their reset values but the one written, the counters zero, and a run against a
// fresh model must seed on its first snapshot and then blank as modelled.
QH_TEST(blank_reset_mid_burst, 1400000) {
  HostPortWatch port;
  port.attach(h);
  Stimulus stimulus(h.seed() * 100 + 11);
  stimulus.quiet(10);
  for (uint64_t s = 20; s < 40; ++s) stimulus.burst(s, 10);
  {
    CovBench before(h);
    stimulus.attach(before);
    common_setup(before, 1);
    write_blank(before, enabled_blanking());
    before.map(10, 0);
    before.commit_table();
    before.enable(true);
    before.start(SourceRate::full, 40);
    if (!before.wait_boundaries(25, 100000)) fail("stream stalled");
    const uint64_t beat2 = before.boundary_cycle(24) + 4 * 10 + 2;
    if (h.cycle() > beat2) fail("spectrum 24 passed beat 2 of channel 10 before the reset could be placed");
    h.step(beat2 - h.cycle());
    before.pump();
    if (before.model.blanker().detector(0).run == 0) fail("the detector was not inside a blanked run at the reset");
    h.reset_asserted(true);
  }
  h.source.flush();
  h.step(16);
  h.reset_asserted(false);

  Findings findings;
  const uint64_t first = h.cycle();
  const qh_model::BlankConfig written = enabled_blanking(0x40, 2);
  h.axil.start_write(QH_BLANK_CONTROL, written.control(), WriteOrder::together);
  h.axil.start_read(QH_BLANK_RUN);
  h.step();
  findings.check(port.aw == first && port.w == first && port.ar == first,
                 "a host handshake missing in the first cycle after reset");
  h.wait([&] { return !h.axil.read_busy() && !h.axil.write_busy(); }, 64);
  findings.check(h.axil.last_read_data() == QH_BLANK_RUN_RESET, "BLANK_RUN read in the first cycle returned " +
                                                                      hex(h.axil.last_read_data()));
  findings.check(h.axil.last_write_resp() == AxiResp::okay, "BLANK_CONTROL write in the first cycle refused");
  expect_read(h, findings, QH_BLANK_CONTROL, written.control(), "BLANK_CONTROL after the first-cycle write");
  expect_read(h, findings, QH_BLANK_FLOOR, 0, "BLANK_FLOOR after reset");
  expect_read(h, findings, QH_BLANK_LIMIT, QH_BLANK_LIMIT_RESET, "BLANK_LIMIT after reset");
  for (uint32_t counter : {QH_CNT_BLANKED, QH_CNT_BLANK_RESEEDS, QH_CNT_OUTCOME_BLANKED})
    expect_read(h, findings, counter, 0, "counter " + hex(counter) + " after reset");
  findings.finish(h, "blank_reset_mid_burst");

  CovBench after(h);
  const uint32_t control = written.control();
  after.host_event([control](qh_model::CovModel& m) { m.write_blank_control(control); });
  after.check_blank_counters = true;
  Stimulus again(h.seed() * 100 + 12);
  again.quiet(10);
  for (uint64_t s = 1; s < 64; ++s)
    if (h.uniform() < 0.2) again.burst(s, 10);
  again.attach(after);
  common_setup(after, 1);
  after.map(10, 0);
  after.commit_table();
  after.enable(true);
  cut(after, 64, kNint - 9, 8);
  CounterWatch watch(after, 300);
  after.start(SourceRate::full, kNint + 4);
  after.finish();
  final_checks(after, &watch, "blank_reset_mid_burst");
  const BlankSeen* seed = decision_of(after, 0, 10);
  if (!seed || seed->decision != BlankDecision::seeded) fail("the first snapshot after reset did not seed the detector");
}

namespace {

struct CounterTrial {
  uint32_t counter;
  bool clear;        // a clear placed against the event, or a read
  uint64_t offset;   // cycles from the sos to the read handshake or the clear's effect
  uint64_t expected_after = 0;
};

}  // namespace

// Reset values and field masks of the four blanking registers. Then slot 0 on channel 2, whose beat 3
// comes 11 cycles after its sos at one beat a cycle, so a burst's counter event reaches its counter at
// sos + 19: a read with its handshake there includes it and one a cycle earlier does not, and a clear
// taking effect there keeps it and one a cycle later removes it, for CNT_BLANKED and, with L = 0, for
// CNT_BLANK_RESEEDS. BLANK_LIMIT 0 makes slot 0's close blanked. A statistics record then carries the
// three counters in beats 158 and 159 with FORMAT 2 and 161 beats, and the export record the blanked
// count in its status beat.
QH_TEST(blank_registers, 900000) {
  Findings findings;
  expect_read(h, findings, QH_BLANK_CONTROL, QH_BLANK_CONTROL_RESET, "BLANK_CONTROL reset");
  expect_read(h, findings, QH_BLANK_RUN, QH_BLANK_RUN_RESET, "BLANK_RUN reset");
  expect_read(h, findings, QH_BLANK_FLOOR, 0, "BLANK_FLOOR reset");
  expect_read(h, findings, QH_BLANK_LIMIT, QH_BLANK_LIMIT_RESET, "BLANK_LIMIT reset");
  for (uint32_t counter : {QH_CNT_BLANKED, QH_CNT_BLANK_RESEEDS, QH_CNT_OUTCOME_BLANKED})
    expect_read(h, findings, counter, 0, "counter " + hex(counter) + " reset");
  struct Field {
    uint32_t address;
    uint32_t mask;
    uint32_t reset;
  };
  const Field fields[] = {
      {QH_BLANK_CONTROL,
       QH_BLANK_CONTROL_ENABLE_MASK | QH_BLANK_CONTROL_THRESHOLD_MASK | QH_BLANK_CONTROL_SHIFT_MASK | QH_BLANK_CONTROL_HOLD_MASK,
       QH_BLANK_CONTROL_RESET},
      {QH_BLANK_RUN, QH_BLANK_RUN_VALUE_MASK, QH_BLANK_RUN_RESET},
      {QH_BLANK_FLOOR, QH_BLANK_FLOOR_VALUE_MASK, 0},
      {QH_BLANK_LIMIT, QH_BLANK_LIMIT_VALUE_MASK, QH_BLANK_LIMIT_RESET},
  };
  for (const Field& field : fields) {
    const uint32_t random = uint32_t(h.rng()());
    for (uint32_t value : {0xffffffffu, 0u, random}) {
      h.axil.write(field.address, value);
      expect_read(h, findings, field.address, value & field.mask, "register " + hex(field.address) + " written " + hex(value));
    }
    h.axil.write(field.address, field.reset);
  }
  findings.finish(h, "blank_registers fields");

  // the counter trials, each on a burst in its own spectrum
  std::vector<CounterTrial> trials;
  for (uint32_t counter : {QH_CNT_BLANKED, QH_CNT_BLANK_RESEEDS})
    for (bool clear : {false, true})
      // the clear at sos + 19 comes last, so that its kept event leaves the counter nonzero for the record
      for (uint64_t offset : {uint64_t(18), uint64_t(20), uint64_t(19)}) trials.push_back({counter, clear, offset});
  constexpr uint64_t kSpacing = 24, kFirst = 8;
  Stimulus stimulus(h.seed() * 100 + 13);
  stimulus.steady(2, kSteady);
  for (size_t n = 0; n < trials.size(); ++n) stimulus.set(kFirst + n * kSpacing, 2, kBurstHundred);
  const uint64_t stats_spectrum = kFirst + trials.size() * kSpacing + 4;
  // the one blanked snapshot that slot 0's window captures
  stimulus.set(kNint - 4, 2, kBurstHundred);

  CovBench bench(h);
  stimulus.attach(bench);
  common_setup(bench, 1);
  write_blank(bench, baseline());
  bench.blank_limit(0);
  bench.map(2, 0);
  bench.commit_table();
  bench.enable(true);
  cut(bench, 0, kNint - 9, 3);
  SosGate gate(h);
  bench.start(SourceRate::full, kNint + 4);

  std::map<uint32_t, uint64_t> cleared_from = {{QH_CNT_BLANKED, 0}, {QH_CNT_BLANK_RESEEDS, 0}};
  auto expected = [&](uint32_t counter, uint64_t handshake) {
    const BlankDecision decision = counter == QH_CNT_BLANKED ? BlankDecision::blanked : BlankDecision::reseeded;
    bench.pump();
    const uint64_t from = cleared_from[counter];
    return logged(bench, decision, handshake) - (from ? logged(bench, decision, from - 1) : 0);
  };
  for (size_t n = 0; n < trials.size(); ++n) {
    CounterTrial& trial = trials[n];
    const uint64_t spectrum = kFirst + n * kSpacing;
    if (!bench.wait_boundaries(spectrum, 200000)) fail("stream stalled");
    gate.hold();
    if (bench.boundaries() != spectrum) fail("held at boundary " + num(bench.boundaries()) + ", planned " + num(spectrum));
    if (n == trials.size() / 2) {
      qh_model::BlankConfig reseed = baseline();
      reseed.run_limit = 0;
      write_blank(bench, reseed);
    }
    const uint64_t open = h.cycle() + 12;
    const std::string name = std::string(trial.counter == QH_CNT_BLANKED ? "CNT_BLANKED" : "CNT_BLANK_RESEEDS") +
                             (trial.clear ? " clear taking effect at sos + " : " read with its handshake at sos + ") +
                             num(trial.offset);
    std::optional<TimedRead> read;
    std::optional<TimedWrite> clear;
    if (trial.clear) clear.emplace(bench, trial.counter, 0, open + trial.offset, open + trial.offset, nullptr);
    else read.emplace(h, trial.counter, open + trial.offset);
    gate.open_at(open);
    if (!h.wait([&] { return trial.clear ? clear->done() : read->done(); }, 400)) fail(name + ": not finished");
    bench.pump();
    const BlankSeen* event = decision_of(bench, spectrum, 2);
    const BlankDecision want = trial.counter == QH_CNT_BLANKED ? BlankDecision::blanked : BlankDecision::reseeded;
    if (!event || event->decision != want || event->cycle != open + 11)
      fail(name + ": the burst was not " + qh_model::decision_name(want) + " with its beat 3 at sos + 11");
    uint64_t seen;
    if (trial.clear) {
      clear->check();
      cleared_from[trial.counter] = open + trial.offset;
      seen = h.axil.read(trial.counter);
      trial.expected_after = expected(trial.counter, h.cycle());
    } else {
      seen = read->value();
      trial.expected_after = expected(trial.counter, open + trial.offset);
    }
    h.log(name + ": reads " + num(seen) + ", the documented rule gives " + num(trial.expected_after));
    findings.check(seen == trial.expected_after, name + ": reads " + num(seen) + ", expected " + num(trial.expected_after));
  }

  // a statistics record captured at a boundary held clear of every event
  if (!bench.wait_boundaries(stats_spectrum, 200000)) fail("stream stalled");
  gate.hold();
  write_blank(bench, baseline());
  h.memory.keep_write_log = true;
  h.axil.write(QH_STATS_BASE_LO, uint32_t(kStatsBase));
  h.axil.write(QH_STATS_BASE_HI, uint32_t(kStatsBase >> 32));
  h.axil.write(QH_STATS_PERIOD, 1);
  gate.open();
  if (!bench.wait_boundaries(stats_spectrum + 1, 2000)) fail("stream stalled");
  gate.hold();
  h.axil.write(QH_STATS_PERIOD, 0);
  const uint64_t capture = bench.boundary_cycle(stats_spectrum);
  if (!poll_until(h, [&] { return h.axil.read(QH_CNT_STATS_DONE) >= 1; }, 20000)) fail("no statistics record finished");
  gate.open();
  std::vector<uint64_t> beats(QH_STATS_BEAT_STATUS + 2);
  for (size_t n = 0; n < beats.size(); ++n) beats[n] = h.memory.read64(kStatsBase + 8 * n);
  unsigned written = 0;
  for (const WriteBurst& burst : h.memory.write_log)
    if (burst.address >= kStatsBase && burst.address < kStatsBase + 4096) written += burst.beats;
  const uint64_t blanked = expected(QH_CNT_BLANKED, capture), reseeds = expected(QH_CNT_BLANK_RESEEDS, capture);
  findings.check((beats[0] >> 16 & 0xff) == 2, "statistics FORMAT " + num(beats[0] >> 16 & 0xff) + ", expected 2");
  findings.check(written == QH_STATS_BEAT_STATUS + 1, "statistics record of " + num(written) + " beats, expected 161");
  findings.check((beats[QH_STATS_BEAT_STATUS] & 1) && (beats[QH_STATS_BEAT_STATUS] >> 48) == (beats[0] & 0xffff),
                 "statistics status beat " + hex(beats[QH_STATS_BEAT_STATUS]));
  findings.check(beats[QH_STATS_BEAT_CNT_BLANKED] == (blanked | reseeds << 32),
                 "statistics beat 158 " + hex(beats[QH_STATS_BEAT_CNT_BLANKED]) + ", expected " + num(blanked) +
                     " blanked and " + num(reseeds) + " re-seeds");
  findings.check(blanked && reseeds, "the counters were zero when the statistics record was captured");
  findings.check(beats[QH_STATS_BEAT_CNT_OUTCOME_BLANKED] == 0, "statistics beat 159 " +
                                                                    hex(beats[QH_STATS_BEAT_CNT_OUTCOME_BLANKED]) +
                                                                    " before any close");
  findings.check(beats[QH_STATS_BEAT_STATUS + 1] == 0, "a beat written past the status beat");

  // the bench holds the counters against the model's totals, which know nothing of the clears above
  bench.check_blank_counters = false;
  bench.finish();
  final_checks(bench, nullptr, "blank_registers");
  for (uint32_t counter : {QH_CNT_BLANKED, QH_CNT_BLANK_RESEEDS}) {
    const uint64_t want = expected(counter, h.cycle());
    const uint32_t seen = h.axil.read(counter);
    findings.check(seen == want, "counter " + hex(counter) + " reads " + num(seen) + " at the end, expected " + num(want));
  }
  const qh_model::Close& close = bench.closes.front();
  findings.check(close.outcome == qh_model::Outcome::blanked, "slot 0's close was not blanked in the model");
  for (const SeenRecord& record : bench.records)
    findings.check(((record.beats[QH_EXPORT_BEAT_STATUS] & QH_EXPORT_STATUS_BLANKED_MASK) >> QH_EXPORT_STATUS_BLANKED_SHIFT) ==
                           close.blanked && close.blanked > 0,
                   "export status beat " + hex(record.beats[QH_EXPORT_BEAT_STATUS]) + ", blanked count " +
                       num(close.blanked) + " in the model");
  const uint32_t outcomes = h.axil.read(QH_CNT_OUTCOME_BLANKED);
  h.axil.write(QH_CNT_OUTCOME_BLANKED, 0x5a5a5a5a);
  findings.check(outcomes == 1 && h.axil.read(QH_CNT_OUTCOME_BLANKED) == 0,
                 "CNT_OUTCOME_BLANKED " + num(outcomes) + " before a clear by any value");
  findings.finish(h, "blank_registers");
}
