#pragma once

#include <cstdint>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "cov_bench.h"

namespace qh {

// the reset values with ENABLE set and the given threshold and hold
qh_model::BlankConfig enabled_blanking(unsigned threshold = 0x80, unsigned hold = 1);
// the three detector registers, written clear of a boundary and mirrored into the model
void write_blank(CovBench& bench, const qh_model::BlankConfig& config);

struct BlankCounts {
  uint64_t blanked = 0;
  uint64_t reseeds = 0;
  uint64_t outcome_blanked = 0;
};
// CNT_BLANKED, CNT_BLANK_RESEEDS and CNT_OUTCOME_BLANKED against the model once every event has settled
BlankCounts check_blank_counters(CovBench& bench);

// decisions of the bench's log whose counter events have reached the counter by a read handshake in
// the cycle given: beat 3 accepted at least 8 cycles earlier (interface document, section Event counters)
constexpr uint64_t kBlankCounterDelay = 8;
uint64_t logged(const CovBench& bench, qh_model::BlankDecision decision, uint64_t handshake);

// Reads of CNT_BLANKED and CNT_BLANK_RESEEDS in turn whenever the read port is free, each held after the
// run against the log at its own handshake cycle, so every decision is tied to its counter event.
class CounterWatch {
 public:
  CounterWatch(CovBench& bench, uint64_t interval = 64);
  CounterWatch(const CounterWatch&) = delete;
  CounterWatch& operator=(const CounterWatch&) = delete;
  void stop() { monitor_.reset(); }
  // every read against the log; returns the number of reads
  size_t check();

 private:
  struct Read {
    uint32_t address = 0;
    uint64_t handshake = kNever;
    uint32_t value = 0;
  };
  void sample(Harness& h);

  CovBench& bench_;
  uint64_t interval_;
  uint64_t next_ = 0;
  bool toggle_ = false;
  std::optional<size_t> active_;
  std::vector<Read> reads_;
  std::optional<ScopedMonitor> monitor_;
};

// A register write whose handshake falls in an exact cycle, so that it takes effect three cycles later
// (interface document, section AXI4-Lite), with the model's side placed in the event stream just ahead
// of the first boundary that sees it. seen_from is that boundary's earliest cycle: the effect cycle for
// the blanking registers, N_INT and CONTROL, one later for TABLE_COMMIT.
class TimedWrite {
 public:
  TimedWrite(CovBench& bench, uint32_t address, uint32_t data, uint64_t effect, uint64_t seen_from,
             std::function<void(qh_model::CovModel&)> model, std::function<void()> also = nullptr);
  TimedWrite(const TimedWrite&) = delete;
  TimedWrite& operator=(const TimedWrite&) = delete;
  bool done() const { return handshake_ != kNever && !bench_.h.axil.write_busy(); }
  // fails unless both halves were taken in the planned cycle and the write answered OKAY
  void check() const;

 private:
  CovBench& bench_;
  uint32_t address_, data_;
  uint64_t effect_, seen_from_;
  std::function<void(qh_model::CovModel&)> model_;
  std::function<void()> also_;
  uint64_t handshake_ = kNever;
  bool queued_ = false;
  ScopedMonitor monitor_;
};

// A register read whose address handshake falls in an exact cycle
class TimedRead {
 public:
  TimedRead(Harness& h, uint32_t address, uint64_t handshake);
  TimedRead(const TimedRead&) = delete;
  TimedRead& operator=(const TimedRead&) = delete;
  bool done() const { return value_.has_value(); }
  // fails unless the handshake came in the planned cycle
  uint32_t value() const;

 private:
  uint32_t address_;
  uint64_t planned_;
  uint64_t handshake_ = kNever;
  std::optional<uint32_t> value_;
  ScopedMonitor monitor_;
};

// the source holds the next sos until release, so that register writes fall clear of every boundary
class SosGate {
 public:
  explicit SosGate(Harness& h);
  ~SosGate();
  SosGate(const SosGate&) = delete;
  SosGate& operator=(const SosGate&) = delete;
  // returns once the source waits at an sos with the stream idle
  void hold(uint64_t max_cycles = 400000);
  void open_at(uint64_t cycle) { open_at_ = cycle; }
  void open() { open_at_ = 0; }

 private:
  Harness& h_;
  uint64_t open_at_ = 0;
};

// a MEASURED line for a figure that is printed, not held to a target
void report(Harness& h, const std::string& name, double value, const std::string& note = "");

// deterministic stimulus: uniform parts in [-amplitude, amplitude] from the seed, spectrum and channel
Vector noise_vector(uint64_t seed, uint64_t spectrum, unsigned channel, int amplitude);
// every input at the same value, so that the power is exactly 32 (re^2 + im^2)
Vector flat_vector(int re, int im);

}  // namespace qh
