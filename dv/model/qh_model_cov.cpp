#include "qh_model_cov.h"

#include <sstream>
#include <stdexcept>

namespace qh_model {

namespace {

// the model throws on stimulus it cannot follow, so the test reports it as a failure
void require(bool condition, const char* what) {
  if (!condition) throw std::logic_error(std::string("covariance model: ") + what);
}

int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

}  // namespace

bool snapshot_clipped(const Snapshot& x) {
  for (const Sample& sample : x) {
    if (sample.re == -128 || sample.re == 127 || sample.im == -128 || sample.im == 127) return true;
  }
  return false;
}

void accumulate(Triangle& sums, const Snapshot& x) {
  int n = 0;
  for (int i = 0; i < kCovInputs; ++i) {
    for (int j = i; j < kCovInputs; ++j, ++n) {
      const int64_t ar = x[i].re, ai = x[i].im, br = x[j].re, bi = x[j].im;
      sums[n].re += ar * br + ai * bi;
      sums[n].im += ai * br - ar * bi;
    }
  }
}

Triangle direct_sum(const std::vector<const Snapshot*>& snapshots) {
  Triangle sums{};
  for (const Snapshot* x : snapshots) {
    for (int i = 0; i < kCovInputs; ++i) {
      for (int j = i; j < kCovInputs; ++j) {
        const int n = tri_index(i, j);
        sums[n].re += int64_t((*x)[i].re) * (*x)[j].re + int64_t((*x)[i].im) * (*x)[j].im;
        sums[n].im += int64_t((*x)[i].im) * (*x)[j].re - int64_t((*x)[i].re) * (*x)[j].im;
      }
    }
  }
  return sums;
}

const char* outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::solved: return "solved";
    case Outcome::unmapped: return "unmapped";
    case Outcome::short_window: return "short";
    case Outcome::clipped: return "clipped";
    case Outcome::overrun: return "overrun";
    case Outcome::blanked: return "blanked";
  }
  return "?";
}

uint64_t record_header(const Close& close, unsigned sequence) {
  return uint64_t(close.slot & 0x1f) | uint64_t(close.generation & 0xff) << 8 |
         uint64_t(close.snapshots & 0x7fff) << 16 | uint64_t(close.clipped & 0x7fff) << 32 |
         uint64_t(sequence & 0xffff) << 48;
}

uint64_t record_entry(const Entry& entry) {
  return uint64_t(uint32_t(int32_t(entry.re))) | uint64_t(uint32_t(int32_t(entry.im))) << 32;
}

uint64_t record_status(bool complete, bool truncated, unsigned sequence, unsigned blanked) {
  return uint64_t(complete ? 1 : 0) | uint64_t(truncated ? 2 : 0) | uint64_t(blanked & 0x7fff) << 16 |
         uint64_t(sequence & 0xffff) << 48;
}

Record expected_record(const Close& close, unsigned sequence) {
  Record record;
  record.beats[0] = record_header(close, sequence);
  for (int n = 0; n < kTriEntries; ++n) record.beats[1 + n] = record_entry(close.sums[n]);
  record.beats[kRecordBeats - 1] = record_status(true, false, sequence, close.blanked);
  return record;
}

std::string describe(const Close& close) {
  std::ostringstream out;
  out << "slot " << close.slot << " gen " << close.generation << " window " << close.window_first << ".."
      << close.window_last << " snapshots " << close.snapshots << " clipped " << close.clipped << " blanked "
      << close.blanked << " "
      << outcome_name(close.outcome) << (close.export_due ? " export" : "");
  return out.str();
}

CovModel::CovModel() {
  shadow_table_.fill(-1);
  active_table_.fill(-1);
  slot_channel_.fill(-1);
}

void CovModel::write_nint(unsigned nint) {
  require(nint >= 1024 && nint <= 16384 && nint % 32 == 0, "N_int out of range");
  nint_written_ = nint;
  nint_change_ = nint != nint_;
}

