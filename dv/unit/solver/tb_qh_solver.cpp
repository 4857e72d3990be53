// Scenarios and the double-precision reference for the solver unit test.
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <vector>

namespace {

using cplx = std::complex<double>;
using cvec = std::vector<cplx>;

constexpr int kInputs = 32;
constexpr int kBeams = 8;
constexpr int kEntries = kInputs * (kInputs + 1) / 2;
constexpr int kSnapshots = 4096;
constexpr double kPi = 3.14159265358979323846;
constexpr double kSuppressionDb = -40.0;
constexpr double kGainToleranceDb = 0.5;
constexpr double kInvariantLimit = 1.0 / 1024.0;

// a column whose eigenvalue is near 2^-22 of the largest can collapse on the 2^-16 rounding of V alone,
// so the kept count is checked only when each of the first d eigenvalues is clearly kept or zero
constexpr double kKeptRatio = 1.0 / 16384.0;
constexpr double kZeroRatio = 1e-12;

struct Source {
  double u;
  double v;
  double inr_db;
  int element;  // a source on one input only when >= 0
};

struct Scenario {
  const char* name;
  std::vector<Source> sources;
  bool zero;
  int weight_scale;
  int shift;
  int columns;
  int max_iter;
  int tolerance;
  int slot;
  int loaded;
  int seed;
  int expect_rank;
  int remap;  // remap the slot while the solve runs: 1 after 3,000 cycles, 2 in the warm-start load, 3 in the store,
              // 4 in the cycle of the store's first write, 5 in the cycle of the first write after column 0
  int reset;  // reset the block while the solve runs, then solve again at once
  int random_sources;  // this many sources at random directions and powers instead of the list
  int exact = 0;  // noise-free triangle of exact rank, built from the powers without snapshots
  int beam_element = -1;  // when >= 0, beam b weights only this input, with kElementWeights[b]
  int known_issue = 0;  // a failing check of this case is listed in the known issues and does not fail the test
};

// a shift clamped at 0 saturates and one clamped at 15 keeps too few bits, so those cases check the rule only
bool clamped(const Scenario& sc) { return sc.shift == 0 || sc.shift == 15; }

// weights of the one-input beams, spread so that some projections leave a residue of one or two bits
const int kElementWeights[8] = {1, 3, 17, 100, 555, 1024, 1500, 2047};

const Source kNear{0.02, 0.58, 30.0, -1};
const Source kPair{0.04, 0.595, 24.0, -1};

// every case of the test, in order
const std::vector<Scenario> kScenarios = {
    {"inr10", {{0.02, 0.58, 10.0, -1}}, false, 2047, 8, 4, 8, 0, 3, 1, 11, 1, 0, 0, 0},
    {"inr40_small", {{0.02, 0.58, 40.0, -1}}, false, 128, 4, 4, 8, 0, 4, 1, 12, 1, 0, 0, 0},
    {"near_pair", {kNear, kPair}, false, 2047, 8, 4, 8, 0, 5, 1, 13, 2, 0, 0, 0},
    {"four_rank4", {kNear, kPair, {-0.45, 0.62, 20.0, -1}, {0.72, 0.31, 35.0, -1}}, false, 2047, 8, 4, 8, 0, 6,
     1, 14, 4, 0, 0, 0},
    {"four_warm_small", {kNear, kPair, {-0.45, 0.62, 20.0, -1}, {0.72, 0.31, 35.0, -1}}, false, 128, 4, 4, 8, 16,
     6, 1, 15, 4, 0, 0, 0},
    {"three_mixed", {{0.02, 0.58, 40.0, -1}, {-0.45, 0.62, 25.0, -1}, {0.72, 0.31, 20.0, -1}}, false, 2047, 8, 4,
     8, 0, 7, 1, 16, 3, 0, 0, 0},
    {"noise_only", {}, false, 2047, 8, 4, 8, 0, 8, 1, 17, 0, 0, 0, 0},
    {"all_zero", {}, true, 2047, 8, 4, 8, 0, 3, 1, 18, 0, 0, 0, 0},
    {"one_column", {{0.3, -0.4, 25.0, -1}}, false, 2047, 8, 1, 8, 16, 9, 1, 19, 1, 0, 0, 0},
    {"three_columns", {kNear, {-0.5, -0.3, 28.0, -1}}, false, 1024, 6, 3, 8, 16, 10, 1, 20, 2, 0, 0, 0},
    {"unloaded", {kNear}, false, 2047, 8, 4, 8, 0, 11, 0, 21, 1, 0, 0, 0},
    {"clamp_low", {kNear}, false, 2047, 0, 4, 8, 0, 12, 1, 22, 1, 0, 0, 0},
    {"clamp_high", {kNear}, false, 16, 15, 4, 8, 0, 13, 1, 23, 1, 0, 0, 0},
    {"one_element", {{0.0, 0.0, 30.0, 5}}, false, 2047, 8, 4, 8, 16, 14, 1, 24, 1, 0, 0, 0},
    {"remap_in_flight", {kNear}, false, 2047, 8, 2, 8, 0, 15, 1, 25, 1, 1, 0, 0},
    {"random_two", {}, false, 2047, 8, 4, 8, 16, 16, 1, 26, 2, 0, 0, 2},
    {"random_four_small", {}, false, 128, 4, 4, 8, 16, 17, 1, 27, 4, 0, 0, 4},
    {"reset_in_flight", {kNear, kPair}, false, 2047, 8, 4, 8, 0, 18, 1, 28, 2, 0, 1, 0},
    {"exact_rank2_warm", {{0.5, 0.5, 40.0, -1}, {-0.5, 0.0, 20.0, -1}}, false, 2047, 8, 4, 8, 16, 6, 1, 29, 2, 0,
     0, 0, 1},
    {"clamp_high_residue", {{0.0, 0.0, 30.0, 5}}, false, 0, 15, 4, 8, 0, 19, 1, 30, 1, 0, 0, 0, 1, 5},
    {"remap_in_warm_load", {kNear}, false, 2047, 8, 4, 8, 0, 6, 1, 31, 1, 2, 0, 0},
    {"remap_in_store", {kNear}, false, 2047, 8, 2, 8, 0, 20, 1, 32, 1, 3, 0, 0},
    {"remap_at_store_write", {kNear}, false, 2047, 8, 2, 8, 0, 21, 1, 33, 1, 4, 0, 0},
    {"remap_mid_store", {kNear}, false, 2047, 8, 2, 8, 0, 22, 1, 34, 1, 5, 0, 0},
};

struct State {
  const Scenario* scenario = nullptr;
  int tri_re[kEntries];
  int tri_im[kEntries];
  int exponent = 0;
  uint64_t trace = 0;
  int weight_re[kBeams][kInputs];
  int weight_im[kBeams][kInputs];
  int out_re[kBeams][kInputs];
  int out_im[kBeams][kInputs];
  int out_shift[kBeams];
  int q_re[4][kInputs];
  int q_im[4][kInputs];
  std::vector<cvec> subspace;
  std::vector<double> eigenvalues;
} state;

uint64_t rng_state = 1;

uint64_t next_random() {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

double uniform() { return (static_cast<double>(next_random() >> 11) + 0.5) / 9007199254740992.0; }

cplx gaussian() {
  double radius = std::sqrt(-std::log(uniform()));
  double angle = 2.0 * kPi * uniform();
  return {radius * std::cos(angle), radius * std::sin(angle)};
}

cvec steering(double u, double v) {
  cvec a(kInputs);
  for (int e = 0; e < kInputs; e++) {
    double x = 0.5 * (e % 8);
    double y = 0.5 * (e / 8);
    a[e] = std::polar(1.0, 2.0 * kPi * (x * u + y * v));
  }
  return a;
}

cvec source_vector(const Source& s) {
  if (s.element >= 0) {
    cvec a(kInputs, 0.0);
    a[s.element] = 1.0;
    return a;
  }
  return steering(s.u, s.v);
}

const double kLooks[kBeams][2] = {{-0.3, -0.2}, {-0.1, -0.2}, {0.1, -0.2}, {0.3, -0.2},
                                  {-0.3, 0.2},  {-0.1, 0.2},  {0.1, 0.2},  {0.3, 0.2}};

int tri_index(int i, int j) { return i * (65 - i) / 2 + (j - i); }

// cyclic jacobi on a real symmetric matrix, eigenvectors in the columns of v
void jacobi(int n, std::vector<double>& a, std::vector<double>& v) {
  v.assign(n * n, 0.0);
  for (int k = 0; k < n; k++) v[k * n + k] = 1.0;
  double scale = 0.0;
  for (double x : a) scale += x * x;
  for (int sweep = 0; sweep < 100; sweep++) {
    double off = 0.0;
    for (int p = 0; p < n; p++)
      for (int q = p + 1; q < n; q++) off += a[p * n + q] * a[p * n + q];
    if (off <= 1e-30 * scale) break;
    for (int p = 0; p < n; p++) {
      for (int q = p + 1; q < n; q++) {
        double apq = a[p * n + q];
        if (std::fabs(apq) < 1e-300) continue;
        double theta = (a[q * n + q] - a[p * n + p]) / (2.0 * apq);
        double t = (theta >= 0 ? 1.0 : -1.0) / (std::fabs(theta) + std::sqrt(theta * theta + 1.0));
        double c = 1.0 / std::sqrt(t * t + 1.0);
        double s = t * c;
        for (int k = 0; k < n; k++) {
          double akp = a[k * n + p], akq = a[k * n + q];
          a[k * n + p] = c * akp - s * akq;
          a[k * n + q] = s * akp + c * akq;
        }
        for (int k = 0; k < n; k++) {
          double apk = a[p * n + k], aqk = a[q * n + k];
          a[p * n + k] = c * apk - s * aqk;
          a[q * n + k] = s * apk + c * aqk;
        }
        for (int k = 0; k < n; k++) {
          double vkp = v[k * n + p], vkq = v[k * n + q];
          v[k * n + p] = c * vkp - s * vkq;
          v[k * n + q] = s * vkp + c * vkq;
        }
      }
    }
  }
}

double norm(const cvec& x) {
  double s = 0.0;
  for (const cplx& e : x) s += std::norm(e);
  return std::sqrt(s);
}

cplx inner(const cvec& x, const cvec& y) {  // x^H y
  cplx s = 0.0;
  for (int e = 0; e < kInputs; e++) s += std::conj(x[e]) * y[e];
  return s;
}

// orthonormal basis of the top `rank` eigenspace of the hermitian h, and its eigenvalues
void eigenspace(const std::vector<cvec>& h, int rank, std::vector<cvec>& basis, std::vector<double>& values) {
  const int n = 2 * kInputs;
  std::vector<double> a(n * n), v;
  for (int i = 0; i < kInputs; i++) {
    for (int j = 0; j < kInputs; j++) {
      a[i * n + j] = h[i][j].real();
      a[(i + kInputs) * n + j + kInputs] = h[i][j].real();
      a[(i + kInputs) * n + j] = h[i][j].imag();
      a[i * n + j + kInputs] = -h[i][j].imag();
    }
  }
  jacobi(n, a, v);
  std::vector<int> order(n);
  for (int k = 0; k < n; k++) order[k] = k;
  for (int x = 0; x < n; x++)
    for (int y = x + 1; y < n; y++)
      if (a[order[y] * n + order[y]] > a[order[x] * n + order[x]]) std::swap(order[x], order[y]);
  values.clear();
  for (int k = 0; k < n; k += 2) values.push_back(a[order[k] * n + order[k]]);
  basis.clear();
  for (int k = 0; k < 2 * rank && static_cast<int>(basis.size()) < rank; k++) {
    cvec z(kInputs);
    for (int e = 0; e < kInputs; e++) z[e] = cplx(v[e * n + order[k]], v[(e + kInputs) * n + order[k]]);
    for (const cvec& b : basis) {
      cplx r = inner(b, z);
      for (int e = 0; e < kInputs; e++) z[e] -= r * b[e];
    }
    double length = norm(z);
    if (length < 0.5) continue;
    for (cplx& e : z) e /= length;
    basis.push_back(z);
  }
}

cvec project(const std::vector<cvec>& basis, const cvec& w) {
  cvec out = w;
  for (const cvec& q : basis) {
    cplx r = inner(q, w);
    for (int e = 0; e < kInputs; e++) out[e] -= r * q[e];
  }
  return out;
}

// the block floating point of the triangle: one exponent, round half up, saturate
void quantize(const std::vector<int64_t>& re, const std::vector<int64_t>& im) {
  uint64_t mag_or = 0;
  for (int n = 0; n < kEntries; n++) mag_or |= static_cast<uint64_t>(std::llabs(re[n])) |
                                               static_cast<uint64_t>(std::llabs(im[n]));
  int e = 0;
  for (int b = 17; b < 40; b++)
    if (mag_or >> b & 1) e = b - 16;
  state.exponent = e;
  auto round = [e](int64_t x) {
    int64_t guard = (x * 2) >> e;
    int64_t r = (guard + 1) >> 1;
    return static_cast<int>(r > 131071 ? 131071 : r);
  };
  for (int n = 0; n < kEntries; n++) {
    state.tri_re[n] = round(re[n]);
    state.tri_im[n] = round(im[n]);
  }
}

int magnitude_bits(int x) {
  int folded = x < 0 ? ~x : x;
  int bits = 0;
  while (folded >> bits) bits++;
  return bits;
}

double db(double ratio) { return 10.0 * std::log10(ratio > 1e-30 ? ratio : 1e-30); }

std::vector<Scenario> scenarios = kScenarios;

// sources away from the look directions and from each other
void draw_sources(Scenario& sc) {
  sc.sources.clear();
  while (static_cast<int>(sc.sources.size()) < sc.random_sources) {
    Source s{1.4 * uniform() - 0.7, 1.4 * uniform() - 0.7, 10.0 + 30.0 * uniform(), -1};
    bool clear = true;
    for (const auto& look : kLooks) clear = clear && std::hypot(s.u - look[0], s.v - look[1]) > 0.15;
    for (const Source& t : sc.sources) clear = clear && std::hypot(s.u - t.u, s.v - t.v) > 0.15;
    if (clear) sc.sources.push_back(s);
  }
}

}  // namespace

extern "C" {

int tb_case_count() { return static_cast<int>(kScenarios.size()); }

void tb_make_case(int id) {
  Scenario& sc = scenarios[id];
  state.scenario = &sc;
  rng_state = 0x51485246ull * 1000003ull + static_cast<uint64_t>(sc.seed);
  if (sc.random_sources > 0) draw_sources(sc);

  // window covariance in double precision, scaled to the accumulator range
  std::vector<cvec> r(kInputs, cvec(kInputs, 0.0));
  std::vector<cvec> sources;
  for (const Source& s : sc.sources) sources.push_back(source_vector(s));
  if (sc.exact) {
    // integer powers summing to 2^16 on quarter-turn steering vectors keep every entry exact through
    // the scaling and the block exponent
    double total = 0.0;
    for (const Source& s : sc.sources) total += std::pow(10.0, s.inr_db / 10.0);
    std::vector<double> power(sources.size());
    power[0] = 65536.0;
    for (size_t k = 1; k < sources.size(); k++) {
      power[k] = std::round(65536.0 * std::pow(10.0, sc.sources[k].inr_db / 10.0) / total);
      power[0] -= power[k];
    }
    for (size_t k = 0; k < sources.size(); k++)
      for (int i = 0; i < kInputs; i++)
        for (int j = i; j < kInputs; j++) r[i][j] += power[k] * sources[k][i] * std::conj(sources[k][j]);
  } else {
    cvec x(kInputs);
    for (int n = 0; n < kSnapshots; n++) {
      for (int e = 0; e < kInputs; e++) x[e] = gaussian();
      for (size_t k = 0; k < sources.size(); k++) {
        cplx amplitude = std::polar(std::sqrt(std::pow(10.0, sc.sources[k].inr_db / 10.0)), 2.0 * kPi * uniform());
        for (int e = 0; e < kInputs; e++) x[e] += amplitude * sources[k][e];
      }
      for (int i = 0; i < kInputs; i++)
        for (int j = i; j < kInputs; j++) r[i][j] += x[i] * std::conj(x[j]);
    }
  }
  double top = 0.0;
  for (int i = 0; i < kInputs; i++) top = std::max(top, r[i][i].real());
  std::vector<int64_t> re(kEntries, 0), im(kEntries, 0);
  state.trace = 0;
  if (!sc.zero) {
    for (int i = 0; i < kInputs; i++) {
      for (int j = i; j < kInputs; j++) {
        cplx raw = r[i][j] * (67108864.0 / top);
        re[tri_index(i, j)] = std::llround(raw.real());
        im[tri_index(i, j)] = i == j ? 0 : std::llround(raw.imag());
      }
      state.trace += static_cast<uint64_t>(re[tri_index(i, i)]);
    }
  }
  quantize(re, im);

  // reference subspace from the triangle the solver sees
  std::vector<cvec> h(kInputs, cvec(kInputs));
  for (int i = 0; i < kInputs; i++) {
    for (int j = i; j < kInputs; j++) {
      cplx value(state.tri_re[tri_index(i, j)], state.tri_im[tri_index(i, j)]);
      h[i][j] = value;
      h[j][i] = std::conj(value);
    }
  }
  eigenspace(h, sc.expect_rank, state.subspace, state.eigenvalues);

  // quiescent beams towards the look directions, or on one input
  for (int b = 0; b < kBeams; b++) {
    if (sc.beam_element >= 0) {
      for (int e = 0; e < kInputs; e++) {
        state.weight_re[b][e] = e == sc.beam_element ? kElementWeights[b] : 0;
        state.weight_im[b][e] = 0;
      }
      continue;
    }
    cvec a = steering(kLooks[b][0], kLooks[b][1]);
    for (int e = 0; e < kInputs; e++) {
      state.weight_re[b][e] = std::max(-2048, std::min(2047, static_cast<int>(std::lround(sc.weight_scale * a[e].real()))));
      state.weight_im[b][e] = std::max(-2048, std::min(2047, static_cast<int>(std::lround(sc.weight_scale * a[e].imag()))));
    }
  }
}

int tb_tri(int n, int part) { return part ? state.tri_im[n] : state.tri_re[n]; }
int tb_exponent() { return state.exponent; }
long long tb_trace() { return static_cast<long long>(state.trace); }
int tb_weight(int b, int i, int part) { return part ? state.weight_im[b][i] : state.weight_re[b][i]; }
int tb_shift(int) { return state.scenario->shift; }

// columns, max_iter, tolerance, collapse, alpha, slot, loaded, expected rank, zero, remap, reset, known issue
int tb_config(int field) {
  const Scenario& sc = *state.scenario;
  switch (field) {
    case 0: return sc.columns;
    case 1: return sc.max_iter;
    case 2: return sc.tolerance;
    case 3: return 16;
    case 4: return 0x400;
    case 5: return sc.slot;
    case 6: return sc.loaded;
    case 7: return sc.expect_rank;
    case 8: return sc.zero ? 1 : 0;
    case 9: return sc.remap;
    case 11: return sc.known_issue;
    default: return sc.reset;
  }
}

const char* tb_name() { return state.scenario->name; }

void tb_put_weight(int b, int i, int re, int im) {
  state.out_re[b][i] = re;
  state.out_im[b][i] = im;
}

void tb_put_shift(int b, int s) { state.out_shift[b] = s; }

void tb_put_q(int k, int i, int re, int im) {
  state.q_re[k][i] = re;
  state.q_im[k][i] = im;
}

// committed weights against the double-precision projector; returns 1 on pass
int tb_check(int rank, int saturations) {
  const Scenario& sc = *state.scenario;
  bool ok = true;
  std::printf("  %s: rank %d (expected %d), eigenvalues", sc.name, rank, sc.expect_rank);
  for (int k = 0; k < 5 && k < static_cast<int>(state.eigenvalues.size()); k++)
    std::printf(" %.4g", state.eigenvalues[k]);
  std::printf("\n");
  if (rank != sc.expect_rank) {
    std::printf("  FAIL rank\n");
    ok = false;
  }

  std::vector<cvec> w(kBeams, cvec(kInputs)), wp(kBeams, cvec(kInputs)), wref(kBeams);
  int rails = 0;
  for (int b = 0; b < kBeams; b++) {
    int peak = 0;
    for (int e = 0; e < kInputs; e++) {
      w[b][e] = cplx(state.weight_re[b][e], state.weight_im[b][e]) / std::ldexp(1.0, sc.shift);
      wp[b][e] = cplx(state.out_re[b][e], state.out_im[b][e]) / std::ldexp(1.0, state.out_shift[b]);
      peak = std::max(peak, std::max(magnitude_bits(state.out_re[b][e]), magnitude_bits(state.out_im[b][e])));
      if (state.out_re[b][e] == 2047 || state.out_re[b][e] == -2048 || state.out_im[b][e] == 2047 ||
          state.out_im[b][e] == -2048)
        rails++;
    }
    wref[b] = project(state.subspace, w[b]);

    // requantization rule: the largest part needs twelve bits unless the shift was clamped
    int s = state.out_shift[b];
    if (s < 0 || s > 15 || (s > 0 && s < 15 && peak != 11) || (s == 15 && peak > 11) || (s == 0 && peak < 11)) {
      std::printf("  FAIL beam %d shift %d with largest part of %d bits\n", b, s, peak);
      ok = false;
    }
  }
  if (saturations > rails) {
    std::printf("  FAIL %d saturations counted, only %d weights at a rail\n", saturations, rails);
    ok = false;
  }
  if (sc.shift == 0 && saturations == 0) {
    std::printf("  FAIL a clamped shift of 0 gave no saturation\n");
    ok = false;
  }

  double worst_invariant = 0.0, worst_gain = 0.0;
  for (int b = 0; b < kBeams; b++) {
    double residual = 0.0;
    for (const cvec& q : state.subspace) residual += std::norm(inner(q, wp[b]));
    worst_invariant = std::max(worst_invariant, std::sqrt(residual) / norm(w[b]));
    cvec look = steering(kLooks[b][0], kLooks[b][1]);
    double gain = std::abs(inner(wp[b], look)), gain_ref = std::abs(inner(wref[b], look));
    worst_gain = std::max(worst_gain, std::fabs(20.0 * std::log10(gain / gain_ref)));
  }
  std::printf("    ||Q^H w'||/||w|| worst 2^%.1f, look gain worst %.3f dB from reference\n",
              std::log2(worst_invariant > 1e-30 ? worst_invariant : 1e-30), worst_gain);
  if (clamped(sc)) {
    std::printf("    clamped shift: accuracy not checked, %d saturations\n", saturations);
    return ok ? 1 : 0;
  }
  if (worst_invariant >= kInvariantLimit) {
    std::printf("  FAIL invariant\n");
    ok = false;
  }
  if (worst_gain > kGainToleranceDb) {
    std::printf("  FAIL look-direction gain\n");
    ok = false;
  }

  for (size_t k = 0; k < sc.sources.size(); k++) {
    cvec a = source_vector(sc.sources[k]);
    double before = 0.0, after = 0.0, after_ref = 0.0;
    for (int b = 0; b < kBeams; b++) {
      before += std::norm(inner(w[b], a));
      after += std::norm(inner(wp[b], a));
      after_ref += std::norm(inner(wref[b], a));
    }
    std::printf("    source %zu at (%.2f, %.2f), %.1f dB INR: %.1f dB (reference %.1f dB)\n", k, sc.sources[k].u,
                sc.sources[k].v, sc.sources[k].inr_db, db(after / before), db(after_ref / before));
    if (db(after_ref / before) > kSuppressionDb) {
      std::printf("  FAIL the scenario itself cannot reach the target\n");
      ok = false;
    }
    if (db(after / before) > kSuppressionDb) {
      std::printf("  FAIL suppression\n");
      ok = false;
    }
  }
  return ok ? 1 : 0;
}

// kept columns from the slot's valid bits against the reference eigenvalues; returns 1 on pass
int tb_check_kept(int kept) {
  const Scenario& sc = *state.scenario;
  int columns = std::max(1, std::min(4, sc.columns));
  double top = state.eigenvalues[0];
  int expect = 0;
  bool clear = true;
  for (int k = 0; k < columns && top > 0.0; k++) {
    double ratio = state.eigenvalues[k] / top;
    if (ratio > kKeptRatio)
      expect++;
    else if (ratio > kZeroRatio)
      clear = false;
  }
  if (!clear) {
    std::printf("    kept columns %d, not checked\n", kept);
    return 1;
  }
  std::printf("    kept columns %d (expected %d)\n", kept, expect);
  if (kept != expect) std::printf("  FAIL kept columns\n");
  return kept == expect ? 1 : 0;
}

// columns read back from the warm-start store lie in the reference subspace and are orthonormal
int tb_check_q(int mask) {
  std::vector<cvec> q;
  for (int k = 0; k < 4; k++) {
    if (!(mask >> k & 1)) continue;
    cvec column(kInputs);
    for (int e = 0; e < kInputs; e++) column[e] = cplx(state.q_re[k][e], state.q_im[k][e]) / 16384.0;
    q.push_back(column);
  }
  double worst = 0.0;
  for (size_t a = 0; a < q.size(); a++) {
    for (size_t b = 0; b < q.size(); b++) worst = std::max(worst, std::abs(inner(q[a], q[b]) - (a == b ? 1.0 : 0.0)));
    worst = std::max(worst, norm(project(state.subspace, q[a])));
  }
  std::printf("    warm-start columns: worst orthonormality or subspace error %.2e\n", worst);
  return worst < 1e-3 ? 1 : 0;
}

}  // extern "C"
