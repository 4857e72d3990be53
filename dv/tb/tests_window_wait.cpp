#include <algorithm>
#include <array>
#include <cstdlib>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <tuple>
#include <vector>

#include "Vqh_top.h"
#include "harness.h"
#include "qh_regs.h"

using namespace qh;

namespace {

constexpr uint64_t kWaitRingBase = 0x58000;
constexpr uint64_t kWaitWeightBase = 0x900000;

enum class Window : unsigned { quiescent, projected, shift, bank_shift, warm, registers };
constexpr unsigned kWindows = 5;
const char* const kWindowNames[] = {"quiescent", "projected", "shift table", "bank shift", "warm-start", "register"};

// longest wait of each window behind the other users of its RAM
constexpr std::array<uint64_t, kWindows> kLongestWait = {3, 129, 3, 0, 1};
constexpr uint64_t kWindowLatency = 6;
constexpr uint64_t kRegisterLatency = 4;
constexpr uint64_t kTimedOutAnswer = kWindowLatency + 512;

Window window_of(uint32_t address) {
  auto inside = [address](uint32_t base, uint32_t size) { return address >= base && address < base + size; };
  if (inside(QH_QUIESCENT_BASE, QH_QUIESCENT_SIZE)) return Window::quiescent;
  if (inside(QH_PROJECTED_BASE, QH_PROJECTED_SIZE)) return Window::projected;
  if (inside(QH_SHIFT_TABLE_BASE, QH_SHIFT_TABLE_SIZE)) return Window::shift;
  if (inside(QH_BANK_SHIFT_BASE, QH_BANK_SHIFT_SIZE)) return Window::bank_shift;
  if (inside(QH_WARM_Q_BASE, QH_WARM_Q_SIZE)) return Window::warm;
  return Window::registers;
}

uint32_t quiescent_address(unsigned channel, unsigned beam, unsigned input) {
  return QH_QUIESCENT_BASE + 4 * (channel * 256 + beam * 32 + input);
}

uint32_t projected_address(unsigned bank, unsigned slot, unsigned beam, unsigned input) {
  return QH_PROJECTED_BASE + 4 * (bank * 8192 + slot * 256 + beam * 32 + input);
}

uint32_t bank_shift_address(unsigned bank, unsigned slot) { return QH_BANK_SHIFT_BASE + 4 * (bank * 32 + slot); }

uint32_t warm_address(unsigned slot, unsigned column, unsigned element) {
  return QH_WARM_Q_BASE + 4 * (slot * 128 + column * 32 + element);
}

// every host read by its address and response handshakes, whoever issued it
struct ReadWatch {
  struct Done {
    uint32_t address = 0;
    uint64_t handshake = 0, answer = 0;
    AxiResp resp = AxiResp::okay;
    uint32_t data = 0;
    uint64_t latency() const { return answer - handshake; }
  };

  std::optional<Done> open;
  std::vector<Done> log;
  std::function<void(const Done&)> on_done;

  void attach(Harness& h) {
    h.monitors.push_back([this](Harness& harness) { sample(harness); });
  }

  void sample(Harness& h) {
    Vqh_top& top = h.top();
    if (top.s_axil_rvalid && top.s_axil_rready && open) {
      open->answer = h.cycle();
      open->resp = AxiResp(top.s_axil_rresp);
      open->data = top.s_axil_rdata;
      log.push_back(*open);
      open.reset();
      if (on_done) on_done(log.back());
    }
    if (top.s_axil_arvalid && top.s_axil_arready) {
      open = Done{};
      open->address = top.s_axil_araddr;
      open->handshake = h.cycle();
    }
  }
};

// a read to its answer, as the watch saw it
ReadWatch::Done watched_read(Harness& h, ReadWatch& watch, uint32_t address, const std::string& name) {
  h.axil.start_read(address);
  const size_t before = watch.log.size();
  require(h.wait([&] { return watch.log.size() > before; }, 40000), name + " never answered");
  return watch.log.back();
}

// one channel loaded and a whole spectrum delivered, ahead of a run of cut spectra
struct LoadedChannel {
  unsigned channel = 0, beam = 0, input = 0;
  WeightSet set;
  uint32_t shift_word() const { return QH_SHIFT_TABLE_BASE + 4 * channel; }
  uint32_t weight_word() const { return quiescent_address(channel, beam, input); }
  uint32_t weight() const { return weight_window_word(set.w[beam][input]); }
};

LoadedChannel load_one_channel(Harness& h) {
  LoadedChannel loaded;
  loaded.channel = 1 + unsigned(h.rng()() % (kChannels - 1));
  loaded.set = random_weight_set(h.rng());
  load_ring(h, kWaitRingBase, kWaitWeightBase, {{loaded.channel, loaded.set}});
  loaded.beam = unsigned(h.rng()() % kBeams);
  loaded.input = unsigned(h.rng()() % kInputsPerBeat);
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  require(h.drain(20000), "first spectrum not delivered");
  return loaded;
}

// each beat of a run of cut spectra is an sos of channel 0
// drains the output after a run of cut spectra and checks their early-sos count
void drain_cut_run(Harness& h, Findings& findings) {
  if (!h.drain(40000)) fail("output did not drain");
  expect_read(h, findings, QH_CNT_FRAME_EARLY_SOS, uint32_t(h.model.frame_errors[unsigned(FrameError::early_sos)]),
              "CNT_FRAME_EARLY_SOS");
}

InBeat cut_beat() {
  InBeat sos;
  sos.channel = 0;
  sos.sos = true;
  sos.set_sample(1, {7, -3});
  return sos;
}

// one interferer on input k of a channel, nothing on the other inputs
Vector interferer(std::mt19937_64& rng, unsigned k) {
  Vector x{};
  x[k] = {rng() % 2 ? 90 : -90, rng() % 2 ? 90 : -90};
  return x;
}

// channel 0 on slot 0 with one interferer on input k, solved with one column onto projected bank 1
struct ProjectedChannel {
  unsigned k = 0;
  WeightSet nulled, projected;
  unsigned version = 0;
};

ProjectedChannel project_channel_zero(Harness& h) {
  constexpr unsigned kWindow = 1024;
  ProjectedChannel zero;
  zero.k = unsigned(h.rng()() % kInputs);
  zero.nulled = nulled_channel_weights(h, zero.k);
  zero.projected = zero.nulled;
  for (unsigned b = 0; b < kBeams; ++b) zero.projected.w[b][zero.k] = {0, 0};
  load_ring(h, kWaitRingBase, kWaitWeightBase, {{0, zero.nulled}});
  write_solver(h, 1, 2);
  map_and_start(h, 0);
  zero.version = h.model.add_version(0, zero.projected, kWindow + 1);

  // every 16th spectrum of the window whole, every one after it
  uint64_t pushed = 1;
  h.source.set_feeder([&](StreamSource& source) {
    const uint64_t index = pushed++;
    Spectrum spectrum = random_spectrum(h.rng(), 100);
    spectrum[0] = interferer(h.rng(), zero.k);
    if (index % 16 == 0 || index > kWindow) {
      source.push_spectrum(spectrum);
    } else {
      std::vector<InBeat> beats = spectrum_beats(spectrum);
      beats.resize(kBeatsPerChannel);
      source.push(beats);
    }
    return true;
  });
  const uint32_t on_bank_1 = QH_SLOT_STATUS_USE_PROJECTED_MASK | QH_SLOT_STATUS_ACTIVE_BANK_MASK;
  require(poll_until(h, [&] { return (h.axil.read(QH_SLOT_STATUS(0)) & on_bank_1) == on_bank_1; }, 400000),
          "slot 0 not on projected bank 1 after its first close");
  h.source.set_feeder(nullptr);
  if (!h.drain(200000)) fail("output did not drain after the commit");
  return zero;
}

}  // namespace

