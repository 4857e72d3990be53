#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <cstdint>
#include <vector>

#include "qh_model_check.h"
#include "qh_model_cov.h"

using namespace qh_model;

namespace {

Snapshot random_snapshot(Random& random) {
  Snapshot x;
  for (Sample& sample : x) {
    sample.re = int8_t(random.next());
    sample.im = int8_t(random.next());
  }
  return x;
}

// drives the model and keeps every snapshot for the brute-force sums
struct Bench {
  CovModel model;
  Random random;
  std::vector<std::array<Snapshot, kCovSlots>> data;      // per boundary
  std::vector<std::array<int, kCovSlots>> mapping;        // per boundary
  std::vector<Fate> fates;
  std::vector<Close> closes;
  bool commit_solves = false;   // each solve requests its commit before the next boundary
  std::function<Snapshot(uint64_t boundary, int slot)> draw;   // random samples when empty

  explicit Bench(uint64_t seed) : random(seed) {}

  void map_slots(int count, int first_channel = 0) {
    for (int slot = 0; slot < count; ++slot) model.write_shadow(first_channel + slot * 7 % 256, slot);
    model.commit_shadow();
  }

  void spectrum(Fate fate) {
    model.boundary();
    std::array<Snapshot, kCovSlots> snapshots{};
    std::array<int, kCovSlots> channels{};
    for (int slot = 0; slot < kCovSlots; ++slot) {
      channels[slot] = model.channel_of_slot(slot);
      if (channels[slot] < 0) continue;
      snapshots[slot] = draw ? draw(data.size(), slot) : random_snapshot(random);
      model.snapshot(slot, snapshots[slot]);
    }
    data.push_back(snapshots);
    mapping.push_back(channels);
    fates.push_back(fate);
    model.end_spectrum(fate);
    int solved = -1;
    while (!model.closes().empty()) {
      closes.push_back(model.closes().front());
      if (closes.back().outcome == Outcome::solved) solved = closes.back().slot;
      model.closes().pop_front();
    }
    if (commit_solves && solved >= 0) model.request_commit(solved);
  }

  // the window's sum by definition: every captured spectrum of the window in which the slot was mapped
  Triangle expected(const Close& close, unsigned* snapshots) const {
    std::vector<const Snapshot*> list;
    const uint64_t last = close.last_boundary;
    const uint64_t first = last - (close.window_last - close.window_first);
    for (uint64_t b = first; b <= last; ++b) {
      if (fates[b] != Fate::captured || mapping[b][close.slot] < 0) continue;
      list.push_back(&data[b][close.slot]);
    }
    *snapshots = unsigned(list.size());
    return direct_sum(list);
  }

