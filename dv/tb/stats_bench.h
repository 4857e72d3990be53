#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "cov_bench.h"
#include "qh_model_stats.h"
#include "qh_regs.h"

namespace qh {

// the documents give no cycle count from a port event to its counter for these, so a record is only
// compared where the event is clear of its boundary by the bound
constexpr uint64_t kEventSlack = 64;
constexpr uint64_t kPassSlack = 1400;   // a close's outcome, counted from the hand-over that carries it
// a blanked snapshot or a re-seed reaches its counter this many cycles after its beat 3 is accepted
constexpr uint64_t kBlankEventDelay = 8;

struct StatsSeen {
  std::vector<uint64_t> beats;
  std::vector<uint8_t> strobes;
  uint64_t header_cycle = 0;   // AW of the first burst
  uint64_t last_response = 0;
  unsigned bursts = 0;
  unsigned next_beat = 0;
  bool masked = false;     // first burst sent with strobes off
  bool finished = false;   // status beat written
  int64_t due = -1;        // index into due()
};

struct CovSeen {
  unsigned slot = 0;
  uint64_t header_cycle = 0;
  uint64_t last_response = 0;
  bool masked = false;
  bool finished = false;
  bool truncated = false;
};

struct StatsCheck {
  unsigned records = 0;
  unsigned skipped = 0;
  unsigned timeouts = 0;
  unsigned loose_fields = 0;
};

class StatsBench {
 public:
  StatsBench(Harness& harness, CovBench& bench, uint64_t stats_base);
  ~StatsBench();
  StatsBench(const StatsBench&) = delete;
  StatsBench& operator=(const StatsBench&) = delete;

  Harness& h;
  CovBench& cov;
  const uint64_t base;

  void program_base();

  // a write of STATS_PERIOD, with the cycle it takes effect in taken from its response
  uint64_t write_period(unsigned period, bool clear_of_boundary = true);
  // the same for a write the test starts itself; the effect is recorded when the response rises
  void watch_period_write(unsigned period) { watched_ = period; }
  uint64_t last_effect() const { return periods_.empty() ? 0 : periods_.back().first; }

  // boundaries (index since the bench started) at which a record comes due
  std::vector<uint64_t> due() const;
  uint64_t boundary_cycle(uint64_t index) const { return boundaries_.at(index); }
  uint64_t boundaries() const { return boundaries_.size(); }

  // what the model cannot predict: commits seen at the beam output, discards, and skips by cause
  void commit(unsigned slot, uint64_t boundary, bool quiescent = false) {
    commits_.push_back({slot, boundary, true, quiescent});
  }
  void discard(unsigned slot) { commits_.push_back({slot, 0, false, false}); }
  void cov_skip(uint64_t earliest, uint64_t latest) { cov_skips_.push_back({earliest, latest}); }
  std::set<uint64_t> expected_skips;   // due boundaries whose record must be skipped
  bool allow_timeouts = false;
  unsigned columns = 4;   // SOLVER_COLUMNS and SOLVER_ALPHA as programmed
  double alpha = 4.0;
  // windows of noise alone, whose columns need not converge to eigenvectors
  bool noise_windows = false;
  qh_model::StatsTimeline extra;        // further counter events a test knows of

  std::vector<StatsSeen> records;
  std::vector<CovSeen> cov_records;

  // each record to the due boundary it was captured at
  void associate();
  // every record against the model; strict fails on a field the stimulus leaves open outside the solver
  StatsCheck check(bool strict);
  void check_reads();
  // the copy of each slot's last solve, from the latest record that holds it
  std::map<unsigned, qh_model::SolveValues> last_solves() const;
  // the close whose solve the latest record of the slot reports
  const qh_model::Close* solved_close(unsigned slot) const;
  // the latest record's lambdas, sigma^2 and rank of a slot against numpy eigh of the window's exact sums
  void check_eigen(unsigned slot);

  // expected record fields at a due boundary, with don't-care bits for what the model cannot place
  void expected(uint64_t boundary, qh_model::StatsState* low, qh_model::StatsState* high,
                std::vector<std::string>* loose) const;
  // every counter and clip counter once all events have settled, against AXI4-Lite reads
  void check_counter_reads();

  // ordinary register reads taken during a run, each against the model at its handshake cycle
  struct RegisterRead {
    uint32_t address = 0;
    uint32_t value = 0;
    uint64_t handshake = 0;
  };
  std::vector<RegisterRead> register_reads;
  // returns the reads the model pins exactly
  unsigned check_register_reads();

  std::function<void(const InBeat&, const IngestEvent&)> chained_accept;
  std::function<void(const WriteBurst&)> chained_write;

 private:
  struct SpectrumTimes {
    uint64_t sos = 0;
    uint64_t first_channel = kNever;
    uint64_t done = kNever;
    uint64_t abort = kNever;
  };
  struct Snapshot {
    std::array<qh_model::SlotStatus, qh_model::kStatsSlots> slots{};
    uint32_t spectrum = 0;
  };
  struct CommitSeen {
    unsigned slot;
    uint64_t boundary;
    bool applied;
    bool quiescent;
  };

  void accept(const InBeat& beat, const IngestEvent& event);
  void on_write(const WriteBurst& burst);
  void model_boundary(uint64_t index);
  void build(qh_model::StatsTimeline* timeline) const;

  std::vector<uint64_t> boundaries_;
  std::map<uint64_t, SpectrumTimes> spectra_;   // by the harness model's spectrum index
  uint64_t first_spectrum_ = 0;                   // that index at the bench's first boundary
  uint64_t current_ = kNever;
  std::vector<std::pair<uint64_t, int>> framing_;       // cycle, counter
  std::vector<std::pair<uint64_t, unsigned>> clips_;    // cycle, input
  std::vector<std::pair<uint64_t, unsigned>> periods_;  // effect cycle, period
  std::vector<Snapshot> snapshots_;
  std::vector<CommitSeen> commits_;
  std::vector<std::pair<uint64_t, uint64_t>> cov_skips_;
  std::vector<uint64_t> write_errors_;                  // response cycles
  std::map<unsigned, size_t> open_cov_;
  std::optional<size_t> open_stats_;
  std::optional<ScopedMonitor> monitor_;
  std::optional<unsigned> watched_;
};

// the binary32 solver values as a line of the log
std::string describe_solve(const qh_model::SolveValues& solve);

}  // namespace qh
