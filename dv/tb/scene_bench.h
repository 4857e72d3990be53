#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "cov_bench.h"

namespace qh {

using Steering = std::array<std::complex<double>, kInputs>;

// the scenario array: 4 rows of 8 inputs at half a wavelength, row-major
Steering steering(double u, double v);
// conventional beams at the scenario looks, magnitude 2047, with the shift of the rms rule
WeightSet conventional_weights();

// a source on generated spectra first to last
struct SteadySource {
  double u = 0, v = 0;
  double inr_db = 0;         // per element, against the lane's noise power
  bool noise_like = false;   // complex Gaussian amplitude, otherwise constant modulus
  uint64_t first = 0, last = kNever;
};

// DME pulse pairs at Poisson times. A pulse fills every spectrum it overlaps at the burst power, with a
// random phase in each, as the specification describes a burst.
struct PulsePairs {
  double u = 0, v = 0;
  double inr_db = 40;
  double pairs_per_second = 2700;
  double pulse_us = 3.5;
  double spacing_us = 12.0;
  uint64_t first = 0, last = kNever;
};

struct LaneSpec {
  std::vector<SteadySource> steady;
  std::vector<PulsePairs> pulses;
  double noise_power = 0;   // per element, quantization included; 0 takes it from the amplitude budget
  uint64_t seed = 1;        // times 1000, plus the test seed
  // Spectrum n carries generated spectrum n - origin. The spectra before the origin take the end of the
  // generated run, so that a lane delayed by a few periods sees the same window as the lane it copies.
  uint64_t origin = 0;
};

// one channel's input: the generated spectra, then the probe spectra, then zeros
class Lane {
 public:
  Lane(const std::string& stem, const LaneSpec& spec, uint64_t spectra, uint64_t probe_first);

  Vector at(uint64_t spectrum) const;
  const LaneSpec& spec() const { return spec_; }
  double noise_power() const { return noise_power_; }
  uint64_t probe_first() const { return probe_first_; }
  const std::string& stem() const { return stem_; }
  // spectra of the stream that carry a burst
  const std::set<uint64_t>& bursts() const { return bursts_; }
  uint64_t clipped_parts() const { return clipped_; }
  // the same samples without the pulses, for a comparison run
  LaneSpec without_pulses() const;
  // json, weights and probe files of the lane for the reference projector
  void write_files(const WeightSet& quiescent) const;

  static constexpr unsigned kProbeSpectra = 64;

 private:
  std::string stem_;
  LaneSpec spec_;
  double noise_power_ = 0;
  uint64_t probe_first_ = 0;
  std::vector<Vector> samples_;
  std::vector<Vector> probe_;
  std::set<uint64_t> bursts_;
  uint64_t clipped_ = 0;
};

// interferer power after over before, per beam, in dB, for weights in quiescent steps
std::array<double, kBeams> suppression_db(const WeightSet& quiescent, const WeightSet& projected, const Steering& a);
double look_gain_db(const WeightSet& quiescent, const WeightSet& projected, unsigned beam);

// Several lanes on one stream, each on its own channel and slot, with the quiescent sets loaded and
// every mapped slot exported. Outputs are held from the first close on, so that the banks read back
// can be added to the channels' histories before the output check.
class SceneRun {
 public:
  SceneRun(Harness& harness, uint64_t probe_first);

  Harness& h;
  CovBench bench;

  struct Slotted {
    unsigned channel = 0;
    unsigned slot = 0;
    std::unique_ptr<Lane> lane;
    WeightSet quiescent;
  };
  Slotted& add(unsigned channel, unsigned slot, const LaneSpec& spec, const std::string& name);
  // the samples of another lane without its pulses, delayed by origin spectra
  Slotted& add_copy(unsigned channel, unsigned slot, const Slotted& from, uint64_t origin, const std::string& name);
  const Slotted& lane(unsigned slot) const;

  void load_weights();
  // the solver registers come first, from the test
  void configure(unsigned nint = 1024, bool enable = true);
  void start(uint64_t hold_from, SourceRate rate = SourceRate::full, bool poll_overruns = false);
  uint64_t probe_first() const { return probe_first_; }
  uint64_t end() const { return probe_first_ + Lane::kProbeSpectra + 2; }

  // waits until CNT_SOLVES_DONE reaches the count and returns the slot's SLOT_RESULT
  uint32_t wait_solve(unsigned slot, uint32_t solves, uint64_t max_cycles = 200000);
  void finish();
  RecordSummary check_records();

  // the model's close of the window that ends just before window_end
  const qh_model::Close& close_of(unsigned slot, uint64_t window_end) const;
  // the bank that reproduces every probe output of the slot's channel, if any
  std::optional<WeightSet> probe_bank(unsigned slot);
  // true when every probe output of the slot's channel comes from the set
  bool probes_on(unsigned slot, const WeightSet& set) const;
  // the first held spectrum whose output of the slot's channel is not on its quiescent set
  std::optional<uint64_t> first_new_spectrum(unsigned slot) const;
  // new weight sets of the channels from their windows on, then the held spectra checked
  void add_version(unsigned slot, const WeightSet& set, uint64_t from) { versions_.push_back({slot, set, from}); }
  void check_held_outputs();

  struct Evaluation {
    unsigned columns = 4;
    double alpha = 4.0;
    unsigned rank = 0;
    std::optional<WeightSet> readback;
    bool probe_out = false;
    int nulled_sources = -1;
    std::optional<int> expect_rank;
  };
  // the reference projector on the model's exact sums of the window
  void evaluate(unsigned slot, uint64_t window_end, const Evaluation& evaluation, const std::string& tag);

 private:
  uint64_t probe_first_;
  void place(Slotted lane, const std::string& name);

  std::deque<Slotted> lanes_;
  struct Version {
    unsigned slot;
    WeightSet set;
    uint64_t from;
  };
  std::vector<Version> versions_;
};

std::string fixed(double value, int digits = 1);

}  // namespace qh
