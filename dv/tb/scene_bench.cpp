#include "scene_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <random>
#include <set>

#include "qh_regs.h"

namespace qh {

namespace {

constexpr double kSpectrumUs = 2.56;
constexpr double kAmplitudeBudget = 120.0;
constexpr int kProbeAmplitude = 100;

// beam looks as direction cosines, beam b at u = -0.3 + 0.2 (b % 4), v = -0.2 or 0.2
std::pair<double, double> look(unsigned beam) { return {-0.3 + 0.2 * (beam % 4), beam < 4 ? -0.2 : 0.2}; }

double power_of(double inr_db) { return std::pow(10.0, inr_db / 10.0); }

std::complex<double> effective(const Complex& weight, unsigned shift) {
  return std::complex<double>(weight.re, weight.im) / double(1u << shift);
}

}  // namespace

std::string fixed(double value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

Steering steering(double u, double v) {
  Steering a;
  for (unsigned i = 0; i < kInputs; ++i) {
    const double x = 0.5 * (i % 8), y = 0.5 * (i / 8);
    a[i] = std::polar(1.0, 2 * M_PI * (x * u + y * v));
  }
  return a;
}

WeightSet conventional_weights() {
  constexpr double kScale = 2047;
  // puts a full-band input of 60 rms near 2^12 rms at the output
  const unsigned shift = unsigned(std::clamp(std::lround(std::log2(kScale * 60.0 * std::sqrt(32.0) / 4096.0)), 0L, 15L));
  WeightSet set;
  for (unsigned b = 0; b < kBeams; ++b) {
    const auto [u, v] = look(b);
    const Steering a = steering(u, v);
    for (unsigned i = 0; i < kInputs; ++i)
      set.w[b][i] = {int(std::clamp(std::lround(kScale * a[i].real()), -2048L, 2047L)),
                     int(std::clamp(std::lround(kScale * a[i].imag()), -2048L, 2047L))};
    set.shift |= shift << (4 * b);
  }
  return set;
}

Lane::Lane(const std::string& stem, const LaneSpec& spec, uint64_t spectra, uint64_t probe_first)
    : stem_(stem), spec_(spec), probe_first_(probe_first) {
  std::mt19937_64 rng(spec.seed * 0x9e3779b97f4a7c15ull + 12345);
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  // the sources and five noise standard deviations fit the amplitude budget
  noise_power_ = spec.noise_power;
  if (noise_power_ <= 0) {
    double root = 5.0 / std::sqrt(2.0);
    for (const SteadySource& source : spec.steady) root += std::sqrt(power_of(source.inr_db));
    for (const PulsePairs& pulses : spec.pulses) root += std::sqrt(power_of(pulses.inr_db));
    noise_power_ = std::pow(kAmplitudeBudget / root, 2);
  }
  const double gaussian = std::sqrt(std::max(noise_power_ - 1.0 / 6.0, 0.0) / 2.0);

  std::vector<std::vector<std::complex<double>>> field(spectra, std::vector<std::complex<double>>(kInputs));
  for (auto& x : field)
    for (auto& sample : x) sample = gaussian * std::complex<double>(normal(rng), normal(rng));

  for (const SteadySource& source : spec.steady) {
    const Steering a = steering(source.u, source.v);
    const double amplitude = std::sqrt(power_of(source.inr_db) * noise_power_);
    for (uint64_t n = source.first; n < spectra && n <= source.last; ++n) {
      const std::complex<double> s =
          source.noise_like ? amplitude * std::complex<double>(normal(rng), normal(rng)) / std::sqrt(2.0)
                            : std::polar(amplitude, 2 * M_PI * unit(rng));
      for (unsigned i = 0; i < kInputs; ++i) field[n][i] += s * a[i];
    }
  }

  // pulse pairs; two pulses that overlap one spectrum fill it once
  std::set<uint64_t> generated;
  for (const PulsePairs& pulses : spec.pulses) {
    const Steering a = steering(pulses.u, pulses.v);
    const double amplitude = std::sqrt(power_of(pulses.inr_db) * noise_power_);
    const double start = double(pulses.first) * kSpectrumUs;
    const double stop = double(std::min<uint64_t>(pulses.last, spectra - 1) + 1) * kSpectrumUs;
    std::exponential_distribution<double> gap(pulses.pairs_per_second * 1e-6);
    std::set<uint64_t> filled;
    for (double t = start + gap(rng); t < stop; t += gap(rng))
      for (double onset : {t, t + pulses.spacing_us})
        for (uint64_t n = uint64_t(onset / kSpectrumUs); double(n) * kSpectrumUs < onset + pulses.pulse_us; ++n)
          if (n < spectra && n <= pulses.last) filled.insert(n);
    for (uint64_t n : filled) {
      const std::complex<double> s = std::polar(amplitude, 2 * M_PI * unit(rng));
      for (unsigned i = 0; i < kInputs; ++i) field[n][i] += s * a[i];
      generated.insert(n);
    }
  }

  samples_.resize(spectra);
  for (uint64_t n = 0; n < spectra; ++n)
    for (unsigned i = 0; i < kInputs; ++i) {
      auto part = [this](double value) {
        const long rounded = std::lround(value);
        if (rounded < -128 || rounded > 127) ++clipped_;
        return int(std::clamp(rounded, -128L, 127L));
      };
      samples_[n][i] = {part(field[n][i].real()), part(field[n][i].imag())};
    }

  std::uniform_int_distribution<int> probe_part(-kProbeAmplitude, kProbeAmplitude);
  probe_.resize(kProbeSpectra);
  for (Vector& x : probe_)
    for (Complex& sample : x) sample = {probe_part(rng), probe_part(rng)};

  for (uint64_t n : generated) bursts_.insert(n + spec_.origin < probe_first_ ? n + spec_.origin : n + spec_.origin - spectra);
}

Vector Lane::at(uint64_t spectrum) const {
  if (spectrum < probe_first_) {
    const uint64_t n = spectrum >= spec_.origin ? spectrum - spec_.origin : spectrum + samples_.size() - spec_.origin;
    return samples_[n];
  }
  if (spectrum < probe_first_ + kProbeSpectra) return probe_[spectrum - probe_first_];
  return Vector{};
}

LaneSpec Lane::without_pulses() const {
  LaneSpec spec = spec_;
  spec.noise_power = noise_power_;
  spec.pulses.clear();
  return spec;
}

void Lane::write_files(const WeightSet& quiescent) const {
  const std::string base = scenario_dir() + "/" + stem_;
  std::ofstream json(base + ".json");
  json << "{\"looks\": [";
  for (unsigned b = 0; b < kBeams; ++b) json << (b ? ", " : "") << "[" << look(b).first << ", " << look(b).second << "]";
  json << "], \"interferers\": [";
  bool first = true;
  auto source = [&](double u, double v, double inr) {
    json << (first ? "" : ", ") << "{\"u\": " << u << ", \"v\": " << v << ", \"inr_db\": " << inr << "}";
    first = false;
  };
  for (const SteadySource& steady : spec_.steady) source(steady.u, steady.v, steady.inr_db);
  for (const PulsePairs& pulses : spec_.pulses) source(pulses.u, pulses.v, pulses.inr_db);
  json << "], \"dead\": [], \"noise_power\": " << noise_power_ << "}\n";

  const std::vector<uint8_t> bytes = quiescent.to_host();
  std::ofstream(base + ".weights", std::ios::binary).write(reinterpret_cast<const char*>(bytes.data()), bytes.size());
  std::ofstream probe(base + ".probe", std::ios::binary);
  for (const Vector& x : probe_)
    for (const Complex& sample : x) {
      const int8_t parts[2] = {int8_t(sample.re), int8_t(sample.im)};
      probe.write(reinterpret_cast<const char*>(parts), 2);
    }
}

std::array<double, kBeams> suppression_db(const WeightSet& quiescent, const WeightSet& projected, const Steering& a) {
  std::array<double, kBeams> ratio;
  for (unsigned b = 0; b < kBeams; ++b) {
    std::complex<double> before = 0, after = 0;
    for (unsigned i = 0; i < kInputs; ++i) {
      before += std::conj(effective(quiescent.w[b][i], quiescent.shift_of(b))) * a[i];
      after += std::conj(effective(projected.w[b][i], projected.shift_of(b))) * a[i];
    }
    ratio[b] = 10 * std::log10(std::max(std::norm(after), 1e-300) / std::norm(before));
  }
  return ratio;
}

double look_gain_db(const WeightSet& quiescent, const WeightSet& projected, unsigned beam) {
  const auto [u, v] = look(beam);
  const Steering a = steering(u, v);
  std::complex<double> before = 0, after = 0;
  for (unsigned i = 0; i < kInputs; ++i) {
    before += std::conj(effective(quiescent.w[beam][i], quiescent.shift_of(beam))) * a[i];
    after += std::conj(effective(projected.w[beam][i], projected.shift_of(beam))) * a[i];
  }
  return 20 * std::log10(std::abs(after) / std::abs(before));
}

SceneRun::SceneRun(Harness& harness, uint64_t probe_first) : h(harness), bench(harness), probe_first_(probe_first) {
  bench.sample = [this](uint64_t spectrum, unsigned channel) {
    for (const Slotted& lane : lanes_)
      if (lane.channel == channel) return lane.lane->at(spectrum);
    return Vector{};
  };
}

SceneRun::Slotted& SceneRun::add(unsigned channel, unsigned slot, const LaneSpec& spec, const std::string& name) {
  Slotted lane;
  lane.channel = channel;
  lane.slot = slot;
  LaneSpec seeded = spec;
  seeded.seed = spec.seed * 1000 + h.seed();
  lane.lane = std::make_unique<Lane>(h.options().test + "_" + num(h.seed()) + "_" + name, seeded, probe_first_,
                                     probe_first_);
  place(std::move(lane), name);
  return lanes_.back();
}

SceneRun::Slotted& SceneRun::add_copy(unsigned channel, unsigned slot, const Slotted& from, uint64_t origin,
                                      const std::string& name) {
  Slotted lane;
  lane.channel = channel;
  lane.slot = slot;
  LaneSpec spec = from.lane->without_pulses();
  spec.origin = origin;
  lane.lane = std::make_unique<Lane>(h.options().test + "_" + num(h.seed()) + "_" + name, spec, probe_first_,
                                     probe_first_);
  place(std::move(lane), name);
  return lanes_.back();
}

void SceneRun::place(Slotted lane, const std::string& name) {
  for (const Slotted& other : lanes_)
    if (other.channel == lane.channel || other.slot == lane.slot) fail("lane " + name + " shares a channel or slot");
  lane.quiescent = conventional_weights();
  lane.lane->write_files(lane.quiescent);
  h.log("lane " + name + " on channel " + num(lane.channel) + ", slot " + num(lane.slot) + ": noise power " +
        fixed(lane.lane->noise_power(), 3) + ", " + num(lane.lane->bursts().size()) + " burst spectra, " +
        num(lane.lane->clipped_parts()) + " sample parts clipped");
  lanes_.push_back(std::move(lane));
}

const SceneRun::Slotted& SceneRun::lane(unsigned slot) const {
  for (const Slotted& lane : lanes_)
    if (lane.slot == slot) return lane;
  fail("no lane on slot " + num(slot));
}

void SceneRun::load_weights() {
  h.ring.setup(kRingBase, kRingEntries, kWeightBase);
  h.ring.enable(true);
  for (const Slotted& lane : lanes_) h.ring.load(lane.channel, lane.quiescent);
  require(h.ring.wait_drained(40000 + 4000 * lanes_.size()), "weight ring did not drain");
}

void SceneRun::configure(unsigned nint, bool enable) {
  if (nint != 1024) bench.write_nint(nint);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  uint32_t slots = 0;
  for (const Slotted& lane : lanes_) slots |= 1u << lane.slot;
  bench.export_setup(kExportBase, slots, 1);
  for (const Slotted& lane : lanes_) bench.map(lane.channel, lane.slot);
  bench.commit_table();
  if (enable) bench.enable(true);
}

void SceneRun::start(uint64_t hold_from, SourceRate rate, bool poll_overruns) {
  bench.on_boundary = [this, hold_from](uint64_t boundary) {
    if (boundary == hold_from) h.sink.check = false;
  };
  bench.start(rate, end(), poll_overruns);
}

uint32_t SceneRun::wait_solve(unsigned slot, uint32_t solves, uint64_t max_cycles) {
  if (!poll_until(h, [&] { return h.axil.read(QH_CNT_SOLVES_DONE) >= solves; }, max_cycles))
    fail("solve " + num(solves) + " did not finish within " + num(max_cycles) + " cycles");
  return h.axil.read(QH_SLOT_RESULT(slot));
}

void SceneRun::finish() { bench.finish(); }

RecordSummary SceneRun::check_records() {
  const RecordSummary summary = bench.check_records(true);
  h.log("records: " + num(summary.complete) + " complete, " + num(summary.truncated) + " truncated, " +
        num(summary.unmatched_due) + " missing");
  if (summary.unmatched_due || summary.truncated || summary.abandoned)
    fail("a covariance export was missing, truncated or abandoned");
  return summary;
}

const qh_model::Close& SceneRun::close_of(unsigned slot, uint64_t window_end) const {
  for (const qh_model::Close& close : bench.closes)
    if (close.slot == int(slot) && close.window_last + 1 == window_end) return close;
  fail("model has no close of slot " + num(slot) + " ending before spectrum " + num(window_end));
}

bool SceneRun::probes_on(unsigned slot, const WeightSet& set) const {
  const size_t held = h.sink.delivered.size();
  if (held < Lane::kProbeSpectra + 2) fail("probe spectra were not delivered");
  const Slotted& lane = this->lane(slot);
  for (unsigned n = 0; n < Lane::kProbeSpectra; ++n) {
    const auto want = channel_output(set, lane.lane->at(probe_first_ + n));
    const OutSpectrum& seen = h.sink.delivered[held - 2 - Lane::kProbeSpectra + n];
    for (unsigned m = 0; m < kOutBeatsPerChannel; ++m)
      if (seen.beats[lane.channel * kOutBeatsPerChannel + m] != want[m]) return false;
  }
  return true;
}

std::optional<uint64_t> SceneRun::first_new_spectrum(unsigned slot) const {
  const Slotted& lane = this->lane(slot);
  const uint64_t first_held = h.checker.matched() + h.checker.aborted() + h.checker.dropped();
  for (size_t n = 0; n < h.sink.delivered.size(); ++n) {
    const auto want = channel_output(lane.quiescent, lane.lane->at(first_held + n));
    for (unsigned m = 0; m < kOutBeatsPerChannel; ++m)
      if (h.sink.delivered[n].beats[lane.channel * kOutBeatsPerChannel + m] != want[m]) return first_held + n;
  }
  return std::nullopt;
}

std::optional<WeightSet> SceneRun::probe_bank(unsigned slot) {
  std::optional<WeightSet> found;
  for (unsigned bank = 0; bank < 2; ++bank) {
    const WeightSet set = read_bank(h, bank, slot);
    if (!probes_on(slot, set)) continue;
    if (found) fail("both projected banks of slot " + num(slot) + " reproduce the probe outputs");
    found = set;
    h.log("slot " + num(slot) + ": probe outputs come bit for bit from projected bank " + num(bank));
  }
  return found;
}

void SceneRun::check_held_outputs() {
  for (const Version& version : versions_) h.model.add_version(lane(version.slot).channel, version.set, version.from);
  h.sink.check = true;
  h.checker.check_pending(h);
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact, " + num(h.checker.dropped()) +
        " dropped");
}

void SceneRun::evaluate(unsigned slot, uint64_t window_end, const Evaluation& evaluation, const std::string& tag) {
  const Slotted& lane = this->lane(slot);
  const std::string base = scenario_dir() + "/" + lane.lane->stem();
  const qh_model::Record record = qh_model::expected_record(close_of(slot, window_end), 0);
  std::ofstream(base + "_" + tag + ".record", std::ios::binary)
      .write(reinterpret_cast<const char*>(record.beats.data()), 8 * record.beats.size());

  std::string arguments = "evaluate --dir " + scenario_dir() + " --stem " + lane.lane->stem() + " --record " + base +
                          "_" + tag + ".record --columns " + num(evaluation.columns) + " --rank " +
                          num(evaluation.rank) + " --no-target --name " + h.options().test;
  char alpha[32];
  std::snprintf(alpha, sizeof alpha, "%.10g", evaluation.alpha);
  arguments += std::string(" --alpha ") + alpha;
  if (evaluation.readback) {
    std::ofstream readback(base + "_" + tag + ".readback", std::ios::binary);
    for (const auto& beam : evaluation.readback->w)
      for (const Complex& weight : beam) {
        const uint32_t word = weight_window_word(weight);
        readback.write(reinterpret_cast<const char*>(&word), 4);
      }
    readback.write(reinterpret_cast<const char*>(&evaluation.readback->shift), 4);
    arguments += " --readback " + base + "_" + tag + ".readback";
  }
  if (evaluation.probe_out) {
    const size_t held = h.sink.delivered.size();
    std::ofstream outputs(base + "_" + tag + ".probe_out", std::ios::binary);
    for (size_t n = held - 2 - Lane::kProbeSpectra; n < held - 2; ++n)
      outputs.write(reinterpret_cast<const char*>(&h.sink.delivered[n].beats[lane.channel * kOutBeatsPerChannel]),
                    8 * kOutBeatsPerChannel);
    arguments += " --probe-out " + base + "_" + tag + ".probe_out";
  }
  if (evaluation.nulled_sources >= 0) arguments += " --nulled-sources " + num(evaluation.nulled_sources);
  if (evaluation.expect_rank) arguments += " --expect-rank " + num(*evaluation.expect_rank);
  run_python("dv/ref/qh_projector.py", arguments);
}

}  // namespace qh