// Window reads at random times under whole spectra at one beat a cycle and at two beats in three, with 32
// channels in a row on projected weights, weight-load groups of other channels and the second round of
// solves of the same slots. Each read must be answered within 6 cycles plus the window's longest wait.
QH_TEST(window_wait_whole_spectra, 2500000) {
  constexpr unsigned kSpares = 12;
  constexpr unsigned kFirstClose = 1024;
  constexpr unsigned kAfterClose = 12;
  constexpr unsigned kLastClose = kFirstClose + 32 * (kSlots - 1);
  constexpr unsigned kFullSpectra = 96, kRegularSpectra = 48, kRandomSpectra = 48;
  Findings findings;
  ReadWatch watch;
  watch.attach(h);
  h.source.set_rate(SourceRate::full);

  // slot s on channel first + s with an interferer on input k[s]
  const unsigned first = 1 + unsigned(h.rng()() % (kChannels - kSlots));
  std::array<unsigned, kSlots> k{};
  std::array<WeightSet, kSlots> nulled{}, projected{};
  std::vector<std::pair<unsigned, WeightSet>> sets;
  for (unsigned s = 0; s < kSlots; ++s) {
    k[s] = unsigned(h.rng()() % kInputs);
    nulled[s] = nulled_channel_weights(h, k[s]);
    projected[s] = nulled[s];
    for (unsigned b = 0; b < kBeams; ++b) projected[s].w[b][k[s]] = {0, 0};
    sets.push_back({first + s, nulled[s]});
  }

  // spare channels outside the run take the loads under traffic
  std::vector<unsigned> spares;
  for (unsigned channel = 1; channel < kChannels; ++channel)
    if (channel < first || channel >= first + kSlots) spares.push_back(channel);
  std::shuffle(spares.begin(), spares.end(), h.rng());
  spares.resize(kSpares);
  std::map<unsigned, std::vector<WeightSet>> quiescent;
  for (unsigned channel : spares) {
    quiescent[channel].push_back(random_weight_set(h.rng()));
    sets.push_back({channel, quiescent[channel].back()});
  }
  for (unsigned s = 0; s < kSlots; ++s) quiescent[first + s].push_back(nulled[s]);
  load_ring(h, kWaitRingBase, kWaitWeightBase, sets);

  // one column, two iterations, then every slot mapped with the schedule from spectrum 1
  write_solver(h, 1, 2);
  for (unsigned s = 0; s < kSlots; ++s) {
    h.axil.write(QH_TABLE_WRITE, map_entry(first + s, s));
    require(h.model.slot_write(first + s, s), "model refused slot " + num(s));
  }
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.model.slot_commit();
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  require(h.drain(20000), "first spectrum not delivered");
  h.axil.write(QH_CONTROL, QH_CONTROL_ENABLE_MASK);
  std::array<unsigned, kSlots> projected_version{};
  for (unsigned s = 0; s < kSlots; ++s)
    projected_version[s] = h.model.add_version(first + s, projected[s], kFirstClose + 32 * s + 1);

  // Until the last close only every 16th spectrum and the spectra just after each close are whole, and the
  // others end after channel 0. The whole spectra after a close give the solve its cycles.
  uint64_t pushed = 1;
  h.source.set_feeder([&](StreamSource& source) {
    const uint64_t index = pushed++;
    Spectrum spectrum = random_spectrum(h.rng(), 100);
    for (unsigned s = 0; s < kSlots; ++s) spectrum[first + s] = interferer(h.rng(), k[s]);
    const bool after_close = index >= kFirstClose && (index - kFirstClose) % 32 < kAfterClose;
    if (index % 16 == 0 || after_close || index >= kLastClose) {
      source.push_spectrum(spectrum);
    } else {
      std::vector<InBeat> beats = spectrum_beats(spectrum);
      beats.resize(kBeatsPerChannel);
      source.push(beats);
    }
    return true;
  });

  // every slot on bank 1
  require(h.wait([&] { return h.model.spectra_started > kLastClose + kAfterClose; }, 1200000),
          "input stalled before the last close");
  for (unsigned s = 0; s < kSlots; ++s) {
    const uint32_t status = h.axil.read(QH_SLOT_STATUS(s));
    require((status & QH_SLOT_STATUS_USE_PROJECTED_MASK) && (status & QH_SLOT_STATUS_ACTIVE_BANK_MASK),
            "slot " + num(s) + " not on projected bank 1 after its first close, SLOT_STATUS " + hex(status));
  }
  const uint64_t measure_from = h.model.spectra_started;
  h.log("channels " + num(first) + " to " + num(first + kSlots - 1) + " on projected weights from spectrum " +
        num(measure_from));

  // what each read may return
  std::map<uint32_t, size_t> newest;
  std::map<uint32_t, bool> settled;
  auto check_word = [&](const ReadWatch::Done& read) {
    const Window window = window_of(read.address);
    const std::string label = std::string(kWindowNames[unsigned(window)]) + " read of " + hex(read.address) +
                              " at cycle " + num(read.handshake);
    if (read.resp != AxiResp::okay) {
      findings.check(false, label + " answered resp " + num(unsigned(read.resp)));
      return;
    }
    const uint32_t word = (read.address - QH_QUIESCENT_BASE) / 4;
    switch (window) {
      case Window::quiescent:
      case Window::shift: {
        const unsigned channel = window == Window::shift ? (read.address - QH_SHIFT_TABLE_BASE) / 4 : word / 256;
        const auto& list = quiescent.at(channel);
        std::optional<size_t> version;
        for (size_t v = 0; v < list.size(); ++v) {
          const uint32_t expected = window == Window::shift
                                        ? list[v].shift
                                        : weight_window_word(list[v].w[(word % 256) / 32][word % 32]);
          if (expected == read.data) version = v;
        }
        if (!version) {
          findings.check(false, label + " returned " + hex(read.data) + ", which no set of channel " + num(channel) +
                                    " holds");
          return;
        }
        findings.check(*version >= newest[read.address], label + " went back to an older set");
        newest[read.address] = std::max(newest[read.address], *version);
        return;
      }
      case Window::projected:
      case Window::bank_shift: {
        unsigned bank = 0, slot = 0;
        uint32_t expected = 0;
        if (window == Window::projected) {
          const uint32_t offset = (read.address - QH_PROJECTED_BASE) / 4;
          bank = offset / 8192;
          slot = (offset % 8192) / 256;
          expected = weight_window_word(projected[slot].w[(offset % 256) / 32][offset % 32]);
        } else {
          const uint32_t offset = (read.address - QH_BANK_SHIFT_BASE) / 4;
          bank = offset / 32;
          slot = offset % 32;
          expected = nulled[slot].shift;
        }
        // bank 0 holds what reset left until the slot's second commit writes it
        if (read.data == expected) settled[read.address] = true;
        else if (bank == 1 || settled[read.address])
          findings.check(false, label + " returned " + hex(read.data) + ", expected " + hex(expected));
        return;
      }
      case Window::warm: {
        const uint32_t offset = (read.address - QH_WARM_Q_BASE) / 4;
        const unsigned slot = offset / 128, column = (offset % 128) / 32, element = offset % 32;
        if (column == 0) check_warm_element(findings, element, k[slot], read.data);
        return;
      }
      case Window::registers:
        return;
    }
  };

  // latency of every read, whoever issued it
  std::array<uint64_t, kWindows> longest{}, count{}, waited{};
  uint64_t register_reads = 0;
  watch.on_done = [&](const ReadWatch::Done& read) {
    const Window window = window_of(read.address);
    if (window == Window::registers) {
      ++register_reads;
      findings.check(read.latency() == kRegisterLatency, "register read of " + hex(read.address) + " at cycle " +
                                                             num(read.handshake) + " answered after " +
                                                             num(read.latency()) + " cycles");
      return;
    }
    const unsigned w = unsigned(window);
    const uint64_t bound = kWindowLatency + kLongestWait[w];
    findings.check(read.latency() >= kWindowLatency && read.latency() <= bound,
                   std::string(kWindowNames[w]) + " read of " + hex(read.address) + " at cycle " +
                       num(read.handshake) + " answered after " + num(read.latency()) + " cycles, bound " + num(bound));
    longest[w] = std::max(longest[w], read.latency());
    ++count[w];
    waited[w] += read.latency() > kWindowLatency;
    check_word(read);
  };

  // random window reads, and projected reads placed near the start of the run of projected channels
  auto pick = [&]() -> uint32_t {
    auto any = [&](unsigned limit) { return unsigned(h.rng()() % limit); };
    switch (any(5)) {
      case 0: {
        const unsigned channel = any(2) ? first + any(kSlots) : spares[any(kSpares)];
        return quiescent_address(channel, any(kBeams), any(kInputs));
      }
      case 1: return projected_address(any(2), any(kSlots), any(kBeams), any(kInputs));
      case 2: return QH_SHIFT_TABLE_BASE + 4 * (any(2) ? first + any(kSlots) : spares[any(kSpares)]);
      case 3: return bank_shift_address(any(2), any(kSlots));
      default: return warm_address(any(kSlots), any(4) ? 0 : any(4), any(kInputs));
    }
  };
  uint64_t next_read = 0, placed_at = kNever;
  unsigned last_channel = 0;
  bool reading = true;
  ScopedMonitor reader(h, [&](Harness& harness) {
    const InBeat* next = harness.source.front();
    if (next && next->channel == first && last_channel != first && harness.rng()() % 4 == 0)
      placed_at = harness.cycle() + harness.rng()() % 24;
    if (next) last_channel = next->channel;
    if (!reading || harness.axil.read_busy()) return;
    const bool placed = placed_at != kNever && harness.cycle() >= placed_at;
    if (placed || (placed_at == kNever && harness.cycle() >= next_read)) {
      placed_at = kNever;
      harness.axil.start_read(placed ? projected_address(1, unsigned(harness.rng()() % kSlots),
                                                         unsigned(harness.rng()() % kBeams),
                                                         unsigned(harness.rng()() % kInputs))
                                     : pick());
      next_read = harness.cycle() + 8 + harness.rng()() % 24;
    }
  });

  // loads of the spare channels while the reads run, at each rate in turn
  auto run_until = [&](uint64_t spectra) {
    while (h.model.spectra_started < spectra) {
      const unsigned channel = spares[h.rng()() % kSpares];
      quiescent[channel].push_back(random_weight_set(h.rng()));
      h.ring.load(channel, quiescent[channel].back());
      h.step(200 + h.rng()() % 1500);
      h.ring.head();
    }
  };
  run_until(measure_from + kFullSpectra);
  h.source.set_rate(SourceRate::nominal_regular);
  run_until(measure_from + kFullSpectra + kRegularSpectra);
  h.source.set_rate(SourceRate::nominal_random);
  run_until(measure_from + kFullSpectra + kRegularSpectra + kRandomSpectra);
  reading = false;
  require(h.wait([&] { return !h.axil.read_busy(); }, 1000), "last window read not answered");
  require(h.ring.wait_drained(100000), "weight ring did not drain");
  h.source.set_feeder(nullptr);
  if (!h.drain(400000)) fail("output did not drain");

  // the second round of solves ran under the reads
  const uint32_t applied = h.axil.read(QH_CNT_COMMITS_APPLIED);
  findings.check(applied > kSlots, "only " + num(applied) + " commits applied, so no solve ran under the reads");
  for (unsigned s = 0; s < kSlots; ++s)
    findings.check(h.checker_version(first + s) == projected_version[s],
                   "channel " + num(first + s) + " output not on its projected weights at the end");
  findings.check(h.checker.dropped() == 0, num(h.checker.dropped()) + " spectra dropped");

  std::string text;
  for (unsigned w = 0; w < kWindows; ++w) {
    text += std::string(" ") + kWindowNames[w] + " " + num(count[w]) + " reads, " + num(waited[w]) +
            " waited, longest " + num(longest[w]) + ";";
    const std::string name = std::string("window_latency_") + kWindowNames[w];
    std::string key = name;
    std::replace(key.begin(), key.end(), ' ', '_');
    std::replace(key.begin(), key.end(), '-', '_');
    const uint64_t bound = kWindowLatency + kLongestWait[w];
    h.measure(key, double(longest[w]), "<= " + num(bound), longest[w] <= bound);
    findings.check(count[w] >= 200, std::string(kWindowNames[w]) + ": only " + num(count[w]) + " reads");
  }
  h.log("window reads from spectrum " + num(measure_from) + ":" + text + " register reads " + num(register_reads) +
        ", commits applied " + num(applied));
  findings.finish(h, "window_wait_whole_spectra");
}

