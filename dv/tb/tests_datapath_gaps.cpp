#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "cov_bench.h"
#include "forked_run.h"
#include "qh_model_stats.h"
#include "qh_regs.h"

using namespace qh;

namespace {

bool poll(Harness& h, uint32_t address, const std::function<bool(uint32_t)>& done, uint64_t max_cycles) {
  const uint64_t limit = h.cycle() + max_cycles;
  while (h.cycle() < limit) {
    if (done(h.axil.read(address))) return true;
    h.step(256);
  }
  return false;
}

void check_clip_counters(Harness& h) {
  for (unsigned i = 0; i < kInputs; ++i) expect_register(h, QH_CLIP_COUNT(i), h.model.clips[i], "CLIP_COUNT " + num(i));
}

void check_frame_counters(Harness& h) {
  expect_register(h, QH_CNT_FRAME_EARLY_SOS, h.model.frame_errors[unsigned(FrameError::early_sos)], "CNT_FRAME_EARLY_SOS");
  expect_register(h, QH_CNT_FRAME_MISSING_SOS, h.model.frame_errors[unsigned(FrameError::missing_sos)],
         "CNT_FRAME_MISSING_SOS");
  expect_register(h, QH_CNT_FRAME_CHANNEL, h.model.frame_errors[unsigned(FrameError::channel)], "CNT_FRAME_CHANNEL");
}

// export and outcome counters against the records seen and the covariance model
void check_export_counters(CovBench& bench, const RecordSummary& summary) {
  bench.check_outcome_counters();
  expect_register(bench.h, QH_CNT_EXPORT_DONE, summary.complete + summary.truncated, "CNT_EXPORT_DONE");
  expect_register(bench.h, QH_CNT_EXPORT_TRUNCATED, summary.truncated, "CNT_EXPORT_TRUNCATED");
  expect_register(bench.h, QH_CNT_EXPORT_SKIPPED, summary.unmatched_due, "CNT_EXPORT_SKIPPED");
  expect_register(bench.h, QH_CNT_WRITE_ERRORS, 0, "CNT_WRITE_ERRORS");
}

// slot k's records in slot order, each written in the spectrum after its window
void check_close_order(CovBench& bench, unsigned nint, const std::vector<unsigned>& slots) {
  const unsigned period = nint / 32;
  std::vector<const SeenRecord*> ordered;
  for (const SeenRecord& record : bench.records) ordered.push_back(&record);
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const SeenRecord* a, const SeenRecord* b) { return a->header_cycle < b->header_cycle; });
  if (ordered.size() != slots.size())
    fail(num(ordered.size()) + " export records, expected " + num(slots.size()));
  for (size_t n = 0; n < ordered.size(); ++n) {
    const uint64_t last = uint64_t(slots[n]) * period + nint - 1;
    if (ordered[n]->slot != slots[n])
      fail("record " + num(n) + " is for slot " + num(ordered[n]->slot) + ", expected slot " + num(slots[n]));
    if (ordered[n]->spectrum != last + 1)
      fail("record of slot " + num(slots[n]) + " written in spectrum " + num(ordered[n]->spectrum) +
           ", its window ends in spectrum " + num(last));
  }
}

// scaling rule written out with a floor division, apart from the model
int64_t rounded(int64_t sum, unsigned shift) {
  if (shift == 0) return sum;
  const int64_t step = int64_t(1) << shift;
  const int64_t biased = sum + step / 2;
  int64_t quotient = biased / step;
  if (biased % step != 0 && biased < 0) --quotient;
  return quotient;
}

int64_t scale_part(int64_t sum, unsigned shift) { return std::clamp<int64_t>(rounded(sum, shift), -32768, 32767); }

const Complex kWeightCorners[kBeams] = {{-2048, -2048}, {2047, 2047}, {-2048, 2047}, {2047, -2048},
                                        {-2048, 0},     {0, -2048},   {2047, 0},     {0, 2047}};
const Complex kSampleCorners[4] = {{-128, -128}, {127, 127}, {-128, 127}, {127, -128}};

}  // namespace

// Every input of a channel carries one corner sample and every weight of a beam one corner weight,
// so the channel sums reach +-2^24 and each corner meets every shift. Spectra 8 to 11 take random
// corner samples per input.
QH_TEST(beam_full_scale_corners, 2000000) {
  constexpr unsigned kCornerSpectra = 8, kSpectra = 12;
  h.ring.setup(kRingBase, 16, kWeightBase);
  h.ring.enable(true);
  for (unsigned c = 0; c < kChannels; ++c) {
    WeightSet set;
    for (unsigned b = 0; b < kBeams; ++b) {
      set.w[b].fill(kWeightCorners[b]);
      set.shift |= ((c + b) % 16) << (4 * b);
    }
    h.ring.load(c, set);
  }
  require(h.ring.wait_drained(200000), "weight ring did not drain");

  auto corner = [](unsigned spectrum, unsigned channel) { return (channel / 16 + spectrum) % 4; };
  std::vector<Spectrum> sent(kSpectra);
  for (unsigned n = 0; n < kSpectra; ++n) {
    for (unsigned c = 0; c < kChannels; ++c)
      for (unsigned i = 0; i < kInputs; ++i)
        sent[n][c][i] = n < kCornerSpectra ? kSampleCorners[corner(n, c)] : kSampleCorners[h.rng()() % 4];
  }
  h.sink.check = false;
  h.source.set_rate(SourceRate::full);
  for (const Spectrum& spectrum : sent) h.source.push_spectrum(spectrum);
  if (!h.wait([&] { return h.sink.delivered.size() == kSpectra; }, 200000))
    fail(num(h.sink.delivered.size()) + " spectra delivered of " + num(kSpectra));

  // corner spectra against the rule, y = 32 conj(w) x on each part
  unsigned positive = 0, negative = 0, at_limit = 0;
  std::set<std::pair<unsigned, unsigned>> combinations;
  for (unsigned n = 0; n < kCornerSpectra; ++n) {
    const OutSpectrum& seen = h.sink.delivered[n];
    if (seen.beats.size() != kOutBeatsPerSpectrum) fail("spectrum " + num(n) + " has " + num(seen.beats.size()) + " beats");
    for (unsigned c = 0; c < kChannels; ++c) {
      const Complex x = kSampleCorners[corner(n, c)];
      for (unsigned b = 0; b < kBeams; ++b) {
        const Complex w = kWeightCorners[b];
        const unsigned shift = (c + b) % 16;
        const int64_t re = 32 * (int64_t(w.re) * x.re + int64_t(w.im) * x.im);
        const int64_t im = 32 * (int64_t(w.re) * x.im - int64_t(w.im) * x.re);
        const Complex want{int32_t(scale_part(re, shift)), int32_t(scale_part(im, shift))};
        const uint64_t beat = seen.beats[c * kOutBeatsPerChannel + b / 2];
        const uint32_t half = uint32_t(beat >> (32 * (b % 2)));
        const Complex got{int16_t(half & 0xffff), int16_t(half >> 16)};
        if (got != want)
          fail("spectrum " + num(n) + " channel " + num(c) + " beam " + num(b) + " shift " + num(shift) + ": (" +
               num(got.re) + ", " + num(got.im) + "), expected (" + num(want.re) + ", " + num(want.im) + ") from sums " +
               num(re) + ", " + num(im));
        for (int64_t part : {re, im}) {
          positive += rounded(part, shift) > 32767;
          negative += rounded(part, shift) < -32768;
          at_limit += std::abs(part) == (int64_t(1) << 24);
        }
        combinations.insert({b * 4 + corner(n, c), shift});
      }
    }
  }
  h.log("corner parts saturated high " + num(positive) + ", low " + num(negative) + ", at 2^24 " + num(at_limit));
  if (combinations.size() != kBeams * 4 * 16) fail("only " + num(combinations.size()) + " corner and shift pairs met");
  if (!positive || !negative || !at_limit) fail("a saturation case was not reached");

  // every spectrum bit-exact against the model, and every sample is at full scale, so every one clips
  h.sink.check = true;
  h.checker.check_pending(h);
  if (h.checker.matched() != kSpectra) fail(num(h.checker.matched()) + " spectra matched the model of " + num(kSpectra));
  check_clip_counters(h);
  for (unsigned i = 0; i < kInputs; ++i)
    if (h.model.clips[i] != kSpectra * kChannels) fail("model clip count of input " + num(i) + " is not every sample");
  h.measure("full_scale_corner_spectra", double(h.checker.matched()), num(kSpectra), h.checker.matched() == kSpectra);
}

