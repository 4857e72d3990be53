#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "cov_bench.h"
#include "qh_regs.h"
#include "stats_bench.h"

using namespace qh;

namespace {

constexpr unsigned kColumns = 40;

// slot k's channel, spread over the band; columns past 31 are spare channels for remaps
unsigned channel_of(unsigned column) { return (37 * column + 11) % kChannels; }

struct CovSetup {
  unsigned nint = 1024;
  std::vector<unsigned> slots;   // mapped, slot k on column k
  uint32_t export_slots = 0xffffffff;
  unsigned export_period = 1;
  unsigned stale_limit = 0;
  uint64_t spectra = 0;
  uint64_t seed = 1;
};

// the generator's columns become channel_of(column); every other channel carries zeros
std::shared_ptr<SampleFile> cov_samples(Harness& h, const CovSetup& setup, const std::string& test) {
  const std::string folder = scenario_dir();
  const uint64_t seed = setup.seed * 1000 + h.seed();
  const std::string name = test + "_" + std::to_string(h.seed());
  run_python("dv/scenarios/qh_scenarios.py", "cov --seed " + std::to_string(seed) + " --spectra " +
                                                 std::to_string(setup.spectra + 8) + " --channels " +
                                                 std::to_string(kColumns) + " --out " + folder + " --name " + name);
  auto file = std::make_shared<SampleFile>();
  file->load(folder + "/" + name + ".samples", kColumns);
  return file;
}

void configure(CovBench& bench, const CovSetup& setup, const std::shared_ptr<SampleFile>& samples) {
  std::vector<int> column(kChannels, -1);
  for (unsigned c = 0; c < kColumns; ++c) column[channel_of(c)] = int(c);
  bench.sample = [samples, column](uint64_t spectrum, unsigned channel) {
    return column[channel] < 0 ? Vector{} : samples->vector(unsigned(spectrum), unsigned(column[channel]));
  };

  if (setup.nint != 1024) bench.write_nint(setup.nint);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.stale_limit(setup.stale_limit);
  bench.export_setup(kExportBase, setup.export_slots, setup.export_period);
  for (unsigned slot : setup.slots) bench.map(channel_of(slot), slot);
  bench.commit_table();
  bench.enable(true);
}

// one line per record: order, spectrum and outcome, so the stagger can be read from the log
void log_records(CovBench& bench) {
  bench.on_record = [&bench](const SeenRecord& record, const qh_model::Close& close) {
    bench.h.log("record slot " + std::to_string(record.slot) + " spectrum " + std::to_string(record.spectrum) +
                " window " + std::to_string(close.window_first) + ".." + std::to_string(close.window_last) +
                " snapshots " + std::to_string(close.snapshots) + " " + qh_model::outcome_name(close.outcome) +
                ((record.beats[529] & 2) ? " truncated" : ""));
  };
}

// Spectra that only fill windows are cut by an early sos after their first channels, so each takes a
// few cycles and still counts in the schedule. The first and last spectrum of every window stay whole,
// so each mark is set on a captured spectrum.
void cut_filler(CovBench& bench, unsigned period, uint64_t first, uint64_t last, unsigned channels = 1) {
  for (uint64_t s = first; s <= last; ++s)
    if (s % period != 0 && s % period != period - 1) bench.aborts[s] = {Abort::early_sos, channels};
}

// aborts and acm overruns on the start and close spectra of slots 3 and 4
constexpr uint64_t kStart3 = 3 * 32, kClose3 = 3 * 32 + 1023, kStart4 = 4 * 32, kClose4 = 4 * 32 + 1023;

void plant_lost_marks(CovBench& bench) {
  // a full-rate spectrum is shorter than a 32-slot pass, so the boundary after it finds no free half
  bench.aborts[kStart3] = {Abort::early_sos, 200};
  bench.aborts[kClose4] = {Abort::channel_error, 150};
  for (uint64_t lost : {kClose3, kStart4}) {
    bench.rate_at[lost - 1] = SourceRate::full;
    bench.rate_at[lost] = SourceRate::nominal_regular;
  }
  // Spectra around the planted losses and from a period before the first close stay whole. The overrun
  // poll needs about 25 cycles of every spectrum, so the cut ones keep eight channels.
  cut_filler(bench, 32, 1, 89, 8);
  cut_filler(bench, 32, 136, 991, 8);
}

void check_planted_overruns(const CovBench& bench) {
  for (uint64_t lost : {kClose3, kStart4})
    if (!bench.overrun_at(lost))
      fail("no acm overrun at boundary " + std::to_string(lost) + ", so the case was not exercised");
}

// closes in schedule order: slot k closes at kP + mN_int + N_int - 1 and its record follows in the next spectrum
void check_stagger(CovBench& bench, unsigned nint, unsigned expected_closes) {
  const unsigned period = nint / 32;
  std::vector<const SeenRecord*> ordered;
  for (const SeenRecord& record : bench.records) ordered.push_back(&record);
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const SeenRecord* a, const SeenRecord* b) { return a->header_cycle < b->header_cycle; });
  if (ordered.size() != expected_closes)
    fail(std::to_string(ordered.size()) + " export records, expected " + std::to_string(expected_closes));
  for (unsigned n = 0; n < ordered.size(); ++n) {
    const unsigned slot = n % 32;
    const uint64_t last = uint64_t(slot) * period + uint64_t(n / 32) * nint + nint - 1;
    if (ordered[n]->slot != slot)
      fail("record " + std::to_string(n) + " is for slot " + std::to_string(ordered[n]->slot) + ", expected slot " +
           std::to_string(slot));
    if (ordered[n]->spectrum != last + 1)
      fail("record of slot " + std::to_string(slot) + " written in spectrum " + std::to_string(ordered[n]->spectrum) +
           ", its window ends in spectrum " + std::to_string(last));
  }
  bench.h.log("close order: " + std::to_string(ordered.size()) + " records in slot order, one every " +
              std::to_string(period) + " spectra");
}