// An sos in every cycle holds off reads of the shift table and of the quiescent weights of inputs 0 to 7.
// Each must be answered SLVERR with zero data once its wait reaches the bound, a status read behind it
// must be answered at its usual latency, and after the run the same words read back.
QH_TEST(window_wait_cut_spectra, 400000) {
  constexpr unsigned kRunBeats = 6000;
  Findings findings;
  ReadWatch watch;
  watch.attach(h);
  h.source.set_rate(SourceRate::full);

  const LoadedChannel loaded = load_one_channel(h);
  const uint32_t shift_word = loaded.shift_word();
  const uint32_t weight_word = loaded.weight_word();

  // the run, one sos beat of channel 0 a cycle
  const uint64_t accepted = h.source.accepted();
  h.source.push(std::vector<InBeat>(kRunBeats, cut_beat()));
  require(h.wait([&] { return h.source.accepted() > accepted + 64; }, 2000), "run did not start");

  auto in_run = [&] { return h.source.accepted() < accepted + kRunBeats; };
  auto read = [&](uint32_t address, const std::string& name) {
    const ReadWatch::Done done = watched_read(h, watch, address, name);
    h.log(name + ": handshake in cycle " + num(done.handshake) + ", answered " + num(done.latency()) +
          " cycles later, resp " + num(unsigned(done.resp)) + ", data " + hex(done.data) +
          (in_run() ? ", inside the run" : ", after the run"));
    return done;
  };
  auto timed_out = [&](uint32_t address, const std::string& name) {
    const ReadWatch::Done done = read(address, name);
    findings.check(done.latency() == kTimedOutAnswer && done.resp == AxiResp::slverr && done.data == 0,
                   name + " answered after " + num(done.latency()) + " cycles with resp " + num(unsigned(done.resp)) +
                       " and data " + hex(done.data) + ", expected SLVERR and zero after " + num(kTimedOutAnswer));
  };
  auto status = [&](const std::string& name) {
    const ReadWatch::Done done = read(QH_STATUS, name);
    findings.check(done.latency() == kRegisterLatency && done.resp == AxiResp::okay,
                   name + " answered after " + num(done.latency()) + " cycles with resp " + num(unsigned(done.resp)) +
                       ", expected OKAY after " + num(kRegisterLatency));
  };

  timed_out(shift_word, "shift table read in the run");
  status("STATUS read behind it");
  timed_out(weight_word, "quiescent read in the run");
  status("STATUS read behind the quiescent read");
  timed_out(shift_word, "second shift table read in the run");
  timed_out(weight_word, "second quiescent read in the run");
  status("last STATUS read in the run");
  findings.check(in_run(), "the run ended before the reads were answered");

  // whole spectra again, and both words with their data
  require(h.wait([&] { return !in_run(); }, 2 * kRunBeats), "run not taken");
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.step(200);
  for (const auto& [address, expected, name] :
       {std::tuple{shift_word, loaded.set.shift, std::string("shift table read after the run")},
        std::tuple{weight_word, loaded.weight(), std::string("quiescent read after the run")}}) {
    const ReadWatch::Done done = read(address, name);
    findings.check(done.resp == AxiResp::okay && done.data == expected,
                   name + " returned " + hex(done.data) + " with resp " + num(unsigned(done.resp)) + ", expected " +
                       hex(expected));
    findings.check(done.latency() >= kWindowLatency && done.latency() <= kWindowLatency + kLongestWait[0],
                   name + " answered after " + num(done.latency()) + " cycles");
  }
  drain_cut_run(h, findings);
  findings.finish(h, "window_wait_cut_spectra");
}