namespace {

// The window carries its stimulus on the first and the last spectrum of each 32-spectrum period,
// which are kept whole, and every other spectrum of the period is cut after channel 0 or carries
// zero on the nulled channel. Snapshot m of those 64 is the sum over 32 directions k of
// A_k W_k(m) u_k, where W_k is the Walsh sequence of index k + 1 over the 64 snapshots and u_k a
// column of a 32-point Hadamard matrix with its rows scrambled. Both sets are orthogonal, so
// R = 64 sum of |A_k|^2 u_k u_k^H exactly, with eigenvalues 2048 |A_k|^2. Directions 0 to 3 are
// the interferers, 225, 64, 16 and 4 times the noise eigenvalue. The eigenvectors are kept off
// the input axes, because the solver's +-1 start vectors can give two axis-aligned eigenvectors
// the same mixture, and eight iterations then do not separate them.
constexpr unsigned kWalshNint = 1024;
constexpr unsigned kWalshPeriod = 32;
constexpr unsigned kWalshSnapshots = 2 * kWalshNint / kWalshPeriod;
const int kAmplitude[4] = {30, 16, 8, 4};
constexpr int kNoiseAmplitude = 2;

int amplitude_of(unsigned direction) { return direction < 4 ? kAmplitude[direction] : kNoiseAmplitude; }

int direction_sign(unsigned input, unsigned direction) {
  const unsigned row = (11 * input + 5) % 32;
  const int scramble = (0x2c5e91b3u >> input) & 1 ? -1 : 1;
  return scramble * (__builtin_popcount(row & direction) % 2 ? -1 : 1);
}

bool period_edge(uint64_t spectrum) {
  return spectrum % kWalshPeriod == 0 || spectrum % kWalshPeriod == kWalshPeriod - 1;
}

Vector walsh_vector(uint64_t position) {
  const unsigned n = unsigned(position % kWalshNint);
  if (!period_edge(n)) return Vector{};
  const unsigned m = 2 * (n / kWalshPeriod) + (n % kWalshPeriod != 0);
  Vector x;
  for (unsigned i = 0; i < kInputs; ++i) {
    int re = 0, im = 0;
    for (unsigned k = 0; k < kInputs; ++k) {
      const int term = (__builtin_popcount((k + 1) & m) % 2 ? -1 : 1) * amplitude_of(k) * direction_sign(i, k);
      // a quarter turn per direction, which R does not see
      switch (k % 4) {
        case 0: re += term; break;
        case 1: im += term; break;
        case 2: re -= term; break;
        default: im -= term; break;
      }
    }
    x[i] = {re, im};
  }
  return x;
}

// outside the windows that are solved, every spectrum carries its period's first snapshot, so
// that the output tells the weight sets apart
Vector walsh_held(uint64_t position) { return walsh_vector(position - position % kWalshPeriod); }

// spectra that are not at a period edge and not kept whole are cut after channel 0
void cut_spectra(CovBench& bench, uint64_t spectra, const std::function<bool(uint64_t)>& whole) {
  for (uint64_t s = 0; s < spectra; ++s)
    if (!period_edge(s) && !whole(s)) bench.aborts[s] = {Abort::early_sos, 1};
}

struct RankCase {
  unsigned slot;
  unsigned columns;
  unsigned max_iter;
  uint32_t tolerance;   // units of 2^-16
  uint32_t alpha;       // unsigned 8.8
};

double eigenvalue(unsigned direction) {
  return 32.0 * kWalshSnapshots * amplitude_of(direction) * amplitude_of(direction);
}

// the rank rule on the exact eigenvalues
unsigned expected_rank(const RankCase& setting) {
  double trace = 0, kept = 0;
  for (unsigned k = 0; k < kInputs; ++k) trace += eigenvalue(k);
  for (unsigned k = 0; k < setting.columns; ++k) kept += eigenvalue(k);
  const double sigma2 = (trace - kept) / (32.0 - setting.columns);
  unsigned rank = 0;
  for (unsigned k = 0; k < setting.columns; ++k)
    rank += eigenvalue(k) > 0 && eigenvalue(k) > setting.alpha / 256.0 * sigma2;
  return rank;
}

unsigned rank_channel(unsigned slot) { return 40 + 9 * slot; }

// w' = w - sum over k < rank of u_k (u_k^H w) / 32, requantized by the projector's rule, each part
// within one step
void check_projection(Harness& h, const WeightSet& seen, const WeightSet& base, unsigned rank, const std::string& name) {
  unsigned exact = 0;
  for (unsigned b = 0; b < kBeams; ++b) {
    std::vector<std::complex<double>> projected(kInputs);
    for (unsigned i = 0; i < kInputs; ++i) projected[i] = {double(base.w[b][i].re), double(base.w[b][i].im)};
    for (unsigned k = 0; k < rank; ++k) {
      std::complex<double> coefficient = 0;
      for (unsigned i = 0; i < kInputs; ++i) coefficient += double(direction_sign(i, k)) * projected[i];
      for (unsigned i = 0; i < kInputs; ++i) projected[i] -= double(direction_sign(i, k)) * coefficient / 32.0;
    }
    double peak = 0;
    for (const auto& value : projected) peak = std::max({peak, std::abs(value.real()), std::abs(value.imag())});
    const int bits = peak * 256 >= 1 ? int(std::floor(std::log2(peak * 256))) + 1 : 0;
    const int shift = int(base.shift_of(b));
    const int want_shift = bits ? std::clamp(shift + 19 - bits, 0, 15) : shift;
    const double margin = std::abs(std::log2(peak * 256) - std::round(std::log2(peak * 256)));
    if (int(seen.shift_of(b)) != want_shift && margin > 1e-3)
      fail(name + ": beam " + num(b) + " bank shift " + num(seen.shift_of(b)) + ", expected " + num(want_shift));
    const double scale = std::ldexp(1.0, int(seen.shift_of(b)) - shift);
    for (unsigned i = 0; i < kInputs; ++i) {
      const double re = std::clamp(projected[i].real() * scale, -2048.0, 2047.0);
      const double im = std::clamp(projected[i].imag() * scale, -2048.0, 2047.0);
      const Complex got = seen.w[b][i];
      if (std::abs(got.re - re) > 1.0 || std::abs(got.im - im) > 1.0)
        fail(name + ": projected beam " + num(b) + " input " + num(i) + " (" + num(got.re) + ", " + num(got.im) +
             "), expected (" + std::to_string(re) + ", " + std::to_string(im) + ") within one step");
      exact += std::abs(got.re - re) <= 0.5 && std::abs(got.im - im) <= 0.5;
    }
  }
  h.log(name + ": projected bank within one step of the exact projection, " + num(exact) + " of 256 weights nearest");
}

// warm-start column k against c u_k / sqrt(32) with |c| = 1, elements m * 2^-14
void check_warm_start(Harness& h, const RankCase& setting, const std::string& name) {
  // a loop ended by the tolerance leaves its columns less settled than its eigenvalues
  const bool settled = setting.tolerance == 0;
  for (unsigned k = 0; k < setting.columns; ++k) {
    std::vector<std::complex<double>> q(kInputs);
    for (unsigned i = 0; i < kInputs; ++i) {
      const uint32_t word = h.axil.read(QH_WARM_Q_BASE + 4 * (setting.slot * 128 + k * 32 + i));
      q[i] = std::complex<double>(int16_t(word & 0xffff), int16_t(word >> 16)) / 16384.0;
    }
    std::complex<double> c = 0;
    for (unsigned i = 0; i < kInputs; ++i) c += double(direction_sign(i, k)) * q[i] / std::sqrt(32.0);
    double residual = 0;
    for (unsigned i = 0; i < kInputs; ++i) residual += std::norm(q[i] - c * double(direction_sign(i, k)) / std::sqrt(32.0));
    residual = std::sqrt(residual);
    h.log(name + ": warm-start column " + num(k) + " |c| " + std::to_string(std::abs(c)) + ", residual " +
          std::to_string(residual));
    if (std::abs(std::abs(c) - 1.0) > (settled ? 0.01 : 0.1) || residual > (settled ? 0.01 : 0.3))
      fail(name + ": warm-start column " + num(k) + " is not the eigenvector of direction " + num(k));
  }
}

void program_solver(Harness& h, const RankCase& setting) {
  write_solver(h, setting.columns, setting.max_iter, setting.tolerance, 1, setting.alpha);
}

uint32_t bank_shift_address(unsigned bank, unsigned slot) { return QH_BANK_SHIFT_BASE + 4 * (bank * 32 + slot); }

unsigned status_field(uint32_t word, uint32_t mask, unsigned shift) { return (word & mask) >> shift; }

// FAIL_COUNT of the slot, STALE_SLOTS, the STALE interrupt and the counters against the covariance model,
// which must have taken every close the design has carried out. Only this slot may go stale, and STALE
// must be the only enabled interrupt.
uint32_t check_failures(CovBench& bench, unsigned slot, const std::string& step) {
  Harness& h = bench.h;
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(slot));
  const unsigned failures = status_field(status, QH_SLOT_STATUS_FAIL_COUNT_MASK, QH_SLOT_STATUS_FAIL_COUNT_SHIFT);
  const unsigned modelled = bench.model.failure_count(int(slot));
  const qh_model::Counters& model = bench.model.counters();
  h.log(step + ": SLOT_STATUS " + hex(status) + ", model FAIL_COUNT " + num(modelled) + ", stale events " +
        num(model.stale_events));
  if (failures != modelled) fail(step + ": FAIL_COUNT " + num(failures) + ", model " + num(modelled));
  const bool stale = model.stale_events != 0;
  expect_register(h, QH_STALE_SLOTS, stale ? 1u << slot : 0u, step + ": STALE_SLOTS");
  const bool flagged = h.axil.read(QH_IRQ_STATUS) & QH_IRQ_STALE_MASK;
  if (flagged != stale || h.irq.level() != stale)
    fail(step + ": IRQ_STATUS.STALE " + num(flagged) + " and irq " + num(h.irq.level()) + ", model " + num(stale));
  bench.check_outcome_counters();
  expect_register(h, QH_CNT_COMMITS_APPLIED, model.commits_applied, step + ": CNT_COMMITS_APPLIED");
  expect_register(h, QH_CNT_COMMITS_DISCARDED, model.commits_discarded, step + ": CNT_COMMITS_DISCARDED");
  return status;
}

// the solver setting, one enabled interrupt, a clip limit where given and the stale limit, then the
// slot mapped and the stream enabled
void setup_stale_slot(CovBench& bench, const RankCase& setting, unsigned channel, uint32_t irq,
                      unsigned stale_limit, std::optional<unsigned> clip_limit = std::nullopt) {
  program_solver(bench.h, setting);
  bench.h.axil.write(QH_IRQ_ENABLE, irq);
  if (clip_limit) bench.clip_limit(*clip_limit);
  bench.stale_limit(stale_limit);
  bench.map(channel, setting.slot);
  bench.commit_table();
  bench.enable(true);
}

// the set on the channel through a fresh 16-entry ring, drained before the stream starts
unsigned load_quiescent(Harness& h, unsigned channel, const WeightSet& quiescent) {
  h.ring.setup(kRingBase, 16, kWeightBase);
  h.ring.enable(true);
  const unsigned version = h.ring.load(channel, quiescent);
  require(h.ring.wait_drained(40000), "weight ring did not drain");
  return version;
}

// the model's solver busy at every boundary after one and before the other
void model_busy_between(CovBench& bench, uint64_t after, uint64_t before) {
  bench.on_model_boundary = [&bench, after, before](uint64_t boundary) {
    bench.model.set_solver_busy(boundary > after && boundary < before);
  };
}

// no commit yet, and the slot stale on bank 0 after one overrun
uint32_t check_overrun_pending(Harness& h, unsigned slot, const std::string& when) {
  expect_register(h, QH_CNT_COMMITS_APPLIED, 0, "CNT_COMMITS_APPLIED");
  expect_register(h, QH_STALE_SLOTS, 1u << slot, "STALE_SLOTS");
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(slot));
  h.log("SLOT_STATUS " + when + " " + hex(status));
  if (status & (QH_SLOT_STATUS_USE_PROJECTED_MASK | QH_SLOT_STATUS_ACTIVE_BANK_MASK))
    fail("slot went projected or left bank 0 before the meeting");
  if (status_field(status, QH_SLOT_STATUS_FAIL_COUNT_MASK, QH_SLOT_STATUS_FAIL_COUNT_SHIFT) != 1)
    fail("FAIL_COUNT is not 1 after the overrun");
  if (status_field(status, QH_SLOT_STATUS_LAST_OUTCOME_MASK, QH_SLOT_STATUS_LAST_OUTCOME_SHIFT) != QH_OUTCOME_OVERRUN)
    fail("LAST_OUTCOME is not overrun");
  return status;
}

// the output drained, with every spectrum of the channel on the given version
void check_channel_version(Harness& h, unsigned channel, unsigned version) {
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  for (const auto& [key, spectra] : h.checker.version_use)
    if (key.first == channel && key.second != version)
      fail("channel ran " + num(spectra) + " spectra on version " + num(key.second));
}

}  // namespace

// Five slots, 64 spectra apart, each solved under its own columns, iteration limit, tolerance and
// alpha. The exact eigenvalues give the rank and the kept mask, the exact eigenvectors the
// projection and the warm start.
QH_TEST(solver_rank_threshold, 1000000) {
  const std::vector<RankCase> cases = {
      {0, 4, 8, 0, 896},       // alpha 3.5, rank 4
      {2, 4, 10, 0, 2560},     // alpha 10, rank 3
      {4, 2, 8, 0, 9728},      // alpha 38 against ratios 140.6 and 40, rank 2
      {6, 3, 13, 0, 3584},     // alpha 14 against ratio 14.5 for direction 2, rank 3
      {8, 4, 30, 1024, 64000}, // alpha 250, rank 0, tolerance 2^-6 ends the loop early
  };
  CovBench bench(h);
  std::map<unsigned, WeightSet> quiescent;
  h.ring.setup(kRingBase, 16, kWeightBase);
  h.ring.enable(true);
  for (const RankCase& setting : cases) {
    quiescent[setting.slot] = random_weight_set(h.rng(), 2048, 0, 15);
    h.ring.load(rank_channel(setting.slot), quiescent[setting.slot]);
  }
  require(h.ring.wait_drained(60000), "weight ring did not drain");

  std::map<unsigned, unsigned> slot_of;
  for (const RankCase& setting : cases) slot_of[rank_channel(setting.slot)] = setting.slot;
  bench.sample = [slot_of](uint64_t spectrum, unsigned channel) {
    auto found = slot_of.find(channel);
    if (found == slot_of.end()) return Vector{};
    const uint64_t start = found->second * kWalshNint / 32;
    const uint64_t position = spectrum + kWalshNint - start;
    return spectrum < start + kWalshNint ? walsh_vector(position) : walsh_held(position);
  };

  uint32_t mapped = 0;
  for (const RankCase& setting : cases) mapped |= 1u << setting.slot;
  program_solver(h, cases[0]);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, mapped, 1);
  for (const RankCase& setting : cases) bench.map(rank_channel(setting.slot), setting.slot);
  bench.commit_table();
  bench.enable(true);
  h.sink.check = false;
  // whole spectra from the first close on, which give each solve and its checks their time
  const uint64_t spectra = kWalshNint + 8 * 32 + 130;
  cut_spectra(bench, spectra, [](uint64_t spectrum) { return spectrum >= kWalshNint; });
  bench.start(SourceRate::full, spectra);

  for (size_t n = 0; n < cases.size(); ++n) {
    const RankCase& setting = cases[n];
    const uint64_t close = kWalshNint + uint64_t(setting.slot) * 32;
    const std::string name = "slot " + num(setting.slot);
    if (!bench.wait_boundaries(close + 8, 1500000)) fail("stream stalled before the close of " + name);
    if (n + 1 < cases.size()) program_solver(h, cases[n + 1]);
    if (!poll(h, QH_CNT_COMMITS_APPLIED, [n](uint32_t value) { return value >= n + 1; }, 120000))
      fail(name + ": no commit within 120,000 cycles of the close");

    const uint32_t result = h.axil.read(QH_SLOT_RESULT(setting.slot));
    const unsigned rank = result & QH_SLOT_RESULT_RANK_MASK;
    const unsigned iterations = (result & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT;
    const unsigned kept = (result & QH_SLOT_RESULT_KEPT_MASK) >> QH_SLOT_RESULT_KEPT_SHIFT;
    const unsigned want_rank = expected_rank(setting);
    h.log(name + ": columns " + num(setting.columns) + " alpha " + num(setting.alpha) + "/256 max_iter " +
          num(setting.max_iter) + " tolerance " + num(setting.tolerance) + ", SLOT_RESULT rank " + num(rank) +
          " kept " + num(kept) + " iterations " + num(iterations) + ", expected rank " + num(want_rank));
    if (!(result & QH_SLOT_RESULT_VALID_MASK)) fail(name + ": SLOT_RESULT not valid");
    if (kept != (1u << setting.columns) - 1) fail(name + ": kept mask " + num(kept) + ", expected every column");
    if (rank != want_rank) fail(name + ": rank " + num(rank) + ", expected " + num(want_rank));
    if (setting.tolerance == 0 && iterations != setting.max_iter)
      fail(name + ": " + num(iterations) + " iterations with tolerance 0, expected " + num(setting.max_iter));
    if (setting.tolerance != 0 && (iterations < 2 || iterations >= setting.max_iter))
      fail(name + ": " + num(iterations) + " iterations, expected convergence before " + num(setting.max_iter));

    // the first projected commit goes to bank 1, rank 0 returns to quiescent
    const uint32_t status = h.axil.read(QH_SLOT_STATUS(setting.slot));
    const bool projected = status & QH_SLOT_STATUS_USE_PROJECTED_MASK;
    const unsigned bank = (status & QH_SLOT_STATUS_ACTIVE_BANK_MASK) >> QH_SLOT_STATUS_ACTIVE_BANK_SHIFT;
    if (projected != (want_rank > 0) || bank != (want_rank > 0 ? 1u : 0u))
      fail(name + ": USE_PROJECTED " + num(projected) + " ACTIVE_BANK " + num(bank) + " after a rank " +
           num(want_rank) + " commit");
    if (want_rank > 0) {
      const WeightSet seen = read_bank(h, 1, setting.slot);
      check_projection(h, seen, quiescent[setting.slot], want_rank, name);
      h.model.add_version(rank_channel(setting.slot), seen, close);
    }
    check_warm_start(h, setting, name);
    if (bench.boundaries() >= close + 63) fail(name + ": checks of the solve ran into the next close");
  }

  bench.finish();
  const RecordSummary summary = bench.check_records(true);
  if (summary.complete != cases.size()) fail(num(summary.complete) + " complete records, expected " + num(cases.size()));
  for (const qh_model::Close& close : bench.closes) {
    if (!(mapped >> close.slot & 1)) continue;
    for (int i = 0; i < 32; ++i)
      for (int j = i; j < 32; ++j) {
        int64_t want = 0;
        for (unsigned k = 0; k < kInputs; ++k)
          want += int64_t(kWalshSnapshots) * amplitude_of(k) * amplitude_of(k) * direction_sign(i, k) * direction_sign(j, k);
        const qh_model::Entry& entry = close.sums[qh_model::tri_index(i, j)];
        if (entry.re != want || entry.im != 0)
          fail("stimulus: slot " + num(close.slot) + " entry (" + num(i) + ", " + num(j) + ") is not " + num(want));
      }
  }
  check_export_counters(bench, summary);
  expect_register(h, QH_CNT_SOLVES_DONE, cases.size(), "CNT_SOLVES_DONE");
  expect_register(h, QH_CNT_COMMITS_APPLIED, cases.size(), "CNT_COMMITS_APPLIED");

  // every nulled channel ends on its read-back bank, switching once
  h.sink.check = true;
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  for (const RankCase& setting : cases) {
    const unsigned channel = rank_channel(setting.slot);
    const unsigned newest = unsigned(h.model.versions(channel).size() - 1);
    if (h.checker_version(channel) != newest)
      fail("channel " + num(channel) + " ends on weight version " + num(h.checker_version(channel)) + " of " + num(newest));
  }
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact");
}

