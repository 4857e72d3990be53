#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <numeric>
#include <optional>

#include "Vqh_top.h"
#include "harness.h"
#include "qh_regs.h"

using namespace qh;

namespace {

void start_ring(Harness& h, uint64_t ring_base = kRingBase, uint64_t weight_base = kWeightBase) {
  h.ring.setup(ring_base, kRingEntries, weight_base);
  h.ring.enable(true);
}

// loads random sets into the given channels and waits until every group is in
void load_channels(Harness& h, const std::vector<unsigned>& channels, int amplitude = 2048,
                   unsigned min_shift = 0, unsigned max_shift = 15) {
  for (unsigned channel : channels)
    h.ring.load(channel, random_weight_set(h.rng(), amplitude, min_shift, max_shift));
  require(h.ring.wait_drained(400 * channels.size() + 20000), "weight ring did not drain");
}

std::vector<unsigned> all_channels() {
  std::vector<unsigned> channels(kChannels);
  std::iota(channels.begin(), channels.end(), 0);
  return channels;
}

void push_spectra(Harness& h, unsigned count, int amplitude = 128) {
  for (unsigned n = 0; n < count; ++n) h.source.push_spectrum(random_spectrum(h.rng(), amplitude));
}

void drain(Harness& h, uint64_t cycles = 400000) {
  if (!h.drain(cycles))
    fail("output did not drain: " + std::to_string(h.source.queued()) + " beats queued, " +
         std::to_string(h.checker.outstanding()) + " spectra outstanding, " +
         std::to_string(h.sink.partial_beats()) + " beats of a partial spectrum");
}

uint32_t counter(Harness& h, uint32_t address) { return h.axil.read(address); }

void expect_range(Harness& h, uint32_t address, uint64_t low, uint64_t high, const char* name) {
  uint32_t seen = counter(h, address);
  if (seen < low || seen > high)
    fail(std::string(name) + " reads " + std::to_string(seen) + ", expected " + std::to_string(low) +
         (high > low ? " to " + std::to_string(high) : ""));
}

void check_frame_counters(Harness& h) {
  expect_register(h, QH_CNT_FRAME_EARLY_SOS, h.model.frame_errors[unsigned(FrameError::early_sos)], "CNT_FRAME_EARLY_SOS");
  expect_register(h, QH_CNT_FRAME_MISSING_SOS, h.model.frame_errors[unsigned(FrameError::missing_sos)], "CNT_FRAME_MISSING_SOS");
  expect_register(h, QH_CNT_FRAME_CHANNEL, h.model.frame_errors[unsigned(FrameError::channel)], "CNT_FRAME_CHANNEL");
}

void check_clip_counters(Harness& h) {
  for (unsigned i = 0; i < kInputs; ++i) {
    uint32_t seen = counter(h, QH_CLIP_COUNT(i));
    if (seen != h.model.clips[i])
      fail("CLIP_COUNT " + std::to_string(i) + " reads " + std::to_string(seen) + ", expected " +
           std::to_string(h.model.clips[i]));
  }
}

// output counters against what the checker saw
void check_output_counters(Harness& h) {
  h.settle_output();
  expect_register(h, QH_CNT_SPECTRA_DROPPED, h.checker.dropped(), "CNT_SPECTRA_DROPPED");
  expect_register(h, QH_CNT_SPECTRA_SENT, h.checker.matched(), "CNT_SPECTRA_SENT");
  // the specification leaves open whether aborts that left nothing or were dropped count
  expect_range(h, QH_CNT_SPECTRA_ABORTED, h.checker.aborted(),
               h.checker.aborted() + h.checker.empty_aborts() + h.checker.dropped_aborted(), "CNT_SPECTRA_ABORTED");
}

// beats of a spectrum cut after the given number of beats
std::vector<InBeat> partial(const Spectrum& spectrum, unsigned beats) {
  std::vector<InBeat> all = spectrum_beats(spectrum);
  all.resize(beats);
  return all;
}

// a damaged spectrum, then a whole one
void push_damaged(Harness& h, const std::function<void(std::vector<InBeat>&)>& damage) {
  std::vector<InBeat> beats = spectrum_beats(random_spectrum(h.rng()));
  damage(beats);
  h.source.push(beats);
  h.source.push_spectrum(random_spectrum(h.rng()));
}

// Replays the admission rule on recorded channel completions and the ready trace, for a
// range of beamformer latencies, because the latency is not part of the specification.
struct AdmissionReplay {
  uint64_t origin = 0;
  std::vector<bool> ready;
  std::vector<std::pair<uint64_t, bool>> channels;   // completion cycle, first channel of a spectrum

  void attach(Harness& h) {
    origin = h.cycle();
    h.source.on_accept = [this, &h](const InBeat&, const IngestEvent& event) {
      if (event.channel_done) channels.push_back({h.cycle() - origin, event.channel == 0});
    };
    h.monitors.push_back([this](Harness& harness) { ready.push_back(harness.sink.ready()); });
  }

  unsigned drops(unsigned latency) const {
    std::vector<std::pair<uint64_t, bool>> writes;
    for (auto [cycle, first] : channels)
      for (unsigned m = 0; m < kOutBeatsPerChannel; ++m) writes.push_back({cycle + latency + m, first && m == 0});
    std::sort(writes.begin(), writes.end());
    unsigned fill = 0, dropped = 0;
    bool admitted = false;
    size_t next = 0;
    for (uint64_t t = 0; t < ready.size(); ++t) {
      if (ready[t] && fill > 0) --fill;
      while (next < writes.size() && writes[next].first == t) {
        if (writes[next].second) {
          admitted = kOutFifoDepth - fill >= kAdmitFree;
          dropped += !admitted;
        }
        fill += admitted;
        ++next;
      }
    }
    return dropped;
  }
};

}  // namespace

