#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "qh_model_cov.h"

namespace qh {

// python scenario generators and the reference projector, run from the test
std::string scenario_dir();
void run_python(const std::string& script, const std::string& arguments);

// int8 sample file from the generators, [spectrum][column][input][re, im]
struct SampleFile {
  unsigned spectra = 0;
  unsigned columns = 0;
  std::vector<int8_t> bytes;

  void load(const std::string& path, unsigned columns_per_spectrum);
  Vector vector(unsigned spectrum, unsigned column) const;
};

// the quiescent set that a generator wrote to folder/stem.weights
WeightSet load_weight_set(const std::string& folder, const std::string& stem);

qh_model::Snapshot to_snapshot(const Vector& x);

// DME power per element over the noise power, one value a spectrum, from the generators' .pulses file
std::vector<float> load_pulses(const std::string& path);

// one decision of a detector, as the model made it in stream order
struct BlankSeen {
  uint64_t cycle = 0;      // beat 3 of the snapshot accepted on s_axis
  uint64_t boundary = 0;   // boundary index of the snapshot's spectrum
  unsigned channel = 0;
  int slot = 0;
  uint32_t power = 0;
  qh_model::BlankDecision decision = qh_model::BlankDecision::off;
};

// one export record as it landed in host memory
struct SeenRecord {
  unsigned slot = 0;
  std::vector<uint64_t> beats;
  std::vector<uint8_t> strobes;
  uint64_t header_cycle = 0;
  uint64_t spectrum = 0;   // boundary during which the header address was accepted
  bool finished = false;   // the status beat was written
  bool matched = false;
};

struct RecordSummary {
  uint64_t complete = 0;
  uint64_t truncated = 0;
  uint64_t abandoned = 0;
  uint64_t due = 0;
  uint64_t unmatched_due = 0;
};

enum class Abort { none, early_sos, channel_error };

// covariance model and export records alongside the harness
class CovBench {
 public:
  explicit CovBench(Harness& harness);
  ~CovBench();
  CovBench(const CovBench&) = delete;
  CovBench& operator=(const CovBench&) = delete;

  Harness& h;
  qh_model::CovModel model;

  // register writes, mirrored into the model in stream order
  void write_nint(unsigned nint);
  void enable(bool on);
  void map(unsigned channel, unsigned slot);
  void unmap(unsigned channel);
  void commit_table();
  void clip_limit(unsigned limit);
  void stale_limit(unsigned limit);
  // BLANK_CONTROL, BLANK_RUN and BLANK_FLOOR in that order, and BLANK_LIMIT
  void blank(const qh_model::BlankConfig& config);
  void blank_control(uint32_t value);
  void blank_run(unsigned limit);
  void blank_floor(uint32_t floor);
  void blank_limit(unsigned limit);
  void export_setup(uint64_t base, uint32_t slots, unsigned period);
  void export_enable(uint32_t slots);
  void export_period(unsigned period);
  // a write the test made itself, taken by the model at this point of the stream
  void host_event(std::function<void(qh_model::CovModel&)> action);

  // stimulus: one vector per channel of each pushed spectrum
  std::function<Vector(uint64_t spectrum, unsigned channel)> sample;
  std::map<uint64_t, std::pair<Abort, unsigned>> aborts;   // pushed spectrum -> kind, channel
  std::map<uint64_t, SourceRate> rate_at;                  // input rate from a boundary on
  std::set<uint64_t> strays;   // pushed spectra preceded by a channel 0 beat without sos (a missing sos)
  std::function<void(uint64_t boundary)> on_boundary;
  // after the model has taken a boundary, with its state in force for the spectrum it starts
  std::function<void(uint64_t boundary)> on_model_boundary;
  void start(SourceRate rate, uint64_t spectra, bool poll_overruns = false);
  // The model follows the solver itself. Commits are not seen at the ports, so both commit counters are
  // read once per spectrum, from poll_delay cycles after each boundary, and each commit is tied to its
  // boundary. Call before start().
  void track_solver(uint64_t poll_delay = 48);
  // whether the commit of a slot's solve writes a projected bank (false for a channel never loaded)
  std::function<bool(int slot)> commit_projected;
  struct CommitSeen {
    int slot = 0;
    uint64_t boundary = 0;
    bool applied = false;
  };
  std::vector<CommitSeen> commits;
  // every decision other than off, with the cycle of its beat 3
  std::vector<BlankSeen> blank_log;
  // cleared by a test whose host writes clear the blanking counters behind the model
  bool check_blank_counters = true;
  void stop_feeding() { spectra_to_push_ = pushed_; }
  uint64_t pushed() const { return pushed_; }

  // progress
  uint64_t boundaries() const { return boundary_cycles_.size(); }
  uint64_t boundary_cycle(uint64_t index) const { return boundary_cycles_.at(index); }
  bool wait_boundaries(uint64_t count, uint64_t max_cycles);
  // runs until the source is empty, then long enough for the last pass and export
  void finish(uint64_t settle_cycles = 6000);
  void pump();

  // closes from the model, in order
  std::vector<qh_model::Close> closes;
  std::vector<SeenRecord> records;
  RecordSummary check_records(bool final);
  std::function<void(const SeenRecord&, const qh_model::Close&)> on_record;
  // a remapped window's header may carry the generation at its start or at its close
  bool either_generation = false;
  bool overrun_at(uint64_t boundary) const {
    auto known = overrun_at_.find(boundary);
    return known != overrun_at_.end() && known->second;
  }

  // DUT counters against the model's, after finish()
  void check_outcome_counters();
  // every SLOT_STATUS word against the model's
  void check_slot_words();
  uint64_t export_base() const { return export_base_; }
  uint32_t acm_overruns_seen() const { return overruns_seen_; }

 private:
  struct Event {
    enum class Kind { boundary, channel, abort, host };
    explicit Event(Kind what) : kind(what) {}
    Kind kind;
    uint64_t index = 0;
    unsigned channel = 0;
    uint64_t cycle = 0;
    Vector x{};
    std::function<void(qh_model::CovModel&)> host;
  };

  bool feed(StreamSource& source);
  void accept(const InBeat& beat, const IngestEvent& event);
  void monitor();
  void on_write(const WriteBurst& burst);
  bool compare(SeenRecord& record, const qh_model::Close& close);

  std::deque<Event> events_;
  std::vector<uint64_t> boundary_cycles_;
  std::map<uint64_t, bool> overrun_at_;   // boundary index -> no free half
  struct PollRead {
    uint32_t address;
    uint64_t delay;
  };
  void poll_result(uint32_t address, uint32_t value);

  bool poll_ = false;
  bool track_ = false;
  std::vector<PollRead> poll_reads_;
  size_t poll_step_ = 0;
  bool poll_active_ = false;
  uint64_t poll_index_ = 0;
  uint64_t next_poll_ = 0;
  uint32_t overruns_seen_ = 0;
  uint64_t commit_poll_delay_ = 48;
  uint32_t applied_seen_ = 0;
  uint32_t discarded_seen_ = 0;
  uint32_t applied_now_ = 0;
  std::map<uint64_t, int> commit_at_;   // boundary index -> 0 none, 1 applied, 2 discarded

  uint64_t pushed_ = 0;
  uint64_t spectra_to_push_ = 0;
  Vector assembling_{};

  bool model_in_spectrum_ = false;
  bool model_aborted_ = false;
  uint64_t model_index_ = 0;

  uint64_t export_base_ = 0;
  bool export_configured_ = false;
  std::map<unsigned, size_t> open_record_;   // slot -> index in records
  std::optional<ScopedMonitor> monitor_;
};

}  // namespace qh