namespace {

unsigned stagger_channel(unsigned slot) { return 8 + 7 * slot; }

// the slots on their stagger channels, the exported ones with every close, and the whole stream at one beat a cycle
void run_stagger(CovBench& bench, const std::vector<unsigned>& mapped, uint32_t exported, uint64_t spectra) {
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, exported, 1);
  for (unsigned slot : mapped) bench.map(stagger_channel(slot), slot);
  bench.commit_table();
  bench.enable(true);
  bench.start(SourceRate::full, spectra);
  bench.finish();
}

}  // namespace

// N_int 16384 with every spectrum aborted after channel 0 except those that carry a window's start
// or last spectrum, so the 32 closes of the longest window come within about 300,000 cycles. A
// mapped slot's window then holds 64 snapshots.
QH_TEST(cov_stagger_16384, 600000) {
  constexpr unsigned kNint = 16384, kPeriod = kNint / 32;
  const std::vector<unsigned> mapped = {0, 9, 21, 31};
  const uint64_t spectra = 31 * kPeriod + kNint + 2;
  CovBench bench(h);
  std::set<unsigned> channels;
  for (unsigned slot : mapped) channels.insert(stagger_channel(slot));
  std::mt19937_64& rng = h.rng();
  bench.sample = [channels, &rng](uint64_t, unsigned channel) {
    return channels.count(channel) ? random_vector(rng, 100) : Vector{};
  };
  for (uint64_t s = 0; s + 2 < spectra; ++s)
    if (s % kPeriod != kPeriod - 1 && s % kPeriod != 0) bench.aborts[s] = {Abort::early_sos, 1};

  bench.write_nint(kNint);
  run_stagger(bench, mapped, 0xffffffffu, spectra);
  const RecordSummary summary = bench.check_records(true);

  std::vector<unsigned> order(32);
  for (unsigned k = 0; k < 32; ++k) order[k] = k;
  check_close_order(bench, kNint, order);
  if (summary.complete != 32 || summary.truncated || summary.abandoned) fail("expected 32 complete records");
  for (const qh_model::Close& close : bench.closes) {
    const bool nulled = std::count(mapped.begin(), mapped.end(), unsigned(close.slot)) > 0;
    if (close.snapshots != (nulled ? 64u : 0u))
      fail("slot " + num(close.slot) + " window took " + num(close.snapshots) + " snapshots, expected " +
           num(nulled ? 64 : 0));
  }
  if (bench.model.counters().solved != mapped.size()) fail("model: " + num(bench.model.counters().solved) + " solved closes");
  expect_register(h, QH_CNT_ACM_OVERRUN, 0, "CNT_ACM_OVERRUN");
  check_export_counters(bench, summary);
  if (!h.drain(400000)) fail("output did not drain");
  check_frame_counters(h);
  h.log("records in slot order, one every " + num(kPeriod) + " spectra, " + num(h.checker.aborted()) +
        " aborted spectra delivered");
  h.measure("stagger_16384_records", double(summary.complete), "32", summary.complete == 32);
}

// The output is held low over most of the window and again over the four closes, so whole spectra
// are dropped, while capture, accumulation, solves and export carry on as at full speed. Between
// the stalls ready is low in bursts at 80%, and it stays high over the last five spectra, so that
// the last drop is flagged.
QH_TEST(cov_output_stalled, 1600000) {
  constexpr unsigned kNint = 1024;
  const std::vector<unsigned> mapped = {0, 1, 2, 3};
  const uint64_t spectra = 3 * 32 + kNint + 40;
  CovBench bench(h);
  std::set<unsigned> channels;
  for (unsigned slot : mapped) channels.insert(stagger_channel(slot));
  std::mt19937_64& rng = h.rng();
  // a part at full scale on about one snapshot in 64
  bench.sample = [channels, &rng](uint64_t, unsigned channel) {
    if (!channels.count(channel)) return random_vector(rng, 20);
    Vector x = random_vector(rng, 100);
    if (rng() % 64 == 0) x[rng() % kInputs].re = -128;
    return x;
  };
  bench.on_boundary = [&h, spectra](uint64_t boundary) {
    if (boundary == 40 || boundary == 1000) h.sink.stall(true);
    if (boundary == 700) {
      h.sink.set_bursts(0.8, 700);
      h.sink.stall(false);
    }
    if (boundary == spectra - 6) {
      h.sink.set_always_ready();
      h.sink.stall(false);
    }
  };
  // loaded channels tell the spectra apart at the output
  h.ring.setup(kRingBase, 16, kWeightBase);
  h.ring.enable(true);
  for (unsigned channel : {1u, 60u, 129u, 254u}) h.ring.load(channel, random_weight_set(h.rng()));
  require(h.ring.wait_drained(40000), "weight ring did not drain");
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_DROP_MASK);
  run_stagger(bench, mapped, 0xfu, spectra);
  if (!h.drain(400000))
    fail("output did not drain, " + num(h.checker.outstanding()) + " spectra outstanding, " +
         num(h.sink.partial_beats()) + " beats of a partial spectrum, " + num(h.sink.spectra()) + " delivered, " +
         num(h.checker.matched()) + " matched, " + num(h.checker.dropped()) + " dropped, ready " + num(h.sink.ready()));
  const RecordSummary summary = bench.check_records(true);

  check_close_order(bench, kNint, mapped);
  if (summary.complete != 4) fail(num(summary.complete) + " complete records, expected 4");
  for (const qh_model::Close& close : bench.closes)
    if (close.slot < 4 && close.snapshots != kNint)
      fail("slot " + num(close.slot) + " window took " + num(close.snapshots) + " snapshots");
  expect_register(h, QH_CNT_ACM_OVERRUN, 0, "CNT_ACM_OVERRUN");
  check_export_counters(bench, summary);
  expect_register(h, QH_CNT_SOLVES_DONE, 4, "CNT_SOLVES_DONE");
  expect_register(h, QH_CNT_SPECTRA_DROPPED, h.checker.dropped(), "CNT_SPECTRA_DROPPED");
  expect_register(h, QH_CNT_SPECTRA_SENT, h.checker.matched(), "CNT_SPECTRA_SENT");
  check_frame_counters(h);
  check_clip_counters(h);
  if (!(h.axil.read(QH_IRQ_STATUS) & QH_IRQ_DROP_MASK) || !h.irq.level()) fail("DROP status or irq not raised");
  h.log(num(h.checker.dropped()) + " spectra dropped, " + num(h.checker.matched()) + " delivered");
  if (h.checker.dropped() < 600) fail("only " + num(h.checker.dropped()) + " spectra dropped, the stall did not hold");
  h.measure("stalled_output_records_exact", double(summary.complete), "4", summary.complete == 4);
}

namespace {

constexpr unsigned kFullScaleChannel = 5;
constexpr unsigned kFullScaleSlot = 0;

Complex full_scale_sample(unsigned input) { return kSampleCorners[(input + input / 4) % 4]; }

}  // namespace

// The longest window, N_int 16384, with every input of the nulled channel held at a full-scale
// corner in every snapshot. R = 16384 x x^H then reaches +-2^29 in both parts, every snapshot is
// clipped, and the rank-1 projection w' = w - x (x^H w) / |x|^2 is known exactly.
QH_TEST(cov_full_scale_16384, 18500000) {
  constexpr unsigned kNint = 16384;
  constexpr unsigned kSettle = 60;
  CovBench bench(h);
  Vector corner;
  for (unsigned i = 0; i < kInputs; ++i) corner[i] = full_scale_sample(i);
  std::mt19937_64& rng = h.rng();
  bench.sample = [corner, &rng](uint64_t, unsigned channel) {
    return channel == kFullScaleChannel ? corner : random_vector(rng, 16);
  };

  // a shift of at least 2 leaves the requantization room to take a w' of up to four times the
  // quiescent peak without saturating
  WeightSet quiescent = random_weight_set(h.rng(), 2048, 2, 12);
  load_quiescent(h, kFullScaleChannel, quiescent);
  write_solver(h, 4, 8);
  bench.write_nint(kNint);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 1u << kFullScaleSlot, 1);
  bench.map(kFullScaleChannel, kFullScaleSlot);
  bench.commit_table();
  bench.enable(true);
  bench.on_boundary = [&h](uint64_t boundary) {
    if (boundary == kNint) h.sink.check = false;
  };
  bench.start(SourceRate::full, kNint + kSettle);
  bench.finish();

  // the window against the direct sum, and the record against the model
  const RecordSummary summary = bench.check_records(true);
  if (summary.complete != 1 || bench.closes.size() != 1) fail("expected one close and one complete record");
  const qh_model::Close& close = bench.closes.front();
  if (close.snapshots != kNint || close.clipped != kNint)
    fail("window took " + num(close.snapshots) + " snapshots, " + num(close.clipped) + " clipped, expected " +
         num(kNint) + " of each");
  int64_t largest = 0, smallest = 0;
  for (int i = 0; i < 32; ++i)
    for (int j = i; j < 32; ++j) {
      const Complex a = corner[i], b = corner[j];
      const int64_t re = int64_t(kNint) * (a.re * b.re + a.im * b.im);
      const int64_t im = int64_t(kNint) * (a.im * b.re - a.re * b.im);
      const qh_model::Entry& entry = close.sums[qh_model::tri_index(i, j)];
      if (entry.re != re || entry.im != im)
        fail("model entry (" + num(i) + ", " + num(j) + ") differs from the direct sum");
      largest = std::max({largest, re, im});
      smallest = std::min({smallest, re, im});
    }
  h.log("entries from " + num(smallest) + " to " + num(largest));
  check_export_counters(bench, summary);

  // rank 1, kept column 0
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(kFullScaleSlot));
  const unsigned rank = result & QH_SLOT_RESULT_RANK_MASK;
  const unsigned kept = (result & QH_SLOT_RESULT_KEPT_MASK) >> QH_SLOT_RESULT_KEPT_SHIFT;
  h.log("SLOT_RESULT rank " + num(rank) + " kept " + num(kept));
  if (!(result & QH_SLOT_RESULT_VALID_MASK) || rank != 1 || kept != 1)
    fail("SLOT_RESULT rank " + num(rank) + " kept " + num(kept) + ", expected 1 and 1 for a rank-1 window");
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(kFullScaleSlot));
  if (!(status & QH_SLOT_STATUS_USE_PROJECTED_MASK) || !(status & QH_SLOT_STATUS_ACTIVE_BANK_MASK))
    fail("slot not on projected bank 1 after its commit");
  const WeightSet bank = read_bank(h, 1, kFullScaleSlot);

  // each beam against the exact projection, in units of the bank's own step
  double norm_x = 0;
  for (const Complex& value : corner) norm_x += double(value.re) * value.re + double(value.im) * value.im;
  double worst_ratio = 0;
  int worst_step = 0;
  for (unsigned b = 0; b < kBeams; ++b) {
    const int power = int(bank.shift_of(b)) - int(quiescent.shift_of(b));
    std::complex<double> inner = 0;
    double norm_w = 0;
    for (unsigned i = 0; i < kInputs; ++i) {
      const std::complex<double> w(quiescent.w[b][i].re, quiescent.w[b][i].im);
      inner += std::conj(std::complex<double>(corner[i].re, corner[i].im)) * w;
      norm_w += std::norm(w);
    }
    std::complex<double> residual = 0;
    for (unsigned i = 0; i < kInputs; ++i) {
      const std::complex<double> x(corner[i].re, corner[i].im);
      const std::complex<double> exact =
          (std::complex<double>(quiescent.w[b][i].re, quiescent.w[b][i].im) - x * inner / norm_x) * std::ldexp(1.0, power);
      const Complex got = bank.w[b][i];
      const int step = int(std::ceil(std::max(std::abs(got.re - exact.real()), std::abs(got.im - exact.imag())) - 0.5));
      worst_step = std::max(worst_step, step);
      if (step > 1 && std::abs(exact.real()) < 2047 && std::abs(exact.imag()) < 2047)
        fail("beam " + num(b) + " input " + num(i) + " reads (" + num(got.re) + ", " + num(got.im) + "), exact " +
             std::to_string(exact.real()) + ", " + std::to_string(exact.imag()));
      residual += std::conj(x) * std::complex<double>(got.re, got.im) * std::ldexp(1.0, -power);
    }
    worst_ratio = std::max(worst_ratio, std::abs(residual) / std::sqrt(norm_x) / std::sqrt(norm_w));
  }
  const double log2_ratio = std::log2(std::max(worst_ratio, 1e-30));
  h.log("projected bank within " + num(worst_step) + " step of the exact projection");
  h.measure("full_scale_16384_qhw_over_w_log2", log2_ratio, "< -10", log2_ratio < -10);

  // spectra from the close on are checked once the bank is known
  h.model.add_version(kFullScaleChannel, bank, kNint);
  h.sink.check = true;
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  if (h.checker_version(kFullScaleChannel) != h.model.versions(kFullScaleChannel).size() - 1)
    fail("channel " + num(kFullScaleChannel) + " did not end on the projected bank");
  check_clip_counters(h);
}