void CovModel::write_enable(bool enable) {
  if (enable && !enable_written_) enable_rise_ = true;
  if (!enable) running_ = false;
  enable_written_ = enable;
}

// every slot's export count starts again at a period write, the same value included
void CovModel::write_export_period(unsigned period) {
  export_period_ = period & 0xff;
  for (SlotState& state : slots_) state.export_count = 0;
}

void CovModel::write_export_enable(uint32_t slot_mask) {
  for (int slot = 0; slot < kCovSlots; ++slot)
    if ((slot_mask & ~export_mask_) >> slot & 1) slots_[slot].export_count = 0;
  export_mask_ = slot_mask;
}

bool CovModel::write_shadow(int channel, int slot) {
  require(channel >= 0 && channel < kCovChannels, "channel out of range");
  if (slot >= 0) {
    for (int other = 0; other < kCovChannels; ++other) {
      if (other != channel && shadow_table_[other] == slot) return false;
    }
  }
  shadow_table_[channel] = slot;
  return true;
}

void CovModel::commit_shadow() { commit_requested_ = true; }

uint32_t CovModel::apply_table() {
  uint32_t remapped = 0;
  std::array<int, kCovSlots> next;
  next.fill(-1);
  for (int channel = 0; channel < kCovChannels; ++channel) {
    if (shadow_table_[channel] >= 0) next[shadow_table_[channel]] = channel;
  }
  for (int slot = 0; slot < kCovSlots; ++slot) {
    if (next[slot] != slot_channel_[slot]) {
      remapped |= 1u << slot;
      slots_[slot].generation = (slots_[slot].generation + 1) & 0xff;
      ++slots_[slot].remaps;
      slots_[slot].failures = 0;
      slots_[slot].use_projected = false;
      // a remap after the window's first boundary and up to its last makes it short
      if (slots_[slot].schedule_open) slots_[slot].schedule_short = true;
    }
  }
  active_table_ = shadow_table_;
  slot_channel_ = next;
  commit_requested_ = false;
  return remapped;
}

// a saturated count stays at 15 and fires no further stale event until it is cleared
void CovModel::count_failure(int slot) {
  SlotState& state = slots_[slot];
  if (state.failures == 15) return;
  ++state.failures;
  if (stale_limit_ != 0 && state.failures == stale_limit_) {
    ++counters_.stale_events;
    stale_slots_ |= 1u << slot;
    state.revert = true;
  }
}

void CovModel::request_commit(int slot, bool projected) {
  require(solve_ && solve_->slot == slot && !solve_->requested, "commit request with no solve of that slot");
  solve_->requested = true;
  solve_->projected = projected;
}

// only an applied commit clears the failure count, and a discarded one leaves it to the remap that caused it
void CovModel::decide_commit() {
  SlotState& state = slots_[solve_->slot];
  if (state.remaps == solve_->remaps) {
    state.failures = 0;
    ++counters_.commits_applied;
    state.use_projected = solve_->projected;
    if (solve_->projected) state.active_bank ^= 1;
  } else {
    ++counters_.commits_discarded;
  }
  solve_.reset();
}

void CovModel::restart_schedule() {
  // open windows are dropped with their pending start marks and with no close or outcome, so neither a
  // counter nor a failure count moves
  for (int slot = 0; slot < kCovSlots; ++slot) {
    if (slots_[slot].schedule_open) pending_start_ &= ~(1u << slot);
    slots_[slot].schedule_open = false;
  }
  nint_ = nint_written_;
  schedule_spectrum_ = 0;
  running_ = true;
}

void CovModel::set_marks() {
  const uint64_t n = schedule_spectrum_;
  const uint64_t period = nint_ / 32;
  for (int slot = 0; slot < kCovSlots; ++slot) {
    const uint64_t offset = slot * period;
    if (n < offset) continue;
    const uint64_t phase = (n - offset) % nint_;
    SlotState& state = slots_[slot];
    if (phase == 0) {
      pending_start_ |= 1u << slot;
      set_start_ |= 1u << slot;
      state.schedule_open = true;
      state.schedule_short = false;
    }
    if (phase == nint_ - 1) {
      require(!(pending_close_ >> slot & 1), "close mark set while the previous one is pending");
      pending_close_ |= 1u << slot;
      set_close_ |= 1u << slot;
      state.schedule_open = false;
      state.close_spectrum = n;
      state.close_boundary = boundary_count_ - 1;
    }
  }
}