  void check_sums(const char* name) {
    int checked = 0;
    for (const Close& close : closes) {
      unsigned count = 0;
      const Triangle sums = expected(close, &count);
      CHECK(close.sums == sums, "%s: %s sums differ from the direct sum", name, describe(close).c_str());
      CHECK(close.snapshots == count, "%s: slot %d snapshots %u, direct %u", name, close.slot, close.snapshots,
            count);
      ++checked;
    }
    std::printf("  %s: %d closes, sums exact against direct sums\n", name, checked);
  }
};

void test_stagger(unsigned nint) {
  std::printf("stagger, N_int %u\n", nint);
  Bench bench(nint);
  bench.model.write_nint(nint);
  bench.model.write_enable(true);
  bench.map_slots(32);
  const unsigned period = nint / 32;
  const unsigned spectra = 31 * period + 2 * nint + 2;
  for (unsigned n = 0; n < spectra; ++n) bench.spectrum(Fate::captured);

  // one close every P spectra, in slot order, carried out one boundary after its last spectrum
  unsigned index = 0;
  for (const Close& close : bench.closes) {
    const uint64_t last = uint64_t(index) * period + nint - 1;
    CHECK(close.slot == int(index % 32), "close %u is slot %d", index, close.slot);
    CHECK(close.window_last == last, "close %u window ends %llu, expected %llu", index,
          (unsigned long long)close.window_last, (unsigned long long)last);
    CHECK(close.handover_boundary == last + 1, "close %u carried out at boundary %llu", index,
          (unsigned long long)close.handover_boundary);
    CHECK(close.snapshots == nint, "close %u took %u snapshots", index, close.snapshots);
    CHECK(close.outcome == Outcome::solved, "close %u %s", index, outcome_name(close.outcome));
    CHECK(close.generation == 1, "close %u generation %u", index, close.generation);
    ++index;
  }
  CHECK(index == (spectra - 1 - nint) / period + 1, "%u closes", index);
  bench.check_sums("stagger");
}

void test_lost_spectra(uint64_t seed) {
  std::printf("random aborts and overruns, seed %llu\n", (unsigned long long)seed);
  Bench bench(seed);
  bench.model.write_nint(1024);
  bench.model.write_enable(true);
  bench.map_slots(32);
  bool waiting = false;
  for (unsigned n = 0; n < 1024 + 31 * 32 + 1024 + 8; ++n) {
    const int roll = bench.random.below(100);
    Fate fate = Fate::captured;
    if (roll < 10) fate = Fate::aborted;
    else if (roll < 40 && waiting) fate = Fate::overrun;
    waiting = fate == Fate::captured || (fate == Fate::overrun && waiting);
    bench.spectrum(fate);
  }
  CHECK(bench.closes.size() >= 33, "%zu closes", bench.closes.size());
  bench.check_sums("lost spectra");
  for (const Close& close : bench.closes) {
    CHECK(close.snapshots < 1024, "slot %d window lost nothing", close.slot);
  }
}

// abort or overrun placed exactly on slot 3's start and close spectra
void test_lost_marks(Fate fate) {
  const char* name = fate == Fate::aborted ? "aborts" : "overruns";
  std::printf("%s on the start and close spectra of slot 3\n", name);
  Bench bench(fate == Fate::aborted ? 3 : 4);
  bench.model.write_nint(1024);
  bench.model.write_enable(true);
  bench.map_slots(32);
  const uint64_t start = 3 * 32, close = 3 * 32 + 1023, second_close = close + 1024;
  for (uint64_t n = 0; n <= second_close + 4; ++n) {
    const bool hit = n == start || n == close || n == close + 1 || n == second_close;
    bench.spectrum(hit ? fate : Fate::captured);
  }
  bench.check_sums(name);
  int slot3 = 0;
  for (const Close& c : bench.closes) {
    if (c.slot != 3) continue;
    CHECK(c.snapshots == 1024 - 2, "slot 3 close %d took %u snapshots", slot3, c.snapshots);
    CHECK(c.outcome == Outcome::solved, "slot 3 close %d %s", slot3, outcome_name(c.outcome));
    ++slot3;
  }
  CHECK(slot3 == 2, "slot 3 closed %d times", slot3);
  if (fate == Fate::overrun) CHECK(bench.model.counters().acm_overrun == 4, "acm overruns %llu",
                                   (unsigned long long)bench.model.counters().acm_overrun);
}

// one beat a cycle loses every other spectrum but never a mark
void test_alternate_overruns() {
  std::printf("every other spectrum lost to overrun\n");
  Bench bench(11);
  bench.model.write_nint(1024);
  bench.model.write_enable(true);
  bench.map_slots(32);
  for (unsigned n = 0; n < 1024 + 3 * 32 + 4; ++n) bench.spectrum(n % 2 == 0 || n < 2 ? Fate::captured : Fate::overrun);
  bench.check_sums("alternate");
  for (const Close& close : bench.closes) CHECK(close.snapshots > 500 && close.snapshots < 520, "slot %d took %u",
                                                close.slot, close.snapshots);
}

void test_remap_and_policies() {
  std::printf("remap, unmapped slots, clip limit and stale limit\n");
  Bench bench(21);
  bench.commit_solves = true;
  bench.model.write_nint(1024);
  bench.model.write_stale_limit(3);
  bench.model.write_clip_limit(0xffff);
  bench.model.write_enable(true);
  bench.map_slots(8);
  const unsigned spectra = 31 * 32 + 4 * 1024;
  for (unsigned n = 0; n < spectra; ++n) {
    // move slot 2 to a new channel in the middle of its second window
    if (n == 2 * 32 + 1024 + 500) {
      bench.model.write_shadow(2 * 7, -1);
      CHECK(bench.model.write_shadow(200, 2), "move rejected");
      CHECK(!bench.model.write_shadow(201, 2), "second channel on slot 2 accepted");
      bench.model.commit_shadow();
    }
    bench.spectrum(Fate::captured);
  }
  bench.check_sums("remap");
  const Counters& counters = bench.model.counters();
  CHECK(counters.stale_events == 0, "%llu stale events", (unsigned long long)counters.stale_events);
  CHECK(counters.short_window == 1, "%llu short windows", (unsigned long long)counters.short_window);
  unsigned unmapped_closes = 0;
  for (const Close& close : bench.closes) unmapped_closes += close.slot >= 8;
  CHECK(counters.unmapped == unmapped_closes && unmapped_closes >= 24 * 3, "unmapped %llu of %u",
        (unsigned long long)counters.unmapped, unmapped_closes);
  for (const Close& close : bench.closes) {
    if (close.slot >= 8) CHECK(close.outcome == Outcome::unmapped && close.snapshots == 0, "slot %d %s",
                               close.slot, outcome_name(close.outcome));
    if (close.slot == 2 && close.window_first == 2 * 32 + 1024) {
      CHECK(close.outcome == Outcome::short_window, "remapped window %s", outcome_name(close.outcome));
      CHECK(close.channel == 200 && close.snapshots == 1024, "remapped window channel %d snapshots %u",
            close.channel, close.snapshots);
    }
  }
  for (int slot = 0; slot < 32; ++slot) CHECK(bench.model.failure_count(slot) == 0, "slot %d failures %u", slot,
                                             bench.model.failure_count(slot));

  // the stale rule on a mapped slot whose windows keep clipping
  Bench clip(22);
  clip.model.write_nint(1024);
  clip.model.write_stale_limit(3);
  clip.model.write_clip_limit(10);
  clip.model.write_enable(true);
  clip.map_slots(1);
  for (unsigned n = 0; n < 4 * 1024; ++n) clip.spectrum(Fate::captured);
  CHECK(clip.model.counters().clipped == 3, "clipped outcomes %llu", (unsigned long long)clip.model.counters().clipped);
  CHECK(clip.model.counters().stale_events == 1, "stale events %llu",
        (unsigned long long)clip.model.counters().stale_events);
}

// slot 0 alone, every window of one snapshot kind, the count checked after each close
void test_failure_count() {
  std::printf("failure count, commits and stale events\n");
  CovModel model;
  model.write_nint(1024);
  model.write_clip_limit(0);
  model.write_stale_limit(3);
  model.write_enable(true);
  model.write_shadow(5, 0);
  model.commit_shadow();
  Snapshot quiet{}, clipped{};
  clipped[3].re = 127;
  auto run = [&model](unsigned spectra, const Snapshot& x) {
    for (unsigned n = 0; n < spectra; ++n) {
      model.boundary();
      model.snapshot(0, x);
      model.end_spectrum(Fate::captured);
    }
  };
  auto expect = [&model](const char* step, unsigned failures, uint64_t stale, uint64_t applied,
                         uint64_t discarded) {
    const Counters& counters = model.counters();
    CHECK(model.failure_count(0) == failures && counters.stale_events == stale &&
              counters.commits_applied == applied && counters.commits_discarded == discarded,
          "%s: failures %u, stale %llu, applied %llu, discarded %llu", step, model.failure_count(0),
          (unsigned long long)counters.stale_events, (unsigned long long)counters.commits_applied,
          (unsigned long long)counters.commits_discarded);
  };

  // a close is carried out when the spectrum after its hand-over ends
  run(2048, clipped);
  run(1, quiet);
  expect("two clipped windows", 2, 0, 0, 0);
  run(1024, quiet);
  expect("solved window", 2, 0, 0, 0);
  CHECK(model.counters().solved == 1, "solved %llu", (unsigned long long)model.counters().solved);

  model.set_solver_busy(true);
  run(1024, quiet);
  expect("overrun during the solve", 3, 1, 0, 0);

  // the move makes window 5 short, and the commit requested after its close is discarded
  model.write_shadow(5, -1);
  CHECK(model.write_shadow(6, 0), "move rejected");
  model.commit_shadow();
  run(1, quiet);
  expect("remap", 0, 1, 0, 0);
  run(1023, quiet);
  expect("short window", 1, 1, 0, 0);
  model.request_commit(0);
  run(1, quiet);
  expect("discarded commit", 1, 1, 0, 1);

  model.set_solver_busy(false);
  run(1023, quiet);
  expect("second solved window", 1, 1, 0, 1);
  model.request_commit(0);
  run(1, quiet);
  expect("applied commit", 0, 1, 1, 1);

  // one more stale event at the limit of 15, then the count stays there
  model.write_stale_limit(15);
  run(17 * 1024, clipped);
  expect("seventeen clipped windows", 15, 2, 1, 1);
}

// the model's own solver: busy from a solved close until the boundary that decides its commit
void test_tracked_solver() {
  std::printf("tracked solver busy\n");
  CovModel model;
  model.track_solver(true);
  model.write_nint(1024);
  model.write_clip_limit(0);
  model.write_stale_limit(2);
  model.write_enable(true);
  for (int slot = 0; slot < 4; ++slot) model.write_shadow(10 + slot, slot);
  model.commit_shadow();
  Snapshot quiet{}, clipped{};
  clipped[0].im = -128;
  std::vector<Close> closes;
  uint64_t spectrum = 0;
  // cut spectra carry no snapshot, so their marks ride on the next captured one
  auto run = [&](uint64_t until, const std::function<Fate(uint64_t)>& fate_of, int clip_slot = -1) {
    for (; spectrum < until; ++spectrum) {
      model.boundary();
      for (int slot = 0; slot < 4; ++slot)
        if (model.channel_of_slot(slot) >= 0) model.snapshot(slot, slot == clip_slot ? clipped : quiet);
      model.end_spectrum(fate_of(spectrum));
      // the unmapped slots 4 to 31 close too, and only their count is kept
      while (!model.closes().empty()) {
        if (model.closes().front().slot < 4) closes.push_back(model.closes().front());
        model.closes().pop_front();
      }
    }
  };
  auto captured = [](uint64_t) { return Fate::captured; };
  auto outcome_of = [&closes](size_t n) { return n < closes.size() ? outcome_name(closes[n].outcome) : "none"; };

  // slot 0 closes at 1023 and is carried out when spectrum 1024 ends, then slots 1 and 2 close busy
  run(1024 + 1, captured);
  CHECK(closes.size() == 1 && closes[0].outcome == Outcome::solved, "slot 0 %s", outcome_of(0));
  CHECK(model.solver_busy() && model.solving_slot() == 0, "solver not busy on slot 0");
  run(1024 + 64 + 1, captured);
  CHECK(closes.size() == 3 && closes[1].outcome == Outcome::overrun && closes[2].outcome == Outcome::overrun,
        "slots 1 and 2 %s %s", outcome_of(1), outcome_of(2));
  CHECK(model.failure_count(1) == 1 && model.failure_count(2) == 1 && model.last_outcome(1) == 4,
        "failures %u %u, last outcome %d", model.failure_count(1), model.failure_count(2), model.last_outcome(1));
  CHECK(model.counters().overrun == 2 && model.stale_slots() == 0, "overruns %llu, stale slots %x",
        (unsigned long long)model.counters().overrun, model.stale_slots());

  // the commit frees the solver at the next boundary, so slot 3 is solved
  model.request_commit(0, true);
  CHECK(model.solver_busy(), "solver free before the commit boundary");
  run(spectrum + 1, captured);
  CHECK(!model.solver_busy() && model.use_projected(0) && model.active_bank(0) == 1, "commit not applied");
  run(1024 + 96 + 1, captured);
  CHECK(closes.size() == 4 && closes[3].outcome == Outcome::solved, "slot 3 %s", outcome_of(3));

  // slot 0's next close finds slot 3's solve busy and slot 3's own next close too
  run(2048 + 1, captured);
  CHECK(closes.size() == 5 && closes[4].outcome == Outcome::overrun && model.failure_count(0) == 1,
        "slot 0 second close %s, failures %u", outcome_of(4), model.failure_count(0));
  CHECK(model.use_projected(0), "slot 0 reverted below the stale limit");

  // clipped and short come before overrun while the solver is busy
  run(2048 + 31, captured);
  run(2048 + 32, captured, 1);
  model.write_shadow(12, -1);
  CHECK(model.write_shadow(20, 2), "move rejected");
  model.commit_shadow();
  run(2048 + 96 + 1, captured);
  CHECK(closes.size() == 8 && closes[5].outcome == Outcome::clipped && closes[6].outcome == Outcome::short_window &&
            closes[7].outcome == Outcome::overrun,
        "busy closes %s %s %s", outcome_of(5), outcome_of(6), outcome_of(7));
  CHECK(model.failure_count(1) == 2 && model.stale_slots() == 2 && model.counters().stale_events == 1,
        "slot 1 failures %u, stale slots %x", model.failure_count(1), model.stale_slots());
  CHECK(model.failure_count(2) == 1 && model.failure_count(3) == 1, "failures %u %u", model.failure_count(2),
        model.failure_count(3));

  // slot 3's own commit clears its count; slot 0 reaches the limit and reverts at the next boundary
  model.request_commit(3, false);
  run(spectrum + 1, captured);
  CHECK(model.failure_count(3) == 0 && !model.solver_busy(), "slot 3 failures %u after its commit",
        model.failure_count(3));
  run(3072 + 1, captured);
  CHECK(closes.size() == 9 && closes[8].outcome == Outcome::solved, "slot 0 third close %s", outcome_of(8));
  model.request_commit(0, false);
  run(spectrum + 1, captured);

  // slot 1 solved, then a remap of slot 1 discards its commit and the solver stays busy until then
  run(3072 + 32 + 1, captured);
  CHECK(closes.size() == 10 && closes[9].outcome == Outcome::solved, "slot 1 third close %s", outcome_of(9));
  model.write_shadow(11, -1);
  CHECK(model.write_shadow(21, 1), "move rejected");
  model.commit_shadow();
  model.request_commit(1, true);
  CHECK(model.commit_would_apply(), "commit of slot 1 would be discarded before the remap applies");
  run(spectrum + 1, captured);
  CHECK(!model.solver_busy() && model.counters().commits_discarded == 1 && !model.use_projected(1),
        "discard: busy %d, discarded %llu", model.solver_busy(), (unsigned long long)model.counters().commits_discarded);

  // two closes in one half: the first is solved and the second finds the solver busy
  std::set<uint64_t> cut;
  for (uint64_t s = 3072 + 64 - 1; s < 3072 + 96 - 1; ++s) cut.insert(s);
  run(3072 + 96 + 1, [&cut](uint64_t s) { return cut.count(s) ? Fate::aborted : Fate::captured; });
  CHECK(closes.size() == 12 && closes[10].slot == 2 && closes[10].outcome == Outcome::solved &&
            closes[11].slot == 3 && closes[11].outcome == Outcome::overrun &&
            closes[10].handover_boundary == closes[11].handover_boundary,
        "same half: slot %d %s, slot %d %s", closes.size() > 10 ? closes[10].slot : -1, outcome_of(10),
        closes.size() > 11 ? closes[11].slot : -1, outcome_of(11));
  CHECK(model.solving_slot() == 2, "solving slot %d", model.solving_slot());
}

// A remap during a solve discards its commit, and so do 256 of them, which bring the 8-bit generation back
// to the solved window's.
void test_wrapped_generation() {
  std::printf("remaps during a solve, generation wrapped\n");
  for (unsigned remaps : {0u, 255u, 256u, 257u}) {
    CovModel model;
    model.track_solver(true);
    model.write_nint(1024);
    model.write_enable(true);
    model.write_shadow(10, 0);
    model.commit_shadow();
    const Snapshot quiet{};
    auto spectrum = [&model, &quiet] {
      model.boundary();
      if (model.channel_of_slot(0) >= 0) model.snapshot(0, quiet);
      model.end_spectrum(Fate::captured);
      model.closes().clear();
    };
    for (unsigned n = 0; n < 1024 + 1; ++n) spectrum();
    CHECK(model.solving_slot() == 0, "%u remaps: slot 0 not solving", remaps);
    const unsigned generation = model.generation(0);

    // an odd count moves through channel 11 once, so every count ends on channel 10
    std::vector<int> path;
    if (remaps % 2) path = {-1, 11, 10};
    while (path.size() < remaps) path.insert(path.end(), {-1, 10});
    int channel = 10;
    for (int next : path) {
      if (channel >= 0) model.write_shadow(channel, -1);
      if (next >= 0) model.write_shadow(next, 0);
      model.commit_shadow();
      spectrum();
      channel = next;
    }
    CHECK(model.channel_of_slot(0) == 10 && model.generation(0) == ((generation + remaps) & 0xff),
          "%u remaps: channel %d, generation %u from %u", remaps, model.channel_of_slot(0), model.generation(0),
          generation);
    CHECK(model.solver_busy() && model.commit_would_apply() == (remaps == 0), "%u remaps: busy %d, would apply %d",
          remaps, model.solver_busy(), model.commit_would_apply());

    model.request_commit(0, true);
    spectrum();
    const bool applied = remaps == 0;
    CHECK(!model.solver_busy() && model.counters().commits_applied == applied &&
              model.counters().commits_discarded == !applied && model.use_projected(0) == applied &&
              model.active_bank(0) == unsigned(applied),
          "%u remaps: applied %llu, discarded %llu, projected %d, bank %u", remaps,
          (unsigned long long)model.counters().commits_applied, (unsigned long long)model.counters().commits_discarded,
          model.use_projected(0), model.active_bank(0));
  }
}

// 256 remaps bring the 8-bit generation back, and the close and the commit are still void
void test_generation_wrap() {
  std::printf("generation back after 256 remaps\n");
  CovModel model;
  model.track_solver(true);
  model.write_nint(1024);
  model.write_enable(true);
  model.write_shadow(10, 0);
  model.write_shadow(11, 1);
  model.commit_shadow();
  Snapshot quiet{};
  std::vector<Close> closes;
  auto step = [&](Fate fate) {
    model.boundary();
    for (int slot = 0; slot < 2; ++slot)
      if (model.channel_of_slot(slot) >= 0) model.snapshot(slot, quiet);
    model.end_spectrum(fate);
    while (!model.closes().empty()) {
      if (model.closes().front().slot < 2) closes.push_back(model.closes().front());
      model.closes().pop_front();
    }
  };
  auto move = [&](int slot, int count, Fate fate) {
    for (int n = 0; n < count; ++n) {
      const int from = model.channel_of_slot(slot);
      const int to = from == 40 ? 41 : 40;
      model.write_shadow(from, -1);
      CHECK(model.write_shadow(to, slot), "move of slot %d rejected", slot);
      model.commit_shadow();
      step(fate);
    }
  };

  // slot 0 closes at spectrum 1023, and its half waits in ACM overruns while the slot moves 256 times
  for (int n = 0; n < 1024; ++n) step(Fate::captured);
  const unsigned generation0 = model.generation(0);
  move(0, 256, Fate::overrun);
  step(Fate::captured);
  CHECK(model.generation(0) == generation0, "slot 0 generation %u, was %u", model.generation(0), generation0);
  CHECK(closes.size() == 1 && closes[0].slot == 0 && closes[0].outcome == Outcome::short_window &&
            closes[0].generation == generation0,
        "slot 0 close after 256 moves: %s", closes.empty() ? "none" : outcome_name(closes[0].outcome));

  // slot 1 is solved, moves 256 times during the solve, and its commit is discarded
  while (closes.size() < 2) step(Fate::captured);
  CHECK(closes[1].slot == 1 && closes[1].outcome == Outcome::solved && model.solving_slot() == 1,
        "slot 1 close %s", outcome_name(closes[1].outcome));
  const unsigned generation1 = model.generation(1);
  move(1, 256, Fate::captured);
  model.request_commit(1, true);
  CHECK(!model.commit_would_apply(), "commit of slot 1 would apply after 256 moves");
  step(Fate::captured);
  CHECK(model.generation(1) == generation1 && !model.solver_busy() && model.counters().commits_discarded == 1 &&
            model.counters().commits_applied == 0 && !model.use_projected(1),
        "slot 1 commit after 256 moves: generation %u (was %u), discarded %llu, applied %llu",
        model.generation(1), generation1, (unsigned long long)model.counters().commits_discarded,
        (unsigned long long)model.counters().commits_applied);
}

void test_restart() {
  std::printf("N_int change restarts the schedule\n");
  Bench bench(31);
  bench.model.write_nint(1024);
  bench.model.write_enable(true);
  bench.map_slots(32);
  for (unsigned n = 0; n < 1500; ++n) bench.spectrum(Fate::captured);
  const size_t before = bench.closes.size();
  bench.model.write_nint(2048);
  for (unsigned n = 0; n < 2048 + 64 + 1; ++n) bench.spectrum(Fate::captured);
  CHECK(before == 15, "%zu closes before the change", before);
  CHECK(bench.model.counters().short_window == 0, "%llu short after restart",
        (unsigned long long)bench.model.counters().short_window);
  for (int slot = 0; slot < 32; ++slot)
    CHECK(bench.model.failure_count(slot) == 0, "slot %d failures %u after restart", slot,
          bench.model.failure_count(slot));
  CHECK(bench.closes.size() == before + 2, "%zu closes after the change", bench.closes.size() - before);
  for (size_t k = before; k < bench.closes.size(); ++k) {
    CHECK(bench.closes[k].slot == int(k - before), "close %zu slot %d", k, bench.closes[k].slot);
    CHECK(bench.closes[k].snapshots == 2048, "close %zu snapshots %u", k, bench.closes[k].snapshots);
  }
  bench.check_sums("restart");

  // slot 1's start mark is set in an aborted spectrum, and the first spectra after the restart are aborted
  // too, so no half carries the mark before or after the restart clears it
  Bench lost(32);
  lost.model.write_nint(1024);
  lost.model.write_enable(true);
  lost.map_slots(32);
  for (unsigned n = 0; n < 32; ++n) lost.spectrum(Fate::captured);
  lost.spectrum(Fate::aborted);
  CHECK(lost.model.pending_start() >> 1 & 1, "slot 1 start mark not pending before the restart");
  lost.model.write_nint(2048);
  for (unsigned n = 0; n < 64; ++n) {
    lost.spectrum(n < 4 ? Fate::aborted : Fate::captured);
    CHECK(!(lost.model.pending_start() >> 1 & 1), "slot 1 start mark pending in spectrum %u after the restart", n);
  }
}

void test_record() {
  std::printf("record format\n");
  Close close;
  close.slot = 31;
  close.generation = 0xa5;
  close.snapshots = 16384;
  close.clipped = 0x7fff;
  close.sums[0] = {INT32_MAX, 0};
  close.sums[1] = {-1, INT32_MIN};
  const Record record = expected_record(close, 0xbeef);
  CHECK(record.beats[0] == 0xbeef7fff4000a51full, "header %016llx", (unsigned long long)record.beats[0]);
  CHECK(record.beats[1] == 0x000000007fffffffull, "entry 0 %016llx", (unsigned long long)record.beats[1]);
  CHECK(record.beats[2] == 0x80000000ffffffffull, "entry 1 %016llx", (unsigned long long)record.beats[2]);
  CHECK(record.beats[529] == 0xbeef000000000001ull, "status %016llx", (unsigned long long)record.beats[529]);
  close.blanked = 0x7fff;
  CHECK(expected_record(close, 0xbeef).beats[529] == 0xbeef00007fff0001ull, "status with 2^15 - 1 blanked %016llx",
        (unsigned long long)expected_record(close, 0xbeef).beats[529]);
  CHECK(record_status(false, true, 3, 1021) == 0x0003000003fd0002ull, "truncated status with 1021 blanked %016llx",
        (unsigned long long)record_status(false, true, 3, 1021));
  CHECK(tri_index(0, 31) == 31 && tri_index(1, 1) == 32 && tri_index(31, 31) == 527, "triangle index");

  // full-scale samples give the largest products, and the diagonal has no imaginary part
  Snapshot x;
  for (Sample& s : x) s = {-128, -128};
  Triangle sums{};
  accumulate(sums, x);
  CHECK(sums[0].re == 32768 && sums[0].im == 0, "diagonal %lld %lld", (long long)sums[0].re, (long long)sums[0].im);
  x[1] = {127, -128};
  Triangle one{};
  accumulate(one, x);
  CHECK(one[1].re == -128 * 127 + 128 * 128 && one[1].im == -128 * 127 - 128 * 128, "entry (0,1) %lld %lld",
        (long long)one[1].re, (long long)one[1].im);
}

// noise of +-40 on every input, in which one full-scale part is no detection at T = 4, and bursts well
// inside full scale so that they never clip
Snapshot quiet_snapshot(Random& random) {
  Snapshot x;
  for (Sample& sample : x) sample = {int8_t(random.below(81) - 40), int8_t(random.below(81) - 40)};
  return x;
}

Snapshot burst_snapshot(Random& random) {
  Snapshot x;
  for (Sample& sample : x) {
    sample.re = int8_t((random.below(2) ? 1 : -1) * (90 + random.below(37)));
    sample.im = int8_t((random.below(2) ? 1 : -1) * (90 + random.below(37)));
  }
  return x;
}

// T = 4, no hold and the longest run, so that exactly the bursts are blanked
BlankConfig burst_config() {
  BlankConfig config;
  config.enable = true;
  config.threshold = 0x40;
  config.shift = 10;
  config.hold = 0;
  config.run_limit = 255;
  return config;
}

// each window against the direct sum of the captured spectra that carried no burst
void check_blanked_sums(const Bench& bench, const std::set<std::pair<uint64_t, int>>& bursts, const char* name) {
  int checked = 0;
  for (const Close& close : bench.closes) {
    const uint64_t last = close.last_boundary;
    const uint64_t first = last - (close.window_last - close.window_first);
    std::vector<const Snapshot*> kept;
    unsigned blanked = 0;
    for (uint64_t b = first; b <= last; ++b) {
      if (bench.fates[b] != Fate::captured || bench.mapping[b][close.slot] < 0) continue;
      if (bursts.count({b, close.slot})) ++blanked;
      else kept.push_back(&bench.data[b][close.slot]);
    }
    CHECK(close.sums == direct_sum(kept), "%s: %s sums differ from the direct sum without bursts", name,
          describe(close).c_str());
    CHECK(close.snapshots == kept.size() && close.blanked == blanked, "%s: %s, direct %zu kept and %u blanked",
          name, describe(close).c_str(), kept.size(), blanked);
    ++checked;
  }
  std::printf("  %s: %d closes, sums and counts exact without the bursts\n", name, checked);
}

void test_blanked_snapshots(uint64_t seed) {
  std::printf("bursts blanked and left out, random aborts and overruns, seed %llu\n", (unsigned long long)seed);
  Bench bench(seed);
  std::set<std::pair<uint64_t, int>> bursts;
  bench.draw = [&bench, &bursts](uint64_t boundary, int slot) {
    if (boundary >= 2 && bench.random.below(100) < 3) {
      bursts.insert({boundary, slot});
      return burst_snapshot(bench.random);
    }
    return quiet_snapshot(bench.random);
  };
  bench.model.write_nint(1024);
  bench.model.write_blank(burst_config());
  bench.model.write_enable(true);
  bench.map_slots(8);
  bool waiting = false;
  for (unsigned n = 0; n < 1024 + 7 * 32 + 1024 + 8; ++n) {
    const int roll = bench.random.below(100);
    Fate fate = Fate::captured;
    if (roll < 5) fate = Fate::aborted;
    else if (roll < 15 && waiting) fate = Fate::overrun;
    waiting = fate == Fate::captured || (fate == Fate::overrun && waiting);
    bench.spectrum(fate);
  }
  check_blanked_sums(bench, bursts, "bursts");
  const Counters& counters = bench.model.counters();
  CHECK(counters.snapshots_blanked == bursts.size() && counters.blank_reseeds == 0,
        "%llu blanked and %llu re-seeds for %zu bursts, captured or not", (unsigned long long)counters.snapshots_blanked,
        (unsigned long long)counters.blank_reseeds, bursts.size());
  CHECK(counters.blanked == 0 && counters.solved + counters.unmapped == bench.closes.size(),
        "%llu solved, %llu unmapped, %llu blanked of %zu closes", (unsigned long long)counters.solved,
        (unsigned long long)counters.unmapped, (unsigned long long)counters.blanked, bench.closes.size());
}

// slot 3: bursts on its start spectrum and inside the window, its close spectrum aborted so that the close
// rides with the next start on a burst, and a burst on the second window's close spectrum
void test_blanked_marks() {
  std::printf("blanked snapshots carrying start and close marks\n");
  Bench bench(41);
  const uint64_t start = 3 * 32, close = start + 1023, second_close = close + 1024;
  const std::set<uint64_t> burst_spectra = {start, start + 404, close + 1, second_close};
  std::set<std::pair<uint64_t, int>> bursts;
  bench.draw = [&](uint64_t boundary, int slot) {
    if (slot == 3 && burst_spectra.count(boundary)) {
      bursts.insert({boundary, slot});
      return burst_snapshot(bench.random);
    }
    return quiet_snapshot(bench.random);
  };
  bench.model.write_nint(1024);
  bench.model.write_blank(burst_config());
  bench.model.write_enable(true);
  bench.map_slots(8);
  for (uint64_t n = 0; n <= second_close + 4; ++n) bench.spectrum(n == close ? Fate::aborted : Fate::captured);
  check_blanked_sums(bench, bursts, "marks");
  int windows = 0;
  for (const Close& c : bench.closes) {
    if (c.slot != 3) continue;
    const unsigned snapshots = windows == 0 ? 1021 : 1022, blanked = 2;
    CHECK(c.snapshots == snapshots && c.blanked == blanked && c.outcome == Outcome::solved,
          "slot 3 window %d: %s, expected %u snapshots and %u blanked", windows, describe(c).c_str(), snapshots,
          blanked);
    ++windows;
  }
  CHECK(windows == 2, "slot 3 closed %d times", windows);
}

// slot 0 alone: the blanked rule after the clip rule and ahead of the overrun rule
void test_blanked_outcome() {
  std::printf("blanked outcome, its place among the close rules, and a window blanked whole\n");
  CovModel model;
  model.write_nint(1024);
  model.write_clip_limit(0);
  model.write_blank_limit(10);
  model.write_stale_limit(0);
  model.write_blank(burst_config());
  model.write_enable(true);
  model.write_shadow(5, 0);
  model.commit_shadow();
  Random random(43);
  struct Window {
    unsigned bursts = 0;   // from spectrum 100 of the window on
    bool clipped = false;  // one full-scale part in spectrum 50
    bool whole = false;    // every snapshot a burst, with the run limit held off
  };
  auto spectrum = [&](const Window& window, unsigned n) {
    model.boundary();
    Snapshot x = quiet_snapshot(random);
    if (window.whole || (n >= 100 && n < 100 + window.bursts)) x = burst_snapshot(random);
    if (window.clipped && n == 50) x[7].im = -128;
    if (window.whole) model.blanker().detector(0).run = 0;
    model.snapshot(0, x);
    model.end_spectrum(Fate::captured);
  };
  // spectrum 0 of a window judges the close of the one before, so it runs with the previous call
  auto run = [&](const Window& window, const Window& next) {
    for (unsigned n = 1; n < 1024; ++n) spectrum(window, n);
    spectrum(next, 0);
    return model.history().empty() ? Close{} : model.history().back();
  };

  // the seed falls on spectrum 0, which is quiet
  const Window eleven{11, false, false}, ten{10, false, false}, clipped{11, true, false}, whole{0, false, true};
  spectrum(eleven, 0);
  Close c = run(eleven, ten);
  CHECK(c.outcome == Outcome::blanked && c.blanked == 11 && c.snapshots == 1013,
        "11 blanked over a limit of 10: %s", describe(c).c_str());
  CHECK(model.failure_count(0) == 1 && model.last_outcome(0) == 5 && model.counters().blanked == 1,
        "failures %u, LAST_OUTCOME %d, CNT_OUTCOME_BLANKED %llu", model.failure_count(0), model.last_outcome(0),
        (unsigned long long)model.counters().blanked);
  c = run(ten, clipped);
  CHECK(c.outcome == Outcome::solved && c.blanked == 10, "10 blanked at a limit of 10: %s", describe(c).c_str());

  model.set_solver_busy(true);
  c = run(clipped, eleven);
  CHECK(c.outcome == Outcome::clipped && c.clipped == 1 && c.blanked == 11, "clipped and blanked: %s",
        describe(c).c_str());
  c = run(eleven, whole);
  CHECK(c.outcome == Outcome::blanked, "blanked with the solver busy: %s", describe(c).c_str());
  model.set_solver_busy(false);

  // every snapshot blanked: solved as a zero matrix under a limit of 2^15 - 1, blanked under 1023
  model.write_blank_limit(0x7fff);
  c = run(whole, whole);
  CHECK(c.outcome == Outcome::solved && c.snapshots == 0 && c.blanked == 1024 && c.sums == Triangle{} &&
            c.magnitude_or == 0,
        "window blanked whole, limit 2^15 - 1: %s, OR 0x%x", describe(c).c_str(), c.magnitude_or);
  model.write_blank_limit(1023);
  c = run(whole, Window{});
  CHECK(c.outcome == Outcome::blanked && c.blanked == 1024, "window blanked whole, limit 1023: %s",
        describe(c).c_str());
  CHECK(model.counters().blanked == 3 && model.counters().snapshots_blanked == 11 + 10 + 11 + 11 + 2048,
        "CNT_OUTCOME_BLANKED %llu, CNT_BLANKED %llu", (unsigned long long)model.counters().blanked,
        (unsigned long long)model.counters().snapshots_blanked);
  CHECK(model.failure_count(0) == 4, "failures %u after four failed windows", model.failure_count(0));
}

// a remap unseeds its slot after the previous spectrum's snapshots, an enable every slot
void test_unseeding() {
  std::printf("detectors unseeded at a remap and at an enable\n");
  CovModel model;
  model.write_nint(1024);
  model.write_blank(burst_config());
  model.write_enable(true);
  model.write_shadow(14, 2);
  model.write_shadow(20, 3);
  model.commit_shadow();
  Random random(47);
  auto spectrum = [&]() {
    model.boundary();
    model.snapshot(2, quiet_snapshot(random));
    model.snapshot(3, quiet_snapshot(random));
    model.end_spectrum(Fate::captured);
  };
  for (int n = 0; n < 5; ++n) spectrum();
  CHECK(model.blanker().detector(2).kept == 5 && model.blanker().detector(3).kept == 5, "kept %u and %u",
        model.blanker().detector(2).kept, model.blanker().detector(3).kept);

  model.write_shadow(14, -1);
  model.write_shadow(15, 2);
  model.commit_shadow();
  model.boundary();
  CHECK(model.remapped() == 1u << 2 && !model.blanker().detector(2).seeded && model.blanker().detector(3).kept == 5,
        "remap of slot 2: remapped 0x%x, slot 2 seeded %d, slot 3 kept %u", model.remapped(),
        model.blanker().detector(2).seeded, model.blanker().detector(3).kept);
  model.snapshot(2, burst_snapshot(random));
  model.snapshot(3, quiet_snapshot(random));
  model.end_spectrum(Fate::captured);
  CHECK(model.blanker().detector(2).kept == 1 && model.counters().snapshots_blanked == 0,
        "slot 2 seeded on a burst after its remap, kept %u, blanked %llu", model.blanker().detector(2).kept,
        (unsigned long long)model.counters().snapshots_blanked);

  BlankConfig off = burst_config();
  off.enable = false;
  model.write_blank(off);
  spectrum();
  const Detector held = model.blanker().detector(3);
  spectrum();
  CHECK(held.kept == 6 && model.blanker().detector(3) == held, "disabled detector changed");
  model.write_blank(burst_config());
  model.boundary();
  CHECK(!model.blanker().detector(2).seeded && !model.blanker().detector(3).seeded, "enable did not unseed");
  model.end_spectrum(Fate::captured);
}

// the same window summed by numpy from the generator's own file, when a scripts folder is given
void test_against_numpy(const std::string& root, const std::string& folder) {
  std::printf("model sums against numpy\n");
  const std::string samples = folder + "/numpy_cross.samples", triangle = folder + "/numpy_cross.tri";
  const std::string generate = "python3 " + root + "/dv/scenarios/qh_scenarios.py cov --seed 5 --spectra 1100 "
                               "--channels 3 --out " + folder + " --name numpy_cross > /dev/null";
  const std::string reference = "python3 " + root + "/dv/ref/qh_projector.py triangle --samples " + samples +
                                " --channels 3 --channel 1 --first 32 --count 1024 --out " + triangle;
  if (std::system(generate.c_str()) || std::system(reference.c_str())) {
    ++failures;
    std::printf("  FAIL could not run the python generator or reference\n");
    return;
  }
  std::FILE* in = std::fopen(samples.c_str(), "rb");
  std::vector<int8_t> bytes(1100 * 3 * 64);
  const size_t got = in ? std::fread(bytes.data(), 1, bytes.size(), in) : 0;
  if (in) std::fclose(in);
  std::vector<int64_t> sums(2 * kTriEntries);
  in = std::fopen(triangle.c_str(), "rb");
  const size_t entries = in ? std::fread(sums.data(), 8, sums.size(), in) : 0;
  if (in) std::fclose(in);
  CHECK(got == bytes.size() && entries == sums.size(), "short files");

  // column 1 on slot 1, whose first window is spectra 32 to 1055
  CovModel model;
  model.write_nint(1024);
  model.write_enable(true);
  model.write_shadow(9, 1);
  model.commit_shadow();
  for (unsigned n = 0; n < 1058; ++n) {
    model.boundary();
    Snapshot x;
    for (int i = 0; i < kCovInputs; ++i) x[i] = {bytes[(n * 3 + 1) * 64 + 2 * i], bytes[(n * 3 + 1) * 64 + 2 * i + 1]};
    model.snapshot(1, x);
    model.end_spectrum(Fate::captured);
  }
  bool found = false;
  for (const Close& close : model.history()) {
    if (close.slot != 1) continue;
    found = true;
    int wrong = 0;
    for (int n = 0; n < kTriEntries; ++n) wrong += close.sums[n].re != sums[2 * n] || close.sums[n].im != sums[2 * n + 1];
    CHECK(wrong == 0, "%d of 528 entries differ from numpy", wrong);
    std::printf("  slot 1 window %llu..%llu: %d entries differ from numpy\n", (unsigned long long)close.window_first,
                (unsigned long long)close.window_last, wrong);
  }
  CHECK(found, "slot 1 never closed");
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  test_record();
  test_stagger(1024);
  test_stagger(1056);
  test_lost_spectra(1);
  test_lost_spectra(2);
  test_lost_marks(Fate::aborted);
  test_lost_marks(Fate::overrun);
  test_alternate_overruns();
  test_remap_and_policies();
  test_failure_count();
  test_restart();
  test_tracked_solver();
  test_wrapped_generation();
  test_generation_wrap();
  test_blanked_snapshots(1);
  test_blanked_snapshots(2);
  test_blanked_marks();
  test_blanked_outcome();
  test_unseeding();
  if (argc == 3) test_against_numpy(argv[1], argv[2]);
  std::printf(failures ? "qh_model_cov_test: FAIL (%d)\n" : "qh_model_cov_test: PASS\n", failures);
  return failures ? 1 : 0;
}