// slots 0 to 3, run up to their first closes
CovSetup first_four_closes(uint64_t seed) {
  CovSetup setup;
  setup.slots = {0, 1, 2, 3};
  setup.spectra = 3 * 32 + 1024 + 2;
  setup.seed = seed;
  return setup;
}

void check_slot_0_truncated_slot_1_skipped(const RecordSummary& summary) {
  if (summary.truncated != 1) fail(std::to_string(summary.truncated) + " truncated records, expected 1 (slot 0)");
  if (summary.unmatched_due != 1) fail(std::to_string(summary.unmatched_due) + " exports missing, expected 1 (slot 1)");
  if (summary.complete != 2) fail(std::to_string(summary.complete) + " complete records, expected 2");
}

unsigned fail_count(Harness& h, unsigned slot) {
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(slot));
  return (status & QH_SLOT_STATUS_FAIL_COUNT_MASK) >> QH_SLOT_STATUS_FAIL_COUNT_SHIFT;
}

void final_checks(CovBench& bench, const RecordSummary& summary) {
  Harness& h = bench.h;
  h.log("records: " + std::to_string(summary.complete) + " complete, " + std::to_string(summary.truncated) +
        " truncated, " + std::to_string(summary.abandoned) + " abandoned, " + std::to_string(summary.due) +
        " due in the model");
  bench.check_outcome_counters();
  // a truncated record counts as done as well as truncated
  expect_register(h, QH_CNT_EXPORT_DONE, summary.complete + summary.truncated, "CNT_EXPORT_DONE");
  expect_register(h, QH_CNT_EXPORT_TRUNCATED, summary.truncated, "CNT_EXPORT_TRUNCATED");
  expect_register(h, QH_CNT_EXPORT_SKIPPED, summary.unmatched_due, "CNT_EXPORT_SKIPPED");
  expect_register(h, QH_CNT_WRITE_ERRORS, 0, "CNT_WRITE_ERRORS");
}

// All 32 slots at the nominal rate, every close exported and exact, stagger read from the records. The
// solver's own view of each window is checked through one statistics record taken after the last solve.
void stagger_run(Harness& h, unsigned nint) {
  CovSetup setup;
  setup.nint = nint;
  for (unsigned s = 0; s < 32; ++s) setup.slots.push_back(s);
  const unsigned period = nint / 32;
  const uint64_t last_close = 31 * period + nint - 1;
  // slot 31's solve finishes about 17 spectra after its close, and slot 0 closes again at 32P + N - 1
  setup.spectra = last_close + 31;
  setup.seed = nint;

  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  stats.alpha = 0;
  stats.noise_windows = true;
  configure(bench, setup, cov_samples(h, setup, "stagger_" + std::to_string(nint)));
  log_records(bench);
  // every slot accumulates in every spectrum from one period before the first close
  cut_filler(bench, period, 1, nint - period - 1);
  bench.start(SourceRate::nominal_regular, setup.spectra);

  if (!bench.wait_boundaries(last_close + 1, 3000000)) fail("stream stalled before the last close");
  if (!h.wait([&] { return h.axil.read(QH_CNT_SOLVES_DONE) >= 32; }, 25 * 1536))
    fail("32 solves not finished " + std::to_string(bench.boundaries() - last_close) + " spectra after the last close");
  h.axil.write(QH_STATS_PERIOD, 1);
  if (!h.wait([&] { return !stats.records.empty() && stats.records.back().finished; }, 3 * 1536))
    fail("no statistics record after the last solve");
  h.axil.write(QH_STATS_PERIOD, 0);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  check_stagger(bench, nint, 32);
  if (summary.complete != 32 || summary.truncated || summary.abandoned)
    fail("expected 32 complete records with nothing truncated or abandoned");
  if (bench.model.counters().solved != 32) fail("model: " + std::to_string(bench.model.counters().solved) +
                                                " solved closes of 32");
  expect_register(h, QH_CNT_ACM_OVERRUN, 0, "CNT_ACM_OVERRUN");
  final_checks(bench, summary);
  for (unsigned slot = 0; slot < 32; ++slot) stats.check_eigen(slot);
}

}  // namespace

QH_TEST(cov_stagger_1024, 2200000) { stagger_run(h, 1024); }

QH_TEST(cov_stagger_1056, 2200000) { stagger_run(h, 1056); }

// four slots at one beat a cycle, every accumulator read back exact through the export
QH_TEST(cov_exact_peak, 1400000) {
  const CovSetup setup = first_four_closes(1);
  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "exact_peak"));
  log_records(bench);
  bench.start(SourceRate::full, setup.spectra);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);
  check_stagger(bench, 1024, 4);
  if (summary.complete != 4) fail("expected 4 complete records");
  expect_register(h, QH_CNT_ACM_OVERRUN, 0, "CNT_ACM_OVERRUN");
  final_checks(bench, summary);
}