void CovModel::boundary() {
  require(!in_spectrum_, "boundary before the previous spectrum ended");
  ++boundary_count_;

  set_start_ = set_close_ = 0;
  // remap, commit, then stale revert, as the slot status bits are updated
  remapped_ = commit_requested_ ? apply_table() : 0;
  blanker_.boundary(remapped_);
  if (solve_ && solve_->requested) decide_commit();
  for (SlotState& state : slots_) {
    if (state.revert) state.use_projected = false;
    state.revert = false;
  }
  if (enable_rise_ || (nint_change_ && enable_written_)) {
    restart_schedule();
    enable_rise_ = false;
    nint_change_ = false;
  }
  if (running_) {
    set_marks();
    spectrum_number_ = schedule_spectrum_;
    ++schedule_spectrum_;
  }

  capture_ = Half{};
  capture_.boundary = boundary_count_ - 1;
  in_spectrum_ = true;
}

BlankDecision CovModel::snapshot(int slot, const Snapshot& x) {
  require(in_spectrum_, "snapshot outside a spectrum");
  require(slot >= 0 && slot < kCovSlots && slot_channel_[slot] >= 0, "snapshot for an unmapped slot");
  const BlankDecision decision = blanker_.snapshot_of(slot, x);
  counters_.snapshots_blanked = blanker_.blanked();
  counters_.blank_reseeds = blanker_.reseeds();
  capture_.data[slot] = x;
  capture_.tags[slot].valid = true;
  capture_.tags[slot].clipped = snapshot_clipped(x);
  capture_.tags[slot].blanked = is_blanked(decision);
  return decision;
}

void CovModel::end_spectrum(Fate fate) {
  require(in_spectrum_, "end of spectrum without a boundary");
  in_spectrum_ = false;

  if (fate == Fate::overrun) {
    require(waiting_.has_value(), "overrun reported with no finished half waiting");
    ++counters_.acm_overrun;
    return;
  }

  // the waiting half goes first, so the new capture takes only the marks it did not carry
  if (waiting_) {
    hand_over(*waiting_);
    waiting_.reset();
  }

  for (int slot = 0; slot < kCovSlots; ++slot) {
    Tag& tag = capture_.tags[slot];
    tag.start = pending_start_ >> slot & 1;
    tag.close = pending_close_ >> slot & 1;
    tag.generation = slots_[slot].generation;
    tag.remaps = slots_[slot].remaps;
    capture_.close_spectrum[slot] = slots_[slot].close_spectrum;
    capture_.close_boundary[slot] = slots_[slot].close_boundary;
  }
  capture_.carried_start = pending_start_;
  capture_.carried_close = pending_close_;

  if (fate == Fate::aborted) {
    ++counters_.aborted;
    return;
  }
  waiting_ = capture_;
}

void CovModel::start_window(int slot, const Half& half) {
  SlotState& state = slots_[slot];
  state.open = true;
  state.window_generation = half.tags[slot].generation;
  state.window_remaps = half.tags[slot].remaps;
  state.sums = Triangle{};
  state.snapshots = 0;
  state.clipped = 0;
  state.blanked = 0;
  state.magnitude_or = 0;
  state.spectra.clear();
  state.blanked_spectra.clear();
  if (half.tags[slot].valid && half.tags[slot].blanked) leave_out(slot, half);
  else if (half.tags[slot].valid) add_snapshot(slot, half);
}

// a blanked snapshot is counted and nothing else, as if the half held none for the slot
void CovModel::leave_out(int slot, const Half& half) {
  SlotState& state = slots_[slot];
  if (state.blanked < 0x7fff) ++state.blanked;
  state.blanked_spectra.push_back(half.boundary);
}