// Channel 0 on projected bank 1, then a run of spectra cut after channel 0 at one beat a cycle. Reads of bank 1
// must end in SLVERR at the wait limit and a STATUS read behind one must not wait, and after the run bank 1 and
// its shift word read back.
QH_TEST(window_wait_cut_projected, 600000) {
  constexpr unsigned kRunSpectra = 2500;
  Findings findings;
  ReadWatch watch;
  watch.attach(h);
  const ProjectedChannel zero = project_channel_zero(h);
  const unsigned k = zero.k;
  const WeightSet& nulled = zero.nulled;
  const WeightSet& projected = zero.projected;

  // the run
  const uint64_t accepted = h.source.accepted();
  for (unsigned n = 0; n < kRunSpectra; ++n) {
    std::vector<InBeat> beats = spectrum_beats(random_spectrum(h.rng(), 100));
    beats.resize(kBeatsPerChannel);
    h.source.push(beats);
  }
  require(h.wait([&] { return h.source.accepted() > accepted + 64; }, 2000), "run did not start");
  auto in_run = [&] { return h.source.accepted() < accepted + kRunSpectra * kBeatsPerChannel; };
  auto timed_out = [&](const std::string& name) {
    const unsigned beam = unsigned(h.rng()() % kBeams), input = unsigned(h.rng()() % kInputs);
    const ReadWatch::Done done = watched_read(h, watch, projected_address(1, 0, beam, input), name);
    findings.check(done.latency() == kTimedOutAnswer && done.resp == AxiResp::slverr && done.data == 0,
                   name + " of beam " + num(beam) + " input " + num(input) + " answered after " +
                       num(done.latency()) + " cycles with resp " + num(unsigned(done.resp)) + " and data " +
                       hex(done.data) + ", expected SLVERR and zero after " + num(kTimedOutAnswer));
    h.log(name + ": handshake in cycle " + num(done.handshake) + ", answered " + num(done.latency()) +
          " cycles later, resp " + num(unsigned(done.resp)));
  };
  timed_out("bank 1 read in the run");
  const ReadWatch::Done status = watched_read(h, watch, QH_STATUS, "STATUS read");
  findings.check(status.latency() == kRegisterLatency && status.resp == AxiResp::okay,
                 "STATUS read behind the timeout answered after " + num(status.latency()) + " cycles with resp " +
                     num(unsigned(status.resp)));
  timed_out("second bank 1 read in the run");
  findings.check(in_run(), "the run ended before the reads were answered");

  // whole spectra again, and the projection with its shift word
  require(h.wait([&] { return !in_run(); }, 2 * kRunSpectra * kBeatsPerChannel), "run not taken");
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.step(200);
  const unsigned beam = unsigned(h.rng()() % kBeams);
  const uint32_t expected = weight_window_word(projected.w[beam][k]);
  const ReadWatch::Done word = watched_read(h, watch, projected_address(1, 0, beam, k), "bank 1 read after the run");
  findings.check(word.resp == AxiResp::okay && word.data == expected &&
                     word.latency() <= kWindowLatency + kLongestWait[unsigned(Window::projected)],
                 "bank 1 beam " + num(beam) + " input " + num(k) + " after the run returned " + hex(word.data) +
                     " with resp " + num(unsigned(word.resp)) + " after " + num(word.latency()) + " cycles, expected " +
                     hex(expected));
  expect_read(h, findings, bank_shift_address(1, 0), nulled.shift, "bank 1 shift word of slot 0");
  drain_cut_run(h, findings);
  findings.check(h.checker_version(0) == zero.version, "channel 0 output not on its projected weights");
  findings.check(h.checker.dropped() == 0, num(h.checker.dropped()) + " spectra dropped");
  findings.finish(h, "window_wait_cut_projected");
}

