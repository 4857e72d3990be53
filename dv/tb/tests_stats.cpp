#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <optional>
#include <string>
#include <tuple>
#include <vector>

#include "Vqh_top.h"
#include "forked_run.h"
#include "stats_bench.h"

using namespace qh;

namespace {

constexpr unsigned kGap = 64;
constexpr unsigned kClipChannel = 5;

// every sos waits kGap idle cycles, so output, abort and export events settle before each boundary
void gap_before_sos(Harness& h, unsigned gap = kGap) {
  h.source.sos_gate = [gap](Harness& harness) { return harness.cycle() > harness.source.last_accept_cycle() + gap; };
}

// two full-scale parts a spectrum on an unmapped channel keep the clip counters moving
Vector clip_vector(uint64_t spectrum) {
  Vector x;
  for (unsigned i = 0; i < kInputs; ++i)
    x[i] = {int((spectrum * 37 + i * 11) % 201) - 100, int((spectrum * 53 + i * 7) % 201) - 100};
  x[spectrum % kInputs].re = 127;
  x[(spectrum * 5 + 3) % kInputs].im = -128;
  return x;
}

struct SolverSettings {
  unsigned columns = 4;
  unsigned max_iter = 8;
  double alpha = 4.0;
  double collapse = 1.0 / 4096;
};

// alpha as unsigned 8.8 and collapse as a 0.16 fraction, as the solver tests program them
void program_solver(Harness& h, const SolverSettings& settings) {
  write_solver(h, settings.columns, settings.max_iter, 0, uint32_t(std::lround(settings.collapse * 65536.0)),
               uint32_t(std::lround(settings.alpha * 256.0)), SolverOrder::alpha_first);
}

struct Nulled {
  unsigned slot;
  unsigned channel;
  std::string scenario;
};

// one scenario per nulled channel, indexed by schedule spectrum, and its quiescent set
class Scenarios {
 public:
  Scenarios(Harness& h, const std::vector<Nulled>& nulled, uint64_t spectra) : nulled_(nulled) {
    const std::string folder = scenario_dir();
    for (size_t n = 0; n < nulled.size(); ++n) {
      const std::string stem = h.options().test + "_" + num(h.seed()) + "_" + nulled[n].scenario;
      run_python("dv/scenarios/qh_scenarios.py",
                 nulled[n].scenario + " --seed " + num((40 + n) * 1000 + h.seed()) + " --nint 1024 --windows 1" +
                     " --weights full --extra " + num(spectra > 1024 ? spectra - 1024 + 8 : 8) + " --out " + folder +
                     " --name " + stem);
      samples_.emplace_back();
      samples_.back().load(folder + "/" + stem + ".samples", 1);
      weights_.push_back(load_weight_set(folder, stem));
    }
  }

  Vector sample(uint64_t spectrum, unsigned channel) const {
    for (size_t n = 0; n < nulled_.size(); ++n)
      if (nulled_[n].channel == channel)
        return spectrum < samples_[n].spectra ? samples_[n].vector(unsigned(spectrum), 0) : Vector{};
    return channel == kClipChannel ? clip_vector(spectrum) : Vector{};
  }

  const WeightSet& weights(size_t n) const { return weights_.at(n); }

 private:
  std::vector<Nulled> nulled_;
  std::vector<SampleFile> samples_;
  std::vector<WeightSet> weights_;
};

// quiescent sets through the ring; each group lands before the ring drains
void load_sets(Harness& h, StatsBench& stats, const std::vector<std::pair<unsigned, WeightSet>>& sets) {
  h.ring.setup(kRingBase, kRingEntries, kWeightBase);
  h.ring.enable(true);
  const uint64_t start = h.cycle();
  for (const auto& [channel, set] : sets) h.ring.load(channel, set);
  require(h.ring.wait_drained(40000 + 4000 * sets.size()), "weight ring did not drain");
  for (size_t n = 0; n < sets.size(); ++n) stats.extra.count(start, h.cycle(), qh_model::cnt_weight_groups);
}

// the held output against the projected bank: the first spectrum on it is where the commit applied
struct Switch {
  uint64_t spectrum = 0;
  uint64_t previous = kNever;
};

std::map<unsigned, Switch> check_held_output(Harness& h, const std::vector<std::pair<unsigned, unsigned>>& channel_slot,
                                             const std::vector<unsigned>& banks, uint64_t eligible_from) {
  std::map<unsigned, unsigned> version;
  for (size_t n = 0; n < channel_slot.size(); ++n) {
    const auto [channel, slot] = channel_slot[n];
    version[channel] = h.model.add_version(channel, read_bank(h, banks[n], slot), eligible_from);
  }
  h.sink.check = true;
  h.checker.check_pending(h);
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact, " + num(h.checker.dropped()) + " dropped");
  std::map<unsigned, Switch> switches;
  for (const auto& entry : h.checker.switch_log) {
    auto it = version.find(entry.channel);
    if (it != version.end() && entry.to == it->second) switches[entry.channel] = {entry.spectrum, entry.previous};
  }
  return switches;
}

}  // namespace

namespace {

// register reads issued round the list whenever the read channel is free, for the model to judge
class ReadProbe {
 public:
  ReadProbe(Harness& h, StatsBench& stats, std::vector<uint32_t> addresses, unsigned interval)
      : stats_(stats),
        addresses_(std::move(addresses)),
        interval_(interval),
        monitor_(h, [this](Harness& harness) { sample(harness); }) {}
  bool running = false;

 private:
  void sample(Harness& harness) {
    Vqh_top& top = harness.top();
    if (open_ && top.s_axil_arvalid && top.s_axil_arready) stats_.register_reads.back().handshake = harness.cycle();
    if (open_ && top.s_axil_rvalid && top.s_axil_rready) {
      stats_.register_reads.back().value = top.s_axil_rdata;
      open_ = false;
    }
    if (running && !open_ && !harness.axil.read_busy() && harness.cycle() >= next_) {
      const uint32_t address = addresses_[position_++ % addresses_.size()];
      harness.axil.start_read(address);
      stats_.register_reads.push_back({address, 0, 0});
      open_ = true;
      next_ = harness.cycle() + interval_ + harness.rng()() % interval_;
    }
  }
  StatsBench& stats_;
  std::vector<uint32_t> addresses_;
  unsigned interval_;
  size_t position_ = 0;
  uint64_t next_ = 0;
  bool open_ = false;
  ScopedMonitor monitor_;
};

// three solved slots, every framing error kind, drops, clips and a write error; with records, one every
// fourth spectrum, and without, ordinary register reads in their place
void traffic_run(Harness& h, bool records) {
  const std::vector<Nulled> nulled = {{0, 77, "inr25"}, {1, 140, "near_pair"}, {2, 200, "four"}};
  const uint64_t spectra = 1024 + 2 * 32 + 44;
  Scenarios scenarios(h, nulled, spectra);
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  if (records) stats.program_base();
  bench.sample = [&scenarios](uint64_t spectrum, unsigned channel) { return scenarios.sample(spectrum, channel); };

  std::vector<std::pair<unsigned, WeightSet>> sets;
  for (size_t n = 0; n < nulled.size(); ++n) sets.push_back({nulled[n].channel, scenarios.weights(n)});
  load_sets(h, stats, sets);
  const SolverSettings settings;
  program_solver(h, settings);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 0x7, 1);
  for (const Nulled& n : nulled) bench.map(n.channel, n.slot);
  bench.commit_table();
  bench.enable(true);