void CovModel::add_snapshot(int slot, const Half& half) {
  SlotState& state = slots_[slot];
  accumulate(state.sums, half.data[slot]);
  ++state.snapshots;
  if (half.tags[slot].clipped) ++state.clipped;
  state.spectra.push_back(half.boundary);
  uint32_t bits = 0;
  for (const Entry& entry : state.sums) {
    require(entry.re >= INT32_MIN && entry.re <= INT32_MAX && entry.im >= INT32_MIN && entry.im <= INT32_MAX,
            "accumulator left 32 bits");
    bits |= uint32_t(magnitude(entry.re)) | uint32_t(magnitude(entry.im));
  }
  state.magnitude_or = bits;
}

void CovModel::carry_out_close(int slot, const Half& half) {
  SlotState& state = slots_[slot];
  Close close;
  close.slot = slot;
  close.generation = state.window_generation;
  close.slot_generation = state.generation;
  close.snapshots = state.snapshots;
  close.clipped = state.clipped;
  close.blanked = state.blanked;
  close.magnitude_or = state.magnitude_or;
  close.sums = state.sums;
  close.channel = slot_channel_[slot];
  close.window_last = half.close_spectrum[slot];
  close.window_first = close.window_last + 1 - nint_;
  close.last_boundary = half.close_boundary[slot];
  close.handover_boundary = boundary_count_ - 1;
  close.spectra = state.spectra;
  close.blanked_spectra = state.blanked_spectra;

  if (close.channel < 0) {
    close.outcome = Outcome::unmapped;
  } else if (!state.open || state.window_remaps != state.remaps) {
    close.outcome = Outcome::short_window;
  } else if (state.clipped > clip_limit_) {
    close.outcome = Outcome::clipped;
  } else if (state.blanked > blank_limit_) {
    close.outcome = Outcome::blanked;
  } else if (solver_busy()) {
    close.outcome = Outcome::overrun;
  } else {
    close.outcome = Outcome::solved;
  }

  switch (close.outcome) {
    case Outcome::solved:
      ++counters_.solved;
      solve_ = Solve{slot, state.window_remaps, false, false};
      break;
    case Outcome::unmapped: ++counters_.unmapped; break;
    case Outcome::short_window: ++counters_.short_window; break;
    case Outcome::clipped: ++counters_.clipped; break;
    case Outcome::overrun: ++counters_.overrun; break;
    case Outcome::blanked: ++counters_.blanked; break;
  }
  if (close.outcome != Outcome::solved && close.outcome != Outcome::unmapped) count_failure(slot);
  state.last_outcome = int(close.outcome);

  ++state.close_number;
  close.close_number = state.close_number;
  if (export_mask_ >> slot & 1) {
    close.export_count = ++state.export_count;
    close.export_due = export_period_ <= 1 || state.export_count >= export_period_;
    if (close.export_due) state.export_count = 0;
  }

  closes_.push_back(close);
  history_.push_back(close);
}

void CovModel::hand_over(Half& half) {
  for (int slot = 0; slot < kCovSlots; ++slot) {
    const Tag& tag = half.tags[slot];

    // a close pending with a start reads the old window out first
    if (tag.close && tag.start) {
      carry_out_close(slot, half);
      start_window(slot, half);
      continue;
    }
    if (tag.start) {
      start_window(slot, half);
      continue;
    }
    if (tag.valid && tag.blanked && slots_[slot].open) leave_out(slot, half);
    else if (tag.valid && slots_[slot].open) add_snapshot(slot, half);
    if (tag.close) carry_out_close(slot, half);
  }
  // the hand-over took place at the boundary after the half's spectrum, and a mark set in that same
  // boundary stays pending
  pending_start_ &= ~(half.carried_start & ~set_start_);
  pending_close_ &= ~(half.carried_close & ~set_close_);
}

}  // namespace qh_model
