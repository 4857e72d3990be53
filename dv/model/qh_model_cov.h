#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

#include "qh_model_blank.h"

namespace qh_model {

constexpr int kCovInputs = 32;
constexpr int kCovSlots = 32;
constexpr int kCovChannels = 256;
constexpr int kTriEntries = 528;
constexpr int kTriRows = 33;
constexpr int kRecordBeats = 530;
constexpr uint64_t kRecordStride = 8192;

inline int tri_index(int i, int j) { return i * (65 - i) / 2 + (j - i); }

struct Sample {
  int8_t re = 0;
  int8_t im = 0;
};

using Snapshot = std::array<Sample, kCovInputs>;

struct Entry {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Entry& other) const { return re == other.re && im == other.im; }
};

using Triangle = std::array<Entry, kTriEntries>;

bool snapshot_clipped(const Snapshot& x);
void accumulate(Triangle& sums, const Snapshot& x);

// in LAST_OUTCOME order
enum class Outcome { solved, unmapped, short_window, clipped, overrun, blanked };

const char* outcome_name(Outcome outcome);

// what happened to the capture that would have begun at a boundary
enum class Fate {
  captured,
  aborted,   // framing abort, half discarded
  overrun    // no free half, nothing captured
};

struct Close {
  int slot = 0;
  unsigned generation = 0;          // at the window's start
  unsigned slot_generation = 0;     // when the close was carried out
  unsigned snapshots = 0;
  unsigned clipped = 0;
  unsigned blanked = 0;            // captured snapshots the window left out, saturating at 2^15 - 1
  uint32_t magnitude_or = 0;
  Triangle sums{};
  Outcome outcome = Outcome::solved;
  int channel = -1;                // mapped channel when the close was carried out
  uint64_t window_first = 0;       // schedule spectrum numbers of the window
  uint64_t window_last = 0;
  uint64_t last_boundary = 0;      // boundary that began the window's last spectrum
  uint64_t handover_boundary = 0;  // boundary at which the carrying half reached the acm
  unsigned close_number = 0;       // per slot, since the schedule was enabled
  unsigned export_count = 0;       // closes counted towards the export period, this one included
  bool export_due = false;
  std::vector<uint64_t> spectra;   // absolute boundaries whose snapshots were summed
  std::vector<uint64_t> blanked_spectra;   // and those whose snapshots were blanked
};

struct Counters {
  uint64_t solved = 0;
  uint64_t unmapped = 0;
  uint64_t short_window = 0;
  uint64_t clipped = 0;
  uint64_t overrun = 0;
  uint64_t blanked = 0;             // CNT_OUTCOME_BLANKED
  uint64_t snapshots_blanked = 0;   // CNT_BLANKED, captured or not
  uint64_t blank_reseeds = 0;       // CNT_BLANK_RESEEDS
  uint64_t acm_overrun = 0;
  uint64_t aborted = 0;
  uint64_t stale_events = 0;
  uint64_t commits_applied = 0;
  uint64_t commits_discarded = 0;
};

// export record as it lands in host memory
struct Record {
  std::array<uint64_t, kRecordBeats> beats{};
};

uint64_t record_header(const Close& close, unsigned sequence);
uint64_t record_entry(const Entry& entry);
uint64_t record_status(bool complete, bool truncated, unsigned sequence, unsigned blanked = 0);
Record expected_record(const Close& close, unsigned sequence);

class CovModel {
 public:
  CovModel();