  // the counters the design had before the statistics writer, every clip counter and five slots
  std::vector<uint32_t> probed;
  for (uint32_t address = QH_CNT_FIRST; address <= QH_CNT_LAST; address += 4) probed.push_back(address);
  for (unsigned i = 0; i < kInputs; ++i) probed.push_back(QH_CLIP_COUNT(i));
  for (unsigned slot : {0u, 1u, 2u, 3u, 31u}) probed.push_back(QH_SLOT_STATUS(slot));
  ReadProbe probe(h, stats, probed, 40);

  // damage and backpressure away from the closes, and the output held from the first close on
  bench.aborts[100] = {Abort::early_sos, 200};
  bench.aborts[150] = {Abort::channel_error, 100};
  bench.strays.insert(200);
  bench.on_boundary = [&h](uint64_t boundary) {
    if (boundary == 300) h.sink.stall(true);
    if (boundary == 306) h.sink.stall(false);
    if (boundary == 402) h.memory.inject_write_error(3);
    if (boundary == 1024) h.sink.check = false;
  };
  gap_before_sos(h);
  bench.start(SourceRate::nominal_regular, spectra);

  // counted from boundary 3, so records fall two spectra away from the closes at multiples of 32
  if (!bench.wait_boundaries(3, 20000)) fail("stream did not start");
  h.step(300);
  if (records) stats.write_period(4);
  probe.running = !records;
  bench.finish(20000);
  probe.running = false;
  h.wait([&h] { return !h.axil.read_busy(); }, 100);
  const RecordSummary exports = bench.check_records(true);
  if (exports.complete != 3) fail(num(exports.complete) + " covariance records, expected 3");

  // commits where the output switched to the read-back bank
  std::vector<std::pair<unsigned, unsigned>> channels;
  for (const Nulled& n : nulled) channels.push_back({n.channel, n.slot});
  const auto switches = check_held_output(h, channels, {1, 1, 1}, 1024);
  for (const Nulled& n : nulled) {
    auto it = switches.find(n.channel);
    if (it == switches.end()) fail("channel " + num(n.channel) + " never switched to projected bank 1");
    if (it->second.previous + 1 != it->second.spectrum)
      fail("commit of slot " + num(n.slot) + " not pinned: spectra " + num(it->second.previous) + " to " +
           num(it->second.spectrum) + " missing at the output");
    h.log("slot " + num(n.slot) + " on projected weights from spectrum " + num(it->second.spectrum));
    stats.commit(n.slot, it->second.spectrum);
  }
  if (h.checker.dropped() == 0) fail("no spectrum dropped, the case was not exercised");

  if (!records) {
    const unsigned pinned = stats.check_register_reads();
    if (pinned < 2000) fail("only " + num(pinned) + " register reads pinned by the model");
    return;
  }
  stats.columns = settings.columns;
  stats.alpha = settings.alpha;
  const StatsCheck summary = stats.check(true);
  if (summary.records < 200) fail("only " + num(summary.records) + " records checked");
  for (const Nulled& n : nulled) stats.check_eigen(n.slot);
  stats.check_reads();
  const uint32_t done = h.axil.read(QH_CNT_STATS_DONE), skipped = h.axil.read(QH_CNT_STATS_SKIPPED);
  if (done != summary.records || skipped != 0)
    fail("CNT_STATS_DONE " + num(done) + " and CNT_STATS_SKIPPED " + num(skipped) + ", expected " +
         num(summary.records) + " and 0");
}

}  // namespace

QH_TEST(stats_record_traffic, 2800000) { traffic_run(h, true); }

// the same run with register reads in place of records, which checks the model on the design as it stands
QH_TEST(stats_model_reads, 2800000) { traffic_run(h, false); }