// the planted losses up to the first closes of slots 3 and 4
QH_TEST(cov_lost_marks, 600000) {
  CovSetup setup;
  for (unsigned s = 0; s < 32; ++s) setup.slots.push_back(s);
  setup.spectra = 4 * 32 + 1024 + 2;
  setup.seed = 7;

  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "lost_marks"));
  log_records(bench);
  plant_lost_marks(bench);
  bench.start(SourceRate::nominal_regular, setup.spectra, true);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  check_planted_overruns(bench);
  // the pass may wait for the export of a close met by a start, and any spectrum that wait costs is
  // a counted overrun that the model already follows, so only the planted losses are required here
  for (const qh_model::Close& close : bench.closes) {
    if (close.slot != 3 && close.slot != 4) continue;
    const uint64_t first = close.slot == 3 ? kStart3 : kStart4, last = close.slot == 3 ? kClose3 : kClose4;
    unsigned most = 0;
    for (uint64_t s = first; s <= last; ++s) most += !bench.aborts.count(s) && s != kClose3 && s != kStart4;
    h.log("slot " + std::to_string(close.slot) + " window took " + std::to_string(close.snapshots) +
          " snapshots, at most " + std::to_string(most));
    if (close.snapshots > most)
      fail("slot " + std::to_string(close.slot) + " window took " + std::to_string(close.snapshots) +
           " snapshots in the model, expected at most " + std::to_string(most));
  }
  if (summary.complete != 5) fail("expected 5 complete records, slots 0 to 4");
  final_checks(bench, summary);
}

// The losses of cov_lost_marks, run on until the next windows of slots 3 and 4 close. Every other slot
// is unmapped in spectrum 1160, once the first closes of slots 0 to 4 are carried out, so that only the
// two solves of those windows run and no close finds the solver busy.
QH_TEST(cov_lost_marks_close, 1000000) {
  constexpr uint64_t kUnmapSpectrum = 1160;
  CovSetup setup;
  for (unsigned s = 0; s < 32; ++s) setup.slots.push_back(s);
  setup.spectra = 4 * 32 + 2 * 1024 + 2;
  setup.seed = 7;

  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "lost_marks_close"));
  log_records(bench);
  plant_lost_marks(bench);
  // slot 4's second close must find slot 3's second solve finished
  cut_filler(bench, 32, kUnmapSpectrum + 1, kClose3 + 1024, 8);
  bench.start(SourceRate::nominal_regular, setup.spectra, true);

  if (!bench.wait_boundaries(kUnmapSpectrum + 1, 1000000))
    fail("stream stalled before spectrum " + std::to_string(kUnmapSpectrum));
  h.step(100);
  for (unsigned s = 0; s < 32; ++s)
    if (s != 3 && s != 4) bench.unmap(channel_of(s));
  bench.commit_table();
  if (bench.boundaries() != kUnmapSpectrum + 1)
    fail("table writes ran past spectrum " + std::to_string(kUnmapSpectrum));
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  check_planted_overruns(bench);

  // a lost mark rides on the next captured spectrum, so each window sums exactly its captured spectra
  auto captured = [&bench](uint64_t first, uint64_t last) {
    unsigned count = 0;
    for (uint64_t s = first; s <= last; ++s) count += !bench.aborts.count(s) && !bench.overrun_at(s);
    return count;
  };
  std::map<int, unsigned> closes_of;
  unsigned solved = 0, unmapped = 0;
  for (const qh_model::Close& close : bench.closes) {
    const unsigned number = closes_of[close.slot]++;
    solved += close.outcome == qh_model::Outcome::solved;
    unmapped += close.outcome == qh_model::Outcome::unmapped;
    if (close.slot != 3 && close.slot != 4) continue;
    const uint64_t first = (close.slot == 3 ? kStart3 : kStart4) + 1024 * number;
    const unsigned expected = captured(first, first + 1023);
    h.log("slot " + std::to_string(close.slot) + " close " + std::to_string(number + 1) + ": " +
          qh_model::describe(close) + ", " + std::to_string(expected) + " captured spectra");
    if (close.window_first != first || close.window_last != first + 1023)
      fail("slot " + std::to_string(close.slot) + " closed window " + std::to_string(close.window_first) + ".." +
           std::to_string(close.window_last) + ", expected " + std::to_string(first) + ".." +
           std::to_string(first + 1023));
    if (close.outcome != qh_model::Outcome::solved)
      fail("slot " + std::to_string(close.slot) + " close " + std::to_string(number + 1) + " is " +
           qh_model::outcome_name(close.outcome) + " in the model, expected solved");
    if (close.snapshots != expected)
      fail("slot " + std::to_string(close.slot) + " window " + std::to_string(first) + " took " +
           std::to_string(close.snapshots) + " snapshots in the model, expected " + std::to_string(expected));
  }
  if (closes_of[3] != 2 || closes_of[4] != 2)
    fail("slots 3 and 4 closed " + std::to_string(closes_of[3]) + " and " + std::to_string(closes_of[4]) +
         " times, expected twice each");
  // first closes of slots 0 to 4 and the two after the losses are solved, slots 5 to 31 and the
  // second windows of slots 0 to 2 close unmapped
  if (solved != 7 || unmapped != 30)
    fail(std::to_string(solved) + " solved and " + std::to_string(unmapped) +
         " unmapped closes in the model, expected 7 and 30");
  if (summary.complete != 37) fail(std::to_string(summary.complete) + " complete records, expected 37");
  final_checks(bench, summary);
}

