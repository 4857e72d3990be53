#include "stats_bench.h"

#include <algorithm>
#include <bitset>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <fstream>

#include "Vqh_top.h"

namespace qh {

using qh_model::kStatsBeats;
using qh_model::kStatsSlots;
using qh_model::StatsState;

// record layout of the register header
static_assert(QH_STATS_RECORD_BEATS == kStatsBeats && QH_STATS_RECORD_BYTES == qh_model::kStatsBytes);
static_assert(QH_STATS_FORMAT == qh_model::kStatsFormat && QH_STATS_BEAT_STATUS == kStatsBeats - 1);
static_assert(QH_STATS_BEAT_CNT_BLANKED == qh_model::kStatsBlankBeat &&
              QH_STATS_BEAT_CNT_OUTCOME_BLANKED == qh_model::kStatsBlankBeat + 1);
static_assert(QH_CNT_LAST == QH_CNT_FIRST + 4 * (qh_model::kStatsCounters - 1));

std::string describe_solve(const qh_model::SolveValues& solve) {
  char text[200];
  std::snprintf(text, sizeof text, "rank %u iterations %u kept 0x%x valid %u lambda %.6g %.6g %.6g %.6g sigma2 %.6g",
                solve.result & 7, solve.result >> 8 & 0xff, solve.result >> 16 & 0xf, solve.result >> 31,
                qh_model::binary32(solve.values[0]), qh_model::binary32(solve.values[1]),
                qh_model::binary32(solve.values[2]), qh_model::binary32(solve.values[3]),
                qh_model::binary32(solve.values[4]));
  return text;
}

StatsBench::StatsBench(Harness& harness, CovBench& bench, uint64_t stats_base)
    : h(harness), cov(bench), base(stats_base), first_spectrum_(harness.model.spectrum_index()) {
  require(base % 4096 == 0, "STATS_BASE must be 4 KB aligned");
  require(!harness.model.in_spectrum(), "statistics bench started inside a spectrum");
  chained_accept = h.source.on_accept;
  h.source.on_accept = [this](const InBeat& beat, const IngestEvent& event) {
    if (chained_accept) chained_accept(beat, event);
    accept(beat, event);
  };
  chained_write = h.memory.on_write;
  h.memory.on_write = [this](const WriteBurst& burst) {
    if (chained_write) chained_write(burst);
    on_write(burst);
  };
  cov.on_model_boundary = [this](uint64_t index) { model_boundary(index); };
  monitor_.emplace(h, [this](Harness& harness) {
    if (watched_ && harness.top().s_axil_bvalid) {
      periods_.push_back({harness.cycle() - 1, *watched_});
      watched_.reset();
    }
  });
}

void StatsBench::program_base() {
  h.axil.write(QH_STATS_BASE_LO, uint32_t(base));
  h.axil.write(QH_STATS_BASE_HI, uint32_t(base >> 32));
}

StatsBench::~StatsBench() {
  h.source.on_accept = chained_accept;
  h.memory.on_write = chained_write;
  cov.on_model_boundary = nullptr;
}

// a write takes effect in the cycle before its response rises
uint64_t StatsBench::write_period(unsigned period, bool clear_of_boundary) {
  while (h.axil.write_busy()) h.step();
  const size_t writes = periods_.size();
  watched_ = period;
  h.axil.start_write(QH_STATS_PERIOD, period, WriteOrder::together);
  while (h.axil.write_busy()) h.step();
  require(h.axil.last_write_resp() == AxiResp::okay, "STATS_PERIOD write not OKAY");
  require(periods_.size() == writes + 1, "no write response seen for STATS_PERIOD");
  const uint64_t effect = periods_.back().first;
  if (clear_of_boundary) {
    h.step(8);
    for (uint64_t cycle : boundaries_)
      if (cycle + 8 > effect && cycle < effect + 8)
        fail("STATS_PERIOD write taking effect at cycle " + num(effect) + " landed on the boundary at " + num(cycle));
  }
  return effect;
}

std::vector<uint64_t> StatsBench::due() const {
  std::vector<uint64_t> indices;
  for (uint64_t i = 0; i < boundaries_.size(); ++i) {
    const uint64_t cycle = boundaries_[i];
    const std::pair<uint64_t, unsigned>* active = nullptr;
    for (const auto& write : periods_)
      if (write.first <= cycle && (!active || write.first >= active->first)) active = &write;
    if (!active || active->second == 0) continue;
    uint64_t count = 0;
    for (uint64_t j = 0; j <= i; ++j) count += boundaries_[j] >= active->first;
    if (count % active->second == 0) indices.push_back(i);
  }
  return indices;
}

void StatsBench::accept(const InBeat& beat, const IngestEvent& event) {
  const uint64_t now = h.cycle();
  if (event.error != FrameError::none) {
    const int counter = event.error == FrameError::early_sos     ? qh_model::cnt_frame_early_sos
                        : event.error == FrameError::missing_sos ? qh_model::cnt_frame_missing_sos
                                                                 : qh_model::cnt_frame_channel;
    framing_.push_back({now, counter});
  }
  if (event.aborted && current_ != kNever) spectra_[current_].abort = now;
  if (event.boundary) {
    current_ = event.spectrum;
    if (current_ != first_spectrum_ + boundaries_.size())
      fail("statistics bench: spectrum " + num(current_) + " starts at boundary " + num(boundaries_.size()));
    boundaries_.push_back(now);
    spectra_[current_].sos = now;
  }
  if (event.discarded) return;
  for (unsigned j = 0; j < kInputsPerBeat; ++j) {
    const Complex x = beat.sample(j);
    if (x.re == -128 || x.re == 127 || x.im == -128 || x.im == 127)
      clips_.push_back({now, event.beat * kInputsPerBeat + j});
  }
  if (event.channel_done && event.channel == 0) spectra_[event.spectrum].first_channel = now;
  if (event.spectrum_done) spectra_[event.spectrum].done = now;
}

void StatsBench::on_write(const WriteBurst& burst) {
  const std::string where = " (burst at " + hex(burst.address) + ", response at cycle " + num(burst.response_cycle) + ")";
  if (burst.resp != AxiResp::okay) write_errors_.push_back(burst.response_cycle);
  const bool all_off = std::all_of(burst.strobes.begin(), burst.strobes.end(), [](uint8_t s) { return s == 0; });

  // statistics records
  if (burst.address >= base && burst.address < base + 4096) {
    const uint64_t offset = burst.address - base;
    const unsigned beat = unsigned(offset / 8);
    if (offset % (8 * qh_model::kStatsBurstBeats))
      fail("statistics burst does not start on a 16-beat boundary of the record" + where);
    const unsigned want = std::min<unsigned>(qh_model::kStatsBurstBeats, unsigned(kStatsBeats) - std::min(beat, unsigned(kStatsBeats)));
    if (beat >= unsigned(kStatsBeats) || burst.beats != want)
      fail("statistics burst of " + num(burst.beats) + " beats at beat " + num(beat) + ", expected " + num(want) + where);
    if (beat == 0) {
      if (open_stats_) fail("statistics record started before the previous one finished" + where);
      StatsSeen record;
      record.beats.assign(kStatsBeats, 0);
      record.strobes.assign(kStatsBeats, 0);
      record.header_cycle = burst.address_cycle;
      record.masked = all_off;
      records.push_back(std::move(record));
      if (!all_off) open_stats_ = records.size() - 1;
    } else if (!open_stats_ || records[*open_stats_].next_beat != beat) {
      fail("statistics burst at beat " + num(beat) + " out of order or after a record was abandoned" + where);
    }
    StatsSeen& record = records.back();
    if (!record.masked)
      for (uint8_t strobe : burst.strobes)
        if (strobe != 0xff) fail("statistics record beat written with strobes " + hex(strobe) + where);
    if (record.masked && !all_off) fail("statistics header burst with some strobes on and some off" + where);
    for (unsigned n = 0; n < burst.beats; ++n) {
      record.beats[beat + n] = burst.data[n];
      record.strobes[beat + n] = burst.strobes[n];
    }
    ++record.bursts;
    record.next_beat = beat + burst.beats;
    record.last_response = burst.response_cycle;
    if (!record.masked && record.next_beat == unsigned(kStatsBeats)) {
      record.finished = true;
      open_stats_.reset();
    }
    return;
  }

  // covariance records, for their timing and the one-record-at-a-time rule
  const uint64_t export_base = cov.export_base();
  if (export_base && burst.address >= export_base &&
      burst.address < export_base + uint64_t(kSlots) * qh_model::kRecordStride) {
    const uint64_t offset = burst.address - export_base;
    const unsigned slot = unsigned(offset / qh_model::kRecordStride);
    const unsigned beat = unsigned(offset % qh_model::kRecordStride / 8);
    if (beat == 0) {
      CovSeen record;
      record.slot = slot;
      record.header_cycle = burst.address_cycle;
      record.masked = burst.strobes.at(0) == 0;
      cov_records.push_back(record);
      open_cov_[slot] = cov_records.size() - 1;
    }
    auto open = open_cov_.find(slot);
    if (open == open_cov_.end()) return;
    CovSeen& record = cov_records[open->second];
    record.last_response = burst.response_cycle;
    const unsigned last = beat + burst.beats - 1;
    if (last >= unsigned(qh_model::kRecordBeats - 1) && burst.strobes.back()) {
      record.finished = true;
      record.truncated = burst.data.back() & 2;
      open_cov_.erase(open);
    }
  }
}

void StatsBench::model_boundary(uint64_t index) {
  if (index != snapshots_.size())
    fail("statistics bench: model boundary " + num(index) + " after " + num(snapshots_.size()) + " snapshots");
  Snapshot snapshot;
  const qh_model::CovModel& model = cov.model;
  for (int s = 0; s < kStatsSlots; ++s) {
    qh_model::SlotStatus& slot = snapshot.slots[s];
    slot.mapped = model.channel_of_slot(s) >= 0;
    slot.channel = slot.mapped ? unsigned(model.channel_of_slot(s)) : 0;
    slot.generation = model.generation(s);
    slot.window_open = model.window_open(s);
    slot.short_window = model.window_short(s);
    slot.start_pending = model.pending_start() >> s & 1;
    slot.close_pending = model.pending_close() >> s & 1;
  }
  snapshot.spectrum = uint32_t(model.spectrum_number());
  snapshots_.push_back(snapshot);
}

void StatsBench::build(qh_model::StatsTimeline* timeline) const {
  using namespace qh_model;
  StatsTimeline& t = *timeline;
  const uint64_t end = h.cycle() + 1;

  // ingest counters two cycles after the beat
  for (const auto& [cycle, counter] : framing_) t.count(cycle + 2, cycle + 2, counter);
  for (const auto& [cycle, input] : clips_)
    t.add(cycle + 2, cycle + 2, "CLIP_COUNT " + num(input), [input = input](StatsState& s) { ++s.clips[input]; });

  // detector decisions, blanked or re-seeded, captured or not
  for (const BlankSeen& seen : cov.blank_log) {
    const uint64_t at = seen.cycle + kBlankEventDelay;
    if (seen.decision == BlankDecision::blanked) t.count(at, at, cnt_blanked);
    if (seen.decision == BlankDecision::reseeded) t.count(at, at, cnt_blank_reseeds);
  }

  // output spectra
  const std::set<uint64_t> dropped(h.checker.dropped_spectra.begin(), h.checker.dropped_spectra.end());
  for (const auto& [index, times] : spectra_) {
    if (times.abort != kNever) t.count(times.abort + 1, times.abort + kEventSlack, cnt_spectra_aborted);
    if (dropped.count(index)) {
      if (times.first_channel == kNever) fail("spectrum " + num(index) + " dropped before any channel completed");
      t.count(times.first_channel + 1, times.first_channel + kEventSlack, cnt_spectra_dropped);
    } else if (times.done != kNever) {
      t.count(times.done + 1, times.done + kEventSlack, cnt_spectra_sent);
    }
  }

  // schedule and table state at each boundary, and the remaps it shows
  for (size_t i = 0; i < snapshots_.size() && i < boundaries_.size(); ++i) {
    const uint64_t cycle = boundaries_[i];
    const Snapshot& now = snapshots_[i];
    for (int s = 0; s < kStatsSlots; ++s) {
      const unsigned before = i ? snapshots_[i - 1].slots[s].generation : 0;
      if (now.slots[s].generation != before)
        t.add(cycle, cycle, "remap of slot " + num(s), [s](StatsState& state) {
          state.slots[s].use_projected = false;
          state.slots[s].fail_count = 0;
        });
    }
    t.add(cycle, cycle, "schedule", [now](StatsState& state) {
      for (int s = 0; s < kStatsSlots; ++s) {
        SlotStatus& slot = state.slots[s];
        const SlotStatus& seen = now.slots[s];
        slot.mapped = seen.mapped;
        slot.channel = seen.channel;
        slot.generation = seen.generation;
        slot.window_open = seen.window_open;
        slot.short_window = seen.short_window;
        slot.start_pending = seen.start_pending;
        slot.close_pending = seen.close_pending;
      }
      state.spectrum = now.spectrum;
    });
  }

  // closes, their outcomes, and the solves with the commits seen at the output
  std::vector<bool> used(commits_.size(), false);
  for (const Close& close : cov.closes) {
    if (close.handover_boundary >= boundaries_.size()) continue;
    const uint64_t handover = boundaries_[close.handover_boundary];
    const int s = close.slot;
    const Outcome outcome = close.outcome;
    const int counter = outcome == Outcome::solved        ? cnt_outcome_solved
                        : outcome == Outcome::unmapped    ? cnt_outcome_unmapped
                        : outcome == Outcome::short_window ? cnt_outcome_short
                        : outcome == Outcome::clipped     ? cnt_outcome_clipped
                        : outcome == Outcome::blanked     ? cnt_outcome_blanked
                                                          : cnt_outcome_overrun;
    const unsigned code = unsigned(outcome);
    t.add(handover + 1, handover + kPassSlack, std::string("close of slot ") + num(s) + " " + outcome_name(outcome),
          [s, counter, code, outcome](StatsState& state) {
            ++state.counters[counter];
            SlotStatus& slot = state.slots[s];
            slot.last_outcome = code;
            slot.outcome_seen = true;
            if (outcome != Outcome::unmapped && outcome != Outcome::solved)
              slot.fail_count = std::min(slot.fail_count + 1, 15u);
            if (outcome == Outcome::solved) slot.solving = true;
          });
    if (outcome != Outcome::solved) continue;

    std::optional<size_t> found;
    for (size_t n = 0; n < commits_.size() && !found; ++n)
      if (!used[n] && commits_[n].slot == unsigned(s) &&
          (!commits_[n].applied || commits_[n].boundary > close.handover_boundary))
        found = n;
    auto solve_done = [s](StatsState& state) {
      ++state.counters[cnt_solves_done];
      ++state.solves[s];
    };
    const std::string label = "solver: solve of slot " + num(s);
    if (!found) {
      t.add(handover + 1, end, label, solve_done);
      continue;
    }
    used[*found] = true;
    const CommitSeen& commit = commits_[*found];
    if (!commit.applied) {
      t.add(handover + 1, end, label, solve_done);
      t.add(handover + 1, end, "solver: discard of slot " + num(s), [s](StatsState& state) {
        ++state.counters[cnt_commits_discarded];
        state.slots[s].solving = false;
      });
      continue;
    }
    const uint64_t at = boundaries_.at(commit.boundary);
    const bool quiescent = commit.quiescent;
    t.add(handover + 1, at - 1, label, solve_done);
    t.add(at, at, "commit of slot " + num(s), [s, quiescent](StatsState& state) {
      SlotStatus& slot = state.slots[s];
      slot.use_projected = !quiescent;
      if (!quiescent) slot.active_bank ^= 1;
    });
    t.add(at + 1, at + kEventSlack, "commit done of slot " + num(s), [s](StatsState& state) {
      ++state.counters[cnt_commits_applied];
      state.slots[s].fail_count = 0;
      state.slots[s].solving = false;
    });
  }
  for (size_t n = 0; n < commits_.size(); ++n)
    if (!used[n]) fail("commit of slot " + num(commits_[n].slot) + " with no solved close before it");

  // covariance export
  for (const CovSeen& record : cov_records) {
    if (record.masked) {
      t.count(record.header_cycle, record.last_response + kEventSlack, cnt_export_skipped);
    } else if (record.finished) {
      t.count(record.last_response + 1, record.last_response + kEventSlack, cnt_export_done);
      if (record.truncated) t.count(record.last_response + 1, record.last_response + kEventSlack, cnt_export_truncated);
    }
  }
  for (const auto& [earliest, latest] : cov_skips_) t.count(earliest, latest, cnt_export_skipped);
  for (uint64_t cycle : write_errors_) t.count(cycle + 1, cycle + kEventSlack, cnt_write_errors);

  // statistics records, and the due ones that never started
  for (const StatsSeen& record : records) {
    if (record.masked)
      t.count(record.header_cycle, record.last_response + kEventSlack, cnt_stats_skipped);
    else if (record.finished)
      t.count(record.last_response + 1, record.last_response + kEventSlack, cnt_stats_done);
  }
  std::set<int64_t> started;
  for (const StatsSeen& record : records) started.insert(record.due);
  const std::vector<uint64_t> dues = due();
  for (size_t d = 0; d < dues.size(); ++d)
    if (!started.count(int64_t(d))) {
      const uint64_t cycle = boundaries_[dues[d]];
      t.count(cycle, cycle + kEventSlack, cnt_stats_skipped);
    }

  t.append(extra);
}

void StatsBench::expected(uint64_t boundary, StatsState* low, StatsState* high, std::vector<std::string>* loose) const {
  qh_model::StatsTimeline timeline;
  build(&timeline);
  timeline.at(boundaries_.at(boundary), low, high, loose);
}

static uint32_t saturated(uint64_t value) { return uint32_t(std::min<uint64_t>(value, 0xffffffffu)); }

// a written record belongs to the latest due boundary before its address, a masked one to the earliest due
// boundary left, because its address may have been held past later ones
void StatsBench::associate() {
  const std::vector<uint64_t> dues = due();
  size_t next_due = 0;
  for (StatsSeen& record : records) {
    int64_t match = -1;
    for (size_t d = next_due; d < dues.size() && boundaries_[dues[d]] <= record.header_cycle; ++d) {
      match = int64_t(d);
      if (record.masked) break;
    }
    if (match < 0) fail("statistics record with its address at cycle " + num(record.header_cycle) + " was not due");
    record.due = match;
    next_due = size_t(match) + 1;
  }
}

StatsCheck StatsBench::check(bool strict) {
  using namespace qh_model;
  cov.pump();
  associate();
  StatsCheck summary;
  const std::vector<uint64_t> dues = due();

  // one record at a time on the write channel
  struct Span { uint64_t first, last; std::string what; };
  std::vector<Span> spans;
  for (const StatsSeen& record : records)
    spans.push_back({record.header_cycle, record.last_response, "statistics record at " + num(record.header_cycle)});
  for (const CovSeen& record : cov_records)
    spans.push_back({record.header_cycle, record.last_response,
                     "covariance record of slot " + num(record.slot) + " at " + num(record.header_cycle)});
  std::sort(spans.begin(), spans.end(), [](const Span& a, const Span& b) { return a.first < b.first; });
  for (size_t n = 1; n < spans.size(); ++n)
    if (spans[n].first <= spans[n - 1].last) fail(spans[n].what + " started while " + spans[n - 1].what + " was on the bus");

  StatsTimeline timeline;
  build(&timeline);

  // solve values of each slot by the number of solves finished, learnt from records where it is certain
  std::vector<std::map<unsigned, SolveValues>> epochs(kStatsSlots);
  for (int s = 0; s < kStatsSlots; ++s) epochs[s][0] = SolveValues{};

  struct Pending { size_t record; StatsState low, high; StatsRecord fields; };
  std::vector<Pending> checked;
  std::string failures;
  auto finding = [&](const std::string& text) {
    h.log("statistics: " + text);
    if (failures.empty()) failures = text;
  };

  std::vector<bool> written(dues.size(), false);
  unsigned sequence = 0;
  for (size_t n = 0; n < records.size(); ++n) {
    StatsSeen& record = records[n];
    const uint64_t boundary = dues[size_t(record.due)];
    const std::string name = "record " + num(n) + " due at boundary " + num(boundary);
    written[size_t(record.due)] = true;
    const unsigned seq = sequence++ & 0xffff;
    if (record.masked) {
      ++summary.timeouts;
      if (!allow_timeouts) finding(name + ": first burst sent with strobes off");
      continue;
    }
    if (!record.finished) {
      finding(name + ": not finished");
      continue;
    }
    ++summary.records;

    StatsRecord fields;
    if (!StatsRecord::unpack(record.beats.data(), &fields)) finding(name + ": a reserved bit is set");
    StatsState low, high;
    std::vector<std::string> loose;
    timeline.at(boundaries_[boundary], &low, &high, &loose);
    if (strict)
      for (const std::string& what : loose)
        if (what.rfind("solver:", 0) != 0) finding(name + ": the stimulus leaves '" + what + "' undetermined");

    if (fields.sequence != seq) finding(name + ": SEQUENCE " + num(fields.sequence) + ", expected " + num(seq));
    if (fields.status_sequence != seq)
      finding(name + ": status SEQUENCE " + num(fields.status_sequence) + ", expected " + num(seq));
    if (fields.format != kStatsFormat) finding(name + ": FORMAT " + num(fields.format));
    if (!fields.complete) finding(name + ": status complete bit clear");
    if (fields.spectrum != low.spectrum)
      finding(name + ": SPECTRUM " + num(fields.spectrum) + ", expected " + num(low.spectrum));

    for (int c = 0; c < kStatsCounters; ++c) {
      const uint32_t lo = saturated(low.counters[c]), hi = saturated(high.counters[c]);
      if (lo != hi) ++summary.loose_fields;
      if (fields.counters[c] < lo || fields.counters[c] > hi)
        finding(name + ": " + counter_name(c) + " " + num(fields.counters[c]) + ", expected " +
                (lo == hi ? num(lo) : num(lo) + " to " + num(hi)));
    }
    for (int i = 0; i < kStatsInputs; ++i) {
      const uint32_t lo = saturated(low.clips[i]), hi = saturated(high.clips[i]);
      if (fields.clips[i] < lo || fields.clips[i] > hi)
        finding(name + ": CLIP_COUNT " + num(i) + " " + num(fields.clips[i]) + ", expected " +
                (lo == hi ? num(lo) : num(lo) + " to " + num(hi)));
    }
    for (int s = 0; s < kStatsSlots; ++s) {
      const uint32_t want = low.slots[s].word(), other = high.slots[s].word();
      const uint32_t care = slot_status_defined_bits(want) & slot_status_defined_bits(other) & ~(want ^ other);
      if (want != other) ++summary.loose_fields;
      if ((fields.slot_status[s] ^ want) & care)
        finding(name + ": SLOT_STATUS " + num(s) + " " + describe_slot_status(fields.slot_status[s]) + ", expected " +
                describe_slot_status(want));

      // solver fields: format and the rules tying them together
      const SolveValues& solve = fields.solves[s];
      const uint32_t result = solve.result;
      const unsigned kept = result >> 16 & 0xf, rank = result & 7;
      if (result & 0x7ff000f8u) finding(name + ": SLOT_RESULT " + num(s) + " reserved bits in " + hex(result));
      if (!(result >> 31)) {
        if (solve != SolveValues{}) finding(name + ": slot " + num(s) + " has solver values without VALID");
      } else {
        if (kept >> columns) finding(name + ": slot " + num(s) + " KEPT " + hex(kept) + " beyond " + num(columns) + " columns");
        if (rank > std::bitset<4>(kept).count())
          finding(name + ": slot " + num(s) + " RANK " + num(rank) + " above the kept columns " + hex(kept));
        unsigned above = 0;
        bool border = false;
        const double sigma2 = binary32(solve.values[4]);
        for (int k = 0; k < kStatsValues; ++k) {
          std::string why;
          if (!solver_float_exact(solve.values[k], &why))
            finding(name + ": slot " + num(s) + " value " + num(k) + " " + hex(solve.values[k]) + ": " + why);
          if (k < 4 && !(kept >> k & 1) && solve.values[k])
            finding(name + ": slot " + num(s) + " lambda " + num(k) + " nonzero for a column not kept");
          if (k < 4 && (kept >> k & 1)) {
            const double lambda = binary32(solve.values[k]), threshold = alpha * sigma2;
            above += lambda > 0 && lambda > threshold;
            border |= std::abs(lambda - threshold) <= threshold * 0x1p-10;
          }
        }
        if (!border && above != rank)
          finding(name + ": slot " + num(s) + " RANK " + num(rank) + " but " + num(above) +
                  " kept lambdas lie above alpha sigma^2");
      }
    }
    checked.push_back({n, low, high, fields});
  }

  // solves: certain records fix each slot's values, loose ones must show one of them, and SOLVES_DONE must
  // count exactly the solves the record shows as finished
  for (const Pending& p : checked)
    for (int s = 0; s < kStatsSlots; ++s) {
      if (p.low.solves[s] != p.high.solves[s]) continue;
      auto known = epochs[s].find(p.low.solves[s]);
      if (known == epochs[s].end())
        epochs[s][p.low.solves[s]] = p.fields.solves[s];
      else if (known->second != p.fields.solves[s])
        finding("record " + num(p.record) + ": slot " + num(s) + " solve values changed without a solve: " +
                describe_solve(p.fields.solves[s]) + ", earlier " + describe_solve(known->second));
    }
  for (const Pending& p : checked) {
    uint64_t finished = p.low.counters[cnt_solves_done];
    for (int s = 0; s < kStatsSlots; ++s) {
      if (p.low.solves[s] == p.high.solves[s]) continue;
      std::optional<unsigned> shown;
      for (unsigned e = p.low.solves[s]; e <= p.high.solves[s]; ++e) {
        auto known = epochs[s].find(e);
        if (known != epochs[s].end() && known->second == p.fields.solves[s]) shown = e;
        if (known == epochs[s].end() && e > p.low.solves[s] && (p.fields.solves[s].result >> 31)) shown = e;
      }
      if (!shown) {
        finding("record " + num(p.record) + ": slot " + num(s) + " shows solver values of no finished solve: " +
                describe_solve(p.fields.solves[s]));
        continue;
      }
      finished += *shown - p.low.solves[s];
    }
    if (p.fields.counters[cnt_solves_done] != saturated(finished))
      finding("record " + num(p.record) + ": CNT_SOLVES_DONE " + num(p.fields.counters[cnt_solves_done]) +
              " while its slots show " + num(finished) + " finished solves");
  }

  // due records not written
  for (size_t d = 0; d < dues.size(); ++d) {
    const bool skip_expected = expected_skips.count(dues[d]) > 0;
    if (!written[d]) ++summary.skipped;
    if (!written[d] && !skip_expected)
      finding("record due at boundary " + num(dues[d]) + " (cycle " + num(boundaries_[dues[d]]) + ") was not written");
    if (written[d] && skip_expected) finding("record due at boundary " + num(dues[d]) + " was written, expected a skip");
  }

  h.log("statistics: " + num(summary.records) + " records checked, " + num(summary.skipped) + " skipped, " +
        num(summary.timeouts) + " abandoned after an address time-out, " + num(summary.loose_fields) +
        " fields left open by solver timing");
  if (!failures.empty()) fail("statistics record: " + failures);
  return summary;
}

void StatsBench::check_counter_reads() {
  cov.pump();
  qh_model::StatsState low, high;
  qh_model::StatsTimeline timeline;
  build(&timeline);
  timeline.at(h.cycle(), &low, &high, nullptr);
  std::string failures;
  for (int c = 0; c < qh_model::kStatsCounters; ++c) {
    if (low.counters[c] != high.counters[c])
      fail(std::string(qh_model::counter_name(c)) + " has not settled in the model");
    const uint32_t read = h.axil.read(QH_CNT_FIRST + 4 * c);
    if (read != saturated(low.counters[c]))
      failures += std::string(" ") + qh_model::counter_name(c) + " " + num(read) + " (model " + num(low.counters[c]) + ")";
  }
  for (unsigned i = 0; i < kInputs; ++i) {
    const uint32_t read = h.axil.read(QH_CLIP_COUNT(i));
    if (read != saturated(low.clips[i]))
      failures += " CLIP_COUNT " + num(i) + " " + num(read) + " (model " + num(low.clips[i]) + ")";
  }
  if (!failures.empty()) fail("counters read over AXI4-Lite differ from the model:" + failures);
}

unsigned StatsBench::check_register_reads() {
  cov.pump();
  qh_model::StatsTimeline timeline;
  build(&timeline);
  unsigned exact = 0;
  std::string failures;
  unsigned count = 0;
  for (const RegisterRead& read : register_reads) {
    qh_model::StatsState low, high;
    timeline.at(read.handshake, &low, &high, nullptr);
    uint32_t lo = 0, hi = 0, care = ~0u;
    std::string name;
    if (read.address >= QH_CNT_FIRST && read.address < QH_CNT_FIRST + 4 * qh_model::kStatsCounters) {
      const int c = int((read.address - QH_CNT_FIRST) / 4);
      name = qh_model::counter_name(c);
      lo = saturated(low.counters[c]);
      hi = saturated(high.counters[c]);
    } else if (read.address >= QH_CLIP_COUNT(0) && read.address <= QH_CLIP_COUNT(kInputs - 1)) {
      const unsigned i = (read.address - QH_CLIP_COUNT(0)) / 4;
      name = "CLIP_COUNT " + num(i);
      lo = saturated(low.clips[i]);
      hi = saturated(high.clips[i]);
    } else if (read.address >= QH_SLOT_STATUS(0) && read.address <= QH_SLOT_STATUS(kSlots - 1)) {
      const unsigned s = (read.address - QH_SLOT_STATUS(0)) / 4;
      name = "SLOT_STATUS " + num(s);
      lo = low.slots[s].word();
      hi = high.slots[s].word();
      care = qh_model::slot_status_defined_bits(lo) & qh_model::slot_status_defined_bits(hi) & ~(lo ^ hi);
    } else {
      fail("register read of " + hex(read.address) + " has no model");
    }
    const bool pinned = lo == hi;
    exact += pinned;
    const bool ok = care == ~0u ? read.value >= lo && read.value <= hi : ((read.value ^ lo) & care) == 0;
    if (!ok && count++ < 200)
      failures += "\n  " + name + " sampled at cycle " + num(read.handshake + 1) + ": " +
                  (name.rfind("SLOT_STATUS", 0) == 0
                       ? qh_model::describe_slot_status(read.value) + ", expected " + qh_model::describe_slot_status(lo)
                       : num(read.value) + ", expected " + (pinned ? num(lo) : num(lo) + " to " + num(hi)));
  }
  h.log("register reads against the model: " + num(register_reads.size()) + " reads, " + num(exact) + " pinned");
  if (count) fail(num(count) + " register reads differ from the model:" + failures);
  return exact;
}

std::map<unsigned, qh_model::SolveValues> StatsBench::last_solves() const {
  std::map<unsigned, qh_model::SolveValues> solves;
  for (auto it = records.rbegin(); it != records.rend(); ++it) {
    if (it->masked || !it->finished) continue;
    qh_model::StatsRecord fields;
    qh_model::StatsRecord::unpack(it->beats.data(), &fields);
    for (unsigned s = 0; s < unsigned(kStatsSlots); ++s) solves[s] = fields.solves[s];
    break;
  }
  return solves;
}

const qh_model::Close* StatsBench::solved_close(unsigned slot) const {
  const qh_model::Close* found = nullptr;
  for (const qh_model::Close& close : cov.closes)
    if (close.slot == int(slot) && close.outcome == qh_model::Outcome::solved) found = &close;
  return found;
}

void StatsBench::check_reads() {
  const auto solves = last_solves();
  if (solves.empty()) fail("no statistics record to compare SLOT_RESULT with");
  for (unsigned s = 0; s < unsigned(kStatsSlots); ++s) {
    const uint32_t read = h.axil.read(QH_SLOT_RESULT(s));
    if (read != solves.at(s).result)
      fail("SLOT_RESULT " + num(s) + " reads " + hex(read) + ", the latest record holds " + hex(solves.at(s).result));
  }
}

void StatsBench::check_eigen(unsigned slot) {
  const qh_model::Close* close = solved_close(slot);
  if (!close) fail("slot " + num(slot) + " has no solved close in the model");
  const qh_model::SolveValues solve = last_solves().at(slot);
  if (!(solve.result >> 31)) fail("the latest record holds no finished solve of slot " + num(slot));
  h.log("slot " + num(slot) + " record: " + describe_solve(solve));

  const std::string path = scenario_dir() + "/" + h.options().test + "_" + num(h.seed()) + "_slot" + num(slot) +
                           ".record";
  const qh_model::Record record = qh_model::expected_record(*close, 0);
  std::ofstream out(path, std::ios::binary);
  out.write(reinterpret_cast<const char*>(record.beats.data()), 8 * record.beats.size());
  out.close();
  std::string values;
  for (uint32_t value : solve.values) values += (values.empty() ? "" : ",") + hex(value);
  char arguments[512];
  std::snprintf(arguments, sizeof arguments, "lambdas --record %s --columns %u --alpha %.9g --result %s --values %s%s",
                path.c_str(), columns, alpha, hex(solve.result).c_str(), values.c_str(),
                noise_windows ? " --noise" : "");
  run_python("dv/ref/qh_projector.py", arguments);
}

}  // namespace qh