// every slot unmapped, so each close comes alone after its hand-over; the early sos that makes a record
// due is swept across the export's start, slot by slot
QH_TEST(stats_export_collisions, 1200000) {
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  bench.export_setup(kExportBase, 0xffffffff, 1);
  stats.write_period(32);

  // schedule spectrum 0 at boundary 30, so records fall due at 31 + 32 j, one after each hand-over; the tail
  // after the last close runs with period 1, a boundary 40 cycles after a due one, and then period 0
  constexpr uint64_t kStart = 30;
  constexpr uint64_t kRounds = 2;
  const uint64_t first_close = kStart + 1023, last_close = kStart + 1023 + 32 * (32 * kRounds - 1);
  const uint64_t tail_first = last_close + 4;
  const std::vector<uint64_t> tail_gaps = {1500, 40, 600, 600, 600, 1000};
  const uint64_t spectra = tail_first + tail_gaps.size() + 3;
  for (uint64_t index = 0; index < spectra; ++index)
    if (index < first_close || index > last_close || (index - first_close) % 32 != 0)
      bench.aborts[index] = {Abort::early_sos, 1};

  // round 1 puts the boundary 2,000 cycles after each hand-over and finds where each slot's export header
  // address lands; round 2 puts it from 12 cycles before that address to 3 after, each offset on two slots
  std::map<uint64_t, uint64_t> offset;   // hand-over boundary -> cycles to the early sos after it
  std::map<unsigned, uint64_t> header;   // slot -> header address cycles after its round 1 hand-over
  auto handover = [&](uint64_t k) { return first_close + 32 * k + 1; };
  auto cov_header = [&](uint64_t k) -> std::optional<uint64_t> {
    const uint64_t at = stats.boundary_cycle(handover(k));
    for (const CovSeen& record : stats.cov_records)
      if (record.slot == k % 32 && record.header_cycle >= at && record.header_cycle < at + 4000)
        return record.header_cycle - at;
    return std::nullopt;
  };
  auto plan = [&](uint64_t k) -> uint64_t {
    if (k < 32) return 2000;
    const unsigned slot = unsigned(k % 32);
    if (!header.count(slot)) {
      const auto seen = cov_header(slot);
      if (!seen) fail("slot " + num(slot) + " wrote no covariance record in round 1");
      header[slot] = *seen;
    }
    return uint64_t(std::max<int64_t>(4, int64_t(header[slot]) - 12 + int64_t(k % 16)));
  };
  h.source.sos_gate = [&](Harness& harness) {
    const uint64_t next = stats.boundaries();
    if (next >= first_close + 2 && (next - first_close - 2) % 32 == 0) {
      const uint64_t k = (next - first_close - 2) / 32;
      if (k < 32 * kRounds) {
        if (!offset.count(handover(k))) offset[handover(k)] = plan(k);
        return harness.cycle() >= stats.boundary_cycle(handover(k)) + offset[handover(k)];
      }
    }
    const uint64_t gap = next >= tail_first && next < tail_first + tail_gaps.size() ? tail_gaps[next - tail_first] : kGap;
    return harness.cycle() > harness.source.last_accept_cycle() + gap;
  };

  // enabled inside spectrum 29, so the restart comes at boundary 30
  bench.start(SourceRate::full, spectra);
  if (!bench.wait_boundaries(kStart, 200000)) fail("stream stalled before the enable");
  bench.enable(true);
  if (stats.boundaries() != kStart) fail("enable written after boundary " + num(stats.boundaries() - 1));
  if (!bench.wait_boundaries(tail_first, 600000)) fail("stream stalled before the tail");
  h.step(50);
  stats.write_period(1);
  if (!bench.wait_boundaries(tail_first + tail_gaps.size() - 1, 20000)) fail("stream stalled in the tail");
  h.step(400);
  stats.write_period(0);
  bench.finish(2000);

  // round 1 writes both records; in round 2 every close gives exactly one, the same one wherever the boundary
  // stands the same number of cycles from the header address, and the covariance record from one point on
  stats.associate();
  const std::vector<uint64_t> dues = stats.due();
  std::set<uint64_t> stats_written;
  for (const StatsSeen& record : stats.records)
    if (record.finished) stats_written.insert(dues.at(size_t(record.due)));
  std::map<int64_t, std::set<bool>> winners;   // boundary less header address -> statistics record won
  unsigned stats_wins = 0, cov_wins = 0;
  std::string line;
  for (uint64_t k = 0; k < 32 * kRounds; ++k) {
    const uint64_t index = handover(k);
    const bool stats_record = stats_written.count(index + 1) > 0, cov_record = cov_header(k).has_value();
    if (k < 32) {
      if (!stats_record || !cov_record) fail("slot " + num(k) + " lost a record with the boundary 2,000 cycles on");
      continue;
    }
    const int64_t relative = int64_t(offset.at(index)) - int64_t(header.at(unsigned(k % 32)));
    line += " slot " + num(k % 32) + " at " + num(offset.at(index)) + " (" + std::to_string(relative) + ")" +
            (stats_record && !cov_record ? " s" : !stats_record && cov_record ? " c" : " ?");
    if (stats_record == cov_record)
      fail("slot " + num(k % 32) + " with the boundary " + num(offset.at(index)) + " cycles after the hand-over: " +
           (stats_record ? "both records written" : "neither record written"));
    winners[relative].insert(stats_record);
    if (stats_record) {
      ++stats_wins;
      const uint64_t at = stats.boundary_cycle(index + 1);
      stats.cov_skip(at + 1, at + kPassSlack);
    } else {
      ++cov_wins;
      stats.expected_skips.insert(index + 1);
    }
  }
  h.log("round 2, boundary cycles after the hand-over, less the header address, and the winner:" + line);
  bool seen_cov = false;
  for (const auto& [relative, won] : winners) {
    if (won.size() > 1) fail("both records win with the boundary " + std::to_string(relative) + " cycles from the header");
    if (*won.begin() && seen_cov)
      fail("the statistics record wins at " + std::to_string(relative) + " cycles from the header, after a covariance win");
    seen_cov |= !*won.begin();
  }
  if (!stats_wins || !cov_wins) fail("the sweep did not reach both sides of the collision");

  stats.expected_skips.insert(tail_first + 1);
  const StatsCheck summary = stats.check(false);
  const RecordSummary exports = bench.check_records(true);
  if (exports.unmatched_due != stats_wins)
    fail(num(exports.unmatched_due) + " covariance exports missing, " + num(stats_wins) + " lost to a statistics record");
  const uint32_t stats_skipped = h.axil.read(QH_CNT_STATS_SKIPPED), stats_done = h.axil.read(QH_CNT_STATS_DONE);
  const uint32_t export_skipped = h.axil.read(QH_CNT_EXPORT_SKIPPED), export_done = h.axil.read(QH_CNT_EXPORT_DONE);
  h.log("CNT_STATS_DONE " + num(stats_done) + " CNT_STATS_SKIPPED " + num(stats_skipped) + " CNT_EXPORT_DONE " +
        num(export_done) + " CNT_EXPORT_SKIPPED " + num(export_skipped));
  if (stats_done != summary.records || stats_skipped != summary.skipped)
    fail("statistics counters differ from the records: " + num(summary.records) + " written, " + num(summary.skipped) +
         " skipped");
  if (export_done != exports.complete + exports.truncated || export_skipped != exports.unmatched_due)
    fail("covariance export counters differ from the records: " + num(exports.complete) + " written, " +
         num(exports.unmatched_due) + " skipped");
  for (uint64_t n = 0; n + 1 < tail_gaps.size(); ++n)
    if (stats_written.count(tail_first + n) != (n != 1))
      fail("tail boundary " + num(n) + (n == 1 ? " wrote a record while one was on the bus" : " wrote no record"));
  for (uint64_t index : stats_written)
    if (index >= tail_first + tail_gaps.size() - 1)
      fail("record written at boundary " + num(index) + " after STATS_PERIOD 0");
}

namespace {

// a stream with clips on one channel and a gap before every sos, nothing mapped and the schedule off
void plain_stream(Harness& h, CovBench& bench) {
  bench.sample = [](uint64_t spectrum, unsigned channel) {
    return channel == kClipChannel ? clip_vector(spectrum) : Vector{};
  };
  gap_before_sos(h);
}

}  // namespace

// a record whose first address waits past AW_TIMEOUT goes out masked and is skipped; one inside it is written
QH_TEST(stats_aw_timeout, 700000) {
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  plain_stream(h, bench);
  stats.allow_timeouts = true;
  h.axil.write(QH_AW_TIMEOUT, 64);

  // awready held from the due boundary: 40 cycles is inside the timeout, 200 and 3000 past it
  const std::map<uint64_t, uint64_t> holds = {{15, 40}, {23, 200}, {31, 3000}};
  bench.on_boundary = [&](uint64_t boundary) {
    auto hold = holds.find(boundary);
    if (hold != holds.end()) h.memory.hold_awready(hold->second);
  };
  stats.write_period(8);
  bench.start(SourceRate::full, 50);
  bench.finish(4000);

  const StatsCheck summary = stats.check(true);
  stats.associate();
  const std::vector<uint64_t> dues = stats.due();
  for (const StatsSeen& record : stats.records) {
    const uint64_t boundary = dues.at(size_t(record.due));
    const bool late = boundary == 23 || boundary == 31;
    if (record.masked != late)
      fail("record due at boundary " + num(boundary) + (late ? " was not masked" : " was masked"));
    if (record.masked && record.bursts != 1)
      fail("masked record at boundary " + num(boundary) + " sent " + num(record.bursts) + " bursts");
  }
  if (summary.timeouts != 2 || summary.records != dues.size() - 2)
    fail(num(summary.timeouts) + " masked and " + num(summary.records) + " written records of " + num(dues.size()));
  stats.check_counter_reads();
}