// The warm-start window of slot 0 after its solve, and again after a remap has cleared the slot's warm start.
// Both reads must return the stored Q.
QH_TEST(window_warm_after_remap, 400000) {
  constexpr unsigned kColumns = 4;
  Findings findings;
  const ProjectedChannel zero = project_channel_zero(h);

  std::array<uint32_t, kColumns * kInputs> stored{};
  for (unsigned column = 0; column < kColumns; ++column)
    for (unsigned element = 0; element < kInputs; ++element)
      stored[column * kInputs + element] = h.axil.read(warm_address(0, column, element));
  for (unsigned element = 0; element < kInputs; ++element)
    check_warm_element(findings, element, zero.k, stored[element]);

  // The schedule stops first, so that no later close of slot 0 can write the store. Outputs are not checked
  // from here, because the remap takes channel 0 off its projected set at a boundary the model does not place.
  h.axil.write(QH_CONTROL, 0);
  h.sink.check = false;
  const unsigned other = 1 + unsigned(h.rng()() % (kChannels - 1));
  h.axil.write(QH_TABLE_WRITE, 0);
  require(h.model.slot_write(0, std::nullopt), "model refused the unmap of channel 0");
  require(map_channel(h, other, 0), "model refused channel " + num(other) + " on slot 0");
  commit_table(h);
  h.source.set_rate(SourceRate::full);
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  require(h.wait([&] { return h.source.queued() == 0; }, 10000), "spectra after the remap not taken");
  h.step(200);
  const uint32_t status = h.axil.read(QH_SLOT_STATUS(0));
  require(!(h.axil.read(QH_TABLE_STATUS) & QH_TABLE_STATUS_PENDING_MASK) &&
              (status & QH_SLOT_STATUS_CHANNEL_MASK) >> QH_SLOT_STATUS_CHANNEL_SHIFT == other &&
              !(status & QH_SLOT_STATUS_USE_PROJECTED_MASK),
          "slot 0 not moved to channel " + num(other) + ", SLOT_STATUS " + hex(status));

  unsigned differ = 0;
  for (unsigned column = 0; column < kColumns; ++column)
    for (unsigned element = 0; element < kInputs; ++element) {
      const uint32_t word = h.axil.read(warm_address(0, column, element));
      const uint32_t before = stored[column * kInputs + element];
      differ += word != before;
      findings.check(word == before, "warm-start column " + num(column) + " element " + num(element) +
                                         " reads " + hex(word) + " after the remap, " + hex(before) + " before");
    }
  h.log("slot 0 moved from channel 0 to channel " + num(other) + ", " + num(differ) + " warm-start words changed");
  findings.finish(h, "window_warm_after_remap");
}