// model arithmetic on hand-worked values, independent of the design
QH_TEST(model_arithmetic, 1000) {
  // conj(w) x with w = 0 + 1j and x = 3 + 4j is 4 - 3j
  WeightSet set;
  Vector x{};
  set.w[0][0] = {0, 1};
  set.w[1][5] = {1, 0};
  x[0] = {3, 4};
  x[5] = {-7, 2};
  auto beams = form_beams(set, x);
  require(beams[0] == Complex{4, -3}, "conjugation convention");
  require(beams[1] == Complex{-7, 2}, "real weight");

  // round half up, arithmetic shift, saturation
  require(shift_round_saturate(3, 1) == 2, "3 >> 1 rounds to 2");
  require(shift_round_saturate(-3, 1) == -1, "-3 >> 1 rounds to -1");
  require(shift_round_saturate(-5, 2) == -1, "-5 >> 2 rounds to -1");
  require(shift_round_saturate(6, 2) == 2, "6 >> 2 rounds to 2");
  require(shift_round_saturate(40000, 0) == 32767, "positive saturation");
  require(shift_round_saturate(-40000, 0) == -32768, "negative saturation");
  require(shift_round_saturate(-(int64_t(1) << 24), 15) == -512, "largest sum at shift 15");

  // the largest product sum saturates only at small shifts
  WeightSet full;
  Vector corner;
  for (auto& beam : full.w) beam.fill({-2048, -2048});
  corner.fill({-128, -128});
  full.shift = 0x00000009;
  auto loud = form_beams(full, corner);
  require(loud[0] == Complex{32767, 0}, "full-scale sum at shift 9 saturates");
  require(loud[1] == Complex{32767, 0}, "full-scale sum at shift 0 saturates");

  // beat packing: beam 2m low, real part low
  std::array<Complex, kBeams> y{};
  y[2] = {-1, 2};
  y[3] = {3, -4};
  auto beats = pack_beams(y);
  require(beats[1] == 0xfffc0003'0002ffffull, "output beat packing");
  require(unpack_beam(beats[1], 1) == y[3], "output beat unpacking");

  // host formats round trip
  WeightSet random = random_weight_set(h.rng());
  auto bytes = random.to_host();
  require(bytes.size() == kWeightSetBytes && WeightSet::from_host(bytes.data()) == random, "weight set format");
  uint32_t word;
  std::memcpy(&word, &bytes[4 * (3 * 32 + 9)], 4);
  require(sign_extend(word & 0xfff, 12) == random.w[3][9].re, "weight word real part in 11:0");
  Descriptor descriptor{0xab12345678, 200};
  require(Descriptor::from_host(descriptor.to_host().data()).address == 0xab12345678, "descriptor address");
  require(weight_window_word({-1, 5}) == 0x0005ffffu, "read window sign extension");

  // sample lanes of an input beat
  InBeat beat;
  beat.set_sample(5, {-128, 127});
  require(((beat.data[2] >> 16) & 0xffff) == 0x7f80, "sample 5 in bits 95:80");
  require(beat.sample(5) == Complex{-128, 127}, "sample round trip");
  h.measure("model_arithmetic_cases", 1, "1", true);
}

// random spectra, random weights and shifts on every channel, bit-exact beams
QH_TEST(beam_random, 3000000) {
  start_ring(h);
  std::vector<unsigned> channels = all_channels();
  std::shuffle(channels.begin(), channels.end(), h.rng());
  // a quarter with full-scale weights and small shifts, to saturate
  for (unsigned n = 0; n < kChannels; ++n) {
    bool loud = n % 4 == 0;
    h.ring.load(channels[n], random_weight_set(h.rng(), loud ? 2048 : 1 + int(h.rng()() % 2048),
                                               0, loud ? 3 : 15));
  }
  require(h.ring.wait_drained(200000), "weight ring did not drain");

  h.source.set_rate(SourceRate::nominal_random);
  push_spectra(h, 24);
  drain(h);

  h.measure("beam_random_spectra_checked", double(h.checker.matched()), "24", h.checker.matched() == 24);
  check_output_counters(h);
  check_frame_counters(h);
  check_clip_counters(h);
  expect_register(h, QH_CNT_WEIGHT_GROUPS, kChannels, "CNT_WEIGHT_GROUPS");

  // read window of the quiescent store and the shift table
  for (unsigned n = 0; n < 64; ++n) {
    unsigned channel = h.rng()() % kChannels, beam = h.rng()() % kBeams, input = h.rng()() % kInputs;
    const WeightSet& set = h.model.versions(channel).back().weights;
    uint32_t seen = h.axil.read(QH_QUIESCENT_BASE + 4 * (channel * 256 + beam * 32 + input));
    uint32_t want = weight_window_word(set.w[beam][input]);
    if (seen != want)
      fail("quiescent window channel " + std::to_string(channel) + " beam " + std::to_string(beam) +
           " input " + std::to_string(input) + " reads " + std::to_string(seen) + ", expected " + std::to_string(want));
    uint32_t shift = h.axil.read(QH_SHIFT_TABLE_BASE + 4 * channel);
    require(shift == set.shift, "shift table window channel " + std::to_string(channel) + " mismatch");
  }
}

// channels never loaded since reset give zero, full-scale input at full rate
QH_TEST(beam_unloaded_zero, 2000000) {
  start_ring(h);
  load_channels(h, {0, 1, 77, 128, 254});
  h.source.set_rate(SourceRate::full);
  push_spectra(h, 6);
  drain(h);
  unsigned zero_channels = 0;
  for (unsigned c = 0; c < kChannels; ++c) zero_channels += h.model.versions(c).size() == 1;
  h.measure("unloaded_channels_zero", zero_channels, std::to_string(kChannels - 5), zero_channels == kChannels - 5);
  check_output_counters(h);
}

// every framing error kind, each counted on its own, aborted spectra ending with tlast and error
QH_TEST(framing_errors, 4000000) {
  start_ring(h);
  load_channels(h, all_channels());
  h.source.set_rate(SourceRate::full);

  // before the first sos: discarded without an error
  for (unsigned n = 0; n < 9; ++n) {
    InBeat beat = channel_beats(n % 5, random_vector(h.rng()))[n % 4];
    beat.sos = false;
    h.source.push(beat);
  }
  h.source.push_spectrum(random_spectrum(h.rng()));

  // early sos in the middle of channel 100
  push_damaged(h, [](std::vector<InBeat>& beats) { beats.resize(100 * 4 + 2); });

  // missing sos: a whole spectrum without its sos is discarded, then resynchronised
  push_damaged(h, [](std::vector<InBeat>& beats) { beats[0].sos = false; });

  // channel skipped after channel 49
  push_damaged(h, [](std::vector<InBeat>& beats) { beats.erase(beats.begin() + 50 * 4, beats.begin() + 51 * 4); });

  // channel changes inside channel 20
  push_damaged(h, [](std::vector<InBeat>& beats) { beats[20 * 4 + 2].channel = 21; });

  // sos with a nonzero channel in the middle of a spectrum
  push_damaged(h, [](std::vector<InBeat>& beats) { beats[10 * 4].sos = true; });

  // sos with a nonzero channel where a spectrum should start
  push_damaged(h, [](std::vector<InBeat>& beats) { beats[0].channel = 3; });

  // early sos before any channel is complete, which leaves nothing
  push_damaged(h, [](std::vector<InBeat>& beats) { beats.resize(3); });
  h.source.push_spectrum(random_spectrum(h.rng()));

  drain(h);
  check_frame_counters(h);
  check_output_counters(h);
  check_clip_counters(h);

  // a beat with neither sos nor the right channel where a spectrum should start is one error,
  // of a kind the specification leaves open
  uint64_t before = counter(h, QH_CNT_FRAME_MISSING_SOS) + counter(h, QH_CNT_FRAME_CHANNEL);
  push_damaged(h, [](std::vector<InBeat>& beats) {
    beats[0].sos = false;
    beats[0].channel = 9;
  });
  drain(h);
  uint64_t missing = counter(h, QH_CNT_FRAME_MISSING_SOS), channel = counter(h, QH_CNT_FRAME_CHANNEL);
  require(missing + channel == before + 1, "a sos-less beat on the wrong channel at a start not counted once");
  h.log(std::string("sos-less beat on the wrong channel at a start counted as ") +
        (missing > h.model.frame_errors[unsigned(FrameError::missing_sos)] - 1 ? "missing sos" : "channel"));
  uint32_t irq_status = h.axil.read(QH_IRQ_STATUS);
  require(irq_status & QH_IRQ_FRAME_ERROR_MASK, "IRQ_STATUS.FRAME_ERROR not set after framing errors");
  h.log("aborts that left nothing " + std::to_string(h.checker.empty_aborts()) + ", flagged as a drop " +
        std::to_string(h.checker.flagged_after_empty()) + ", CNT_SPECTRA_ABORTED " +
        std::to_string(counter(h, QH_CNT_SPECTRA_ABORTED)) + " for " + std::to_string(h.checker.aborted()) +
        " delivered");
  h.measure("framing_aborted_spectra_delivered", double(h.checker.aborted()), "4", h.checker.aborted() == 4);
}

// random framing damage on random spectra, with output backpressure long enough to drop
QH_TEST(framing_random, 4000000) {
  start_ring(h);
  load_channels(h, all_channels());
  h.source.set_rate(SourceRate::nominal_random);
  h.sink.set_bursts(0.75, 3000);
  unsigned damaged = 0;
  for (unsigned n = 0; n < 100; ++n) {
    std::vector<InBeat> beats = spectrum_beats(random_spectrum(h.rng()));
    unsigned at = unsigned(h.rng()() % kBeatsPerSpectrum);
    switch (h.rng()() % 8) {
      case 0: beats.resize(at); break;
      case 1: beats[0].sos = false; break;
      case 2: beats[at].channel = (beats[at].channel + 1 + h.rng()() % 255) % kChannels; break;
      case 3: beats.erase(beats.begin() + at); break;
      case 4: beats.insert(beats.begin() + at, beats[at]); break;
      case 5: beats[at].sos = true; break;
      default: --damaged; break;
    }
    ++damaged;
    h.source.push(beats);
    // stray beats on channel 0 between spectra
    if (h.rng()() % 8 == 0)
      for (unsigned k = h.rng()() % 6; k > 0; --k) h.source.push(channel_beats(0, random_vector(h.rng()))[1]);
  }
  // clean spectra with ready high, so that a drop at the end is flagged
  require(h.wait([&] { return h.source.queued() == 0; }, 1000000), "input not taken");
  h.sink.set_always_ready();
  h.step(3000);
  push_spectra(h, 2);
  drain(h, 2000000);
  check_frame_counters(h);
  check_output_counters(h);
  check_clip_counters(h);
  h.log("damaged " + std::to_string(damaged) + ", delivered whole " + std::to_string(h.checker.matched()) +
        ", aborted " + std::to_string(h.checker.aborted()) + ", dropped " + std::to_string(h.checker.dropped()) +
        " (" + std::to_string(h.checker.dropped_aborted()) + " of them aborted), empty aborts " +
        std::to_string(h.checker.empty_aborts()) + ", CNT_SPECTRA_ABORTED " +
        std::to_string(counter(h, QH_CNT_SPECTRA_ABORTED)));
  h.measure("framing_random_aborts_checked", double(h.checker.aborted()), "> 0", h.checker.aborted() > 0);
}

// early sos exactly on a channel boundary at one beat a cycle: the held beat takes tlast and error
QH_TEST(framing_early_sos_boundary, 3000000) {
  start_ring(h);
  load_channels(h, all_channels());
  h.source.set_rate(SourceRate::full);
  h.source.push_spectrum(random_spectrum(h.rng()));
  for (unsigned channels : {1u, 2u, 37u, 128u, 255u}) {
    h.source.push(partial(random_spectrum(h.rng()), channels * 4));
    h.source.push_spectrum(random_spectrum(h.rng()));
  }
  // two aborts in a row, then a whole spectrum
  h.source.push(partial(random_spectrum(h.rng()), 8));
  h.source.push(partial(random_spectrum(h.rng()), 12));
  h.source.push_spectrum(random_spectrum(h.rng()));
  drain(h);
  check_frame_counters(h);
  check_output_counters(h);
  h.measure("early_sos_boundary_aborts", double(h.checker.aborted()), "7", h.checker.aborted() == 7);
}

namespace {

// 1,000 spectra at the nominal input rate against the given ready pattern, with none dropped
void nominal_rate_run(Harness& h, const std::function<void()>& set_ready, const std::string& figure) {
  start_ring(h);
  load_channels(h, all_channels(), 2048, 8, 12);
  h.source.set_rate(SourceRate::nominal_regular);
  set_ready();
  unsigned left = 1000;
  h.source.set_feeder([&](StreamSource& source) {
    if (left == 0) return false;
    source.push_spectrum(random_spectrum(h.rng()));
    return --left > 0;
  });
  drain(h, 3000000);
  h.measure("drops_" + figure, double(h.checker.dropped()), "0", h.checker.dropped() == 0);
  h.measure("spectra_" + figure, double(h.checker.matched()), "1000", h.checker.matched() == 1000);
  check_output_counters(h);
}

}  // namespace

// output ready at 80% random per cycle
QH_TEST(rate_random_ready, 4000000) {
  nominal_rate_run(h, [&] { h.sink.set_duty(0.8); }, "random_ready_80");
}

// ready low in bursts of up to 700 cycles at 80% duty
QH_TEST(rate_ready_bursts, 4000000) {
  nominal_rate_run(h, [&] { h.sink.set_bursts(0.8, 700); }, "ready_bursts_700");
}

// a long output stall drops whole spectra, flags the next, and stalls nothing upstream
QH_TEST(drop_long_stall, 2000000) {
  start_ring(h);
  load_channels(h, {0, 5, 100, 255});
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_DROP_MASK);
  h.source.set_rate(SourceRate::nominal_regular);
  AdmissionReplay replay;
  replay.attach(h);
  push_spectra(h, 40);
  h.step(4 * 1536);

  h.sink.stall(true);
  uint64_t stall_start = h.cycle();
  // a weight load during the stall must finish
  h.ring.load(7, random_weight_set(h.rng()));
  require(h.ring.wait_drained(20000), "weight load stalled behind the output");
  h.step(stall_start + 12 * 1536 - h.cycle());
  uint64_t accepted_during = h.source.accepted();
  h.sink.stall(false);
  drain(h, 400000);

  require(h.source.accepted() >= accepted_during, "input stalled");
  h.monitors.clear();
  h.source.on_accept = nullptr;
  unsigned low = ~0u, high = 0;
  for (unsigned latency = 4; latency <= 40; ++latency) {
    low = std::min(low, replay.drops(latency));
    high = std::max(high, replay.drops(latency));
  }
  std::string target = std::to_string(low) + (high > low ? " to " + std::to_string(high) : "");
  h.measure("drops_long_stall", double(h.checker.dropped()), target,
            h.checker.dropped() >= low && h.checker.dropped() <= high);
  check_output_counters(h);
  check_frame_counters(h);
  require(h.axil.read(QH_IRQ_STATUS) & QH_IRQ_DROP_MASK, "IRQ_STATUS.DROP not set");
  require(h.irq.level(), "irq low with DROP set and enabled");
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_DROP_MASK);
  h.step(4);
  require(!h.irq.level(), "irq still high after DROP was cleared");
}