  // host writes, each taking effect at the next boundary
  void write_nint(unsigned nint);
  void write_enable(bool enable);
  bool write_shadow(int channel, int slot);  // slot -1 unmaps; false if rejected
  void commit_shadow();
  void write_clip_limit(unsigned limit) { clip_limit_ = limit; }
  // BLANK_LIMIT, used like CLIP_LIMIT when a close is judged
  void write_blank_limit(unsigned limit) { blank_limit_ = limit & 0x7fff; }
  // BLANK_CONTROL, BLANK_RUN and BLANK_FLOOR, sampled by the detectors at the next boundary
  void write_blank_control(uint32_t value) { blanker_.write_control(value); }
  void write_blank_run(uint32_t value) { blanker_.write_run(value); }
  void write_blank_floor(uint32_t value) { blanker_.write_floor(value); }
  void write_blank(const BlankConfig& config) {
    write_blank_control(config.control());
    write_blank_run(config.run_limit);
    write_blank_floor(config.floor);
  }
  void write_stale_limit(unsigned limit) { stale_limit_ = limit; }
  // EXPORT_PERIOD then EXPORT_ENABLE
  void write_export(uint32_t slot_mask, unsigned period) {
    write_export_period(period);
    write_export_enable(slot_mask);
  }
  void write_export_period(unsigned period);
  void write_export_enable(uint32_t slot_mask);
  void set_solver_busy(bool busy) { solver_busy_ = busy; }
  // With tracking on, the solver is busy from a solved close until the boundary that applies or discards
  // its commit, and set_solver_busy is ignored. Only the bench knows when the projector asks for the
  // commit, so it must report every request, or the solver stays busy.
  void track_solver(bool on) { track_solver_ = on; }
  bool tracking_solver() const { return track_solver_; }
  bool solver_busy() const { return track_solver_ ? solve_.has_value() : solver_busy_; }
  int solving_slot() const { return solve_ ? solve_->slot : -1; }
  bool commit_pending() const { return solve_ && solve_->requested; }
  // whether the pending commit would be applied if the next boundary remapped nothing
  bool commit_would_apply() const { return solve_ && slots_[solve_->slot].remaps == solve_->remaps; }
  // the projector has requested the commit of the slot's latest solved close, decided at the next boundary;
  // projected is false for a rank-0 commit or a channel never loaded, which return the slot to quiescent
  void request_commit(int slot, bool projected = false);

  // stream events: boundary, every complete snapshot of a mapped channel, then the fate. The detector of
  // the slot decides each snapshot, and a blanked one is left out of its window if the half is captured.
  void boundary();
  BlankDecision snapshot(int slot, const Snapshot& x);
  void end_spectrum(Fate fate);
  const Blanker& blanker() const { return blanker_; }
  // for tests that set a detector's state directly
  Blanker& blanker() { return blanker_; }
  // slots remapped at the latest boundary
  uint32_t remapped() const { return remapped_; }

  int slot_of_channel(int channel) const { return active_table_[channel]; }
  int channel_of_slot(int slot) const { return slot_channel_[slot]; }
  unsigned generation(int slot) const { return slots_[slot].generation; }
  unsigned failure_count(int slot) const { return slots_[slot].failures; }
  bool use_projected(int slot) const { return slots_[slot].use_projected; }
  unsigned active_bank(int slot) const { return slots_[slot].active_bank; }
  // LAST_OUTCOME code, or -1 before the slot's first outcome
  int last_outcome(int slot) const { return slots_[slot].last_outcome; }
  uint32_t stale_slots() const { return stale_slots_; }
  void clear_stale_slots(uint32_t mask) { stale_slots_ &= ~mask; }
  uint64_t boundaries() const { return boundary_count_; }
  uint64_t schedule_spectrum() const { return schedule_spectrum_; }
  bool running() const { return running_; }
  unsigned nint() const { return nint_; }
  // schedule state after the latest boundary, as the slot status shows it
  // the model hands a half over when the spectrum after it ends, so the marks it carries are taken off
  // here, except those set again at the latest boundary
  // between spectra, after end_spectrum, the waiting half has not been handed over and its marks stay pending
  uint32_t pending_start() const {
    return pending_start_ & ~(waiting_ && in_spectrum_ ? waiting_->carried_start & ~set_start_ : 0u);
  }
  uint32_t pending_close() const {
    return pending_close_ & ~(waiting_ && in_spectrum_ ? waiting_->carried_close & ~set_close_ : 0u);
  }
  bool window_open(int slot) const { return slots_[slot].schedule_open; }
  bool window_short(int slot) const { return slots_[slot].schedule_short; }
  // number of the spectrum the latest boundary started, held while the schedule is stopped
  uint64_t spectrum_number() const { return spectrum_number_; }
  const Counters& counters() const { return counters_; }