// WINDOW_TIMEOUT from window reads held off by an sos in every cycle, masked and enabled, beside unmapped reads and
// reads answered with data, and against clears carried out from three cycles before to three after a timeout
QH_TEST(window_timeout_irq, 150000) {
  constexpr uint32_t kBit = QH_IRQ_WINDOW_TIMEOUT_MASK;
  constexpr uint64_t kHeldFor = 470;
  Findings findings;
  HostPortWatch bus;
  bus.attach(h);
  ReadWatch watch;
  watch.attach(h);
  h.source.set_rate(SourceRate::full);

  const LoadedChannel loaded = load_one_channel(h);
  const unsigned upper_input = kInputsPerBeat + unsigned(h.rng()() % (kInputs - kInputsPerBeat));
  const uint32_t upper_word = quiescent_address(loaded.channel, loaded.beam, upper_input);
  h.axil.write(QH_IRQ_ENABLE, 0);
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_ALL_MASK);
  findings.check(!(h.axil.read(QH_IRQ_STATUS) & kBit), "WINDOW_TIMEOUT set before any window read timed out");

  // irq edge one cycle after the register change, which is one cycle after the write takes effect
  auto irq_edge = [&](uint32_t address, uint32_t data, bool rise, const std::string& label) {
    const uint64_t rises = bus.irq_rises, falls = bus.irq_falls;
    h.axil.write(address, data);
    h.step(4);
    if (rise)
      findings.check(bus.irq_rises == rises + 1 && bus.irq_rise == bus.bvalid + 1,
                     label + ": irq did not rise in the cycle after the write response");
    else
      findings.check(bus.irq_falls == falls + 1 && bus.irq_fall == bus.bvalid + 1,
                     label + ": irq did not fall in the cycle after the write response");
  };

  // a read that must time out, and an IRQ_STATUS read started as its SLVERR is taken
  auto time_out = [&](uint32_t address, const std::string& name) {
    bool chained = false;
    watch.on_done = [&](const ReadWatch::Done& done) {
      if (chained || done.address != address) return;
      chained = true;
      h.axil.start_read(QH_IRQ_STATUS);
    };
    const size_t before = watch.log.size();
    h.axil.start_read(address);
    require(h.wait([&] { return watch.log.size() >= before + 2; }, 2 * kTimedOutAnswer),
            name + " or the IRQ_STATUS read behind it not answered");
    watch.on_done = nullptr;
    const ReadWatch::Done read = watch.log[before], status = watch.log[before + 1];
    findings.check(read.latency() == kTimedOutAnswer && read.resp == AxiResp::slverr && read.data == 0,
                   name + " answered after " + num(read.latency()) + " cycles with resp " + num(unsigned(read.resp)) +
                       " and data " + hex(read.data) + ", expected SLVERR and zero after " + num(kTimedOutAnswer));
    findings.check(status.address == QH_IRQ_STATUS && status.handshake == read.answer + 1,
                   name + ": IRQ_STATUS handshake " + num(status.handshake - read.answer) +
                       " cycles after the SLVERR, expected 1");
    findings.check(status.resp == AxiResp::okay && (status.data & kBit),
                   name + ": IRQ_STATUS read behind the SLVERR returned " + hex(status.data) + " with resp " +
                       num(unsigned(status.resp)) + ", WINDOW_TIMEOUT expected set");
    h.log(name + ": handshake in cycle " + num(read.handshake) + ", SLVERR after " + num(read.latency()) +
          " cycles, IRQ_STATUS " + hex(status.data));
    return read;
  };

  // a read that must leave the bit clear and irq low
  auto no_timeout = [&](uint32_t address, AxiResp resp, std::optional<uint32_t> data, const std::string& name,
                        uint64_t bound = kTimedOutAnswer - 1) {
    const uint64_t rises = bus.irq_rises;
    const ReadWatch::Done done = watched_read(h, watch, address, name);
    findings.check(done.resp == resp, name + " answered resp " + num(unsigned(done.resp)));
    if (data)
      findings.check(done.data == *data, name + " returned " + hex(done.data) + ", expected " + hex(*data));
    if (resp == AxiResp::okay)
      findings.check(done.latency() >= kWindowLatency && done.latency() <= bound,
                     name + " answered after " + num(done.latency()) + " cycles, bound " + num(bound));
    const uint32_t status = h.axil.read(QH_IRQ_STATUS);
    findings.check(!(status & kBit), name + ": IRQ_STATUS reads " + hex(status) + ", WINDOW_TIMEOUT set");
    findings.check(bus.irq_rises == rises && !h.irq.level(), name + ": irq rose with only WINDOW_TIMEOUT enabled");
    h.log(name + ": answered after " + num(done.latency()) + " cycles, resp " + num(unsigned(done.resp)) + ", data " +
          hex(done.data));
  };

  // the run, kept full until the held read
  const uint64_t accepted = h.source.accepted();
  h.source.set_feeder([](StreamSource& source) {
    source.push(std::vector<InBeat>(1024, cut_beat()));
    return true;
  });
  require(h.wait([&] { return h.source.accepted() > accepted + 64; }, 2000), "run did not start");

  // Unmapped reads and window reads answered with data, ahead of the first timeout. A timed-out read may have
  // reached the weight store, and its discarded answer then holds every later read of that memory to the end
  // of the run.
  h.axil.write(QH_IRQ_ENABLE, kBit);
  no_timeout(0x01000, AxiResp::slverr, 0u, "unmapped read of 0x01000");
  no_timeout(0x00ffc, AxiResp::slverr, 0u, "read of the unused register word 0x00FFC");
  no_timeout(0x90500, AxiResp::slverr, 0u, "read of the window gap 0x90500");
  no_timeout(QH_WARM_Q_BASE + QH_WARM_Q_SIZE, AxiResp::slverr, 0u, "unmapped read above the warm-start window");
  no_timeout(bank_shift_address(unsigned(h.rng()() % 2), unsigned(h.rng()() % kSlots)), AxiResp::okay, std::nullopt,
             "bank shift read in the run", kWindowLatency + kLongestWait[unsigned(Window::bank_shift)]);
  no_timeout(warm_address(unsigned(h.rng()() % kSlots), unsigned(h.rng()() % 4), unsigned(h.rng()() % kInputs)),
             AxiResp::okay, std::nullopt, "warm-start read in the run");
  no_timeout(upper_word, AxiResp::okay, weight_window_word(loaded.set.w[loaded.beam][upper_input]),
             "quiescent read of input " + num(upper_input) + " in the run");
  h.axil.write(QH_IRQ_ENABLE, 0);

  // masked
  const uint64_t masked_rises = bus.irq_rises;
  time_out(loaded.shift_word(), "shift table read, WINDOW_TIMEOUT masked");
  h.step(4);
  findings.check(bus.irq_rises == masked_rises && !h.irq.level(), "irq rose with IRQ_ENABLE clear");
  irq_edge(QH_IRQ_ENABLE, kBit, true, "WINDOW_TIMEOUT enabled");
  expect_read(h, findings, QH_IRQ_ENABLE, kBit, "IRQ_ENABLE after its write");
  for (uint32_t value : {0u, QH_IRQ_ALL_MASK & ~kBit}) {
    findings.check(h.axil.write_resp(QH_IRQ_STATUS, value) == AxiResp::okay, "IRQ_STATUS write not OKAY");
    findings.check((h.axil.read(QH_IRQ_STATUS) & kBit) && h.irq.level(),
                   "WINDOW_TIMEOUT or irq dropped by a write of " + hex(value));
  }
  irq_edge(QH_IRQ_STATUS, kBit, false, "WINDOW_TIMEOUT cleared");
  findings.check(!(h.axil.read(QH_IRQ_STATUS) & kBit), "WINDOW_TIMEOUT still set after a write of one");

  // Enabled. The timeout falls in the cycle in which the SLVERR rises, the bit shows from the next cycle and
  // irq one cycle after that.
  const uint64_t enabled_rises = bus.irq_rises;
  const ReadWatch::Done enabled = time_out(loaded.weight_word(), "quiescent read, WINDOW_TIMEOUT enabled");
  findings.check(bus.irq_rises == enabled_rises + 1 && bus.irq_rise == enabled.handshake + kTimedOutAnswer + 2,
                 num(bus.irq_rises - enabled_rises) + " irq rises for one timeout, the last " +
                     num(bus.irq_rise - enabled.handshake) + " cycles after the handshake, expected one after " +
                     num(kTimedOutAnswer + 2));
  irq_edge(QH_IRQ_STATUS, kBit, false, "WINDOW_TIMEOUT cleared after the enabled timeout");
  no_timeout(warm_address(unsigned(h.rng()() % kSlots), unsigned(h.rng()() % 4), unsigned(h.rng()() % kInputs)),
             AxiResp::okay, std::nullopt, "warm-start read behind a weight store timeout",
             kWindowLatency + kLongestWait[unsigned(Window::warm)]);

  // clears carried out from three cycles before to three after the timeout
  std::string outcome;
  for (int offset = -3; offset <= 3; ++offset) {
    const std::string label = "clear at timeout offset " + std::to_string(offset);
    h.axil.write(QH_IRQ_STATUS, kBit);
    h.step(4);
    const uint64_t handshake = h.cycle();
    const uint64_t carried = uint64_t(int64_t(handshake + kTimedOutAnswer) + offset);
    Timeline timeline;
    timeline.at(handshake, [&] { h.axil.start_read(loaded.shift_word()); });
    timeline.at(carried - 3, [&] { h.axil.start_write(QH_IRQ_STATUS, kBit, WriteOrder::together); });
    timeline.run_to(h, handshake + kTimedOutAnswer + 1);
    require(h.wait([&] { return !h.axil.read_busy() && !h.axil.write_busy(); }, 2000), label + ": not answered");
    const ReadWatch::Done read = watch.log.back();
    require(read.handshake == handshake, label + ": read not taken in its cycle");
    require(bus.aw == carried - 3 && bus.w == carried - 3 && bus.bvalid == carried + 1,
            label + ": write not carried out in its planned cycle");
    findings.check(read.latency() == kTimedOutAnswer && read.resp == AxiResp::slverr,
                   label + ": read answered after " + num(read.latency()) + " cycles with resp " +
                       num(unsigned(read.resp)));
    h.step(4);
    const bool kept = h.axil.read(QH_IRQ_STATUS) & kBit;
    outcome += kept ? 'S' : 'c';
    findings.check(kept == (offset <= 0), label + ": WINDOW_TIMEOUT " + (kept ? "set" : "clear") +
                                              ", the timeout must be kept exactly by clears up to its cycle");
    findings.check(h.irq.level() == kept, label + ": irq " + num(h.irq.level()) + " with WINDOW_TIMEOUT " +
                                              num(kept) + " and enabled");
  }
  h.log("clears at timeout offsets -3..+3 leave " + outcome);
  h.axil.write(QH_IRQ_STATUS, kBit);

  // a read held off for most of the limit, then answered with data once the run ends
  const uint64_t held_rises = bus.irq_rises;
  const size_t before = watch.log.size();
  const uint64_t held_from = h.cycle();
  h.axil.start_read(loaded.weight_word());
  h.step(kHeldFor);
  h.source.set_feeder(nullptr);
  h.source.flush();
  require(h.wait([&] { return watch.log.size() > before; }, 2 * kTimedOutAnswer), "held read never answered");
  const ReadWatch::Done held = watch.log.back();
  findings.check(held.handshake == held_from, "held read not taken in its cycle");
  findings.check(held.resp == AxiResp::okay && held.data == loaded.weight() && held.latency() > kHeldFor &&
                     held.latency() < kTimedOutAnswer,
                 "held read answered after " + num(held.latency()) + " cycles with resp " + num(unsigned(held.resp)) +
                     " and data " + hex(held.data) + ", expected " + hex(loaded.weight()) + " before the limit");
  h.log("held read answered after " + num(held.latency()) + " cycles, " + num(kHeldFor) + " of them in the run");
  const uint32_t held_status = h.axil.read(QH_IRQ_STATUS);
  findings.check(!(held_status & kBit), "IRQ_STATUS reads " + hex(held_status) + " after the held read");
  findings.check(bus.irq_rises == held_rises, "irq rose on the held read");

  // whole spectra again
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.step(200);
  no_timeout(loaded.shift_word(), AxiResp::okay, loaded.set.shift, "shift table read after the run");
  no_timeout(loaded.weight_word(), AxiResp::okay, loaded.weight(), "quiescent read after the run");
  drain_cut_run(h, findings);
  findings.finish(h, "window_timeout_irq");
}