// output fifo fill exactly at the admission limit while the previous spectrum's last beat may
// still be held: ready stops after k beats of spectrum A and stays low for all of spectrum B
static void held_fill_case(Harness& h, unsigned consumed, bool admit, unsigned gap = 0) {
  h.sink.set_always_ready();
  h.sink.stall(false);
  h.source.set_rate(SourceRate::full);
  uint64_t base = h.sink.beats();
  bool armed = true;
  h.monitors.push_back([&, base](Harness& harness) {
    if (armed && harness.sink.beats() == base + consumed) {
      harness.sink.stall(true);
      armed = false;
    }
  });
  uint64_t dropped_before = h.checker.dropped();
  h.source.push_spectrum(random_spectrum(h.rng()));
  if (gap) {
    require(h.wait([&] { return h.source.queued() == 0; }, 10000), "input not taken");
    h.step(gap);
  }
  h.source.push_spectrum(random_spectrum(h.rng()));
  require(h.wait([&] { return h.source.queued() == 0; }, 10000), "input not taken");
  h.step(200);
  h.monitors.pop_back();
  require(!armed, "sink took fewer beats than planned");
  h.sink.stall(false);
  uint64_t delivered = h.sink.spectra();
  require(h.wait([&] { return h.sink.spectra() == delivered + (admit ? 2 : 1); }, 10000),
          "consumed " + std::to_string(consumed) + ": held spectra not delivered after ready returned");
  h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(400000))
    fail("consumed " + std::to_string(consumed) + ": output did not drain, " + std::to_string(h.sink.spectra()) + " delivered, " + std::to_string(h.checker.matched()) + " matched, " +
         std::to_string(h.checker.outstanding()) + " spectra outstanding");
  uint64_t dropped = h.checker.dropped() - dropped_before;
  require(dropped == (admit ? 0u : 1u), "consumed " + std::to_string(consumed) + ": " + std::to_string(dropped) +
                                              " spectra dropped, expected " + std::to_string(admit ? 0 : 1));
}

QH_TEST(drop_held_beat_fill, 2000000) {
  start_ring(h);
  load_channels(h, all_channels());
  held_fill_case(h, 512, true);
  held_fill_case(h, 511, false);
  held_fill_case(h, 513, true);
  held_fill_case(h, 0, false);
  check_output_counters(h);
  h.measure("held_fill_admit_limit", 512, "512", true);
}