// Slot 0's first window is solved and committed. Its second window holds one clipped snapshot under
// a clip limit of 0 and a stale limit of 1, so its close reverts the slot, and the channel must be
// back on its quiescent weights from the boundary after that close.
QH_TEST(solver_stale_revert, 500000) {
  constexpr unsigned kSlot = 0;
  const RankCase setting{kSlot, 4, 8, 0, 896};
  const unsigned channel = rank_channel(kSlot);
  const uint64_t first_close = kWalshNint, second_close = 2 * kWalshNint;
  const uint64_t clipped_spectrum = kWalshNint + 10 * kWalshPeriod;
  CovBench bench(h);
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  load_quiescent(h, channel, quiescent);

  bench.sample = [channel, first_close, clipped_spectrum](uint64_t spectrum, unsigned at) {
    if (at != channel) return Vector{};
    Vector x = spectrum < first_close ? walsh_vector(spectrum) : walsh_held(spectrum);
    if (spectrum == clipped_spectrum) x[7].im = -128;
    return x;
  };
  // whole spectra over the first commit and over the revert
  cut_spectra(bench, second_close + 8, [first_close, second_close](uint64_t spectrum) {
    return (spectrum >= first_close && spectrum < first_close + 2 * kWalshPeriod) || spectrum + 8 >= second_close;
  });
  program_solver(h, setting);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK);
  bench.clip_limit(0);
  bench.stale_limit(1);
  bench.export_setup(kExportBase, 1u << kSlot, 1);
  bench.map(channel, kSlot);
  bench.commit_table();
  bench.enable(true);
  h.sink.check = false;
  bench.start(SourceRate::full, second_close + 8);

  // first window: projected bank 1
  if (!bench.wait_boundaries(first_close + 1, 1500000)) fail("stream stalled before the first close");
  if (!poll(h, QH_CNT_COMMITS_APPLIED, [](uint32_t value) { return value >= 1; }, 120000))
    fail("no commit within 120,000 cycles of the first close");
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(kSlot));
  if ((result & QH_SLOT_RESULT_RANK_MASK) != expected_rank(setting)) fail("first solve rank " + num(result & 7));
  const WeightSet bank = read_bank(h, 1, kSlot);
  check_projection(h, bank, quiescent, expected_rank(setting), "first solve");
  const unsigned projected_version = h.model.add_version(channel, bank, first_close);
  uint32_t status = h.axil.read(QH_SLOT_STATUS(kSlot));
  if (!(status & QH_SLOT_STATUS_USE_PROJECTED_MASK) || !(status & QH_SLOT_STATUS_ACTIVE_BANK_MASK))
    fail("slot not on projected bank 1 after the first commit");
  if (bench.boundaries() >= second_close) fail("checks of the first solve ran into the second close");

  // second window: clipped, stale, quiescent from the next boundary
  const unsigned reverted_version = h.model.add_version(channel, quiescent, second_close + 1);
  h.model.require_version(channel, reverted_version, second_close + 1);
  bench.finish();
  status = h.axil.read(QH_SLOT_STATUS(kSlot));
  const unsigned failures = (status & QH_SLOT_STATUS_FAIL_COUNT_MASK) >> QH_SLOT_STATUS_FAIL_COUNT_SHIFT;
  h.log("SLOT_STATUS after the second close " + num(status) + ", FAIL_COUNT " + num(failures));
  if (status & QH_SLOT_STATUS_USE_PROJECTED_MASK) fail("USE_PROJECTED still set after the stale revert");
  if (!(status & QH_SLOT_STATUS_ACTIVE_BANK_MASK)) fail("ACTIVE_BANK changed by the stale revert");
  if (failures != 1) fail("FAIL_COUNT " + num(failures) + ", expected 1");
  expect_register(h, QH_STALE_SLOTS, 1u << kSlot, "STALE_SLOTS");
  if (!(h.axil.read(QH_IRQ_STATUS) & QH_IRQ_STALE_MASK) || !h.irq.level()) fail("STALE status or irq not raised");
  const RecordSummary summary = bench.check_records(true);
  if (summary.complete != 2) fail(num(summary.complete) + " complete records, expected 2");
  if (bench.model.counters().clipped != 1 || bench.model.counters().stale_events != 1)
    fail("model: the second close is not a clipped close that reaches the stale limit");
  check_export_counters(bench, summary);
  expect_register(h, QH_CNT_COMMITS_APPLIED, 1, "CNT_COMMITS_APPLIED");

  // quiescent, then the projected bank from the first commit, then quiescent from the revert
  h.sink.check = true;
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  if (h.checker_version(channel) != reverted_version) fail("channel did not return to its quiescent weights");
  if (!h.checker.version_use.count({channel, projected_version})) fail("no spectrum ran on the projected bank");
  for (const BeamChecker::VersionSwitch& change : h.checker.switch_log)
    h.log("channel " + num(change.channel) + " from version " + num(change.from) + " to " + num(change.to) +
          " at spectrum " + num(change.spectrum));
}

// Slot 0's first window is solved as in solver_stale_revert. Its second window is cut down to the
// start and closing spectra, so that its close comes while the first solve still runs and is an
// overrun, which reaches a stale limit of 1. The input then stops until the projector has written
// bank 1, so that the stale revert and the commit are decided at the same boundary.
QH_TEST(solver_stale_revert_commit, 400000) {
  constexpr unsigned kSlot = 0;
  const RankCase setting{kSlot, 4, 8, 0, 896};
  const unsigned channel = rank_channel(kSlot);
  const uint64_t first_close = kWalshNint, second_close = 2 * kWalshNint;
  const uint64_t meeting = second_close + 1;
  CovBench bench(h);
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  const unsigned quiescent_version = load_quiescent(h, channel, quiescent);

  bench.sample = [channel, first_close](uint64_t spectrum, unsigned at) {
    if (at != channel) return Vector{};
    return spectrum < first_close ? walsh_vector(spectrum) : walsh_held(spectrum);
  };
  for (uint64_t s = 0; s + 1 < second_close; ++s)
    if (s < first_close ? !period_edge(s) : s > first_close) bench.aborts[s] = {Abort::early_sos, 1};
  // the model's solver is busy from the first close to the meeting
  model_busy_between(bench, first_close, meeting);
  setup_stale_slot(bench, setting, channel, QH_IRQ_STALE_MASK, 1);
  bench.start(SourceRate::full, meeting);

  // second close: overrun and stale, commit not yet requested
  if (!bench.wait_boundaries(meeting, 1500000)) fail("stream stalled before the second close");
  if (!poll(h, QH_CNT_STALE_EVENTS, [](uint32_t value) { return value >= 1; }, 4000))
    fail("no stale event within 4,000 cycles of the second close");
  expect_register(h, QH_CNT_OUTCOME_SOLVED, 1, "CNT_OUTCOME_SOLVED");
  expect_register(h, QH_CNT_OUTCOME_OVERRUN, 1, "CNT_OUTCOME_OVERRUN");
  uint32_t status = check_overrun_pending(h, kSlot, "after the second close");

  // the projector writes bank 1 and its shift word, then requests the commit
  if (!poll(h, QH_CNT_SOLVES_DONE, [](uint32_t value) { return value >= 1; }, 120000))
    fail("first solve not finished within 120,000 cycles of the second close");
  h.step(4000);
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(kSlot));
  if ((result & QH_SLOT_RESULT_RANK_MASK) != expected_rank(setting)) fail("first solve rank " + num(result & 7));
  const WeightSet bank = read_bank(h, 1, kSlot);
  check_projection(h, bank, quiescent, expected_rank(setting), "first solve");
  expect_register(h, QH_CNT_COMMITS_APPLIED, 0, "CNT_COMMITS_APPLIED");
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK)) fail("SOLVER_BUSY low before the meeting");
  if (bench.boundaries() != meeting) fail("a boundary came while the input was stopped");

  // the meeting: commit applied, then the revert
  bench.start(SourceRate::full, 4);
  if (!bench.wait_boundaries(meeting + 1, 20000)) fail("stream did not resume");
  h.step(16);
  status = h.axil.read(QH_SLOT_STATUS(kSlot));
  h.log("SLOT_STATUS after the meeting " + hex(status));
  if (status & QH_SLOT_STATUS_USE_PROJECTED_MASK) fail("USE_PROJECTED set after the meeting");
  if (!(status & QH_SLOT_STATUS_ACTIVE_BANK_MASK)) fail("ACTIVE_BANK did not toggle at the meeting");
  if (status & QH_SLOT_STATUS_FAIL_COUNT_MASK) fail("FAIL_COUNT not cleared by the applied commit");
  expect_register(h, QH_CNT_COMMITS_APPLIED, 1, "CNT_COMMITS_APPLIED");
  expect_register(h, QH_CNT_COMMITS_DISCARDED, 0, "CNT_COMMITS_DISCARDED");
  if (h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK) fail("SOLVER_BUSY high after the meeting");
  expect_register(h, QH_STALE_SLOTS, 1u << kSlot, "STALE_SLOTS");
  if (!(h.axil.read(QH_IRQ_STATUS) & QH_IRQ_STALE_MASK) || !h.irq.level()) fail("STALE status or irq not raised");

  bench.finish();
  bench.check_outcome_counters();
  check_channel_version(h, channel, quiescent_version);
  if (h.checker_version(channel) != quiescent_version) fail("channel did not stay on its quiescent weights");
}