// Window reads with rready low at random, then a timed-out read whose SLVERR waits 40 cycles for rready. Each
// response must rise at its latency and hold until it is taken.
QH_TEST(window_read_response_held, 150000) {
  constexpr unsigned kReads = 80;
  constexpr uint64_t kHeldOff = 40;
  Findings findings;
  HostPortWatch bus;
  bus.attach(h);
  ReadWatch watch;
  watch.attach(h);
  h.source.set_rate(SourceRate::full);
  const LoadedChannel loaded = load_one_channel(h);

  // a response waiting for rready must not change
  bool waiting = false;
  uint32_t waiting_data = 0;
  unsigned waiting_resp = 0;
  uint64_t waited = 0;
  std::vector<uint64_t> changed;
  ScopedMonitor stable(h, [&](Harness& harness) {
    Vqh_top& top = harness.top();
    if (waiting && !(top.s_axil_rvalid && top.s_axil_rdata == waiting_data && top.s_axil_rresp == waiting_resp))
      changed.push_back(harness.cycle());
    waiting = top.s_axil_rvalid && !top.s_axil_rready;
    waited += waiting;
    waiting_data = top.s_axil_rdata;
    waiting_resp = top.s_axil_rresp;
  });

  // idle input
  h.axil.set_response_ready(0.3);
  for (unsigned n = 0; n < kReads; ++n) {
    uint32_t address = 0;
    std::optional<uint32_t> expected;
    switch (h.rng()() % 4) {
      case 0:
        address = loaded.weight_word();
        expected = loaded.weight();
        break;
      case 1:
        address = loaded.shift_word();
        expected = loaded.set.shift;
        break;
      case 2: address = bank_shift_address(unsigned(h.rng()() % 2), unsigned(h.rng()() % kSlots)); break;
      default:
        address = warm_address(unsigned(h.rng()() % kSlots), unsigned(h.rng()() % 4), unsigned(h.rng()() % kInputs));
    }
    const ReadWatch::Done done = watched_read(h, watch, address, "read of " + hex(address));
    const uint64_t rise = bus.rvalid - done.handshake;
    const uint64_t bound = kWindowLatency + kLongestWait[unsigned(window_of(address))];
    findings.check(done.resp == AxiResp::okay && (!expected || done.data == *expected) && rise >= kWindowLatency &&
                       rise <= bound,
                   "read of " + hex(address) + " rose after " + num(rise) + " cycles, taken after " +
                       num(done.latency()) + ", resp " + num(unsigned(done.resp)) + ", data " + hex(done.data) +
                       (expected ? ", expected " + hex(*expected) : std::string()));
  }
  findings.check(waited >= kReads / 2, "responses waited for rready in only " + num(waited) + " cycles");

  // the run, and a timed-out read whose SLVERR is not taken at once
  h.source.set_feeder([](StreamSource& source) {
    source.push(std::vector<InBeat>(1024, cut_beat()));
    return true;
  });
  h.step(64);
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_WINDOW_TIMEOUT_MASK);
  h.axil.set_response_ready(0.0);
  const size_t before = watch.log.size();
  const uint64_t start = h.cycle();
  h.axil.start_read(loaded.shift_word());
  require(h.wait([&] { return bus.rvalid > start; }, 2 * kTimedOutAnswer), "timed-out read never answered");
  const uint64_t handshake = bus.ar, rise = bus.rvalid;
  h.step(kHeldOff);
  findings.check(watch.log.size() == before, "timed-out read taken while rready was low");
  h.axil.set_response_ready(1.0);
  require(h.wait([&] { return watch.log.size() > before; }, 100), "timed-out read not taken");
  const ReadWatch::Done timed_out = watch.log.back();
  findings.check(rise - handshake == kTimedOutAnswer && timed_out.answer >= rise + kHeldOff &&
                     timed_out.resp == AxiResp::slverr && timed_out.data == 0,
                 "timed-out read rose after " + num(rise - handshake) + " cycles and was taken after " +
                     num(timed_out.latency()) + " with resp " + num(unsigned(timed_out.resp)) + " and data " +
                     hex(timed_out.data));
  const uint32_t status = h.axil.read(QH_IRQ_STATUS);
  findings.check(status & QH_IRQ_WINDOW_TIMEOUT_MASK,
                 "IRQ_STATUS reads " + hex(status) + " after the held SLVERR, WINDOW_TIMEOUT clear");
  h.source.set_feeder(nullptr);
  h.source.flush();

  // whole spectra again
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.step(200);
  h.axil.set_response_ready(0.3);
  const ReadWatch::Done after = watched_read(h, watch, loaded.weight_word(), "quiescent read after the run");
  findings.check(after.resp == AxiResp::okay && after.data == loaded.weight(),
                 "quiescent read after the run returned " + hex(after.data) + " with resp " +
                     num(unsigned(after.resp)) + ", expected " + hex(loaded.weight()));
  h.axil.set_response_ready(1.0);
  if (!h.drain(40000)) fail("output did not drain");
  std::string cycles;
  for (size_t n = 0; n < changed.size() && n < 8; ++n) cycles += " " + num(changed[n]);
  findings.check(changed.empty(), num(changed.size()) + " cycles in which a waiting response changed:" + cycles);
  h.log("responses waited " + num(waited) + " cycles for rready");
  findings.finish(h, "window_read_response_held");
}