// the same limit one beat further, and with a gap in the input so that the hold is empty when the
// next spectrum's first beat arrives
QH_TEST(drop_fill_gap, 2000000) {
  start_ring(h);
  load_channels(h, all_channels());
  held_fill_case(h, 510, false);
  held_fill_case(h, 513, true, 32);
  held_fill_case(h, 512, true, 32);
  held_fill_case(h, 511, false, 32);
  check_output_counters(h);
}

static void start_drop_copies(Harness& h) {
  start_ring(h);
  load_channels(h, {0, 5, 100, 255});
  h.source.set_rate(SourceRate::full);
  h.sink.set_always_ready();
}

// a new spectrum held in the FIFO while copies arrive behind it and are dropped, then released
static uint64_t drop_copies_behind_held(Harness& h, const Spectrum& copy, unsigned dropped) {
  h.sink.stall(true);
  h.source.push_spectrum(random_spectrum(h.rng()));
  for (unsigned n = 0; n < dropped; ++n) h.source.push_spectrum(copy);
  require(h.wait([&] { return h.source.queued() == 0; }, 20000), "input not taken");
  h.step(200);
  const uint64_t before = h.sink.spectra();
  h.sink.stall(false);
  require(h.wait([&] { return h.sink.spectra() == before + 1; }, 10000), "held spectrum not delivered");
  return before;
}

static void expect_dropped(Harness& h, const std::vector<uint64_t>& planned, const std::string& run) {
  if (h.checker.dropped_spectra == planned) return;
  std::string seen, want;
  for (uint64_t index : h.checker.dropped_spectra) seen += " " + num(index);
  for (uint64_t index : planned) want += " " + num(index);
  fail(run + ": spectra passed over by the drop flags:" + seen + ", dropped:" + want);
}

// copies of one spectrum on both sides of a run of drops, where only the spectra delivered after the
// flagged copy tell which copy it is
QH_TEST(drop_identical_spectra, 1000000) {
  start_drop_copies(h);
  std::vector<uint64_t> planned;

  // one spectrum held in the FIFO while the first copies arrive, then the other copies and a new spectrum
  auto run = [&](unsigned dropped, unsigned delivered) {
    const Spectrum copy = random_spectrum(h.rng());
    const uint64_t first = h.model.spectrum_index();
    drop_copies_behind_held(h, copy, dropped);
    for (unsigned n = 0; n < delivered; ++n) h.source.push_spectrum(copy);
    h.source.push_spectrum(random_spectrum(h.rng()));
    drain(h);
    for (unsigned n = 1; n <= dropped; ++n) planned.push_back(first + n);
    expect_register(h, QH_CNT_SPECTRA_DROPPED, planned.size(), "CNT_SPECTRA_DROPPED");
  };
  run(2, 1);
  run(1, 2);
  run(3, 3);
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact, " + num(h.checker.dropped()) + " dropped");

  expect_dropped(h, planned, "drop_identical_spectra");
  check_output_counters(h);
}

// the flagged copy is the last spectrum delivered, so only the end of the output tells which copy it is
QH_TEST(drop_identical_last, 1000000) {
  start_drop_copies(h);
  std::vector<uint64_t> planned;

  // copies dropped behind a held spectrum, then one more copy and nothing after it
  auto run = [&](unsigned dropped, bool drained) {
    const Spectrum copy = random_spectrum(h.rng());
    const uint64_t first = h.model.spectrum_index();
    const uint64_t before = drop_copies_behind_held(h, copy, dropped);
    h.source.push_spectrum(copy);
    for (unsigned n = 1; n <= dropped; ++n) planned.push_back(first + n);
    const std::string name = "run with " + num(dropped) + " dropped" + (drained ? "" : " and no drain");
    if (drained) {
      drain(h, 100000);
    } else {
      require(h.wait([&] { return h.sink.spectra() == before + 2; }, 10000), "copy not delivered");
      check_output_counters(h);
    }
    expect_register(h, QH_CNT_SPECTRA_DROPPED, planned.size(), "CNT_SPECTRA_DROPPED");
    expect_dropped(h, planned, name);
  };
  run(2, true);
  run(3, true);
  run(2, false);
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact, " + num(h.checker.dropped()) + " dropped");
  check_output_counters(h);
}

// a later drop flag follows a flagged copy that waited in the FIFO while a spectrum behind it was dropped
QH_TEST(drop_identical_reflag, 1000000) {
  start_drop_copies(h);
  std::vector<uint64_t> planned;

  // copies dropped behind a held spectrum, one copy held in turn with a spectrum dropped behind it,
  // and a last spectrum that is either new or another copy
  auto run = [&](unsigned dropped, bool copy_last) {
    const Spectrum copy = random_spectrum(h.rng());
    const uint64_t first = h.model.spectrum_index();
    uint64_t before = drop_copies_behind_held(h, copy, dropped);

    h.sink.stall(true);
    h.source.push_spectrum(copy);
    h.source.push_spectrum(copy_last ? copy : random_spectrum(h.rng()));
    require(h.wait([&] { return h.source.queued() == 0; }, 20000), "input not taken");
    h.step(200);
    before = h.sink.spectra();
    h.sink.stall(false);
    require(h.wait([&] { return h.sink.spectra() == before + 1; }, 10000), "held copy not delivered");
    h.source.push_spectrum(copy_last ? copy : random_spectrum(h.rng()));
    drain(h, 100000);

    for (unsigned n = 1; n <= dropped; ++n) planned.push_back(first + n);
    planned.push_back(first + dropped + 2);
    expect_register(h, QH_CNT_SPECTRA_DROPPED, planned.size(), "CNT_SPECTRA_DROPPED");
    expect_dropped(h, planned, "run with " + num(dropped) + " dropped" + (copy_last ? " and copies after" : ""));
  };
  run(2, false);
  run(3, false);
  run(2, true);
  h.log("output checker: " + num(h.checker.matched()) + " spectra bit-exact, " + num(h.checker.dropped()) + " dropped");
  check_output_counters(h);
}

// A drop flag owed while the next spectrum is aborted: an abort that completed no channel (by an early sos
// and by a channel error) must pass the flag on, an aborted spectrum that is delivered must carry it on its
// first beat, and one that is itself dropped must leave it to the next delivery.
QH_TEST(drop_flag_across_aborts, 800000) {
  start_ring(h);
  load_channels(h, {0, 1, 2, 3, 100});
  h.source.set_rate(SourceRate::full);
  unsigned flags = 0, errors = 0;
  ScopedMonitor flag_watch(h, [&](Harness& harness) {
    const Vqh_top& top = harness.top();
    if (!(top.m_axis_tvalid && top.m_axis_tready)) return;
    flags += top.m_axis_tuser & 1;
    errors += (top.m_axis_tuser >> 1) & 1;
  });

  auto settle = [&](uint64_t spectra, const std::string& where) {
    if (!h.wait([&] { return h.source.queued() == 0 && h.sink.spectra() >= spectra; }, 100000))
      fail(where + ": " + num(h.sink.spectra()) + " spectra delivered, expected " + num(spectra));
    h.step(300);
  };
  // ready held low over two whole spectra, so the second is dropped, then the first delivered
  auto drop_second = [&](const std::string& where, const std::vector<InBeat>& also_dropped = {}) {
    h.sink.stall(true);
    const uint64_t before = h.sink.spectra();
    push_spectra(h, 2);
    h.source.push(also_dropped);
    settle(before, where);
    h.sink.stall(false);
    settle(before + 1, where);
  };
  auto sos_then_wrong_channel = [&] {
    std::vector<InBeat> beats = partial(random_spectrum(h.rng()), 3);
    beats[2].channel = 5;
    return beats;
  };

  drop_second("empty abort by an early sos");
  uint64_t delivered = h.sink.spectra();
  h.source.push(partial(random_spectrum(h.rng()), 2));
  push_spectra(h, 1);
  settle(delivered + 1, "empty abort by an early sos");

  drop_second("empty abort by a channel error");
  delivered = h.sink.spectra();
  h.source.push(sos_then_wrong_channel());
  push_spectra(h, 1);
  settle(delivered + 1, "empty abort by a channel error");

  drop_second("aborted spectrum delivered");
  delivered = h.sink.spectra();
  h.source.push(partial(random_spectrum(h.rng()), 3 * kBeatsPerChannel));
  push_spectra(h, 1);
  settle(delivered + 2, "aborted spectrum delivered");

  drop_second("aborted spectrum dropped", partial(random_spectrum(h.rng()), 3 * kBeatsPerChannel));
  delivered = h.sink.spectra();
  push_spectra(h, 1);
  settle(delivered + 1, "aborted spectrum dropped");

  push_spectra(h, 1);
  drain(h);
  flag_watch.stop();
  h.log("drop flags " + num(flags) + ", error flags " + num(errors) + ", dropped " + num(h.checker.dropped()) +
        " (" + num(h.checker.dropped_aborted()) + " aborted), empty aborts " + num(h.checker.empty_aborts()));
  check_output_counters(h);
  check_frame_counters(h);
  if (flags != 4) fail(num(flags) + " drop flags, expected one after each of the 4 runs");
  if (errors != 1) fail(num(errors) + " error flags, expected 1 (the aborted spectrum delivered)");
  if (h.checker.dropped() != 5) fail(num(h.checker.dropped()) + " spectra dropped by the output check, expected 5");
}