// Slot 0 fails twice on clipping under a stale limit of 3 and is then solved, which leaves the count at 2.
// The next window is cut down to its first and last spectra, so its close comes during the solve and is an
// overrun that reaches the limit. The slot is then moved to another channel, which clears the count, the
// moved window closes short, and the commit of the solve is discarded, which must leave that count at 1.
// The input is stopped after each step and the slot status, the stale flags and the counters are compared
// with the model.
QH_TEST(solver_fail_count_discard, 400000) {
  constexpr unsigned kSlot = 0;
  const RankCase setting{kSlot, 4, 8, 0, 896};
  const unsigned channel = rank_channel(kSlot), moved = channel + 1;
  constexpr uint64_t kSolvedStart = 2 * kWalshNint, kSolvedHandover = 3 * kWalshNint;
  constexpr uint64_t kShortHandover = 5 * kWalshNint, kDiscard = kShortHandover + 1;
  CovBench bench(h);
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  const unsigned quiescent_version = load_quiescent(h, channel, quiescent);
  const uint32_t old_shift = h.axil.read(bank_shift_address(1, kSlot));

  bench.sample = [channel, moved](uint64_t spectrum, unsigned at) {
    if (at != channel && at != moved) return Vector{};
    if (spectrum >= kSolvedStart && spectrum < kSolvedHandover) return walsh_vector(spectrum);
    Vector x = walsh_held(spectrum);
    if (spectrum < kSolvedStart) x[7].im = -128;
    return x;
  };
  // whole spectra at the start and the end of every window, at the period edges of the solved one and
  // from the discard on
  for (uint64_t s = 0; s < kDiscard; ++s) {
    const bool edge = s % kWalshNint == 0 || s % kWalshNint == kWalshNint - 1;
    const bool solved = s >= kSolvedStart && s < kSolvedHandover && period_edge(s);
    if (!edge && !solved) bench.aborts[s] = {Abort::early_sos, 1};
  }
  model_busy_between(bench, kSolvedHandover, kDiscard);
  setup_stale_slot(bench, setting, channel, QH_IRQ_STALE_MASK, 3, 0);

  // every stop follows a whole spectrum, so the model can end it
  auto stop_after = [&bench](uint64_t spectrum) {
    bench.start(SourceRate::full, spectrum + 1 - bench.pushed());
    bench.finish(2000);
  };
  auto solver_busy = [&h] { return bool(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK); };

  // two clipped windows
  stop_after(kWalshNint);
  check_failures(bench, kSlot, "first clipped close");
  stop_after(2 * kWalshNint);
  check_failures(bench, kSlot, "second clipped close");

  // the solved close leaves the count
  stop_after(kSolvedHandover);
  uint32_t status = check_failures(bench, kSlot, "solved close");
  if (!(status & QH_SLOT_STATUS_SOLVING_MASK) || !solver_busy())
    fail("SOLVING or SOLVER_BUSY low after the solved close");

  // an overrun during the solve reaches the limit
  stop_after(4 * kWalshNint);
  status = check_failures(bench, kSlot, "overrun close");
  if (status_field(status, QH_SLOT_STATUS_LAST_OUTCOME_MASK, QH_SLOT_STATUS_LAST_OUTCOME_SHIFT) != QH_OUTCOME_OVERRUN)
    fail("LAST_OUTCOME is not overrun");
  if (bench.model.failure_count(kSlot) != 3 || bench.model.counters().stale_events != 1)
    fail("model: the overrun did not reach the stale limit");
  if (!solver_busy()) fail("SOLVER_BUSY low after the overrun, the solve ended too early");

  // the move takes effect at the boundary after the window's first spectrum
  const unsigned generation = status_field(status, QH_SLOT_STATUS_GEN_MASK, QH_SLOT_STATUS_GEN_SHIFT);
  bench.unmap(channel);
  bench.map(moved, kSlot);
  bench.commit_table();
  bench.start(SourceRate::full, 1);
  if (!bench.wait_boundaries(4 * kWalshNint + 2, 20000)) fail("stream stalled at the move");
  h.step(16);
  status = check_failures(bench, kSlot, "move");
  if (status_field(status, QH_SLOT_STATUS_GEN_MASK, QH_SLOT_STATUS_GEN_SHIFT) != ((generation + 1) & 0xff) ||
      status_field(status, QH_SLOT_STATUS_CHANNEL_MASK, QH_SLOT_STATUS_CHANNEL_SHIFT) != moved)
    fail("slot not moved to channel " + num(moved) + " with a new generation");

  // the moved window closes short
  stop_after(kShortHandover);
  status = check_failures(bench, kSlot, "short close");
  if (status_field(status, QH_SLOT_STATUS_LAST_OUTCOME_MASK, QH_SLOT_STATUS_LAST_OUTCOME_SHIFT) != QH_OUTCOME_SHORT)
    fail("LAST_OUTCOME is not short");
  if (!solver_busy()) fail("SOLVER_BUSY low after the short close, the solve ended too early");

  // the projector writes the idle bank's shift word just before its commit request
  if (!poll(h, QH_CNT_SOLVES_DONE, [](uint32_t value) { return value >= 1; }, 120000))
    fail("solve not finished within 120,000 cycles of the short close");
  if (!poll(h, bank_shift_address(1, kSlot), [old_shift](uint32_t value) { return value != old_shift; }, 8000))
    fail("bank 1 shift word of slot 0 not written within 8,000 cycles of the solve");
  h.step(8);
  if (!solver_busy()) fail("SOLVER_BUSY low before the boundary after the commit request");
  if (bench.boundaries() != kDiscard) fail("a boundary came while the input was stopped");

  // the boundary discards the commit, and the count of the short close stays
  bench.host_event([](qh_model::CovModel& m) { m.request_commit(kSlot); });
  bench.start(SourceRate::full, 4);
  if (!bench.wait_boundaries(kDiscard + 1, 20000)) fail("stream did not resume");
  h.step(16);
  status = check_failures(bench, kSlot, "discarded commit");
  if (bench.model.counters().commits_discarded != 1) fail("model: the commit was not discarded");
  if (status & (QH_SLOT_STATUS_USE_PROJECTED_MASK | QH_SLOT_STATUS_ACTIVE_BANK_MASK))
    fail("USE_PROJECTED or ACTIVE_BANK changed by the discarded commit");
  if (solver_busy()) fail("SOLVER_BUSY high after the discard");

  bench.finish();
  bench.check_outcome_counters();
  check_channel_version(h, channel, quiescent_version);
}

// Slot 31's first window is solved, and its second is cut down to its first and last spectra, so that its
// close comes during the solve. Slots 0 to 30 are mapped for that last spectrum alone, and the pass that
// carries the close spends about 1,200 cycles on their snapshots before it reaches slot 31. The input stops
// after the last spectrum, and its hand-over sos is let through 1,200 cycles after SOLVE_DONE, about 450
// cycles before the projector requests the commit. The close is then an overrun after the request and
// reaches a stale limit of 1. The next sos is held until the stale interrupt has been seen, so the commit,
// requested first, and the revert are decided at one boundary.
QH_TEST(solver_commit_then_stale, 400000) {
  constexpr unsigned kSlot = 31, kFillerChannel = 128;
  const RankCase setting{kSlot, 4, 8, 0, 896};
  const unsigned channel = rank_channel(0);
  constexpr uint64_t kStart = kSlot * kWalshPeriod, kFirstHandover = kStart + kWalshNint;
  constexpr uint64_t kClosing = kFirstHandover + kWalshNint - 1, kHandover = kClosing + 1, kMeeting = kHandover + 1;
  constexpr uint64_t kRelease = 1200;
  // the stale pulse reaches irq through the status register, a few cycles after the close
  constexpr uint64_t kIrqMargin = 16;
  constexpr uint64_t kReadMargin = 32;
  CovBench bench(h);
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  const unsigned quiescent_version = load_quiescent(h, channel, quiescent);
  const uint32_t old_shift = h.axil.read(bank_shift_address(1, kSlot));

  bench.sample = [channel](uint64_t spectrum, unsigned at) {
    if (at != channel || spectrum < kStart) return Vector{};
    return spectrum < kFirstHandover ? walsh_vector(spectrum - kStart) : walsh_held(spectrum - kStart);
  };
  for (uint64_t s = 0; s <= kHandover; ++s) {
    const bool solved = s >= kStart && s < kFirstHandover && period_edge(s);
    if (!solved && s != kFirstHandover && s != kClosing) bench.aborts[s] = {Abort::early_sos, 1};
  }
  model_busy_between(bench, kFirstHandover, kMeeting);
  setup_stale_slot(bench, setting, channel, QH_IRQ_SOLVE_DONE_MASK, 1);

  // first window solved, second window up to its last spectrum
  bench.start(SourceRate::full, kClosing);
  if (!bench.wait_boundaries(kClosing, 1500000) || !h.wait([&] { return h.source.idle(); }, 20000))
    fail("stream stalled before the last spectrum of the second window");
  expect_register(h, QH_CNT_OUTCOME_SOLVED, 1, "CNT_OUTCOME_SOLVED");
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK)) fail("SOLVER_BUSY low before the last spectrum");

  for (unsigned k = 0; k < kSlot; ++k) bench.map(kFillerChannel + k, k);
  bench.commit_table();
  bench.start(SourceRate::full, 1);
  if (!bench.wait_boundaries(kHandover, 20000) || !h.wait([&] { return h.source.idle(); }, 4000))
    fail("last spectrum of the second window not sent");
  for (unsigned k = 0; k < kSlot; ++k) bench.unmap(kFillerChannel + k);
  bench.commit_table();

  // SOLVE_DONE comes at the end of the subspace solve, ahead of the projector
  if (!h.wait([&] { return h.irq.level(); }, 60000)) fail("no SOLVE_DONE within 60,000 cycles of the last spectrum");
  const uint64_t solve_done = h.irq.last_rise_cycle();
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_SOLVE_DONE_MASK);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK);
  h.step(4);
  if (h.irq.level()) fail("irq still high with SOLVE_DONE cleared");

  // a request before the hand-over would commit there and leave the close solved
  if (h.cycle() + kReadMargin >= solve_done + kRelease) fail("hand-over sos not released in time");
  h.step(solve_done + kRelease - kReadMargin - h.cycle());
  if (h.axil.read(bank_shift_address(1, kSlot)) != old_shift)
    fail("bank 1 shift word written before the hand-over sos, the order was not reached");
  if (h.cycle() >= solve_done + kRelease) fail("hand-over sos not released in time");
  h.step(solve_done + kRelease - h.cycle());

  // hand-over, then reads of the shift word place the commit request
  bench.start(SourceRate::full, 1);
  uint64_t last_old = 0, first_new = kNever;
  while (first_new == kNever && h.cycle() < solve_done + 20000) {
    const uint64_t issued = h.cycle();
    if (h.axil.read(bank_shift_address(1, kSlot)) != old_shift)
      first_new = h.cycle();
    else
      last_old = issued;
  }
  if (first_new == kNever) fail("bank 1 shift word not written within 20,000 cycles of SOLVE_DONE");
  if (!h.wait([&] { return h.irq.level(); }, 4000))
    fail("no STALE interrupt within 4,000 cycles of the commit request");
  const uint64_t handover = bench.boundary_cycle(kHandover), stale = h.irq.last_rise_cycle();
  h.log("SOLVE_DONE irq at cycle " + num(solve_done) + ", hand-over sos at " + num(handover) +
        ", commit request after " + num(last_old) + " and by " + num(first_new) + ", STALE irq at " + num(stale));
  if (last_old < handover) fail("commit requested before the hand-over sos, the order was not reached");
  if (first_new + kIrqMargin >= stale) fail("commit request not seen before the close, the order was not reached");
  if (bench.boundaries() != kMeeting) fail("a boundary came while the input was stopped");

  // before the meeting: overrun, FAIL_COUNT 1, stale slot 31, commit pending
  expect_register(h, QH_CNT_OUTCOME_OVERRUN, 1, "CNT_OUTCOME_OVERRUN");
  expect_register(h, QH_CNT_STALE_EVENTS, 1, "CNT_STALE_EVENTS");
  uint32_t status = check_overrun_pending(h, kSlot, "before the meeting");
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK)) fail("SOLVER_BUSY low before the meeting");

  // the meeting: commit applied, then the revert
  bench.host_event([](qh_model::CovModel& m) { m.request_commit(kSlot); });
  bench.start(SourceRate::full, 4);
  if (!bench.wait_boundaries(kMeeting + 1, 20000)) fail("stream did not resume");
  h.step(16);
  status = check_failures(bench, kSlot, "meeting");
  if (status & QH_SLOT_STATUS_USE_PROJECTED_MASK) fail("USE_PROJECTED set after the meeting");
  if (!(status & QH_SLOT_STATUS_ACTIVE_BANK_MASK)) fail("ACTIVE_BANK did not toggle at the meeting");
  if (status & QH_SLOT_STATUS_FAIL_COUNT_MASK) fail("FAIL_COUNT not cleared by the applied commit");
  expect_register(h, QH_CNT_COMMITS_APPLIED, 1, "CNT_COMMITS_APPLIED");
  if (h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK) fail("SOLVER_BUSY high after the meeting");

  bench.finish();
  bench.check_outcome_counters();
  const WeightSet bank = read_bank(h, 1, kSlot);
  check_projection(h, bank, quiescent, expected_rank(setting), "first solve");
  check_channel_version(h, channel, quiescent_version);
  if (h.checker_version(channel) != quiescent_version) fail("channel did not stay on its quiescent weights");
}

// Slots 0 and 1 see the same covariance in every window, solved from the basis vectors in a given
// number of iterations under a tolerance of 2^-6. Slot 1's second solve starts from its warm start
// and must take fewer. Slot 0 is moved to another channel with the same stimulus in its second
// window, which clears its warm start, so its next solve must take exactly as many as its first.
// The channels are never loaded, so every commit returns them to quiescent weights.
QH_TEST(solver_remap_warm_start, 700000) {
  const RankCase setting{0, 4, 30, 1024, 896};
  constexpr unsigned kFirst = 71, kMoved = 72, kOther = 73;
  constexpr uint64_t kRemapBoundary = kWalshNint + 76;
  CovBench bench(h);
  bench.sample = [](uint64_t spectrum, unsigned channel) {
    if (channel == kFirst || channel == kMoved) return walsh_vector(spectrum);
    if (channel == kOther) return walsh_vector(spectrum + kWalshNint - 32);
    return Vector{};
  };
  program_solver(h, setting);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 0x3u, 1);
  bench.map(kFirst, 0);
  bench.map(kOther, 1);
  bench.commit_table();
  bench.enable(true);
  // whole spectra where a solve must end before the other slot's close, and over the remap
  cut_spectra(bench, 3 * kWalshNint + 40, [](uint64_t spectrum) {
    return (spectrum >= kWalshNint && spectrum < kRemapBoundary + 20) || spectrum >= 3 * kWalshNint;
  });
  bench.start(SourceRate::full, 3 * kWalshNint + 40);

  auto solve = [&](unsigned count, unsigned slot, uint64_t close, const std::string& name) {
    if (!bench.wait_boundaries(close + 1, 1500000)) fail("stream stalled before " + name);
    if (!poll(h, QH_CNT_SOLVES_DONE, [count](uint32_t value) { return value >= count; }, 120000))
      fail(name + " not finished within 120,000 cycles of its close");
    const uint32_t result = h.axil.read(QH_SLOT_RESULT(slot));
    const unsigned iterations = (result & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT;
    h.log(name + ": SLOT_RESULT rank " + num(result & QH_SLOT_RESULT_RANK_MASK) + " kept " +
          num((result & QH_SLOT_RESULT_KEPT_MASK) >> QH_SLOT_RESULT_KEPT_SHIFT) + " iterations " + num(iterations));
    if ((result & QH_SLOT_RESULT_RANK_MASK) != expected_rank(setting)) fail(name + ": rank differs from the rule");
    return iterations;
  };

  const unsigned first = solve(1, 0, kWalshNint, "slot 0 first solve");
  const unsigned other_first = solve(2, 1, kWalshNint + 32, "slot 1 first solve");
  if (other_first != first) fail("the same covariance from the basis vectors took " + num(first) + " and " +
                                 num(other_first) + " iterations");
  if (!bench.wait_boundaries(kRemapBoundary, 200000)) fail("stream stalled before the remap");
  h.step(100);
  bench.unmap(kFirst);
  bench.map(kMoved, 0);
  bench.commit_table();
  const unsigned warm = solve(3, 1, 2 * kWalshNint + 32, "slot 1 second solve");
  if (warm >= first) fail("a warm start took " + num(warm) + " iterations, the basis vectors " + num(first));
  const unsigned moved = solve(4, 0, 3 * kWalshNint, "slot 0 after the move");
  if (moved != first)
    fail("slot 0 took " + num(moved) + " iterations after its move, " + num(first) + " from the basis vectors");

  bench.finish();
  const RecordSummary summary = bench.check_records(true);
  if (summary.complete < 5 || summary.truncated || summary.unmatched_due)
    fail(num(summary.complete) + " complete records, " + num(summary.unmatched_due) + " missing");
  if (bench.model.counters().short_window != 1) fail("model: slot 0's second window is not short");
  check_export_counters(bench, summary);
  if (!h.drain(400000)) fail("output did not drain");
}