// one beat a cycle for 1024 spectra with every slot mapped: every other boundary overruns, nothing is corrupted
QH_TEST(cov_peak_overrun, 1600000) {
  CovSetup setup;
  for (unsigned s = 0; s < 32; ++s) setup.slots.push_back(s);
  setup.spectra = 1024 + 2 * 32 + 2;
  setup.seed = 11;
  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "peak_overrun"));
  log_records(bench);
  bench.rate_at[1024] = SourceRate::nominal_regular;
  bench.start(SourceRate::full, setup.spectra, true);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  const uint64_t overruns = bench.model.counters().acm_overrun;
  h.log("acm overruns " + std::to_string(overruns) + " in " + std::to_string(setup.spectra) + " spectra");
  if (overruns < 100) fail("only " + std::to_string(overruns) + " acm overruns at one beat a cycle with 32 slots");
  if (summary.complete != 3) fail("expected 3 complete records, slots 0 to 2");
  final_checks(bench, summary);
}

// a truncated record from a stalled write channel, and a skipped export from a held write address
QH_TEST(cov_export_stall, 400000) {
  const CovSetup setup = first_four_closes(13);
  const uint64_t close0 = 1024, close1 = 1024 + 32;

  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "export_stall"));
  h.axil.write(QH_AW_TIMEOUT, 64);
  log_records(bench);
  // The cut ends at spectrum 909 because an export read of a row in S2 of the ACM pass depends on the
  // random write-ready pattern, and with this length seed 1 reaches it (c_read_row_in_s2).
  cut_filler(bench, 32, 1, 909);
  bench.on_boundary = [&](uint64_t boundary) {
    if (boundary == close0) h.memory.set_stalls(AxiStalls{0, 0, 0.97, 0, 0});
    if (boundary == close0 + 1) h.memory.set_stalls(AxiStalls{});
    if (boundary == close1) h.memory.hold_awready(400);
  };
  h.memory.keep_write_log = true;
  bench.start(SourceRate::full, setup.spectra);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  check_slot_0_truncated_slot_1_skipped(summary);
  for (const SeenRecord& record : bench.records)
    if (record.slot == 1 && record.finished) fail("slot 1 record has a status beat after its export was skipped");

  // the timed-out address is kept, its one burst goes out masked and answered, and nothing follows it
  const uint64_t slot1 = bench.export_base() + qh_model::kRecordStride;
  std::vector<const WriteBurst*> bursts;
  for (const WriteBurst& burst : h.memory.write_log)
    if (burst.address >= slot1 && burst.address < slot1 + qh_model::kRecordStride) bursts.push_back(&burst);
  if (bursts.size() != 1)
    fail(std::to_string(bursts.size()) + " write bursts in slot 1's record after its address timed out, expected 1");
  const WriteBurst& masked = *bursts.front();
  if (masked.address != slot1) fail("slot 1's only burst is at " + hex(masked.address) + ", not its header");
  for (unsigned n = 0; n < masked.strobes.size(); ++n)
    if (masked.strobes[n]) fail("beat " + std::to_string(n) + " of slot 1's timed-out burst has strobes on");
  h.log("slot 1: one masked burst of " + std::to_string(masked.beats) + " beats, address taken at cycle " +
        std::to_string(masked.address_cycle) + ", answered at " + std::to_string(masked.response_cycle));
  final_checks(bench, summary);
}

// the write channel almost stopped from slot 0's close until after slot 1's, so slot 1's export
// comes due while slot 0's record still holds the write side
QH_TEST(cov_export_busy, 400000) {
  const CovSetup setup = first_four_closes(23);
  const uint64_t close0 = 1024, close1 = 1024 + 32;

  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "export_busy"));
  log_records(bench);
  cut_filler(bench, 32, 1, 991);
  bench.on_boundary = [&](uint64_t boundary) {
    if (boundary == close0) h.memory.set_stalls(AxiStalls{0, 0, 0.999, 0, 0});
    if (boundary == close1 + 4) h.memory.set_stalls(AxiStalls{});
  };
  bench.start(SourceRate::nominal_regular, setup.spectra);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  check_slot_0_truncated_slot_1_skipped(summary);
  for (const SeenRecord& record : bench.records)
    if (record.slot == 1) fail("slot 1 export was started although the write side was busy");
  final_checks(bench, summary);
}

// each slot's export read sent into the pass of its start snapshot, slot k's in stage Sk
QH_TEST(cov_export_read_in_pass, 250000) {
  const CovSetup setup = first_four_closes(37);
  const uint64_t first_close = 1024;
  // Write data is held low from each close's hand-over, so the export stops after row 0 until the ACM takes
  // the slot 1,024 cycles after the close. The release then places the read of row 1, and a one-cycle sweep
  // on the coverage build put it in S0 at 1,007 cycles after the header address and in S3 at 1,010.
  const std::array<uint64_t, 4> release_after = {1007, 1008, 1009, 1010};

  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "export_read_in_pass"));
  log_records(bench);
  // whole spectra at the four window starts and from the first close on
  for (uint64_t s = 1; s < first_close - 1; ++s)
    if (s % 32 != 0 || s / 32 >= setup.slots.size()) bench.aborts[s] = {Abort::early_sos, 1};

  bench.on_boundary = [&](uint64_t boundary) {
    if (boundary < first_close || (boundary - first_close) % 32 != 0) return;
    if ((boundary - first_close) / 32 < setup.slots.size()) h.memory.set_stalls(AxiStalls{0, 0, 1, 0, 0});
  };
  std::array<uint64_t, 4> header{};
  uint64_t release = 0;
  ScopedMonitor release_watch(h, [&](Harness& harness) {
    Vqh_top& top = harness.top();
    const uint64_t offset = top.m_axi_awaddr - bench.export_base();
    if (top.m_axi_awvalid && top.m_axi_awready && top.m_axi_awid == 1 && offset % qh_model::kRecordStride == 0 &&
        offset / qh_model::kRecordStride < header.size()) {
      const unsigned slot = unsigned(offset / qh_model::kRecordStride);
      header[slot] = harness.cycle();
      release = harness.cycle() + release_after[slot];
    }
    if (release && harness.cycle() == release) {
      harness.memory.set_stalls(AxiStalls{});
      release = 0;
    }
  });
  bench.start(SourceRate::full, setup.spectra);
  bench.finish();
  release_watch.stop();
  const RecordSummary summary = bench.check_records(true);

  // more than row 0 written means that row 1 was read before the ACM took the slot
  for (const SeenRecord& record : bench.records) {
    unsigned written = 0;
    while (written < qh_model::kTriEntries && record.strobes[1 + written]) ++written;
    h.log("slot " + num(record.slot) + " header address at cycle " + num(header[record.slot]) + ", wready from " +
          num(release_after[record.slot]) + " cycles later, " + num(written) + " entries written");
    if (written != 16)
      fail("slot " + num(record.slot) + " record has " + num(written) +
           " entries before its truncation, expected row 0 alone");
  }
  if (summary.truncated != 4) fail(num(summary.truncated) + " truncated records, expected 4");
  expect_register(h, QH_CNT_ACM_OVERRUN, 0, "CNT_ACM_OVERRUN");
  final_checks(bench, summary);
}