  // closes carried out so far, in order, not yet taken
  std::deque<Close>& closes() { return closes_; }
  const std::vector<Close>& history() const { return history_; }

 private:
  struct Tag {
    bool valid = false;
    bool clipped = false;
    bool blanked = false;
    bool start = false;
    bool close = false;
    unsigned generation = 0;
    uint64_t remaps = 0;
  };

  struct Half {
    uint64_t boundary = 0;
    std::array<Tag, kCovSlots> tags{};
    std::array<Snapshot, kCovSlots> data{};
    uint32_t carried_start = 0;
    uint32_t carried_close = 0;
    std::array<uint64_t, kCovSlots> close_spectrum{};
    std::array<uint64_t, kCovSlots> close_boundary{};
  };

  // Validity is judged on a remap count that never wraps, not on the 8-bit generation,
  // so that a slot remapped a multiple of 256 times is still seen as moved.
  struct SlotState {
    unsigned generation = 0;
    uint64_t remaps = 0;
    unsigned failures = 0;
    bool open = false;
    unsigned window_generation = 0;
    uint64_t window_remaps = 0;
    Triangle sums{};
    unsigned snapshots = 0;
    unsigned clipped = 0;
    unsigned blanked = 0;
    uint32_t magnitude_or = 0;
    std::vector<uint64_t> spectra;
    std::vector<uint64_t> blanked_spectra;
    unsigned close_number = 0;
    unsigned export_count = 0;
    int last_outcome = -1;
    bool use_projected = false;
    unsigned active_bank = 0;
    bool revert = false;   // stale limit reached, quiescent from the next boundary

    // schedule side
    bool schedule_open = false;
    bool schedule_short = false;
    uint64_t close_spectrum = 0;  // pending close mark
    uint64_t close_boundary = 0;
  };

  uint32_t apply_table();
  void restart_schedule();
  void set_marks();
  void hand_over(Half& half);
  void carry_out_close(int slot, const Half& half);
  void start_window(int slot, const Half& half);
  void add_snapshot(int slot, const Half& half);
  void leave_out(int slot, const Half& half);
  void count_failure(int slot);
  void decide_commit();

  unsigned nint_ = 1024;
  unsigned nint_written_ = 1024;
  bool nint_change_ = false;
  bool enable_written_ = false;
  bool enable_rise_ = false;
  bool running_ = false;
  uint64_t schedule_spectrum_ = 0;
  uint64_t spectrum_number_ = 0;
  uint64_t boundary_count_ = 0;
  bool in_spectrum_ = false;

  unsigned clip_limit_ = 0xffffffffu;
  unsigned blank_limit_ = kBlankLimitReset;
  Blanker blanker_;
  uint32_t remapped_ = 0;
  unsigned stale_limit_ = 0;
  uint32_t export_mask_ = 0;
  unsigned export_period_ = 0;
  bool solver_busy_ = false;
  bool track_solver_ = false;
  uint32_t stale_slots_ = 0;

  struct Solve {
    int slot = 0;
    uint64_t remaps = 0;
    bool requested = false;
    bool projected = false;
  };
  std::optional<Solve> solve_;   // latest solved close whose commit is not yet decided

  std::array<int, kCovChannels> shadow_table_;
  std::array<int, kCovChannels> active_table_;
  std::array<int, kCovSlots> slot_channel_;
  bool commit_requested_ = false;

  std::array<SlotState, kCovSlots> slots_{};
  uint32_t pending_start_ = 0;
  uint32_t pending_close_ = 0;
  uint32_t set_start_ = 0;   // marks set at the latest boundary
  uint32_t set_close_ = 0;

  Half capture_{};
  std::optional<Half> waiting_;
  Counters counters_{};
  std::deque<Close> closes_;
  std::vector<Close> history_;
};

// plain sum of the snapshots of one window over the spectra it captured, for cross-checks
Triangle direct_sum(const std::vector<const Snapshot*>& snapshots);

std::string describe(const Close& close);

}  // namespace qh_model