// Every beam of the quiescent set is 2047 u_0 with one input flipped, so the rank-4 projection
// nearly doubles that input, to -3582 u_0. Beams 4 to 7 have a shift of 1, which the requantization
// lowers to 0. Beams 0 to 3 have a shift of 0, which cannot go lower, so their flipped input
// saturates. The invariant ||Q^H w'|| < 2^-10 ||w|| is held on every beam against the exact
// subspace of directions 0 to 3.
QH_TEST(solver_projection_saturation, 300000) {
  const RankCase setting{0, 4, 8, 0, 896};
  const unsigned channel = rank_channel(0);
  const uint64_t close = kWalshNint;
  CovBench bench(h);
  WeightSet quiescent;
  for (unsigned b = 0; b < kBeams; ++b) {
    const unsigned flipped = (5 * b + 3) % kInputs;
    for (unsigned i = 0; i < kInputs; ++i)
      quiescent.w[b][i] = {2047 * direction_sign(i, 0) * (i == flipped ? -1 : 1), 0};
    quiescent.shift |= uint32_t(b < 4 ? 0 : 1) << (4 * b);
  }
  load_quiescent(h, channel, quiescent);
  bench.sample = [channel, close](uint64_t spectrum, unsigned at) {
    if (at != channel) return Vector{};
    return spectrum < close ? walsh_vector(spectrum) : walsh_held(spectrum);
  };
  cut_spectra(bench, close + 60, [close](uint64_t spectrum) { return spectrum >= close; });
  program_solver(h, setting);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 1u, 1);
  bench.map(channel, 0);
  bench.commit_table();
  bench.enable(true);
  bench.on_boundary = [&h, close](uint64_t boundary) {
    if (boundary == close) h.sink.check = false;
  };
  bench.start(SourceRate::full, close + 60);
  bench.finish();

  const uint32_t result = h.axil.read(QH_SLOT_RESULT(0));
  if ((result & QH_SLOT_RESULT_RANK_MASK) != 4) fail("rank " + num(result & QH_SLOT_RESULT_RANK_MASK) + ", expected 4");
  const WeightSet bank = read_bank(h, 1, 0);
  check_projection(h, bank, quiescent, 4, "projection");

  std::string misses;
  double worst = -100;
  for (unsigned b = 0; b < kBeams; ++b) {
    const double scale = std::ldexp(1.0, int(quiescent.shift_of(b)) - int(bank.shift_of(b)));
    double leak = 0, norm_w = 0;
    for (unsigned k = 0; k < 4; ++k) {
      std::complex<double> inner = 0;
      for (unsigned i = 0; i < kInputs; ++i)
        inner += double(direction_sign(i, k)) * std::complex<double>(bank.w[b][i].re, bank.w[b][i].im) * scale;
      leak += std::norm(inner) / 32.0;
    }
    for (unsigned i = 0; i < kInputs; ++i) norm_w += std::norm(std::complex<double>(quiescent.w[b][i].re, quiescent.w[b][i].im));
    const double ratio = std::log2(std::max(std::sqrt(leak / norm_w), 1e-30));
    h.log("beam " + num(b) + ": quiescent shift " + num(quiescent.shift_of(b)) + ", bank shift " + num(bank.shift_of(b)) +
          ", log2 ||Q^H w'|| / ||w|| " + std::to_string(ratio));
    worst = std::max(worst, ratio);
    if (ratio >= -10) misses += " beam " + num(b) + " (" + std::to_string(ratio) + ")";
  }
  h.measure("projection_saturation_qhw_over_w_log2", worst, "< -10", worst < -10);

  h.model.add_version(channel, bank, close);
  h.sink.check = true;
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  if (!misses.empty()) fail("||Q^H w'|| not below 2^-10 ||w|| in" + misses);
}

namespace {

// The bench of a tracked run reads three counters in every spectrum, so its cut spectra keep 24
// channels, about 100 cycles at one beat a cycle. Every channel of these tests lies above 24.
constexpr unsigned kTrackedCut = 24;

void cut_tracked(CovBench& bench, uint64_t spectra, const std::function<bool(uint64_t)>& whole) {
  for (uint64_t s = 0; s < spectra; ++s)
    if (!whole(s)) bench.aborts[s] = {Abort::early_sos, kTrackedCut};
}

// every SLOT_STATUS word against the tracked model, once it has no solve in flight
void check_slot_words(CovBench& bench) {
  const qh_model::CovModel& model = bench.model;
  if (model.solver_busy()) fail("model: the solve of slot " + num(model.solving_slot()) + " has not committed");
  bench.check_slot_words();
}

// the fields of one slot's status word that a step expects
void expect_slot(Harness& h, unsigned slot, bool projected, unsigned bank, unsigned failures, const std::string& step) {
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(slot));
  h.log(step + ": SLOT_STATUS " + qh_model::describe_slot_status(status));
  const bool seen_projected = status & QH_SLOT_STATUS_USE_PROJECTED_MASK;
  const unsigned seen_bank = status_field(status, QH_SLOT_STATUS_ACTIVE_BANK_MASK, QH_SLOT_STATUS_ACTIVE_BANK_SHIFT);
  const unsigned seen_failures = status_field(status, QH_SLOT_STATUS_FAIL_COUNT_MASK, QH_SLOT_STATUS_FAIL_COUNT_SHIFT);
  if (seen_projected != projected || seen_bank != bank || seen_failures != failures)
    fail(step + ": USE_PROJECTED " + num(seen_projected) + " ACTIVE_BANK " + num(seen_bank) + " FAIL_COUNT " +
         num(seen_failures) + ", expected " + num(projected) + ", " + num(bank) + " and " + num(failures));
}

const qh_model::Close* model_close(const CovBench& bench, unsigned slot, uint64_t handover) {
  for (const qh_model::Close& close : bench.closes)
    if (close.slot == int(slot) && close.handover_boundary == handover) return &close;
  fail("model: no close of slot " + num(slot) + " handed over at boundary " + num(handover));
}

// the first tracked commit of a slot, once the bench has tied it to its boundary
CovBench::CommitSeen first_commit(CovBench& bench, unsigned slot, uint64_t max_cycles) {
  const CovBench::CommitSeen* found = nullptr;
  auto search = [&] {
    bench.pump();
    for (const CovBench::CommitSeen& commit : bench.commits)
      if (commit.slot == int(slot)) {
        found = &commit;
        return true;
      }
    return false;
  };
  if (!bench.h.wait(search, max_cycles)) fail("no commit of slot " + num(slot) + " tied to a boundary");
  return *found;
}

}  // namespace

// Slot 0 runs on the projected bank of its first solve. Slot 31's solves then outlast the next two closes of
// slot 0, which are overruns under a stale limit of 2, and the second returns the channel to its quiescent
// set from the boundary after that close. The covariance model follows the solver from the commits.
QH_TEST(solver_overrun_stale_revert, 900000) {
  constexpr unsigned kSlot = 0, kBusySlot = 31, kBusyChannel = 200;
  constexpr uint64_t kFirstClose = kWalshNint, kCommitSpan = 48;
  constexpr uint64_t kBusyStart = kBusySlot * kWalshPeriod;
  constexpr uint64_t kFirstOverrun = 2 * kWalshNint, kStaleClose = 3 * kWalshNint, kRevert = kStaleClose + 1;
  // slot 31's last solve needs about 30 whole spectra to commit
  constexpr uint64_t kSpectra = kRevert + 40;
  const RankCase setting{kSlot, 4, 8, 0, 896};
  const unsigned channel = rank_channel(kSlot);
  CovBench bench(h);
  bench.track_solver();
  bench.commit_projected = [](int slot) { return slot == int(kSlot); };
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  const unsigned quiescent_version = load_quiescent(h, channel, quiescent);

  bench.sample = [channel](uint64_t spectrum, unsigned at) {
    if (at == channel) return spectrum < kFirstClose ? walsh_vector(spectrum) : walsh_held(spectrum);
    if (at == kBusyChannel && spectrum >= kBusyStart) return walsh_held(spectrum - kBusyStart);
    return Vector{};
  };
  const std::set<uint64_t> edges = {kBusyStart + kWalshNint - 1, kBusyStart + kWalshNint,
                                    kBusyStart + 2 * kWalshNint - 1, kBusyStart + 2 * kWalshNint,
                                    kFirstOverrun - 1, kFirstOverrun, kFirstOverrun + 1, kStaleClose - 1};
  cut_tracked(bench, kSpectra, [&edges](uint64_t s) {
    return (s < kFirstClose && period_edge(s)) || (s >= kFirstClose && s < kFirstClose + kCommitSpan) ||
           edges.count(s) || s >= kStaleClose;
  });

  program_solver(h, setting);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_STALE_MASK);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.stale_limit(2);
  bench.export_setup(kExportBase, 1u << kSlot | 1u << kBusySlot, 1);
  bench.map(channel, kSlot);
  bench.map(kBusyChannel, kBusySlot);
  bench.commit_table();
  bench.enable(true);
  h.sink.check = false;

  // the sos of the revert boundary waits until the stale close has been seen
  auto hold = std::make_shared<bool>(false);
  h.source.sos_gate = [hold](Harness&) { return !*hold; };
  bench.on_boundary = [hold](uint64_t boundary) {
    if (boundary == kStaleClose) *hold = true;
  };
  bench.start(SourceRate::full, kSpectra, true);

  // first window: projected bank 1
  if (!bench.wait_boundaries(kFirstClose + 1, 1500000)) fail("stream stalled before the first close");
  const CovBench::CommitSeen commit = first_commit(bench, kSlot, 60000);
  if (!commit.applied) fail("the first commit of slot 0 was discarded");
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(kSlot));
  if ((result & QH_SLOT_RESULT_RANK_MASK) != expected_rank(setting)) fail("first solve rank " + num(result & 7));
  const WeightSet bank = read_bank(h, 1, kSlot);
  check_projection(h, bank, quiescent, expected_rank(setting), "first solve");
  const unsigned projected_version = h.model.add_version(channel, bank, commit.boundary);
  h.model.require_version(channel, projected_version, commit.boundary);
  h.log("first commit applied at boundary " + num(commit.boundary));
  expect_slot(h, kSlot, true, 1, 0, "after the first commit");
  if (bench.boundaries() >= kFirstClose + kCommitSpan) fail("checks of the first solve ran into the cut spectra");

  // first overrun: the count is below the limit, so the slot stays projected
  if (!bench.wait_boundaries(kFirstOverrun + 2, 1500000)) fail("stream stalled before the second close");
  expect_slot(h, kSlot, true, 1, 1, "after the first overrun");
  expect_register(h, QH_STALE_SLOTS, 0, "STALE_SLOTS after the first overrun");
  expect_register(h, QH_CNT_STALE_EVENTS, 0, "CNT_STALE_EVENTS after the first overrun");
  if (h.irq.level()) fail("irq high after an overrun below the stale limit");

  // second overrun: stale, and still projected until the next boundary
  if (!bench.wait_boundaries(kStaleClose + 1, 1500000)) fail("stream stalled before the third close");
  if (!h.wait([&] { return h.irq.level(); }, 8000)) fail("no STALE interrupt within 8,000 cycles of the third close");
  if (bench.boundaries() != kStaleClose + 1) fail("a boundary passed the held sos");
  expect_slot(h, kSlot, true, 1, 2, "stale close");
  expect_register(h, QH_STALE_SLOTS, 1u << kSlot, "STALE_SLOTS at the stale close");
  expect_register(h, QH_CNT_STALE_EVENTS, 1, "CNT_STALE_EVENTS at the stale close");
  if (!(h.axil.read(QH_IRQ_STATUS) & QH_IRQ_STALE_MASK)) fail("IRQ_STATUS.STALE clear at the stale close");
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(kSlot));
  if (status_field(status, QH_SLOT_STATUS_LAST_OUTCOME_MASK, QH_SLOT_STATUS_LAST_OUTCOME_SHIFT) != QH_OUTCOME_OVERRUN)
    fail("LAST_OUTCOME is not overrun at the stale close");

  // the revert boundary
  const unsigned reverted_version = h.model.add_version(channel, quiescent, kRevert);
  h.model.require_version(channel, reverted_version, kRevert);
  *hold = false;
  if (!bench.wait_boundaries(kRevert + 1, 20000)) fail("stream did not resume");
  h.step(16);
  expect_slot(h, kSlot, false, 1, 2, "after the revert boundary");

  bench.finish();
  h.source.sos_gate = nullptr;
  const RecordSummary summary = bench.check_records(true);
  h.log("model outcomes of slot 0: " + std::string(qh_model::outcome_name(model_close(bench, kSlot, kFirstClose)->outcome)) +
        ", " + qh_model::outcome_name(model_close(bench, kSlot, kFirstOverrun)->outcome) + ", " +
        qh_model::outcome_name(model_close(bench, kSlot, kStaleClose)->outcome) + ", " + num(bench.commits.size()) +
        " commits");
  if (model_close(bench, kSlot, kFirstClose)->outcome != qh_model::Outcome::solved ||
      model_close(bench, kSlot, kFirstOverrun)->outcome != qh_model::Outcome::overrun ||
      model_close(bench, kSlot, kStaleClose)->outcome != qh_model::Outcome::overrun)
    fail("model: slot 0's closes are not a solve and two overruns");
  check_export_counters(bench, summary);
  expect_register(h, QH_CNT_SOLVES_DONE, bench.model.counters().solved, "CNT_SOLVES_DONE");
  expect_register(h, QH_STALE_SLOTS, bench.model.stale_slots(), "STALE_SLOTS");
  expect_register(h, QH_STATUS, 0, "STATUS");
  check_slot_words(bench);

  // quiescent, then bank 1 from the commit boundary, then quiescent from the revert boundary
  h.sink.check = true;
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  for (const BeamChecker::VersionSwitch& change : h.checker.switch_log)
    if (change.channel == channel)
      h.log("channel " + num(channel) + " from version " + num(change.from) + " to " + num(change.to) + " at spectrum " +
            num(change.spectrum));
  if (!h.checker.version_use.count({channel, quiescent_version}) || !h.checker.version_use.count({channel, projected_version}))
    fail("the channel did not run on both its quiescent set and the projected bank");
  if (h.checker_version(channel) != reverted_version) fail("channel did not return to its quiescent weights");
}