// weight loads under traffic: per channel all old or all new weights and shift in a spectrum
QH_TEST(weight_load_traffic, 6000000) {
  // ring and weight sets above 4 GB, to use all 40 address bits
  start_ring(h, 0xab'1234'5670, 0xf0'0000'0000);
  load_channels(h, all_channels());
  h.memory.set_stalls({0.3, 0.3, 0.3, 0.3, 0.3});
  h.source.set_rate(SourceRate::nominal_random);
  h.sink.set_duty(0.9);
  push_spectra(h, 80);
  unsigned loads = 0;
  // half the loads on a few hot channels so that loads meet their own channel's beats
  const unsigned hot[] = {0, 1, 128, 255};
  while (h.source.queued() > 4 * kBeatsPerSpectrum) {
    unsigned channel = (h.rng()() % 2) ? hot[h.rng()() % 4] : unsigned(h.rng()() % kChannels);
    h.ring.load(channel, random_weight_set(h.rng()));
    ++loads;
    h.step(h.rng()() % 600);
    h.ring.head();
  }
  require(h.ring.wait_drained(100000), "weight ring did not drain");
  push_spectra(h, 2);
  drain(h);

  h.log("loads " + std::to_string(loads) + ", channel spectra switching to a new set " +
        std::to_string(h.checker.switches) + ", keeping the old set while the new was eligible " +
        std::to_string(h.checker.kept_old));
  h.measure("weight_loads_under_traffic", double(loads), ">= 100", loads >= 100);
  check_output_counters(h);
  expect_register(h, QH_CNT_WEIGHT_GROUPS, kChannels + loads, "CNT_WEIGHT_GROUPS");
  // every channel ends on its newest set
  for (unsigned c = 0; c < kChannels; ++c) {
    auto it = h.checker.version_use.find({c, unsigned(h.model.versions(c).size() - 1)});
    require(it != h.checker.version_use.end(), "channel " + std::to_string(c) + " never ran on its newest set");
  }
}

// weight loads and window reads at one beat a cycle, when the store has no free cycle
// inside a spectrum, so groups land from staging and between spectra
QH_TEST(weight_load_peak, 4000000) {
  start_ring(h);
  load_channels(h, all_channels());
  h.source.set_rate(SourceRate::full);
  push_spectra(h, 40);
  unsigned loads = 0;
  uint64_t worst_read = 0;
  while (h.source.queued() > 2 * kBeatsPerSpectrum) {
    h.ring.load(unsigned(h.rng()() % kChannels), random_weight_set(h.rng()));
    ++loads;
    h.axil.read(QH_SHIFT_TABLE_BASE + 4 * unsigned(h.rng()() % kChannels));
    worst_read = std::max(worst_read, h.axil.last_read_latency());
    h.ring.head();
  }
  require(h.ring.wait_drained(200000), "weight ring did not drain");
  push_spectra(h, 2);
  drain(h);
  h.log("loads " + std::to_string(loads) + ", switches " + std::to_string(h.checker.switches) +
        ", longest shift table read " + std::to_string(worst_read) + " cycles");
  check_output_counters(h);
  h.measure("weight_loads_at_peak", double(loads), ">= 20", loads >= 20);
}

// a ring of 300 entries filled twice to 299 queued entries under traffic
QH_TEST(ring_large_wrap, 4000000) {
  constexpr unsigned kEntries = 300;
  h.ring.setup(kRingBase, kEntries, kWeightBase);
  h.ring.enable(true);
  h.source.set_rate(SourceRate::nominal_random);
  bool feeding = true;
  h.source.set_feeder([&h, &feeding](StreamSource& source) {
    if (!feeding) return false;
    source.push_spectrum(random_spectrum(h.rng()));
    return true;
  }, 2048);

  unsigned loads = 0, deepest = 0;
  std::vector<unsigned> loaded;
  for (unsigned round = 0; round < 2; ++round) {
    for (unsigned n = 0; n < kEntries - 1; ++n) {
      const unsigned channel = unsigned(h.rng()() % kChannels);
      h.ring.load(channel, random_weight_set(h.rng()));
      loaded.push_back(channel);
      ++loads;
      const unsigned queued = (h.ring.tail() + kEntries - h.ring.head()) % kEntries;
      deepest = std::max(deepest, queued);
    }
  }
  const unsigned tail = h.ring.tail();
  require(h.ring.wait_drained(400 * kEntries + 20000), "weight ring did not drain");
  feeding = false;
  push_spectra(h, 2);
  drain(h);

  Findings findings;
  expect_read(h, findings, QH_RING_HEAD, tail, "RING_HEAD");
  expect_read(h, findings, QH_RING_STATUS, 0, "RING_STATUS");
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, loads, "CNT_WEIGHT_GROUPS");
  expect_read(h, findings, QH_CNT_RING_ERRORS, 0, "CNT_RING_ERRORS");
  for (unsigned n = 0; n < 64; ++n) {
    const unsigned channel = loaded[h.rng()() % loaded.size()], beam = unsigned(h.rng()() % kBeams),
                   input = unsigned(h.rng()() % kInputs);
    const WeightSet& set = h.model.versions(channel).back().weights;
    expect_read(h, findings, QH_QUIESCENT_BASE + 4 * (channel * 256 + beam * 32 + input),
                weight_window_word(set.w[beam][input]), "quiescent word of channel " + num(channel));
    expect_read(h, findings, QH_SHIFT_TABLE_BASE + 4 * channel, set.shift, "shift word of channel " + num(channel));
  }
  check_output_counters(h);
  h.log("loads " + num(loads) + ", deepest queue " + num(deepest) + ", spectra " + num(h.checker.matched()) +
        ", switches " + num(h.checker.switches));
  if (deepest < kEntries - 8) findings.check(false, "queue reached only " + num(deepest) + " entries");
  findings.finish(h, "ring_large_wrap");
  h.measure("loads_through_large_ring", double(loads), num(2 * (kEntries - 1)), loads == 2 * (kEntries - 1));
}