// the period counts from the cycle its write takes effect, and a boundary in that cycle is the first of
// the new count
QH_TEST(stats_period_change, 900000) {
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  plain_stream(h, bench);

  // the write response latency, so that a write can be placed against a boundary
  uint64_t rise = 0, start = 0;
  {
    stats.watch_period_write(0);
    start = h.cycle();
    h.axil.start_write(QH_STATS_PERIOD, 0, WriteOrder::together);
    while (h.axil.write_busy()) h.step();
    rise = stats.last_effect() + 1;
  }
  const uint64_t latency = rise - start;
  h.log("STATS_PERIOD write: response " + num(latency) + " cycles after the handshake");

  // a write started from the sos gate, with the boundary held to the cycle the write takes effect in plus delta
  struct Placement {
    uint64_t boundary;
    unsigned period;
    int delta;
    uint64_t planned = 0;
    bool started = false;
  };
  std::vector<Placement> placements;
  h.source.sos_gate = [&](Harness& harness) {
    if (harness.cycle() <= harness.source.last_accept_cycle() + kGap) return false;
    for (Placement& place : placements)
      if (stats.boundaries() == place.boundary) {
        if (!place.started) {
          if (harness.axil.write_busy()) return false;
          stats.watch_period_write(place.period);
          harness.axil.start_write(QH_STATS_PERIOD, place.period, WriteOrder::together);
          place.started = true;
          place.planned = harness.cycle() + latency - 1 + place.delta;
        }
        return harness.cycle() >= place.planned;
      }
    return true;
  };

  // no record out of reset, then period 4 from boundary 10: due at 13, 17, 21 and 25
  bench.start(SourceRate::full, 60);
  if (!bench.wait_boundaries(10, 200000)) fail("stream stalled");
  h.step(200);
  stats.write_period(4);

  // 25 is due under period 4: period 3 taking effect in its own cycle makes it the first of the new count,
  // so the next records are at 27 and 30; period 5 taking effect one cycle after 33 leaves 33 due under
  // period 3 and starts the new count at 34, due at 38 and 43
  placements.push_back({25, 3, 0});
  placements.push_back({33, 5, -1});
  if (!bench.wait_boundaries(44, 400000)) fail("stream stalled");
  for (const Placement& place : placements)
    if (stats.boundary_cycle(place.boundary) != place.planned)
      fail("boundary " + num(place.boundary) + " at cycle " + num(stats.boundary_cycle(place.boundary)) + ", planned " +
           num(place.planned));

  // period 0 while the record of boundary 48 is on the bus: it is finished, and no record follows
  if (!bench.wait_boundaries(49, 200000)) fail("stream stalled");
  h.step(30);
  stats.write_period(0);
  bench.finish(4000);

  const StatsCheck summary = stats.check(true);
  const std::vector<uint64_t> dues = stats.due();
  const std::vector<uint64_t> want = {13, 17, 21, 27, 30, 33, 38, 43, 48};
  std::string seen;
  for (uint64_t index : dues) seen += " " + num(index);
  if (dues != want) fail("due boundaries" + seen + " differ from the planned 13 17 21 27 30 33 38 43 48");
  if (summary.records != want.size()) fail(num(summary.records) + " records written, expected " + num(want.size()));
  stats.check_counter_reads();
}

// a reset while a record is on the bus abandons it, every port takes a transfer in the first cycle after,
// and the next record starts again at sequence 0
QH_TEST(stats_reset_mid_record, 700000) {
  constexpr uint64_t kOtherBase = 0x7100000;
  uint64_t bursts_at_reset = 0;
  {
    CovBench bench(h);
    StatsBench stats(h, bench, kStatsBase);
    stats.program_base();
    plain_stream(h, bench);
    stats.write_period(3);
    bench.start(SourceRate::full, 12);
    if (!bench.wait_boundaries(9, 200000)) fail("stream stalled");

    // the third record slowed by write stalls, reset once three of its bursts have gone
    h.memory.set_stalls(AxiStalls{0, 0, 0.6, 0, 0});
    const uint64_t before = h.memory.write_bursts();
    if (!h.wait([&] { return h.memory.write_bursts() >= before + 3; }, 4000)) fail("third record did not start");
    h.step(7);
    if (stats.records.size() != 3 || stats.records.back().finished) fail("no record on the bus at the reset");
    bursts_at_reset = h.memory.write_bursts();
    h.reset_asserted(true);
    h.step(3);
  }
  h.source.set_feeder(nullptr);
  h.source.flush();
  h.source.sos_gate = nullptr;
  h.memory.set_stalls(AxiStalls{});

  // AR, AW and W in the first cycle after reset
  uint64_t ar = 0, aw = 0, w = 0;
  const uint64_t first = h.cycle();
  h.monitors.push_back([&](Harness& harness) {
    Vqh_top& top = harness.top();
    if (top.s_axil_arvalid && top.s_axil_arready && !ar) ar = harness.cycle();
    if (top.s_axil_awvalid && top.s_axil_awready && !aw) aw = harness.cycle();
    if (top.s_axil_wvalid && top.s_axil_wready && !w) w = harness.cycle();
  });
  h.reset_asserted(false);
  h.axil.start_read(QH_STATS_PERIOD);
  h.axil.start_write(QH_STATS_BASE_LO, uint32_t(kOtherBase), WriteOrder::together);
  h.wait([&] { return !h.axil.read_busy() && !h.axil.write_busy(); }, 100);
  h.monitors.pop_back();
  if (ar != first || aw != first || w != first)
    fail("AR at " + num(ar) + ", AW at " + num(aw) + ", W at " + num(w) + ", first cycle after reset " + num(first));
  if (h.axil.last_read_data() != 0 || h.axil.last_read_resp() != AxiResp::okay)
    fail("STATS_PERIOD reads " + num(h.axil.last_read_data()) + " in the first cycle after reset");
  if (h.axil.last_write_resp() != AxiResp::okay) fail("STATS_BASE_LO write in the first cycle after reset not OKAY");
  if (h.axil.read(QH_STATS_BASE_LO) != uint32_t(kOtherBase)) fail("first-cycle STATS_BASE_LO write was lost");
  for (uint32_t address : {QH_STATS_BASE_HI, QH_CNT_STATS_DONE, QH_CNT_STATS_SKIPPED, QH_CNT_WRITE_ERRORS})
    if (h.axil.read(address) != 0) fail("register " + num(address) + " not cleared by the reset");

  // nothing more of the abandoned record, none while the period is 0, then records from sequence 0
  CovBench bench(h);
  StatsBench stats(h, bench, kOtherBase);
  stats.program_base();
  plain_stream(h, bench);
  bench.start(SourceRate::full, 16);
  if (!bench.wait_boundaries(6, 200000)) fail("stream stalled after the reset");
  if (h.memory.write_bursts() != bursts_at_reset) fail("write bursts after the reset with STATS_PERIOD at 0");
  h.step(100);
  stats.write_period(2);
  bench.finish(4000);
  const StatsCheck summary = stats.check(true);
  if (summary.records < 4) fail("only " + num(summary.records) + " records after the reset");
  stats.check_counter_reads();
}