namespace {

// samples in -60 to 60 on every input, a function of the spectrum alone
Vector scattered_vector(uint64_t spectrum) {
  uint64_t state = spectrum * 0x9e3779b97f4a7c15ull + 0x2545f4914f6cdd1dull;
  auto next = [&state] {
    state += 0x9e3779b97f4a7c15ull;
    uint64_t z = state;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return int(((z ^ (z >> 31)) % 121)) - 60;
  };
  Vector x;
  for (Complex& sample : x) sample = {next(), next()};
  return x;
}

constexpr unsigned kWarmElements = 128;
using WarmWords = std::array<uint32_t, kWarmElements>;

WarmWords read_warm(Harness& h, unsigned slot) {
  WarmWords words{};
  for (unsigned e = 0; e < kWarmElements; ++e) words[e] = h.axil.read(QH_WARM_Q_BASE + 4 * (slot * kWarmElements + e));
  return words;
}

// one Q-store word holds four elements of a column
constexpr unsigned kStoreWords = kWarmElements / 4;

struct StoreEnd {
  uint64_t solve_done = 0;
  WarmWords stored{};
};

// cycles between which a store word changed: the issue of the last read that returned its old element
// and the return of the first that did not
struct WordChange {
  uint64_t after = 0;
  uint64_t by = 0;
  bool before_fork = false;
};

}  // namespace

// Slot 0's first solve commits bank 1 and leaves a known warm start. Its second window carries scattered
// samples, and while that solve runs, slot 2's close finds the solver busy. The input then stops, and forked
// runs without the move find when SOLVE_DONE comes and when each word of the warm-start store is written.
// Slot 0 is then moved from channel 40 to channel 41 at a boundary placed inside that store. Every store
// word written before the move must hold the new solve's value and every one written after it the old one,
// the commit must be discarded, and neither channel may run on a projected bank after the move.
QH_TEST(solver_overrun_remap_store, 900000) {
  constexpr unsigned kSlot = 0, kBusySlot = 2, kBusyChannel = 58, kMoved = 41;
  constexpr uint64_t kFirstClose = kWalshNint, kCommitSpan = 48, kSecondClose = 2 * kWalshNint;
  constexpr uint64_t kBusyFirst = kWalshNint + kBusySlot * kWalshPeriod, kBusySecond = kBusyFirst + kWalshNint;
  constexpr uint64_t kRemap = kBusySecond + 2, kTail = 16;
  // forked runs poll the store words from this long before SOLVE_DONE
  constexpr uint64_t kStoreLead = 2000;
  const RankCase setting{kSlot, 4, 8, 0, 896};
  const unsigned channel = rank_channel(kSlot);
  CovBench bench(h);
  bench.track_solver();
  bench.commit_projected = [](int slot) { return slot == int(kSlot); };
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  const WeightSet moved_set = random_weight_set(h.rng(), 2048, 0, 15);
  h.ring.setup(kRingBase, 16, kWeightBase);
  h.ring.enable(true);
  const unsigned quiescent_version = h.ring.load(channel, quiescent);
  const unsigned moved_version = h.ring.load(kMoved, moved_set);
  require(h.ring.wait_drained(40000), "weight ring did not drain");

  bench.sample = [channel](uint64_t spectrum, unsigned at) {
    if (at == channel) {
      if (spectrum < kFirstClose) return walsh_vector(spectrum);
      return spectrum < kSecondClose ? scattered_vector(spectrum) : walsh_held(spectrum);
    }
    if (at == kMoved) return walsh_held(spectrum + 5);
    return Vector{};
  };
  const std::set<uint64_t> edges = {kBusyFirst - 1, kBusyFirst, kSecondClose - 1, kSecondClose,
                                    kBusySecond - 1, kBusySecond, kBusySecond + 1};
  cut_tracked(bench, kRemap, [&edges](uint64_t s) {
    return (s < kFirstClose && period_edge(s)) || (s >= kFirstClose && s < kFirstClose + kCommitSpan) ||
           edges.count(s);
  });

  program_solver(h, setting);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_SOLVE_DONE_MASK);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 1u << kSlot | 1u << kBusySlot, 1);
  bench.map(channel, kSlot);
  bench.map(kBusyChannel, kBusySlot);
  bench.commit_table();
  bench.enable(true);
  h.sink.check = false;
  bench.start(SourceRate::full, kRemap, true);

  // first window: projected bank 1 and the warm start of the exact eigenvectors
  if (!bench.wait_boundaries(kFirstClose + 1, 1500000)) fail("stream stalled before the first close");
  const CovBench::CommitSeen commit = first_commit(bench, kSlot, 60000);
  if (!commit.applied) fail("the first commit of slot 0 was discarded");
  const WeightSet bank = read_bank(h, 1, kSlot);
  check_projection(h, bank, quiescent, expected_rank(setting), "first solve");
  const unsigned projected_version = h.model.add_version(channel, bank, commit.boundary);
  h.model.require_version(channel, projected_version, commit.boundary);
  check_warm_start(h, setting, "first solve");
  const WarmWords old_words = read_warm(h, kSlot);
  if (bench.boundaries() >= kFirstClose + kCommitSpan) fail("checks of the first solve ran into the cut spectra");

  // second solve in flight, slot 2's close an overrun, then the input stops
  if (!bench.wait_boundaries(kRemap, 1500000) || !h.wait([&] { return h.source.idle(); }, 20000))
    fail("stream stalled before the move");
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK)) fail("SOLVER_BUSY low before the move");
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_SOLVE_DONE_MASK);
  h.step(4);
  if (h.irq.level()) fail("irq still high with SOLVE_DONE cleared");
  bench.unmap(channel);
  bench.map(kMoved, kSlot);
  bench.commit_table();

  // forked runs, which pass no boundary and so never see the move
  const StoreEnd end = run_forked<StoreEnd>(h, "forked run to SOLVE_DONE", [&h] {
    if (!h.wait([&] { return h.irq.level(); }, 60000)) fail("no SOLVE_DONE within 60,000 cycles");
    StoreEnd found;
    found.solve_done = h.irq.last_rise_cycle();
    found.stored = read_warm(h, kSlot);
    return found;
  });
  h.log("forked run: SOLVE_DONE at cycle " + num(end.solve_done) + ", " + num(end.solve_done - h.cycle()) +
        " cycles after the fork");
  if (end.solve_done < h.cycle() + kStoreLead + 64) fail("the solve ended too soon after the input stopped");
  h.step(end.solve_done - kStoreLead - h.cycle());

  std::array<std::optional<WordChange>, kStoreWords> changes;
  for (unsigned w = 0; w < kStoreWords; ++w) {
    unsigned element = kWarmElements;
    for (unsigned e = 4 * w; e < 4 * w + 4 && element == kWarmElements; ++e)
      if (old_words[e] != end.stored[e]) element = e;
    if (element == kWarmElements) continue;
    const uint32_t address = QH_WARM_Q_BASE + 4 * (kSlot * kWarmElements + element);
    const uint32_t stale = old_words[element];
    const uint64_t limit = end.solve_done + 200;
    changes[w] = run_forked<WordChange>(h, "forked run polling store word " + num(w), [&h, address, stale, limit] {
      WordChange change{h.cycle(), 0, true};
      while (h.cycle() < limit) {
        const uint64_t issued = h.cycle();
        if (h.axil.read(address) != stale) {
          change.by = h.cycle();
          return change;
        }
        change.after = issued;
        change.before_fork = false;
      }
      fail("store word not written by SOLVE_DONE");
    });
    if (changes[w]->before_fork)
      fail("store word " + num(w) + " was written more than " + num(kStoreLead) + " cycles before SOLVE_DONE");
  }

  // the boundary that splits the most words on both sides, with two cycles of margin each way
  auto split = [&changes](uint64_t at, unsigned* written, unsigned* refused) {
    *written = *refused = 0;
    for (const auto& change : changes) {
      if (!change) continue;
      *written += change->by + 2 <= at;
      *refused += change->after >= at + 3;
    }
  };
  uint64_t remap_cycle = 0;
  unsigned best = 0;
  std::string timeline;
  for (unsigned w = 0; w < kStoreWords; ++w) {
    if (!changes[w]) {
      timeline += " " + num(w) + ":same";
      continue;
    }
    timeline += " " + num(w) + ":" + num(changes[w]->after - end.solve_done + kStoreLead) + "-" +
                num(changes[w]->by - end.solve_done + kStoreLead);
    for (uint64_t at : {changes[w]->by + 2, changes[w]->after - 3}) {
      unsigned written = 0, refused = 0;
      split(at, &written, &refused);
      if (std::min(written, refused) > best) {
        best = std::min(written, refused);
        remap_cycle = at;
      }
    }
  }
  h.log("store words written, cycles after the fork at SOLVE_DONE - " + num(kStoreLead) + ":" + timeline);
  if (best == 0) fail("no boundary splits the warm-start store");
  if (remap_cycle < h.cycle() + 64) fail("the store begins too soon after the fork to place the move");

  // the move
  auto gate = std::make_shared<uint64_t>(remap_cycle);
  h.source.sos_gate = [gate](Harness& harness) { return harness.cycle() >= *gate; };
  bench.start(SourceRate::full, kTail, true);
  if (!bench.wait_boundaries(kRemap + 1, 20000)) fail("the move's sos was not accepted");
  const uint64_t moved_at = bench.boundary_cycle(kRemap);
  unsigned written = 0, refused = 0;
  split(moved_at, &written, &refused);
  h.log("move at cycle " + num(moved_at) + " (aimed at " + num(remap_cycle) + "), " + num(written) +
        " store words written before it and " + num(refused) + " after it in the forked runs");
  if (!written || !refused) fail("the move did not fall inside the warm-start store");
  const unsigned reverted_version = h.model.add_version(channel, quiescent, kRemap);
  h.model.require_version(channel, reverted_version, kRemap);
  h.step(16);
  expect_slot(h, kSlot, false, 1, 0, "after the move");
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK)) fail("SOLVER_BUSY low before the discard");
  expect_register(h, QH_CNT_COMMITS_DISCARDED, 0, "CNT_COMMITS_DISCARDED before the discard");

  bench.finish();
  h.source.sos_gate = nullptr;
  const RecordSummary summary = bench.check_records(true);
  std::string commits;
  for (const CovBench::CommitSeen& seen : bench.commits)
    commits += " slot " + num(seen.slot) + (seen.applied ? " applied" : " discarded") + " at " + num(seen.boundary);
  h.log("commits:" + commits);
  if (bench.commits.empty() || bench.commits.back().slot != int(kSlot) || bench.commits.back().applied ||
      bench.commits.back().boundary <= kRemap)
    fail("the commit of the moved slot was not discarded after the move");
  if (model_close(bench, kSlot, kSecondClose)->outcome != qh_model::Outcome::solved ||
      model_close(bench, kBusySlot, kBusySecond)->outcome != qh_model::Outcome::overrun)
    fail("model: slot 0's second close is not solved or slot 2's close during it not an overrun");
  check_export_counters(bench, summary);
  expect_register(h, QH_CNT_COMMITS_DISCARDED, 1, "CNT_COMMITS_DISCARDED");
  expect_register(h, QH_CNT_SOLVES_DONE, bench.model.counters().solved, "CNT_SOLVES_DONE");
  expect_register(h, QH_STATUS, 0, "STATUS");
  check_slot_words(bench);
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(kSlot));
  if (status_field(status, QH_SLOT_STATUS_CHANNEL_MASK, QH_SLOT_STATUS_CHANNEL_SHIFT) != kMoved)
    fail("slot status does not show channel " + num(kMoved));
  expect_slot(h, kSlot, false, 1, 0, "after the discard");

  // every store word is whole, from the old solve or the new one, and on the side of the move it was written
  const WarmWords final_words = read_warm(h, kSlot);
  unsigned kept_old = 0, kept_new = 0;
  std::string deviations;
  for (unsigned w = 0; w < kStoreWords; ++w) {
    bool is_old = true, is_new = true;
    for (unsigned e = 4 * w; e < 4 * w + 4; ++e) {
      is_old &= final_words[e] == old_words[e];
      is_new &= final_words[e] == end.stored[e];
    }
    if (!changes[w]) {
      if (!is_old) deviations += " word " + num(w) + " is neither solve's";
      continue;
    }
    kept_old += is_old;
    kept_new += is_new;
    if (!is_old && !is_new) deviations += " word " + num(w) + " is neither solve's";
    else if (is_old && changes[w]->by + 2 <= moved_at) deviations += " word " + num(w) + " lost a write before the move";
    else if (is_new && changes[w]->after >= moved_at + 3) deviations += " word " + num(w) + " was written after the move";
  }
  h.log("warm-start store after the move: " + num(kept_new) + " words of the new solve, " + num(kept_old) + " of the old");
  if (!deviations.empty()) fail("warm-start store of slot 0:" + deviations);

  // channel 40 on bank 1 until the move and quiescent from it, channel 41 on its quiescent set throughout
  h.sink.check = true;
  h.checker.check_pending(h);
  if (!h.drain(400000)) fail("output did not drain");
  for (const BeamChecker::VersionSwitch& change : h.checker.switch_log)
    if (change.channel == channel || change.channel == kMoved)
      h.log("channel " + num(change.channel) + " from version " + num(change.from) + " to " + num(change.to) +
            " at spectrum " + num(change.spectrum));
  if (!h.checker.version_use.count({channel, quiescent_version}) || !h.checker.version_use.count({channel, projected_version}))
    fail("channel " + num(channel) + " did not run on both its quiescent set and the projected bank");
  if (h.checker_version(channel) != reverted_version) fail("channel " + num(channel) + " did not end on its quiescent set");
  if (h.checker_version(kMoved) != moved_version) fail("channel " + num(kMoved) + " left its quiescent set");
  const uint32_t idle_shift = h.axil.read(bank_shift_address(0, kSlot));
  h.log("bank 0 shift word of slot 0 after the discard " + hex(idle_shift) + ", quiescent shift of channel " +
        num(channel) + " " + hex(quiescent.shift));
}

