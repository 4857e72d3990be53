#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace qh_model {

constexpr int kStatsBeats = 161;
constexpr int kStatsBytes = kStatsBeats * 8;
constexpr int kStatsCounters = 28;
constexpr int kStatsCountersBefore = 25;   // 0x200 to 0x260 in beats 1 to 13, as in format 1
constexpr int kStatsInputs = 32;
constexpr int kStatsSlots = 32;
constexpr int kStatsValues = 5;   // lambda 0 to 3, then sigma^2
constexpr int kStatsSlotBeat = 30;
constexpr int kStatsBlankBeat = 158;
constexpr unsigned kStatsFormat = 2;
constexpr int kStatsBurstBeats = 16;

// event counters in register order, 0x200 + 4 n
enum Counter : int {
  cnt_frame_early_sos,
  cnt_frame_missing_sos,
  cnt_frame_channel,
  cnt_acm_overrun,
  cnt_spectra_dropped,
  cnt_spectra_aborted,
  cnt_spectra_sent,
  cnt_commits_applied,
  cnt_commits_discarded,
  cnt_outcome_solved,
  cnt_outcome_unmapped,
  cnt_outcome_short,
  cnt_outcome_clipped,
  cnt_outcome_overrun,
  cnt_saturations,
  cnt_export_done,
  cnt_export_skipped,
  cnt_export_truncated,
  cnt_write_errors,
  cnt_ring_errors,
  cnt_weight_groups,
  cnt_solves_done,
  cnt_stale_events,
  cnt_stats_done,
  cnt_stats_skipped,
  cnt_blanked,
  cnt_blank_reseeds,
  cnt_outcome_blanked,
};

const char* counter_name(int counter);

// SLOT_STATUS fields
struct SlotStatus {
  bool mapped = false;
  bool use_projected = false;
  bool window_open = false;
  bool start_pending = false;
  bool close_pending = false;
  bool solving = false;
  bool short_window = false;
  unsigned active_bank = 0;
  unsigned fail_count = 0;
  unsigned last_outcome = 0;
  bool outcome_seen = false;
  unsigned generation = 0;
  unsigned channel = 0;

  uint32_t word() const;
};

// CHANNEL is defined only while MAPPED
uint32_t slot_status_defined_bits(uint32_t word);
std::string describe_slot_status(uint32_t word);

struct SolveValues {
  uint32_t result = 0;   // SLOT_RESULT
  std::array<uint32_t, kStatsValues> values{};
  bool operator==(const SolveValues& other) const { return result == other.result && values == other.values; }
  bool operator!=(const SolveValues& other) const { return !(*this == other); }
};

struct StatsRecord {
  unsigned sequence = 0;
  unsigned format = kStatsFormat;
  uint32_t spectrum = 0;
  std::array<uint32_t, kStatsCounters> counters{};
  std::array<uint32_t, kStatsInputs> clips{};
  std::array<uint32_t, kStatsSlots> slot_status{};
  std::array<SolveValues, kStatsSlots> solves{};
  bool complete = true;
  unsigned status_sequence = 0;

  std::array<uint64_t, kStatsBeats> pack() const;
  // fields of the beats as written; false when a reserved bit is set
  static bool unpack(const uint64_t* beats, StatsRecord* record);
};

// the solver's float (18-bit mantissa) widened to binary32 leaves the low six fraction bits clear
bool solver_float_exact(uint32_t bits, std::string* why);
float binary32(uint32_t bits);

// register state that the record copies, with every count held wide and saturated on packing
struct StatsState {
  std::array<uint64_t, kStatsCounters> counters{};
  std::array<uint64_t, kStatsInputs> clips{};
  std::array<SlotStatus, kStatsSlots> slots{};
  std::array<unsigned, kStatsSlots> solves{};   // finished solves of each slot
  uint32_t spectrum = 0;
};

// changes to that state, each reaching the registers somewhere in [earliest, latest]
class StatsTimeline {
 public:
  void add(uint64_t earliest, uint64_t latest, std::string what, std::function<void(StatsState&)> change);
  void count(uint64_t earliest, uint64_t latest, int counter, uint64_t weight = 1);
  void append(const StatsTimeline& other) { events_.insert(events_.end(), other.events_.begin(), other.events_.end()); }
  void reset() { events_.clear(); }

  // the state a read sampling in cycle + 1 returns, with only the changes certainly in (low) and with
  // every change that may be in (high)
  void at(uint64_t cycle, StatsState* low, StatsState* high, std::vector<std::string>* loose) const;

 private:
  struct Event {
    uint64_t earliest = 0, latest = 0;
    std::string what;
    std::function<void(StatsState&)> change;
  };
  std::vector<Event> events_;
};

}  // namespace qh_model