// a table rewrite takes effect at exactly one boundary, the next one after the commit
QH_TEST(slot_table_boundary, 2000000) {
  h.source.set_rate(SourceRate::full);
  h.source.push_spectrum(random_spectrum(h.rng()));
  drain(h);

  auto slot_status = [&](unsigned slot) { return h.axil.read(QH_SLOT_STATUS(slot)); };
  auto generation = [&](unsigned slot) {
    return (slot_status(slot) & QH_SLOT_STATUS_GEN_MASK) >> QH_SLOT_STATUS_GEN_SHIFT;
  };
  auto active_entry = [&](unsigned channel) {
    h.axil.write(QH_TABLE_READ_SELECT, channel);
    return h.axil.read(QH_TABLE_READ);
  };
  auto write_entry = [&](unsigned channel, unsigned slot, bool map) {
    h.axil.write(QH_TABLE_WRITE, channel | (slot << QH_TABLE_WRITE_SLOT_SHIFT) | (map ? QH_TABLE_WRITE_MAP_MASK : 0));
    require(h.model.slot_write(channel, map ? std::optional<unsigned>(slot) : std::nullopt),
            "model rejected a table write that the test expected to pass");
  };
  unsigned gen3 = generation(3), gen4 = generation(4);

  // commit in the middle of a spectrum, nothing changes until the next sos
  Spectrum first = random_spectrum(h.rng());
  std::vector<InBeat> beats = spectrum_beats(first);
  h.source.push(std::vector<InBeat>(beats.begin(), beats.begin() + 512));
  require(h.wait([&] { return h.source.queued() == 0; }, 2000), "input not taken");
  write_entry(10, 3, true);
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.model.slot_commit();
  require(h.axil.read(QH_TABLE_STATUS) & QH_TABLE_STATUS_PENDING_MASK, "TABLE_STATUS.PENDING low after a commit");
  require(!(active_entry(10) & QH_TABLE_READ_MAP_MASK), "active table changed before the boundary");
  h.source.push(std::vector<InBeat>(beats.begin() + 512, beats.end()));
  require(h.wait([&] { return h.source.queued() == 0; }, 2000), "input not taken");
  h.step(20);
  require(!(active_entry(10) & QH_TABLE_READ_MAP_MASK), "active table changed without a boundary");
  require(generation(3) == gen3, "slot 3 generation changed before the boundary");
  require(h.axil.read(QH_TABLE_STATUS) & QH_TABLE_STATUS_PENDING_MASK, "TABLE_STATUS.PENDING dropped before the boundary");

  // the next sos applies it, once
  h.source.push(channel_beats(0, random_vector(h.rng()))[0]);
  require(h.wait([&] { return h.source.queued() == 0; }, 2000), "input not taken");
  h.step(8);
  uint32_t entry = active_entry(10);
  require((entry & QH_TABLE_READ_MAP_MASK) && (entry & QH_TABLE_READ_SLOT_MASK) == 3,
          "channel 10 not on slot 3 after the boundary");
  require(!(h.axil.read(QH_TABLE_STATUS) & QH_TABLE_STATUS_PENDING_MASK), "TABLE_STATUS.PENDING still high");
  uint32_t status = slot_status(3);
  require(status & QH_SLOT_STATUS_MAPPED_MASK, "slot 3 not mapped");
  require(((status & QH_SLOT_STATUS_CHANNEL_MASK) >> QH_SLOT_STATUS_CHANNEL_SHIFT) == 10, "slot 3 channel is not 10");
  require(generation(3) == ((gen3 + 1) & 0xff), "slot 3 generation did not step once");

  // finish that spectrum and run two more, no further change
  auto rest = spectrum_beats(random_spectrum(h.rng()));
  h.source.push(std::vector<InBeat>(rest.begin() + 1, rest.end()));
  push_spectra(h, 2);
  drain(h);
  require(generation(3) == ((gen3 + 1) & 0xff), "slot 3 generation stepped at a later boundary");

  // move channel 10 to slot 4 and give slot 3 to channel 11, both remapped at one boundary
  write_entry(10, 4, true);
  write_entry(11, 3, true);
  require(!(h.axil.read(QH_TABLE_STATUS) & QH_TABLE_STATUS_REJECT_MASK), "a legal rewrite was rejected");
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.model.slot_commit();
  push_spectra(h, 2);
  drain(h);
  require(generation(3) == h.model.generation(3) + gen3, "slot 3 generation after the move");
  require(generation(4) == ((gen4 + h.model.generation(4)) & 0xff), "slot 4 generation after the move");
  entry = active_entry(11);
  require((entry & QH_TABLE_READ_MAP_MASK) && (entry & QH_TABLE_READ_SLOT_MASK) == 3, "channel 11 not on slot 3");
  check_output_counters(h);
  h.measure("table_commit_boundaries", 1, "1", true);
}

// a shadow write that maps a second channel to a slot is rejected and flagged
QH_TEST(slot_duplicate_reject, 1000000) {
  auto shadow_entry = [&](unsigned channel) {
    h.axil.write(QH_TABLE_READ_SELECT, channel | QH_TABLE_READ_SELECT_SHADOW_MASK);
    return h.axil.read(QH_TABLE_READ);
  };
  auto map = [&](unsigned channel, unsigned slot) {
    return channel | (slot << QH_TABLE_WRITE_SLOT_SHIFT) | QH_TABLE_WRITE_MAP_MASK;
  };
  auto rejected = [&] { return bool(h.axil.read(QH_TABLE_STATUS) & QH_TABLE_STATUS_REJECT_MASK); };

  h.axil.write(QH_TABLE_WRITE, map(10, 3));
  require(!rejected(), "first mapping of slot 3 rejected");
  h.axil.write(QH_TABLE_WRITE, map(20, 3));
  require(rejected(), "second channel on slot 3 not rejected");
  require(!(shadow_entry(20) & QH_TABLE_READ_MAP_MASK), "rejected write changed the shadow");
  require((shadow_entry(10) & QH_TABLE_READ_SLOT_MASK) == 3, "channel 10 lost slot 3");

  // the flag stays until cleared
  h.step(100);
  require(rejected(), "TABLE_STATUS.REJECT cleared itself");
  h.axil.write(QH_TABLE_STATUS, QH_TABLE_STATUS_REJECT_MASK);
  require(!rejected(), "TABLE_STATUS.REJECT not cleared by a write of one");

  // rewriting the same mapping is not a second channel
  h.axil.write(QH_TABLE_WRITE, map(10, 3));
  require(!rejected(), "rewrite of channel 10 on slot 3 rejected");

  // after unmapping channel 10 the slot is free for channel 20
  h.axil.write(QH_TABLE_WRITE, 10);
  h.axil.write(QH_TABLE_WRITE, map(20, 3));
  require(!rejected(), "channel 20 rejected from a free slot");
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.source.push_spectrum(random_spectrum(h.rng()));
  drain(h);
  h.axil.write(QH_TABLE_READ_SELECT, 20);
  uint32_t entry = h.axil.read(QH_TABLE_READ);
  require((entry & QH_TABLE_READ_MAP_MASK) && (entry & QH_TABLE_READ_SLOT_MASK) == 3, "channel 20 not active on slot 3");
  h.axil.write(QH_TABLE_READ_SELECT, 10);
  require(!(h.axil.read(QH_TABLE_READ) & QH_TABLE_READ_MAP_MASK), "channel 10 still active");
  h.measure("duplicate_slot_rejects", 1, "1", true);
}