// slot 2 moves to another channel and slot 1 is unmapped in mid-window
QH_TEST(cov_remap_short, 350000) {
  const CovSetup setup = first_four_closes(17);
  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "remap_short"));
  bench.either_generation = true;
  log_records(bench);
  // the table writes go into spectrum 599
  cut_filler(bench, 32, 1, 575);
  cut_filler(bench, 32, 640, 991);
  bench.start(SourceRate::full, setup.spectra);

  if (!bench.wait_boundaries(600, 800000)) fail("stream stalled before spectrum 600");
  h.step(100);
  bench.unmap(channel_of(2));
  bench.unmap(channel_of(1));
  bench.map(channel_of(33), 2);
  bench.commit_table();
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  std::string outcomes;
  for (const qh_model::Close& close : bench.closes) {
    outcomes += " " + std::to_string(close.slot) + ":" + qh_model::outcome_name(close.outcome);
    if (close.slot == 2 && close.outcome != qh_model::Outcome::short_window) fail("model: slot 2 not short");
    if (close.slot == 1 && close.outcome != qh_model::Outcome::unmapped) fail("model: slot 1 not unmapped");
  }
  h.log("model outcomes" + outcomes);
  if (summary.complete != 4) fail("expected 4 complete records");
  final_checks(bench, summary);
}

// eight slots mapped and 24 unmapped under a stale limit of 3: unmapped closes are no failures
QH_TEST(cov_stale_unmapped, 1100000) {
  CovSetup setup;
  for (unsigned s = 24; s < 32; ++s) setup.slots.push_back(s);
  setup.stale_limit = 3;
  setup.export_slots = 0;
  setup.spectra = 23 * 32 + 3 * 1024 + 2;
  setup.seed = 19;
  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "stale_unmapped"));
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK);
  // slots 24 to 31 close a period apart, and each solve needs the whole spectra up to the next close
  cut_filler(bench, 32, 1, 1759);
  cut_filler(bench, 32, 2048, 2783);
  cut_filler(bench, 32, 3072, 3775);
  bench.start(SourceRate::full, setup.spectra);
  bench.finish();

  unsigned unmapped = 0;
  for (const qh_model::Close& close : bench.closes) unmapped += close.outcome == qh_model::Outcome::unmapped;
  h.log(std::to_string(unmapped) + " unmapped closes, " + std::to_string(bench.closes.size()) + " closes");
  if (unmapped < 24 * 3) fail("fewer than three closes of every unmapped slot");
  bench.check_outcome_counters();
  expect_register(h, QH_STALE_SLOTS, 0, "STALE_SLOTS");
  const uint32_t status = h.axil.read(QH_IRQ_STATUS);
  if (status & QH_IRQ_STALE_MASK) fail("IRQ_STATUS.STALE set");
  if (h.irq.rises()) fail("irq rose " + std::to_string(h.irq.rises()) + " times");
  for (unsigned s = 0; s < 32; ++s) {
    const unsigned failures = fail_count(h, s);
    if (failures != bench.model.failure_count(int(s)))
      fail("slot " + std::to_string(s) + " FAIL_COUNT " + std::to_string(failures) + ", model " +
           std::to_string(bench.model.failure_count(int(s))));
  }
}

// an N_int change in mid-window restarts the schedule with four windows open, under a stale limit of 1
QH_TEST(cov_restart_open, 1600000) {
  CovSetup setup;
  setup.slots = {0, 1, 2, 3};
  setup.stale_limit = 1;
  setup.spectra = 600 + 3 * 33 + 1056 + 2;
  setup.seed = 29;
  CovBench bench(h);
  configure(bench, setup, cov_samples(h, setup, "restart_open"));
  log_records(bench);
  // the N_INT write and every window of the new schedule fall in whole spectra
  cut_filler(bench, 32, 1, 575);
  bench.start(SourceRate::full, setup.spectra);

  if (!bench.wait_boundaries(600, 800000)) fail("stream stalled before spectrum 600");
  h.step(100);
  bench.write_nint(1056);

  // the dropped windows must leave no outcome and no failure count behind
  if (!bench.wait_boundaries(616, 40000)) fail("stream stalled after the N_INT write");
  h.step(100);
  expect_register(h, QH_CNT_OUTCOME_SHORT, 0, "CNT_OUTCOME_SHORT after the restart");
  expect_register(h, QH_CNT_STALE_EVENTS, 0, "CNT_STALE_EVENTS after the restart");
  expect_register(h, QH_STALE_SLOTS, 0, "STALE_SLOTS after the restart");
  for (unsigned s = 0; s < 4; ++s) {
    const unsigned failures = fail_count(h, s);
    if (failures != 0)
      fail("slot " + std::to_string(s) + " FAIL_COUNT " + std::to_string(failures) + " after the restart");
  }
  bench.finish();
  const RecordSummary summary = bench.check_records(true);

  for (const qh_model::Close& close : bench.closes)
    if (close.snapshots != 1056)
      fail("model close of slot " + std::to_string(close.slot) + " has " + std::to_string(close.snapshots) +
           " snapshots, expected a whole window of the new schedule");
  if (bench.closes.size() != 4) fail(std::to_string(bench.closes.size()) + " closes in the model, expected 4");
  if (summary.complete != 4) fail("expected 4 complete records");
  final_checks(bench, summary);
}