// neither a read nor a record clears a counter: records and reads stay on the model's running totals
QH_TEST(stats_counters_kept, 900000) {
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  plain_stream(h, bench);
  bench.aborts[5] = {Abort::early_sos, 60};
  bench.aborts[9] = {Abort::channel_error, 130};
  bench.strays.insert(13);
  bench.strays.insert(17);
  stats.write_period(2);
  bench.start(SourceRate::nominal_regular, 24);

  // every counter read twice in the middle of spectra 11 and 19
  for (uint64_t boundary : {11u, 19u}) {
    if (!bench.wait_boundaries(boundary + 1, 200000)) fail("stream stalled");
    h.step(300);
    for (int pass = 0; pass < 2; ++pass) {
      for (int c = 0; c < qh_model::kStatsCounters; ++c) h.axil.read(QH_CNT_FIRST + 4 * c);
      for (unsigned i = 0; i < kInputs; ++i) h.axil.read(QH_CLIP_COUNT(i));
    }
  }
  bench.finish(4000);
  const StatsCheck summary = stats.check(true);
  if (summary.records < 10) fail("only " + num(summary.records) + " records");
  stats.check_counter_reads();
  stats.check_counter_reads();
}

namespace {

// SLOT_STATUS reads with the cycle each one samples
struct StatusRead {
  unsigned slot = 0;
  uint64_t sample = 0;
  uint32_t word = 0;
};

class StatusReads {
 public:
  explicit StatusReads(Harness& h) : h_(h) {}

  // a read whose address handshake is in the cycle this is called from the sos gate or a monitor plus one
  void start(unsigned slot) {
    h_.axil.start_read(QH_SLOT_STATUS(slot));
    pending_.push_back(slot);
  }
  std::vector<StatusRead> reads;

 private:
  void sample(Harness& harness) {
    Vqh_top& top = harness.top();
    if (top.s_axil_arvalid && top.s_axil_arready && !pending_.empty()) {
      reads.push_back({pending_.front(), harness.cycle() + 1, 0});
      pending_.pop_front();
      open_ = reads.size() - 1;
    }
    if (open_ && top.s_axil_rvalid && top.s_axil_rready) {
      reads[*open_].word = top.s_axil_rdata;
      open_.reset();
    }
  }
  Harness& h_;
  std::deque<unsigned> pending_;
  std::optional<size_t> open_;
  ScopedMonitor monitor_{h_, [this](Harness& harness) { sample(harness); }};
};

unsigned bank_bits(uint32_t word) {
  return (word & QH_SLOT_STATUS_USE_PROJECTED_MASK ? 1u : 0u) | (word & QH_SLOT_STATUS_ACTIVE_BANK_MASK ? 2u : 0u);
}

// the boundary at which a slot's bits went from `from` to `to`, found from reads on either side of it
// the first sampling cycle after a boundary that returns the new USE_PROJECTED and ACTIVE_BANK
constexpr uint64_t kBankReadDelay = 2;

// the boundary at which a slot's bits went from `from` to `to`, found from reads on either side of it
uint64_t flip_boundary(const StatusReads& reads, const StatsBench& stats, unsigned slot, unsigned from, unsigned to,
                       uint64_t after, uint64_t before) {
  uint64_t last_old = 0, first_new = kNever;
  for (const StatusRead& read : reads.reads) {
    if (read.slot != slot || read.sample < after || read.sample > before) continue;
    const unsigned bits = bank_bits(read.word);
    if (bits == from && first_new == kNever) last_old = read.sample;
    else if (bits == to && first_new == kNever) first_new = read.sample;
    else if (bits != to)
      fail("slot " + num(slot) + " read sampled at cycle " + num(read.sample) + ": " +
           qh_model::describe_slot_status(read.word));
  }
  if (!last_old || first_new == kNever) fail("slot " + num(slot) + " bits not seen on both sides of their change");
  std::vector<uint64_t> inside;
  for (uint64_t b = 0; b < stats.boundaries(); ++b) {
    const uint64_t change = stats.boundary_cycle(b) + kBankReadDelay;
    if (change > last_old && change <= first_new) inside.push_back(b);
  }
  if (inside.size() != 1)
    fail("slot " + num(slot) + " bits changed between samples " + num(last_old) + " and " + num(first_new) + ", across " +
         num(inside.size()) + " boundaries");
  return inside[0];
}

}  // namespace