namespace {

// spectra that carry the table writes of one remap, long enough for a status read, three writes and the
// commit polls of a tracked run
constexpr unsigned kRemapCut = 32;

// the slot's channel after each remap, -1 for unmapped. An odd count passes once through the detour
// channel, so that every count ends on the channel it started from.
std::vector<int> remap_path(unsigned remaps, unsigned channel, unsigned detour) {
  std::vector<int> path;
  if (remaps % 2) path = {-1, int(detour), int(channel)};
  while (path.size() < remaps) path.insert(path.end(), {-1, int(channel)});
  return path;
}

// Slot 0 solves the Walsh window at rank 4 under 24 iterations. While the solve runs, the slot is remapped
// the given number of times, one table commit and one boundary each, and ends on its own channel. Any
// remap must discard the commit, and 256 of them bring SLOT_STATUS.GEN back to the solved window's value.
// With none the commit is applied. The covariance model follows the solver and decides each commit.
void remap_during_one_solve(Harness& h, unsigned remaps) {
  constexpr unsigned kSlot = 0;
  constexpr uint64_t kFirstClose = kWalshNint, kFirstRemap = kFirstClose + 4, kTail = 12;
  const RankCase setting{kSlot, 4, 24, 0, 896};
  const unsigned channel = rank_channel(kSlot), detour = channel + 1;
  const uint64_t last_remap = kFirstRemap + remaps;
  const bool applies = remaps == 0;
  CovBench bench(h);
  bench.track_solver();
  bench.commit_projected = [](int slot) { return slot == int(kSlot); };
  const WeightSet quiescent = random_weight_set(h.rng(), 2048, 0, 15);
  const unsigned quiescent_version = load_quiescent(h, channel, quiescent);

  // reset leaves both RAMs with their random contents
  const WarmWords old_warm = read_warm(h, kSlot);
  const WeightSet old_bank = read_bank(h, 0, kSlot);

  bench.sample = [channel](uint64_t spectrum, unsigned at) {
    if (at != channel) return Vector{};
    return spectrum < kFirstClose ? walsh_vector(spectrum) : walsh_held(spectrum);
  };
  cut_tracked(bench, kFirstClose, [](uint64_t s) { return period_edge(s); });
  for (uint64_t s = kFirstRemap; s < last_remap; ++s) bench.aborts[s] = {Abort::early_sos, kRemapCut};

  program_solver(h, setting);
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.map(channel, kSlot);
  bench.commit_table();
  bench.enable(true);
  h.sink.check = false;
  bench.start(SourceRate::full, last_remap + 400, true);

  // the close is carried out in the whole spectra after the window
  if (!bench.wait_boundaries(kFirstRemap + 1, 1500000)) fail("stream stalled before the first remap");
  const uint32_t window_status = h.axil.read(QH_SLOT_STATUS(kSlot));
  const unsigned generation = status_field(window_status, QH_SLOT_STATUS_GEN_MASK, QH_SLOT_STATUS_GEN_SHIFT);
  h.log("solve of the window: SLOT_STATUS " + qh_model::describe_slot_status(window_status));
  if (!(window_status & QH_SLOT_STATUS_SOLVING_MASK) || bench.model.solving_slot() != int(kSlot))
    fail("slot 0 is not solving after its close, in the design or in the model");

  // one remap per spectrum, its writes at least 16 cycles after the boundary that applied the one before
  const std::vector<int> path = remap_path(remaps, channel, detour);
  int mapped = int(channel);
  for (unsigned n = 0; n <= remaps; ++n) {
    const uint64_t spectrum = kFirstRemap + n;
    if (!bench.wait_boundaries(spectrum + 1, 20000)) fail("stream stalled at remap " + num(n));
    h.step(16);
    const uint32_t status = h.axil.read(QH_SLOT_STATUS(kSlot));
    const bool seen_mapped = status & QH_SLOT_STATUS_MAPPED_MASK;
    const unsigned seen_channel = status_field(status, QH_SLOT_STATUS_CHANNEL_MASK, QH_SLOT_STATUS_CHANNEL_SHIFT);
    const unsigned seen_generation = status_field(status, QH_SLOT_STATUS_GEN_MASK, QH_SLOT_STATUS_GEN_SHIFT);
    if (seen_mapped != (mapped >= 0) || (mapped >= 0 && seen_channel != unsigned(mapped)) ||
        seen_generation != ((generation + n) & 0xff))
      fail("after " + num(n) + " remaps SLOT_STATUS " + qh_model::describe_slot_status(status) + ", expected " +
           (mapped >= 0 ? "channel " + num(mapped) : std::string("unmapped")) + " and generation " +
           num((generation + n) & 0xff));
    if (n == remaps) break;
    if (mapped >= 0) bench.unmap(unsigned(mapped));
    if (path[n] >= 0) bench.map(unsigned(path[n]), kSlot);
    bench.commit_table();
    if (bench.boundaries() != spectrum + 1) fail("a boundary passed the table writes of remap " + num(n));
    mapped = path[n];
  }
  h.log(num(remaps) + " remaps applied at boundaries " + num(kFirstRemap + 1) + " to " + num(last_remap) +
        ", SLOT_STATUS.GEN " + num(generation) + " in the window and " + num((generation + remaps) & 0xff) + " now");

  // every remap must have fallen inside the solve
  if (!(h.axil.read(QH_STATUS) & QH_STATUS_SOLVER_BUSY_MASK) || h.axil.read(QH_CNT_COMMITS_APPLIED) ||
      h.axil.read(QH_CNT_COMMITS_DISCARDED) || !bench.commits.empty())
    fail("the commit was decided before the last remap, so the solve is too short for the remaps");

  const CovBench::CommitSeen commit = first_commit(bench, kSlot, 400000);
  h.log("commit " + std::string(commit.applied ? "applied" : "discarded") + " at boundary " + num(commit.boundary) +
        ", " + num(commit.boundary - last_remap) + " boundaries after the last remap");
  if (!bench.wait_boundaries(commit.boundary + kTail, 40000)) fail("stream stalled after the commit");
  bench.stop_feeding();
  bench.finish();

  Findings findings;
  findings.check(commit.applied == applies,
                 std::string("the commit was ") + (commit.applied ? "applied" : "discarded") + " after " + num(remaps) +
                     " remaps");
  auto expect = [&](uint32_t address, uint32_t want, const std::string& name) {
    expect_read(h, findings, address, want, name);
  };
  expect(QH_CNT_COMMITS_APPLIED, applies ? 1 : 0, "CNT_COMMITS_APPLIED");
  expect(QH_CNT_COMMITS_DISCARDED, applies ? 0 : 1, "CNT_COMMITS_DISCARDED");
  expect(QH_CNT_OUTCOME_SOLVED, 1, "CNT_OUTCOME_SOLVED");
  expect(QH_CNT_SOLVES_DONE, 1, "CNT_SOLVES_DONE");
  expect(QH_STATUS, 0, "STATUS");
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(kSlot));
  findings.check((result & QH_SLOT_RESULT_RANK_MASK) == expected_rank(setting) &&
                     status_field(result, QH_SLOT_RESULT_ITERATIONS_MASK, QH_SLOT_RESULT_ITERATIONS_SHIFT) ==
                         setting.max_iter,
                 "SLOT_RESULT " + hex(result) + ", expected rank " + num(expected_rank(setting)) + " after " +
                     num(setting.max_iter) + " iterations");
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(kSlot));
  h.log("after the commit: SLOT_STATUS " + qh_model::describe_slot_status(status));
  findings.check(bool(status & QH_SLOT_STATUS_USE_PROJECTED_MASK) == applies &&
                     status_field(status, QH_SLOT_STATUS_ACTIVE_BANK_MASK, QH_SLOT_STATUS_ACTIVE_BANK_SHIFT) ==
                         unsigned(applies),
                 "SLOT_STATUS " + qh_model::describe_slot_status(status) + ", expected USE_PROJECTED and ACTIVE_BANK " +
                     num(applies));
  findings.check((status & QH_SLOT_STATUS_MAPPED_MASK) &&
                     status_field(status, QH_SLOT_STATUS_CHANNEL_MASK, QH_SLOT_STATUS_CHANNEL_SHIFT) == channel &&
                     status_field(status, QH_SLOT_STATUS_GEN_MASK, QH_SLOT_STATUS_GEN_SHIFT) ==
                         ((generation + remaps) & 0xff),
                 "SLOT_STATUS " + qh_model::describe_slot_status(status) + ", expected channel " + num(channel) +
                     " and generation " + num((generation + remaps) & 0xff));
  try {
    bench.check_outcome_counters();
    check_slot_words(bench);
  } catch (const TestFailure& failure) {
    findings.check(false, failure.what());
  }

  // bank 0 stays in force, and the quiescent set and the warm start are left as they were
  unsigned version = quiescent_version;
  if (applies) {
    const WeightSet bank = read_bank(h, 1, kSlot);
    check_projection(h, bank, quiescent, expected_rank(setting), "applied commit");
    check_warm_start(h, setting, "applied commit");
    version = h.model.add_version(channel, bank, commit.boundary);
    h.model.require_version(channel, version, commit.boundary);
  } else {
    findings.check(read_bank(h, 0, kSlot) == old_bank, "projected bank 0 of slot 0 changed");
    const WindowSet window = read_window(h, channel);
    findings.check(window == window_of(quiescent),
                   "quiescent set of channel " + num(channel) + window_difference(window, window_of(quiescent)));
    const WarmWords warm = read_warm(h, kSlot);
    unsigned changed = 0;
    for (unsigned e = 0; e < kWarmElements; ++e) changed += warm[e] != old_warm[e];
    findings.check(changed == 0, num(changed) + " warm-start elements of slot 0 written by the discarded solve");
  }

  // the channel on its quiescent set throughout, or on bank 1 from the commit
  h.sink.check = true;
  try {
    h.checker.check_pending(h);
    if (!h.drain(400000)) fail("output did not drain");
  } catch (const TestFailure& failure) {
    findings.check(false, std::string("output: ") + failure.what());
  }
  for (const auto& [key, spectra] : h.checker.version_use)
    if (key.first == channel)
      h.log("channel " + num(channel) + " ran " + num(spectra) + " spectra on version " + num(key.second));
  findings.check(h.checker_version(channel) == version,
                 "channel " + num(channel) + " ended on version " + num(h.checker_version(channel)) + ", expected " +
                     num(version));
  findings.finish(h, h.options().test.c_str());
}

}  // namespace

QH_TEST(solver_remap_wrap_0, 700000) { remap_during_one_solve(h, 0); }
QH_TEST(solver_remap_wrap_255, 700000) { remap_during_one_solve(h, 255); }
QH_TEST(solver_remap_wrap_256, 700000) { remap_during_one_solve(h, 256); }
QH_TEST(solver_remap_wrap_257, 700000) { remap_during_one_solve(h, 257); }