// TABLE_WRITE with MAP clear takes no slot, so a SLOT field naming a slot in use neither rejects the unmap
// nor touches that slot, and the table holds channel 255 on slot 31
QH_TEST(slot_unmap_ignores_slot, 400000) {
  Findings findings;
  auto entry_of = [&](unsigned channel, bool shadow) {
    h.axil.write(QH_TABLE_READ_SELECT, channel | (shadow ? QH_TABLE_READ_SELECT_SHADOW_MASK : 0));
    return h.axil.read(QH_TABLE_READ);
  };
  auto expect_entry = [&](unsigned channel, bool shadow, std::optional<unsigned> slot, const std::string& when) {
    const uint32_t want = slot ? (*slot << QH_TABLE_READ_SLOT_SHIFT) | QH_TABLE_READ_MAP_MASK : 0;
    const uint32_t seen = entry_of(channel, shadow);
    findings.check(seen == want, when + ": " + (shadow ? "shadow" : "active") + " entry of channel " + num(channel) +
                                     " reads " + hex(seen) + ", expected " + hex(want));
  };
  auto write_entry = [&](uint32_t value, const std::string& what) {
    const AxiResp resp = h.axil.write_resp(QH_TABLE_WRITE, value);
    findings.check(resp == AxiResp::okay, what + " answered resp " + num(unsigned(resp)));
    const uint32_t status = h.axil.read(QH_TABLE_STATUS);
    findings.check(!(status & QH_TABLE_STATUS_REJECT_MASK), what + " set TABLE_STATUS.REJECT");
  };
  auto unmap_naming = [](unsigned channel, unsigned slot) { return channel | (slot << QH_TABLE_WRITE_SLOT_SHIFT); };

  write_entry(map_entry(10, 3), "channel 10 on slot 3");
  write_entry(map_entry(20, 4), "channel 20 on slot 4");
  write_entry(map_entry(255, 31), "channel 255 on slot 31");
  write_entry(map_entry(0, 0), "channel 0 on slot 0");
  write_entry(unmap_naming(10, 4), "unmap of channel 10 naming slot 4");
  write_entry(unmap_naming(40, 31), "unmap of channel 40, never mapped, naming slot 31");
  expect_entry(10, true, std::nullopt, "after the unmaps");
  expect_entry(20, true, 4, "after the unmaps");
  expect_entry(255, true, 31, "after the unmaps");
  expect_entry(40, true, std::nullopt, "after the unmaps");
  write_entry(map_entry(30, 3), "channel 30 on slot 3, freed by the unmap");
  expect_entry(30, true, 3, "shadow");

  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.source.push_spectrum(random_spectrum(h.rng()));
  drain(h);
  expect_read(h, findings, QH_TABLE_STATUS, 0, "TABLE_STATUS after the commit");
  const std::vector<std::pair<unsigned, std::optional<unsigned>>> active = {
      {0, 0}, {10, std::nullopt}, {20, 4}, {30, 3}, {40, std::nullopt}, {255, 31}};
  for (const auto& [channel, slot] : active) expect_entry(channel, false, slot, "after the commit");
  for (const auto& [channel, slot] : active) {
    if (!slot) continue;
    const uint32_t status = h.axil.read(QH_SLOT_STATUS(*slot));
    const unsigned seen = (status & QH_SLOT_STATUS_CHANNEL_MASK) >> QH_SLOT_STATUS_CHANNEL_SHIFT;
    findings.check((status & QH_SLOT_STATUS_MAPPED_MASK) && seen == channel,
                   "SLOT_STATUS " + num(*slot) + " reads " + hex(status) + ", expected channel " + num(channel));
  }
  for (unsigned slot : {1u, 2u, 5u, 30u})
    findings.check(!(h.axil.read(QH_SLOT_STATUS(slot)) & QH_SLOT_STATUS_MAPPED_MASK),
                   "slot " + num(slot) + " mapped after the commit");
  findings.finish(h, "slot_unmap_ignores_slot");
}

// reset in the middle of traffic on every port, then an access on every port in the first cycle
QH_TEST(reset_mid_traffic, 3000000) {
  start_ring(h);
  load_channels(h, {0, 3, 200});
  h.source.set_rate(SourceRate::nominal_random);
  h.sink.set_duty(0.7);
  h.memory.set_stalls({0.3, 0.3, 0.3, 0.3, 0.3});
  push_spectra(h, 6);
  h.step(2 * 1536 + h.rng()() % 1536);
  // loads and register traffic in flight
  for (unsigned c : {9u, 10u, 11u}) h.ring.load(c, random_weight_set(h.rng()));
  h.axil.start_read(QH_CNT_SPECTRA_SENT);
  h.step(3);

  h.reset_asserted(true);
  h.step(16);
  h.reset_asserted(false);
  h.memory.set_stalls({});
  h.sink.set_always_ready();

  // first cycle after reset
  h.source.flush();
  h.source.set_rate(SourceRate::full);
  h.source.push_spectrum(random_spectrum(h.rng()));
  h.axil.start_write(QH_IRQ_ENABLE, QH_IRQ_FRAME_ERROR_MASK);
  h.axil.start_read(QH_ID);
  uint64_t accepted = h.source.accepted();
  h.step();
  const PortReady& ready = h.first_cycle_after_reset();
  require(ready.s_axis_tready, "s_axis_tready low in the first cycle after reset");
  require(ready.s_axil_awready && ready.s_axil_wready && ready.s_axil_arready,
          "an AXI4-Lite ready low in the first cycle after reset");
  require(h.source.accepted() == accepted + 1, "s_axis beat not accepted in the first cycle after reset");
  while (h.axil.read_busy() || h.axil.write_busy()) h.step();
  require(h.axil.last_read_data() == QH_ID_VALUE, "ID read in the first cycle after reset returned wrong data");
  require(h.axil.last_read_resp() == AxiResp::okay && h.axil.last_write_resp() == AxiResp::okay,
          "first-cycle register accesses not answered OKAY");
  require(h.axil.read(QH_IRQ_ENABLE) == QH_IRQ_FRAME_ERROR_MASK, "IRQ_ENABLE write in the first cycle lost");
  drain(h);

  // state after reset: nothing loaded, counters clear, ring off
  require(h.checker.matched() == 1, "first spectrum after reset not delivered alone");
  check_output_counters(h);
  check_frame_counters(h);
  expect_register(h, QH_CNT_WEIGHT_GROUPS, 0, "CNT_WEIGHT_GROUPS");
  expect_register(h, QH_RING_CONTROL, 0, "RING_CONTROL");
  expect_register(h, QH_RING_HEAD, 0, "RING_HEAD");

  // and the block works again
  start_ring(h);
  load_channels(h, {0, 3, 200});
  push_spectra(h, 3);
  drain(h);
  check_output_counters(h);
}

// read errors on the descriptor ring: the ring stops, the interrupt rises, the channel keeps
// its old weights
QH_TEST(ring_read_error, 2000000) {
  start_ring(h);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_RING_ERROR_MASK);
  load_channels(h, {5, 7});
  h.source.set_rate(SourceRate::nominal_regular);
  push_spectra(h, 30);

  // error on a descriptor
  h.memory.inject_read_error(h.ring.descriptor_address(h.ring.tail()), 16);
  unsigned lost = h.ring.load(6, random_weight_set(h.rng()));
  h.model.cancel_version(6, lost);
  require(h.wait([&] { return h.irq.level(); }, 20000), "no interrupt after a descriptor read error");
  uint32_t status = h.axil.read(QH_RING_STATUS);
  require(status & QH_RING_STATUS_ERROR_MASK, "RING_STATUS.ERROR not set");
  require(h.axil.read(QH_IRQ_STATUS) & QH_IRQ_RING_ERROR_MASK, "IRQ_STATUS.RING_ERROR not set");
  expect_register(h, QH_CNT_RING_ERRORS, 1, "CNT_RING_ERRORS");
  expect_register(h, QH_RING_HEAD, 2, "RING_HEAD");

  // the ring stays stopped with more work queued
  unsigned stuck = h.ring.load(8, random_weight_set(h.rng()));
  h.model.cancel_version(8, stuck);
  h.step(5000);
  expect_register(h, QH_RING_HEAD, 2, "RING_HEAD while stopped");
  expect_register(h, QH_CNT_WEIGHT_GROUPS, 2, "CNT_WEIGHT_GROUPS while stopped");
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_RING_ERROR_MASK);
  h.step(4);
  require(!h.irq.level(), "irq still high after RING_ERROR was cleared");

  // error in the middle of a weight set
  h.memory.clear_errors();
  h.ring.enable(false);
  h.ring.enable(true);
  require(!(h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_ERROR_MASK), "RING_STATUS.ERROR survived a re-enable");
  h.memory.inject_read_error(h.ring.data_address(h.ring.tail()) + 600, 8);
  unsigned broken = h.ring.load(7, random_weight_set(h.rng()));
  h.model.cancel_version(7, broken);
  require(h.wait([&] { return h.irq.level(); }, 20000), "no interrupt after a weight data read error");
  expect_register(h, QH_CNT_RING_ERRORS, 2, "CNT_RING_ERRORS");
  expect_register(h, QH_CNT_WEIGHT_GROUPS, 2, "CNT_WEIGHT_GROUPS after a data error");

  // recovery
  h.memory.clear_errors();
  h.ring.enable(false);
  h.ring.enable(true);
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_RING_ERROR_MASK);
  load_channels(h, {9});
  push_spectra(h, 2);
  drain(h);
  check_output_counters(h);
  // channel 7 still on its first set
  const WeightSet& kept = h.model.versions(7)[1].weights;
  uint32_t seen = h.axil.read(QH_QUIESCENT_BASE + 4 * (7 * 256 + 3 * 32 + 17));
  require(seen == weight_window_word(kept.w[3][17]), "channel 7 weights changed by a failed load");
  h.measure("ring_errors_detected", 2, "2", true);
}