// ACTIVE_BANK and USE_PROJECTED change in the boundary cycle at which the output switches: a commit inside
// a run of dropped spectra (slot 0), one with every spectrum delivered (slot 1), and a slot-table rewrite
// that moves both and discards slot 2's commit in flight
QH_TEST(stats_active_bank, 1200000) {
  const std::vector<Nulled> nulled = {{0, 77, "inr25"}, {1, 140, "inr25"}, {2, 200, "inr25"}};
  constexpr uint64_t kRewrite = 1092, kWholeFrom = 1000;
  const uint64_t spectra = kRewrite + 30;
  Scenarios scenarios(h, nulled, spectra);
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  StatusReads reads(h);
  bench.sample = [&scenarios](uint64_t spectrum, unsigned channel) { return scenarios.sample(spectrum, channel); };

  std::vector<std::pair<unsigned, WeightSet>> sets;
  for (size_t n = 0; n < nulled.size(); ++n) sets.push_back({nulled[n].channel, scenarios.weights(n)});
  load_sets(h, stats, sets);
  program_solver(h, SolverSettings{});
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  for (const Nulled& n : nulled) bench.map(n.channel, n.slot);
  bench.commit_table();
  bench.enable(true);
  stats.write_period(1);

  // slot 0 is read at the last sampling cycle that must return the old bits and six cycles after the
  // boundary, slot 1 and the rewrite four cycles before the boundary and at the first cycle that must return
  // the new bits, so that each change is pinned to one boundary from both sides
  auto pattern = [&](uint64_t boundary) -> std::optional<std::pair<unsigned, bool>> {
    if (boundary > 1024 && boundary <= 1058) return std::make_pair(0u, true);
    if (boundary > 1058 && boundary <= 1090) return std::make_pair(1u, false);
    if (boundary == kRewrite) return std::make_pair(0u, false);
    return std::nullopt;
  };
  uint64_t planned = kNever, planned_for = kNever;
  std::map<uint64_t, unsigned> starts;   // cycle whose monitor starts a read -> slot
  h.source.sos_gate = [&](Harness& harness) {
    if (harness.cycle() <= harness.source.last_accept_cycle() + kGap) return false;
    const uint64_t next = stats.boundaries();
    const auto place = pattern(next);
    if (!place) return true;
    if (planned_for != next) {
      if (harness.axil.read_busy() || !starts.empty()) return false;
      planned_for = next;
      planned = harness.cycle() + 6;
      const auto [slot, old_side] = *place;
      // a read started by the monitor of cycle x samples in x + 2
      const uint64_t first = old_side ? planned + kBankReadDelay - 1 : planned - 4;
      const uint64_t second = old_side ? planned + 6 : planned + kBankReadDelay;
      starts[first - 2] = slot;
      starts[second - 2] = slot;
    }
    return harness.cycle() >= planned;
  };
  h.monitors.push_back([&](Harness& harness) {
    auto due = starts.find(harness.cycle());
    if (due == starts.end()) return;
    if (harness.axil.read_busy()) fail("status read could not start at cycle " + num(harness.cycle()));
    reads.start(due->second);
    starts.erase(due);
  });

  // ready low over slot 0's commit, output held from the first close
  bench.on_boundary = [&h](uint64_t boundary) {
    if (boundary == 1030) h.sink.stall(true);
    if (boundary == 1052) h.sink.stall(false);
    if (boundary == 1024) h.sink.check = false;
  };

  // Before spectrum 1000 only every 16th spectrum is whole. The others are cut after channel 39 and take no
  // snapshot, which still leaves each record time to finish before the next boundary.
  for (uint64_t index = 0; index < kWholeFrom; ++index)
    if (index % 16 != 15) bench.aborts[index] = {Abort::early_sos, 40};
  bench.start(SourceRate::nominal_regular, spectra);

  // the rewrite lands at boundary 1092, after slot 2's close and before its commit
  if (!bench.wait_boundaries(kRewrite, 1000000)) fail("stream stalled before the rewrite");
  h.step(200);
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK)) fail("slot 2's solve is not in flight at the rewrite");
  bench.unmap(77);
  bench.unmap(140);
  bench.unmap(200);
  bench.map(140, 0);
  bench.map(77, 1);
  bench.commit_table();
  bench.finish(20000);
  h.monitors.back() = [](Harness&) {};
  reads.start(1);
  if (!h.wait([&h] { return !h.axil.read_busy(); }, 100)) fail("status read not answered");

  // commit boundaries from the reads, each a single boundary between an old and a new sample
  const uint64_t commit0 = flip_boundary(reads, stats, 0, 0, 3, 0, stats.boundary_cycle(kRewrite) - 1);
  const uint64_t commit1 = flip_boundary(reads, stats, 1, 0, 3, 0, stats.boundary_cycle(kRewrite) - 1);
  const uint64_t rewrite0 = flip_boundary(reads, stats, 0, 3, 2, stats.boundary_cycle(commit0) + kBankReadDelay, kNever);
  h.log("bits changed at boundaries " + num(commit0) + " (slot 0), " + num(commit1) + " (slot 1), " + num(rewrite0) +
        " (rewrite)");
  if (rewrite0 != kRewrite) fail("slot 0 left projected weights at boundary " + num(rewrite0));
  bool at_rewrite = false;
  for (const StatusRead& read : reads.reads)
    if (read.slot == 1 && read.sample > stats.boundary_cycle(kRewrite)) {
      if (bank_bits(read.word) != 2) fail("slot 1 after the rewrite: " + qh_model::describe_slot_status(read.word));
      at_rewrite = true;
    }
  if (!at_rewrite) fail("slot 1 not read after the rewrite");

  // the output: each channel on the projected bank from exactly its commit, and on quiescent weights again
  // from the rewrite; channel 200 never leaves them
  const std::pair<unsigned, uint64_t> moves[] = {{77, commit0}, {140, commit1}};
  for (size_t n = 0; n < 2; ++n) {
    const unsigned channel = moves[n].first;
    const unsigned version = h.model.add_version(channel, read_bank(h, 1, unsigned(n)), moves[n].second);
    h.model.require_version(channel, version, moves[n].second);
    const unsigned back = h.model.add_version(channel, scenarios.weights(n), kRewrite);
    h.model.require_version(channel, back, kRewrite);
  }
  h.sink.check = true;
  h.checker.check_pending(h);
  std::string dropped_list;
  for (uint64_t index : h.checker.dropped_spectra) dropped_list += " " + num(index);
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact, dropped" + dropped_list);
  const std::set<uint64_t> lost(h.checker.dropped_spectra.begin(), h.checker.dropped_spectra.end());
  if (!lost.count(commit0)) fail("slot 0's commit boundary " + num(commit0) + " was not a dropped spectrum");
  if (lost.count(commit1) || lost.count(commit1 - 1)) fail("spectra around slot 1's commit were dropped");

  stats.commit(0, commit0);
  stats.commit(1, commit1);
  stats.discard(2);
  stats.check(true);
  if (h.axil.read(QH_CNT_COMMITS_DISCARDED) != 1 || h.axil.read(QH_CNT_COMMITS_APPLIED) != 2)
    fail("expected two commits applied and slot 2's discarded");
  const uint32_t status2 = h.axil.read(QH_SLOT_STATUS(2));
  if (bank_bits(status2) != 0) fail("slot 2 after its discarded commit: " + qh_model::describe_slot_status(status2));
}

namespace {

// SLOT_RESULT reads with the cycle each one samples
class ResultReads {
 public:
  explicit ResultReads(Harness& h) : h_(h) {}

  // returns {sampling cycle, word}
  std::pair<uint64_t, uint32_t> read(unsigned slot) {
    h_.axil.start_read(QH_SLOT_RESULT(slot));
    pending_ = true;
    if (!h_.wait([this] { return !h_.axil.read_busy(); }, 200)) fail("SLOT_RESULT read not answered");
    if (h_.axil.last_read_resp() != AxiResp::okay) fail("SLOT_RESULT read not OKAY");
    return {sample_, h_.axil.last_read_data()};
  }

 private:
  void sample(Harness& harness) {
    Vqh_top& top = harness.top();
    if (pending_ && top.s_axil_arvalid && top.s_axil_arready) {
      sample_ = harness.cycle() + 1;
      pending_ = false;
    }
  }
  Harness& h_;
  bool pending_ = false;
  uint64_t sample_ = 0;
  ScopedMonitor monitor_{h_, [this](Harness& harness) { sample(harness); }};
};

struct ResultSpan {
  uint64_t last_zero = 0;
  uint64_t first_new = 0;
};

struct ResultSample {
  uint64_t start = 0;
  uint64_t sample = 0;
  uint32_t word = 0;
};

// one boundary placed near the solve's result, with its record, the next record and the reads around them
struct CaptureRun {
  uint64_t boundary = 0;
  uint64_t read_sample = 0;
  uint32_t read_word = 0;
  uint32_t late_word = 0;
  uint64_t next_boundary = 0;
  std::array<uint64_t, qh_model::kStatsBeats> at{};
  std::array<uint64_t, qh_model::kStatsBeats> next{};
};

// the first finished record whose header address came at or after a cycle
const StatsSeen* record_after(const StatsBench& stats, uint64_t cycle) {
  for (const StatsSeen& record : stats.records)
    if (record.header_cycle >= cycle) return record.finished ? &record : nullptr;
  return nullptr;
}

}  // namespace