namespace {

// every register the model follows for a solver that overruns, once the stream has ended
void check_tracked_state(CovBench& bench, const RecordSummary& summary) {
  Harness& h = bench.h;
  const qh_model::CovModel& model = bench.model;
  if (model.solver_busy())
    fail("model: the solve of slot " + num(model.solving_slot()) + " has not committed by the end of the stream");
  final_checks(bench, summary);
  expect_register(h, QH_CNT_SOLVES_DONE, model.counters().solved, "CNT_SOLVES_DONE");
  expect_register(h, QH_STATUS, 0, "STATUS");
  expect_register(h, QH_STALE_SLOTS, model.stale_slots(), "STALE_SLOTS");
  const uint32_t irq = h.axil.read(QH_IRQ_STATUS) & (QH_IRQ_STALE_MASK | QH_IRQ_SOLVE_DONE_MASK);
  const uint32_t want_irq = (model.counters().stale_events ? QH_IRQ_STALE_MASK : 0u) |
                            (model.counters().solved ? QH_IRQ_SOLVE_DONE_MASK : 0u);
  if (irq != want_irq) fail("IRQ_STATUS STALE and SOLVE_DONE " + hex(irq) + ", model " + hex(want_irq));

  bench.check_slot_words();
}

// each commit within the latency target of the window close whose solve it ends
void check_commit_latency(CovBench& bench) {
  constexpr uint64_t kLatencyTarget = 40000;
  size_t next = 0;
  for (const qh_model::Close& close : bench.closes) {
    if (close.outcome != qh_model::Outcome::solved) continue;
    if (next >= bench.commits.size()) fail("no commit for the solve of " + qh_model::describe(close));
    const CovBench::CommitSeen& commit = bench.commits[next++];
    if (commit.slot != close.slot) fail("commit of slot " + num(commit.slot) + " for the solve of slot " + num(close.slot));
    const uint64_t cycles = bench.boundary_cycle(commit.boundary) - bench.boundary_cycle(close.last_boundary + 1);
    if (cycles > kLatencyTarget)
      fail("commit of slot " + num(close.slot) + " " + num(cycles) + " cycles after its window closed");
  }
}

std::string outcome_line(const CovBench& bench) {
  std::string line;
  for (const qh_model::Close& close : bench.closes)
    if (close.channel >= 0 || close.outcome != qh_model::Outcome::unmapped)
      line += " " + num(close.slot) + ":" + qh_model::outcome_name(close.outcome);
  return line;
}

// the whole stream with overrun polls, its records checked and the model's outcomes logged
RecordSummary run_tracked(CovBench& bench, SourceRate rate, uint64_t spectra) {
  bench.start(rate, spectra, true);
  bench.finish();
  const RecordSummary summary = bench.check_records(true);
  bench.h.log("model outcomes" + outcome_line(bench));
  return summary;
}

}  // namespace

// All 32 slots at N_int 1024 and four columns, with the spectra between window edges cut after 32 channels,
// so that a solve outlasts several closes. The model follows the solver from the commits seen at their
// boundaries, and every outcome, record, counter and slot status must match it.
QH_TEST(cov_solver_overrun, 1500000) {
  CovSetup setup;
  for (unsigned s = 0; s < 32; ++s) setup.slots.push_back(s);
  setup.stale_limit = 2;
  const uint64_t last_close = 31 * 32 + 2 * 1024 - 1;
  // slot 31's last solve needs about 17 whole spectra, and slot 0 closes again 32 spectra after it
  setup.spectra = last_close + 25;
  setup.seed = 41;

  CovBench bench(h);
  bench.track_solver();
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK | QH_IRQ_SOLVE_DONE_MASK);
  configure(bench, setup, cov_samples(h, setup, "solver_overrun"));
  log_records(bench);
  cut_filler(bench, 32, 1, last_close - 1, 32);
  const RecordSummary summary = run_tracked(bench, SourceRate::nominal_regular, setup.spectra);

  const qh_model::Counters& model = bench.model.counters();
  h.log("model: " + num(model.solved) + " solved, " + num(model.overrun) + " overrun, " + num(model.stale_events) +
        " stale events, " + num(bench.commits.size()) + " commits");
  if (model.overrun < 16 || model.solved < 8 || model.stale_events == 0)
    fail("the run did not reach repeated overruns and the stale limit");
  check_commit_latency(bench);
  check_tracked_state(bench, summary);
}