// A nulled channel reloaded with weights four times larger and shifts two steps larger keeps
// running on its projected bank and bank shift until its next commit, so its beams are
// unchanged in gain.
QH_TEST(weight_reload_nulled, 400000) {
  constexpr unsigned kChannel = 17, kSlot = 0;
  start_ring(h);
  load_channels(h, all_channels(), 256, 4, 4);
  WeightSet quiescent = random_weight_set(h.rng(), 500, 6, 6);
  h.ring.load(kChannel, quiescent);
  require(h.ring.wait_drained(20000), "weight ring did not drain");

  h.axil.write(QH_TABLE_WRITE, kChannel | (kSlot << QH_TABLE_WRITE_SLOT_SHIFT) | QH_TABLE_WRITE_MAP_MASK);
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.model.slot_write(kChannel, kSlot);
  h.model.slot_commit();
  h.axil.write(QH_SOLVER_COLUMNS, 1);
  h.axil.write(QH_CONTROL, QH_CONTROL_ENABLE_MASK);

  // one strong plane-wave interferer in the nulled channel over weak noise
  std::normal_distribution<double> noise(0.0, 3.0);
  std::uniform_real_distribution<double> phase(0.0, 2 * M_PI);
  const double direction = 0.37;
  auto spectrum = [&] {
    Spectrum s = random_spectrum(h.rng(), 16);
    double p = phase(h.rng());
    for (unsigned i = 0; i < kInputs; ++i) {
      double angle = p + M_PI * i * direction;
      s[kChannel][i] = {std::clamp(int(std::lround(90 * std::cos(angle) + noise(h.rng()))), -127, 126),
                        std::clamp(int(std::lround(90 * std::sin(angle) + noise(h.rng()))), -127, 126)};
    }
    return s;
  };
  // Up to spectrum 1000 only the first and the last spectrum of each 32-spectrum period are whole,
  // so that every window starts and closes in its own spectrum, and the others end after channel 0.
  constexpr uint64_t kCutUntil = 1000;
  uint64_t pushed = 0;
  h.source.set_rate(SourceRate::full);
  h.source.set_feeder([&](StreamSource& source) {
    const uint64_t index = pushed++;
    if (index < kCutUntil && index % 32 != 0 && index % 32 != 31) source.push(partial(spectrum(), kBeatsPerChannel));
    else source.push_spectrum(spectrum());
    return true;
  });

  // the first close of slot 0 falls at the end of its first window, and its commit meets
  // whole-spectrum drops
  require(h.wait([&] { return h.model.spectra_started > kCutUntil; }, 400000), "input stalled before spectrum 1000");
  h.sink.check = false;
  h.sink.set_bursts(0.7, 2500);

  // Ready is held low from the close until the commit applies, because a burst alone meets the
  // commit request with a refused spectrum in some seeds only.
  require(h.wait([&] { return h.model.spectra_started > 1024; }, 100000), "input stalled before the close");
  h.sink.stall(true);
  require(h.wait([&] { return bool(h.axil.read(QH_SLOT_STATUS(kSlot)) & QH_SLOT_STATUS_USE_PROJECTED_MASK); },
                 200 * 1024),
          "slot 0 did not commit projected weights");
  h.sink.stall(false);

  // both banks as candidates, whichever is active
  unsigned first_bank = unsigned(h.model.versions(kChannel).size());
  for (unsigned bank = 0; bank < 2; ++bank) {
    WeightSet projected;
    for (unsigned b = 0; b < kBeams; ++b)
      for (unsigned i = 0; i < kInputs; ++i) {
        uint32_t word = h.axil.read(QH_PROJECTED_BASE + 4 * (bank * 8192 + kSlot * 256 + b * 32 + i));
        projected.w[b][i] = {sign_extend(word & 0xfff, 12), sign_extend((word >> 16) & 0xfff, 12)};
      }
    projected.shift = h.axil.read(QH_BANK_SHIFT_BASE + 4 * (bank * 32 + kSlot));
    h.model.add_version(kChannel, projected, 0);
  }
  h.step(8 * 1024);
  h.sink.set_always_ready();
  h.step(4 * 1024);
  h.sink.check = true;
  h.step(1);
  h.log("spectra dropped around the commit " + std::to_string(h.checker.dropped()));
  require(h.checker.dropped() > 0, "no drop around the commit");
  uint32_t result = h.axil.read(QH_SLOT_RESULT(kSlot));
  h.log("slot 0 committed rank " + std::to_string(result & QH_SLOT_RESULT_RANK_MASK) + ", bank shifts " +
        std::to_string(h.model.versions(kChannel)[first_bank].weights.shift) + " and " +
        std::to_string(h.model.versions(kChannel)[first_bank + 1].weights.shift));
  require((result & QH_SLOT_RESULT_RANK_MASK) > 0, "slot 0 committed rank 0 against a strong interferer");
  h.step(4 * 1024);
  unsigned projected_version = h.checker_version(kChannel);
  require(projected_version >= first_bank, "channel 17 not running on a projected bank after its commit");
  {
    const WeightSet& bank = h.model.versions(kChannel)[projected_version].weights;
    std::string peaks;
    for (unsigned b = 0; b < kBeams; ++b) {
      int peak = 0;
      for (const Complex& weight : bank.w[b]) peak = std::max({peak, std::abs(weight.re), std::abs(weight.im)});
      peaks += " " + std::to_string(peak) + "/" + std::to_string(bank.shift_of(b));
    }
    h.log("active bank " + std::to_string(projected_version - first_bank) + ", per beam peak part and shift" + peaks);
  }

  // reload with the same gain in other units: not visible until the next commit
  WeightSet rescaled = quiescent;
  for (auto& beam : rescaled.w)
    for (Complex& weight : beam) weight = {4 * weight.re, 4 * weight.im};
  rescaled.shift = 0x88888888;
  unsigned reload = h.ring.load(kChannel, rescaled);
  h.model.cancel_version(kChannel, reload);
  require(h.ring.wait_drained(20000), "weight ring did not drain");
  uint64_t from = h.checker.matched();
  h.step(30 * 1024);
  require(h.checker_version(kChannel) == projected_version, "channel 17 left its projected bank before a commit");
  h.source.set_feeder(nullptr);
  h.source.pause(false);
  drain(h);
  h.measure("reload_spectra_on_bank", double(h.checker.matched() - from), ">= 25", h.checker.matched() - from >= 25);
}