// the slot results copied in the cycle after the boundary, with the boundary swept across the first solve
QH_TEST(stats_result_capture, 1000000) {
  const std::vector<Nulled> nulled = {{0, 77, "inr25"}};
  constexpr uint64_t kWholeFrom = 1000, kHold = 1025, kHandover = 1024;
  constexpr int kSweep = 4;
  const uint64_t spectra = kHold + 6;
  Scenarios scenarios(h, nulled, spectra);
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  bench.sample = [&scenarios](uint64_t spectrum, unsigned channel) { return scenarios.sample(spectrum, channel); };

  load_sets(h, stats, {{nulled[0].channel, scenarios.weights(0)}});
  const SolverSettings settings;
  program_solver(h, settings);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.map(nulled[0].channel, nulled[0].slot);
  bench.commit_table();
  bench.enable(true);
  stats.write_period(1);

  // boundary kHold waits for release_at
  uint64_t release_at = kNever;
  h.source.sos_gate = [&](Harness& harness) {
    if (harness.cycle() <= harness.source.last_accept_cycle() + kGap) return false;
    return stats.boundaries() != kHold || harness.cycle() >= release_at;
  };
  bench.on_boundary = [&h](uint64_t boundary) {
    if (boundary == kHandover) h.sink.check = false;
  };
  for (uint64_t index = 0; index < kWholeFrom; ++index)
    if (index % 16 != 15) bench.aborts[index] = {Abort::early_sos, 40};
  bench.start(SourceRate::nominal_regular, spectra);
  if (!bench.wait_boundaries(kHold, 900000)) fail("stream stalled before the hand-over");
  h.step(kPassSlack);

  // the first sampling cycle that returns the solve, from back-to-back reads and then one read a cycle
  const ResultSpan polled = run_forked<ResultSpan>(h, "polling run", [&] {
    ResultReads reads(h);
    uint64_t last_zero = 0;
    while (h.cycle() < stats.boundary_cycle(kHandover) + 60000) {
      const auto [sample, word] = reads.read(0);
      if (word & QH_SLOT_RESULT_VALID_MASK) return ResultSpan{last_zero, sample};
      if (word) fail("SLOT_RESULT " + hex(word) + " without VALID");
      last_zero = sample;
    }
    fail("no solve result within 60,000 cycles of the hand-over");
  });
  h.log("SLOT_RESULT 0 read zero at " + num(polled.last_zero) + " and the solve at " + num(polled.first_new));
  if (polled.last_zero < h.cycle() + 16) fail("the solve finished too early to place reads before it");
  h.step(polled.last_zero - 12 - h.cycle());

  std::vector<ResultSample> pins;
  for (uint64_t target = polled.last_zero - 2; target <= polled.first_new + 2; ++target)
    pins.push_back(run_forked<ResultSample>(h, "pinning run", [&] {
      ResultReads reads(h);
      h.step(target - 2 - h.cycle());
      const uint64_t start = h.cycle();
      const auto [sample, word] = reads.read(0);
      return ResultSample{start, sample, word};
    }));
  uint64_t first_new = kNever, lead = pins[0].sample - pins[0].start;
  uint32_t solved = 0;
  for (const ResultSample& pin : pins) {
    if (pin.sample - pin.start != lead) fail("SLOT_RESULT reads sampled at varying delays after their start");
    if (pin.word & QH_SLOT_RESULT_VALID_MASK) {
      if (first_new == kNever) first_new = pin.sample;
      if (solved && pin.word != solved) fail("SLOT_RESULT changed twice: " + hex(solved) + ", then " + hex(pin.word));
      solved = pin.word;
    } else if (pin.word || first_new != kNever) {
      fail("SLOT_RESULT read " + hex(pin.word) + " at " + num(pin.sample) + " after the solve's word");
    }
  }
  if (first_new == kNever || first_new == pins[0].sample) fail("SLOT_RESULT change not pinned by single reads");
  h.log("SLOT_RESULT 0 reads " + hex(solved) + " from sampling cycle " + num(first_new));

  // boundaries from kSweep cycles before the change to kSweep - 1 after, each in its own run
  std::vector<CaptureRun> runs;
  for (int offset = -kSweep; offset < kSweep; ++offset) {
    const uint64_t boundary = first_new - 1 + uint64_t(int64_t(offset));
    runs.push_back(run_forked<CaptureRun>(h, "capture run", [&] {
      ResultReads reads(h);
      CaptureRun run;
      release_at = boundary;
      h.step(boundary + 1 - lead - h.cycle());
      std::tie(run.read_sample, run.read_word) = reads.read(0);
      if (stats.boundaries() != kHold + 1) fail("boundary not placed");
      run.boundary = stats.boundary_cycle(kHold);
      if (!h.wait([&] { return record_after(stats, run.boundary) != nullptr; }, 4000))
        fail("no record for the boundary at " + num(run.boundary));
      std::copy(record_after(stats, run.boundary)->beats.begin(), record_after(stats, run.boundary)->beats.end(),
                run.at.begin());
      if (!bench.wait_boundaries(kHold + 2, 8000)) fail("stream stalled after the placed boundary");
      run.next_boundary = stats.boundary_cycle(kHold + 1);
      if (!h.wait([&] { return record_after(stats, run.next_boundary) != nullptr; }, 4000))
        fail("no record for the boundary at " + num(run.next_boundary));
      std::copy(record_after(stats, run.next_boundary)->beats.begin(),
                record_after(stats, run.next_boundary)->beats.end(), run.next.begin());
      run.late_word = reads.read(0).second;
      return run;
    }));
  }

  // the main run, with the boundary well after the solve and its commit at a later boundary
  release_at = first_new + 200;
  bench.finish(20000);
  const qh_model::Close* close = stats.solved_close(0);
  if (!close || close->handover_boundary != kHandover) fail("slot 0's first close is not solved at the hand-over");
  const auto switches = check_held_output(h, {{nulled[0].channel, 0}}, {1}, kHandover);
  auto moved = switches.find(nulled[0].channel);
  if (moved == switches.end()) fail("channel " + num(nulled[0].channel) + " never switched to projected bank 1");
  if (moved->second.previous + 1 != moved->second.spectrum) fail("slot 0's commit not pinned at the output");
  h.log("slot 0 on projected weights from spectrum " + num(moved->second.spectrum));
  stats.commit(0, moved->second.spectrum);
  stats.columns = settings.columns;
  stats.alpha = settings.alpha;
  const StatsCheck summary = stats.check(true);
  if (summary.records < 1000) fail("only " + num(summary.records) + " records checked");
  stats.check_eigen(0);
  stats.check_reads();
  const qh_model::SolveValues solve = stats.last_solves().at(0);
  if (solve.result != solved) fail("the main run's last record holds " + hex(solve.result) + ", reads gave " + hex(solved));

  Findings findings;
  for (size_t n = 0; n < runs.size(); ++n) {
    const CaptureRun& run = runs[n];
    const int offset = int(n) - kSweep;
    const uint64_t boundary = first_new - 1 + uint64_t(int64_t(offset));
    const std::string name = "boundary at " + num(run.boundary) + " (" + (offset < 0 ? "" : "+") + num(offset) +
                             " from the cycle before the change)";
    findings.check(run.boundary == boundary, name + ": placed at " + num(run.boundary) + ", planned " + num(boundary));
    findings.check(run.read_sample == run.boundary + 1,
                   name + ": SLOT_RESULT read sampled at " + num(run.read_sample) + ", planned the cycle after");
    const bool after = run.boundary + 1 >= first_new;
    findings.check(run.read_word == (after ? solved : 0u), name + ": SLOT_RESULT read " + hex(run.read_word));
    qh_model::StatsRecord at, next;
    findings.check(qh_model::StatsRecord::unpack(run.at.data(), &at) && at.complete,
                   name + ": record with a reserved bit set or not complete");
    findings.check(qh_model::StatsRecord::unpack(run.next.data(), &next) && next.complete,
                   name + ": next record with a reserved bit set or not complete");
    const qh_model::SolveValues expected = after ? solve : qh_model::SolveValues{};
    findings.check(at.solves[0] == expected, name + ": record holds " + describe_solve(at.solves[0]) + ", expected " +
                                                 describe_solve(expected));
    findings.check(at.counters[qh_model::cnt_solves_done] == (after ? 1u : 0u),
                   name + ": record's CNT_SOLVES_DONE " + num(at.counters[qh_model::cnt_solves_done]));
    findings.check(at.solves[0].result == run.read_word,
                   name + ": record's SLOT_RESULT " + hex(at.solves[0].result) + " differs from the read sampled at " +
                       num(run.read_sample) + ", " + hex(run.read_word));
    findings.check(next.solves[0] == solve, name + ": next record at " + num(run.next_boundary) + " holds " +
                                                describe_solve(next.solves[0]));
    findings.check(run.late_word == solved, name + ": SLOT_RESULT reads " + hex(run.late_word) + " afterwards");
    for (unsigned s = 1; s < unsigned(qh_model::kStatsSlots); ++s)
      findings.check(at.solves[s] == qh_model::SolveValues{} && next.solves[s] == qh_model::SolveValues{},
                     name + ": slot " + num(s) + " holds a solve");
    h.log(name + ": record " + describe_solve(at.solves[0]));
  }
  h.measure("placed boundaries checked", double(runs.size()), num(2 * kSweep), runs.size() == size_t(2 * kSweep));
  findings.finish(h, "stats_result_capture");
}