// Slot 1's close spectrum and everything up to slot 2's close are cut, so one half carries both closes
// and slot 1's next start. Slot 1's close is solved and slot 2's, later in the same pass, finds the
// solver busy. The second windows close with the solver free.
QH_TEST(cov_overrun_same_pass, 1200000) {
  CovSetup setup;
  setup.slots = {1, 2, 5};
  setup.stale_limit = 1;
  const uint64_t close1 = 32 + 1023, close2 = 64 + 1023;
  setup.spectra = 5 * 32 + 2 * 1024 + 40;
  setup.seed = 43;

  CovBench bench(h);
  bench.track_solver();
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK);
  configure(bench, setup, cov_samples(h, setup, "overrun_same_pass"));
  log_records(bench);
  cut_filler(bench, 32, 1, close1 - 1, 32);
  for (uint64_t s = close1; s < close2; ++s) bench.aborts[s] = {Abort::early_sos, 32};
  // whole spectra after each solved close give its solve the time to commit before the next close
  cut_filler(bench, 32, close2 + 25, close1 + 1023, 32);
  cut_filler(bench, 32, close2 + 1024 + 25, 5 * 32 + 2047 - 1, 32);
  const RecordSummary summary = run_tracked(bench, SourceRate::nominal_regular, setup.spectra);

  const qh_model::Close* first = nullptr;
  const qh_model::Close* second = nullptr;
  for (const qh_model::Close& close : bench.closes) {
    if (close.slot == 1 && !first) first = &close;
    if (close.slot == 2 && !second) second = &close;
  }
  if (!first || !second || first->handover_boundary != second->handover_boundary ||
      first->outcome != qh_model::Outcome::solved || second->outcome != qh_model::Outcome::overrun)
    fail("model: the first closes of slots 1 and 2 are not a solve and an overrun carried by one half");
  check_commit_latency(bench);
  check_tracked_state(bench, summary);
}

// Slots 0 and 1 with 47 iterations, so one solve outlasts a whole window of spectra cut after 24 channels at
// one beat a cycle. Slot 0's own next close and both closes of slot 1 find the solver busy, and each reaches
// the stale limit of 1 or passes it. Slot 0's commit then clears its count.
QH_TEST(cov_overrun_own_slot, 900000) {
  constexpr unsigned kLongSolveIterations = 47;
  CovSetup setup;
  setup.slots = {0, 1};
  setup.stale_limit = 1;
  const uint64_t second_close1 = 32 + 2047;
  setup.spectra = second_close1 + 1 + 48;
  setup.seed = 47;

  CovBench bench(h);
  bench.track_solver();
  h.axil.write(QH_SOLVER_MAX_ITER, kLongSolveIterations);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK);
  configure(bench, setup, cov_samples(h, setup, "overrun_own_slot"));
  log_records(bench);
  const std::set<uint64_t> whole = {0, 32, 1023, 1024, 1055, 1056, 2047, 2048, second_close1};
  for (uint64_t s = 1; s < second_close1; ++s)
    if (!whole.count(s)) bench.aborts[s] = {Abort::early_sos, 24};
  const RecordSummary summary = run_tracked(bench, SourceRate::full, setup.spectra);

  std::string mapped;
  for (const qh_model::Close& close : bench.closes)
    if (close.slot < 2) mapped += close.outcome == qh_model::Outcome::solved ? 'V' : close.outcome == qh_model::Outcome::overrun ? 'O' : '?';
  if (mapped != "VOOO" && mapped != "VOOOV")
    fail("model: closes of slots 0 and 1 " + mapped + ", expected a solve and three overruns during it");
  if (bench.model.failure_count(0) != 0 || bench.model.failure_count(1) != 2)
    fail("model: failure counts " + num(bench.model.failure_count(0)) + " and " + num(bench.model.failure_count(1)));
  check_tracked_state(bench, summary);
}

// register fields at their ends