// window reads at byte offsets 1 to 3 and with a nonzero ARPROT, each against the aligned read of its word
QH_TEST(window_read_ignored_bits, 200000) {
  constexpr unsigned kRandomWords = 6;
  Findings findings;
  HostPortWatch bus;
  bus.attach(h);
  const LoadedChannel loaded = load_one_channel(h);

  // the first and last word of every window, random words, and two words of known value
  std::vector<std::pair<uint32_t, std::optional<uint32_t>>> words = {{loaded.weight_word(), loaded.weight()},
                                                                      {loaded.shift_word(), loaded.set.shift}};
  const std::pair<uint32_t, uint32_t> windows[] = {{QH_QUIESCENT_BASE, QH_QUIESCENT_SIZE},
                                                   {QH_PROJECTED_BASE, QH_PROJECTED_SIZE},
                                                   {QH_SHIFT_TABLE_BASE, QH_SHIFT_TABLE_SIZE},
                                                   {QH_BANK_SHIFT_BASE, QH_BANK_SHIFT_SIZE},
                                                   {QH_WARM_Q_BASE, QH_WARM_Q_SIZE}};
  for (const auto& [base, size] : windows) {
    words.push_back({base, std::nullopt});
    words.push_back({base + size - 4, std::nullopt});
    for (unsigned n = 0; n < kRandomWords; ++n)
      words.push_back({base + 4 * uint32_t(h.rng()() % (size / 4)), std::nullopt});
  }

  unsigned reads = 0;
  for (const auto& [address, known] : words) {
    uint32_t aligned = 0;
    const AxiResp resp = h.axil.read_resp(address, &aligned);
    findings.check(resp == AxiResp::okay, "aligned read of " + hex(address) + " answered resp " + num(unsigned(resp)));
    if (known)
      findings.check(aligned == *known, "aligned read of " + hex(address) + " returned " + hex(aligned) +
                                            ", expected " + hex(*known));
    for (unsigned low = 0; low < 4; ++low)
      for (unsigned prot : {0u, 1u + unsigned(h.rng()() % 7)}) {
        if (low == 0 && prot == 0) continue;
        bus.prot = prot;
        uint32_t seen = 0;
        const AxiResp answer = h.axil.read_resp(address + low, &seen);
        bus.prot = 0;
        ++reads;
        findings.check(answer == AxiResp::okay && seen == aligned,
                       "read of " + hex(address + low) + " with ARPROT " + num(prot) + " returned " + hex(seen) +
                           " with resp " + num(unsigned(answer)) + ", the aligned read " + hex(aligned));
      }
  }
  h.log(num(words.size()) + " window words read again at " + num(reads) + " offsets and ARPROT values");
  findings.finish(h, "window_read_ignored_bits");
}