// the record layout, the status word and the solver float rule on hand-worked values
QH_TEST(stats_model_layout, 1000) {
  using namespace qh_model;
  StatsRecord record;
  record.sequence = 0xbeef;
  record.spectrum = 0x12345678;
  for (int c = 0; c < kStatsCounters; ++c) record.counters[c] = 0x1000 + uint32_t(c);
  for (int i = 0; i < kStatsInputs; ++i) record.clips[i] = 0x2000 + uint32_t(i);
  for (int s = 0; s < kStatsSlots; ++s) {
    record.slot_status[s] = 0x3000 + uint32_t(s);
    record.solves[s].result = 0x80000000u | uint32_t(s);
    for (int k = 0; k < kStatsValues; ++k) record.solves[s].values[k] = 0x40000000u + uint32_t(64 * (8 * s + k));
  }
  record.status_sequence = 0xbeef;
  const auto beats = record.pack();
  require(beats[0] == 0x123456780002beefull, "header beat");
  require(beats[1] == 0x0000100100001000ull && beats[13] == 0x0000000000001018ull, "counter beats");
  require(beats[14] == 0x0000200100002000ull && beats[29] == 0x0000201f0000201eull, "clip beats");
  require(beats[30] == 0x8000000000003000ull && beats[31] == 0x4000004040000000ull, "slot 0 beats");
  require(beats[157] == (0x40000000ull + 64 * (8 * 31 + 4)), "slot 31 sigma^2 beat");
  require(beats[158] == 0x0000101a00001019ull && beats[159] == 0x000000000000101bull, "blanking counter beats");
  require(beats[160] == 0xbeef000000000001ull, "status beat");

  StatsRecord back;
  require(StatsRecord::unpack(beats.data(), &back), "reserved bits reported in a packed record");
  require(back.pack() == beats, "unpack does not invert pack");
  for (int beat : {0, 13, 61, 159, 160}) {
    auto damaged = beats;
    damaged[beat] ^= beat == 0 ? 0x80000000ull : beat == 160 ? 0x2ull : 0x8000000000000000ull;
    require(!StatsRecord::unpack(damaged.data(), &back), "reserved bit in beat " + std::to_string(beat) + " not seen");
  }

  SlotStatus slot;
  slot.mapped = true;
  slot.use_projected = true;
  slot.active_bank = 1;
  slot.fail_count = 20;
  slot.last_outcome = 4;
  slot.outcome_seen = true;
  slot.generation = 0x1a5;
  slot.channel = 200;
  require(slot.word() == 0xc8a5cf83u, "status word " + std::to_string(slot.word()));
  slot.mapped = false;
  require(slot_status_defined_bits(slot.word()) == 0x00ffffffu, "channel defined while unmapped");

  std::string why;
  require(solver_float_exact(0, &why) && solver_float_exact(0x47c35000u, &why), "exact floats refused");
  require(!solver_float_exact(0x47c35001u, &why) && !solver_float_exact(0x7f800000u, &why) &&
              !solver_float_exact(0x00000040u, &why),
          "inexact, infinite or subnormal float accepted");

  StatsTimeline timeline;
  timeline.count(10, 10, cnt_spectra_sent);
  timeline.count(20, 30, cnt_spectra_sent);
  StatsState low, high;
  std::vector<std::string> loose;
  timeline.at(25, &low, &high, &loose);
  require(low.counters[cnt_spectra_sent] == 1 && high.counters[cnt_spectra_sent] == 2 && loose.size() == 1,
          "timeline bounds inside an event window");
  timeline.at(30, &low, &high, nullptr);
  require(low.counters[cnt_spectra_sent] == 2, "event at its latest cycle not included");
}