// CLIP_LIMIT K with windows of exactly K and K + 1 clipped snapshots, the second pair closing while a
// 255-iteration solve runs, so the clipped rule must still come ahead of the overrun rule. SOLVER_MAX_ITER
// 0 must act as 1 and 255 must run 255 iterations. A write of 1 to CONTROL.ENABLE while it is set and
// refused N_INT writes come in mid window and must leave the schedule running. Every counter is then
// cleared by a write of zero.
QH_TEST(register_field_ends, 1600000) {
  constexpr std::array<unsigned, 4> kPlanSlots = {0, 8, 16, 24};
  constexpr uint64_t kLastClose = 24 * 32 + 1023;
  // whole spectra after the last close, enough for the 255 iterations and short of slot 0's second close
  constexpr uint64_t kSolveSpectra = 250;
  const unsigned limit = 1 + unsigned((h.seed() - 1) * 3 % 5);
  auto clipped_wanted = [limit](unsigned slot) { return slot % 16 == 0 ? limit : limit + 1; };

  uint32_t exported = 0;
  for (unsigned slot : kPlanSlots) exported |= 1u << slot;

  // samples within +-100, and a full-scale part on input 5 in the chosen whole spectra of each window
  std::map<unsigned, std::set<uint64_t>> clipping;
  for (unsigned slot : kPlanSlots)
    for (unsigned n = 1; n <= clipped_wanted(slot); ++n) clipping[channel_of(slot)].insert(slot * 32 + 32 * n);
  CovBench bench(h);
  bench.track_solver();
  bench.sample = [clipping, seed = h.seed()](uint64_t spectrum, unsigned channel) {
    Vector x{};
    auto planned = clipping.find(channel);
    if (planned == clipping.end()) return x;
    for (unsigned i = 0; i < kInputs; ++i) {
      const uint64_t mix = ((spectrum + 7919 * seed) * 2654435761u) ^ (uint64_t(channel) << 20) ^ (i * 40503u);
      x[i] = {int(mix % 201) - 100, int((mix >> 9) % 201) - 100};
    }
    if (planned->second.count(spectrum)) x[5].re = 127;
    return x;
  };
  bench.clip_limit(limit);
  bench.stale_limit(0);
  bench.export_setup(kExportBase, exported, 1);
  for (unsigned slot : kPlanSlots) bench.map(channel_of(slot), slot);
  bench.commit_table();
  bench.enable(true);
  write_solver(h, 1, 0);
  log_records(bench);
  cut_filler(bench, 32, 1, kLastClose, 24);
  bench.start(SourceRate::nominal_regular, kLastClose + 1 + kSolveSpectra, true);

  // spectrum 608 is whole, with every planned window open
  if (!bench.wait_boundaries(609, 600000)) fail("stream stalled before spectrum 608");
  h.step(64);
  bench.enable(true);
  for (uint32_t refused : {0u, 992u, 1023u, 1040u, 16416u}) h.axil.write(QH_N_INT, refused, AxiResp::slverr);
  expect_register(h, QH_N_INT, QH_N_INT_RESET, "N_INT after refused writes");

  // slot 0's one-iteration solve is done by spectrum 1120, and slot 16's solve samples 255
  if (!bench.wait_boundaries(1121, 600000)) fail("stream stalled before spectrum 1120");
  h.step(64);
  const uint32_t first = h.axil.read(QH_SLOT_RESULT(0));
  if (!(first & QH_SLOT_RESULT_VALID_MASK)) fail("slot 0 has no solve by spectrum 1120");
  h.axil.write(QH_SOLVER_MAX_ITER, 255);

  // slot 24 closes during slot 16's solve
  if (!bench.wait_boundaries(kLastClose + 8, 600000)) fail("stream stalled before slot 24's close");
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK))
    fail("slot 16's solve ended before slot 24's close, so the clipped close did not meet a busy solver");
  const uint64_t handover = bench.boundary_cycle(16 * 32 + 1024);
  while (!(h.axil.read(QH_SLOT_RESULT(16)) & QH_SLOT_RESULT_VALID_MASK)) {
    if (bench.boundaries() + 4 >= kLastClose + 1 + kSolveSpectra)
      fail("slot 16's 255-iteration solve not done " + num(h.cycle() - handover) + " cycles after its hand-over");
    h.step(500);
  }
  h.log("slot 16's solve done about " + num(h.cycle() - handover) + " cycles after its hand-over");
  const uint64_t done_at = bench.boundaries();
  if (!bench.wait_boundaries(done_at + 3, 20000)) fail("stream stalled after slot 16's solve");
  bench.stop_feeding();
  bench.finish();
  const RecordSummary summary = bench.check_records(true);
  std::string plan;
  unsigned mapped_closes = 0;
  for (const qh_model::Close& close : bench.closes) {
    if (close.channel < 0) continue;
    ++mapped_closes;
    const bool solve = close.slot % 16 == 0;
    const bool reached = close.clipped == clipped_wanted(unsigned(close.slot)) &&
                         close.outcome == (solve ? qh_model::Outcome::solved : qh_model::Outcome::clipped);
    if (!reached) plan += " slot " + num(close.slot) + " " + qh_model::outcome_name(close.outcome) + " with " +
                          num(close.clipped) + " clipped";
  }
  if (mapped_closes != kPlanSlots.size() || !plan.empty())
    fail("model: " + num(mapped_closes) + " closes of mapped slots, the plan was not reached:" + plan);
  h.log("CLIP_LIMIT " + num(limit) + ", model outcomes" + outcome_line(bench));
  check_tracked_state(bench, summary);

  auto iterations = [&](unsigned slot) {
    return (h.axil.read(QH_SLOT_RESULT(slot)) & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT;
  };
  const unsigned first_iterations = (first & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT;
  if (first_iterations != 1) fail("SOLVER_MAX_ITER 0: slot 0 ran " + num(first_iterations) + " iterations, expected 1");
  if (iterations(0) != 1) fail("slot 0 SLOT_RESULT changed after its solve");
  if (iterations(16) != 255) fail("SOLVER_MAX_ITER 255: slot 16 ran " + num(iterations(16)) + " iterations");
  for (unsigned slot : {8u, 24u}) expect_register(h, QH_SLOT_RESULT(slot), 0, "SLOT_RESULT of a clipped slot");
  expect_register(h, QH_CONTROL, QH_CONTROL_ENABLE_MASK, "CONTROL");

  // a write of zero clears every counter
  std::vector<uint32_t> counters;
  for (uint32_t address = QH_CNT_FIRST; address <= QH_CNT_LAST; address += 4) counters.push_back(address);
  for (unsigned i = 0; i < kInputs; ++i) counters.push_back(QH_CLIP_COUNT(i));
  std::string cleared, kept;
  for (uint32_t address : counters) {
    if (h.axil.read(address) == 0) continue;
    h.axil.write(address, 0);
    const uint32_t after = h.axil.read(address);
    (after == 0 ? cleared : kept) += " " + hex(address) + (after ? "=" + num(after) : "");
  }
  h.log("counters cleared by a write of zero:" + cleared);
  if (!kept.empty()) fail("counters left by a write of zero:" + kept);
  for (uint32_t address : {QH_CNT_OUTCOME_SOLVED, QH_CNT_OUTCOME_CLIPPED, QH_CNT_SOLVES_DONE, QH_CNT_COMMITS_APPLIED,
                           QH_CNT_EXPORT_DONE, uint32_t(QH_CLIP_COUNT(5))})
    if (cleared.find(hex(address)) == std::string::npos) fail("counter " + hex(address) + " was zero before its clear");
}
