#include "qh_model_stats.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace qh_model {

const char* counter_name(int counter) {
  static const char* const names[kStatsCounters] = {
      "CNT_FRAME_EARLY_SOS",   "CNT_FRAME_MISSING_SOS", "CNT_FRAME_CHANNEL",      "CNT_ACM_OVERRUN",
      "CNT_SPECTRA_DROPPED",   "CNT_SPECTRA_ABORTED",   "CNT_SPECTRA_SENT",       "CNT_COMMITS_APPLIED",
      "CNT_COMMITS_DISCARDED", "CNT_OUTCOME_SOLVED",    "CNT_OUTCOME_UNMAPPED",   "CNT_OUTCOME_SHORT",
      "CNT_OUTCOME_CLIPPED",   "CNT_OUTCOME_OVERRUN",   "CNT_SATURATIONS",        "CNT_EXPORT_DONE",
      "CNT_EXPORT_SKIPPED",    "CNT_EXPORT_TRUNCATED",  "CNT_WRITE_ERRORS",       "CNT_RING_ERRORS",
      "CNT_WEIGHT_GROUPS",     "CNT_SOLVES_DONE",       "CNT_STALE_EVENTS",       "CNT_STATS_DONE",
      "CNT_STATS_SKIPPED",     "CNT_BLANKED",           "CNT_BLANK_RESEEDS",      "CNT_OUTCOME_BLANKED"};
  return counter >= 0 && counter < kStatsCounters ? names[counter] : "?";
}

uint32_t SlotStatus::word() const {
  return uint32_t(mapped) | uint32_t(use_projected) << 1 | uint32_t(window_open) << 2 |
         uint32_t(start_pending) << 3 | uint32_t(close_pending) << 4 | uint32_t(solving) << 5 |
         uint32_t(short_window) << 6 | (active_bank & 1u) << 7 | std::min(fail_count, 15u) << 8 |
         (last_outcome & 7u) << 12 | uint32_t(outcome_seen) << 15 | (generation & 0xffu) << 16 |
         (mapped ? (channel & 0xffu) << 24 : 0u);
}

uint32_t slot_status_defined_bits(uint32_t word) { return (word & 1u) ? ~0u : 0x00ffffffu; }

std::string describe_slot_status(uint32_t word) {
  char text[160];
  std::snprintf(text, sizeof text,
                "mapped %u projected %u open %u start %u close %u solving %u short %u bank %u fail %u outcome %u "
                "seen %u gen %u channel %u",
                word & 1, word >> 1 & 1, word >> 2 & 1, word >> 3 & 1, word >> 4 & 1, word >> 5 & 1, word >> 6 & 1,
                word >> 7 & 1, word >> 8 & 15, word >> 12 & 7, word >> 15 & 1, word >> 16 & 0xff, word >> 24);
  return text;
}

static uint64_t pair(uint32_t low, uint32_t high) { return uint64_t(low) | uint64_t(high) << 32; }

std::array<uint64_t, kStatsBeats> StatsRecord::pack() const {
  std::array<uint64_t, kStatsBeats> beats{};
  beats[0] = uint64_t(sequence & 0xffff) | uint64_t(format & 0xff) << 16 | uint64_t(spectrum) << 32;
  for (int n = 0; n < kStatsCountersBefore; n += 2)
    beats[1 + n / 2] = pair(counters[n], n + 1 < kStatsCountersBefore ? counters[n + 1] : 0);
  for (int i = 0; i < kStatsInputs; i += 2) beats[14 + i / 2] = pair(clips[i], clips[i + 1]);
  for (int s = 0; s < kStatsSlots; ++s) {
    const int beat = kStatsSlotBeat + 4 * s;
    const SolveValues& solve = solves[s];
    beats[beat] = pair(slot_status[s], solve.result);
    beats[beat + 1] = pair(solve.values[0], solve.values[1]);
    beats[beat + 2] = pair(solve.values[2], solve.values[3]);
    beats[beat + 3] = pair(solve.values[4], 0);
  }
  beats[kStatsBlankBeat] = pair(counters[cnt_blanked], counters[cnt_blank_reseeds]);
  beats[kStatsBlankBeat + 1] = pair(counters[cnt_outcome_blanked], 0);
  beats[kStatsBeats - 1] = uint64_t(complete ? 1 : 0) | uint64_t(status_sequence & 0xffff) << 48;
  return beats;
}

bool StatsRecord::unpack(const uint64_t* beats, StatsRecord* record) {
  StatsRecord& r = *record;
  r.sequence = unsigned(beats[0] & 0xffff);
  r.format = unsigned(beats[0] >> 16 & 0xff);
  r.spectrum = uint32_t(beats[0] >> 32);
  for (int n = 0; n < kStatsCountersBefore; ++n) r.counters[n] = uint32_t(beats[1 + n / 2] >> (32 * (n % 2)));
  r.counters[cnt_blanked] = uint32_t(beats[kStatsBlankBeat]);
  r.counters[cnt_blank_reseeds] = uint32_t(beats[kStatsBlankBeat] >> 32);
  r.counters[cnt_outcome_blanked] = uint32_t(beats[kStatsBlankBeat + 1]);
  for (int i = 0; i < kStatsInputs; ++i) r.clips[i] = uint32_t(beats[14 + i / 2] >> (32 * (i % 2)));
  for (int s = 0; s < kStatsSlots; ++s) {
    const int beat = kStatsSlotBeat + 4 * s;
    r.slot_status[s] = uint32_t(beats[beat]);
    r.solves[s].result = uint32_t(beats[beat] >> 32);
    for (int k = 0; k < kStatsValues; ++k) r.solves[s].values[k] = uint32_t(beats[beat + 1 + k / 2] >> (32 * (k % 2)));
  }
  r.complete = beats[kStatsBeats - 1] & 1;
  r.status_sequence = unsigned(beats[kStatsBeats - 1] >> 48);
  const auto again = r.pack();
  return std::equal(again.begin(), again.end(), beats);
}

float binary32(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

bool solver_float_exact(uint32_t bits, std::string* why) {
  if (bits == 0) return true;
  const unsigned exponent = bits >> 23 & 0xff;
  if (exponent == 0xff) {
    *why = "infinity or NaN";
    return false;
  }
  if (exponent == 0) {
    *why = "subnormal";
    return false;
  }
  if (bits & 0x3f) {
    *why = "fraction bits below the 18-bit mantissa set";
    return false;
  }
  return true;
}

void StatsTimeline::add(uint64_t earliest, uint64_t latest, std::string what, std::function<void(StatsState&)> change) {
  events_.push_back({earliest, std::max(earliest, latest), std::move(what), std::move(change)});
}

void StatsTimeline::count(uint64_t earliest, uint64_t latest, int counter, uint64_t weight) {
  add(earliest, latest, counter_name(counter), [counter, weight](StatsState& s) { s.counters[counter] += weight; });
}

void StatsTimeline::at(uint64_t cycle, StatsState* low, StatsState* high, std::vector<std::string>* loose) const {
  std::vector<const Event*> order;
  for (const Event& event : events_) order.push_back(&event);
  std::stable_sort(order.begin(), order.end(), [](const Event* a, const Event* b) { return a->earliest < b->earliest; });
  *low = StatsState{};
  *high = StatsState{};
  for (const Event* event : order) {
    if (event->latest <= cycle) event->change(*low);
    if (event->earliest <= cycle) event->change(*high);
    if (loose && event->earliest <= cycle && event->latest > cycle) loose->push_back(event->what);
  }
}

}  // namespace qh_model
