#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "cov_bench.h"
#include "harness.h"
#include "qh_regs.h"

using namespace qh;

namespace {

constexpr uint32_t kRingErrorBits = QH_IRQ_RING_ERROR_MASK | QH_IRQ_WRITE_ERROR_MASK;

const char* resp_name(AxiResp resp) { return resp == AxiResp::decerr ? "DECERR" : "SLVERR"; }

}  // namespace

// read errors on single beats

// An error response on one beat of a descriptor or of a weight set, the first and last beats
// included, with SLVERR and with DECERR. Each case loads a good set of the channel first and
// queues a second entry behind the failing one.
QH_TEST(ring_error_each_beat, 600000) {
  Findings findings;
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_RING_ERROR_MASK);
  h.ring.setup(kRingBase, kRingEntries, kWeightBase);
  h.source.set_rate(SourceRate::nominal_regular);
  feed_random(h);
  h.step(2000);

  struct Case {
    std::string where;
    bool descriptor;
    uint64_t offset;
  };
  const uint64_t middle = 8 * (1 + h.rng()() % 127);
  const std::vector<Case> cases = {{"descriptor word 0", true, 0},
                                   {"descriptor word 1", true, 8},
                                   {"weight beat 0", false, 0},
                                   {"weight middle beat", false, middle},
                                   {"shift word beat", false, kWeightSetBytes - 8}};
  const bool decerr_first = h.seed() % 2 == 0;
  unsigned number = 0;
  for (const Case& c : cases)
    for (unsigned pass = 0; pass < 2; ++pass) {
      const AxiResp resp = (pass == 0) == decerr_first ? AxiResp::decerr : AxiResp::slverr;
      const std::string name = c.where + (c.descriptor ? "" : " (offset " + num(c.offset) + ")") + " " +
                               resp_name(resp);
      const unsigned channel = 20 + 7 * number, behind = channel + 3;
      ++number;

      // fresh ring, a good set first
      h.ring.enable(false);
      h.ring.enable(true);
      h.axil.write(QH_IRQ_STATUS, kRingErrorBits);
      const uint32_t errors = h.axil.read(QH_CNT_RING_ERRORS);
      const WeightSet good = random_weight_set(h.rng());
      h.ring.load(channel, good);
      if (!h.ring.wait_drained(40000)) fail(name + ": good load did not drain");
      const uint32_t groups = h.axil.read(QH_CNT_WEIGHT_GROUPS);
      const WindowSet behind_before = read_window(h, behind);

      // the failing entry and one behind it
      const uint64_t base = c.descriptor ? h.ring.descriptor_address(h.ring.tail()) : h.ring.data_address(h.ring.tail());
      h.memory.inject_read_error(base + c.offset, 8, resp);
      const unsigned failed = h.ring.load(channel, random_weight_set(h.rng()));
      h.model.cancel_version(channel, failed);
      const unsigned queued = h.ring.load(behind, random_weight_set(h.rng()));
      h.model.cancel_version(behind, queued);
      const bool raised = h.wait([&] { return h.irq.level(); }, 20000);
      findings.check(raised, name + ": no interrupt");
      h.step(3000);

      // stopped on the failing entry with the channel on its good set
      const uint32_t status = h.axil.read(QH_RING_STATUS);
      findings.check(status & QH_RING_STATUS_ERROR_MASK, name + ": RING_STATUS.ERROR clear");
      findings.check(!(status & QH_RING_STATUS_BUSY_MASK), name + ": RING_STATUS.BUSY set 3,000 cycles after the error");
      const uint32_t head = h.axil.read(QH_RING_HEAD);
      findings.check(head == 1, name + ": RING_HEAD " + num(head) + ", expected 1 (the failing entry)");
      const uint32_t irq_status = h.axil.read(QH_IRQ_STATUS);
      findings.check((irq_status & kRingErrorBits) == QH_IRQ_RING_ERROR_MASK,
                     name + ": IRQ_STATUS " + hex(irq_status) + ", expected RING_ERROR alone of the two error bits");
      const uint32_t errors_after = h.axil.read(QH_CNT_RING_ERRORS);
      findings.check(errors_after == errors + 1, name + ": CNT_RING_ERRORS " + num(errors_after) + ", expected " +
                                                     num(errors + 1));
      const uint32_t groups_after = h.axil.read(QH_CNT_WEIGHT_GROUPS);
      findings.check(groups_after == groups, name + ": CNT_WEIGHT_GROUPS " + num(groups_after) + ", expected " + num(groups));
      const WindowSet kept = read_window(h, channel);
      findings.check(kept == window_of(good), name + ": channel " + num(channel) + " off its good set, " +
                                                  window_difference(kept, window_of(good)));
      const WindowSet behind_after = read_window(h, behind);
      findings.check(behind_after == behind_before, name + ": channel " + num(behind) + " behind the error changed, " +
                                                        window_difference(behind_after, behind_before));
      h.memory.clear_errors();
      h.log(name + ": RING_HEAD " + num(head) + ", IRQ_STATUS " + hex(irq_status) + ", ring errors " + num(errors_after));
    }

  // the ring still works and nothing was written
  h.ring.enable(false);
  h.ring.enable(true);
  h.axil.write(QH_IRQ_STATUS, kRingErrorBits);
  const WeightSet last = random_weight_set(h.rng());
  h.ring.load(250, last);
  if (!h.ring.wait_drained(40000)) fail("load after the error cases did not drain");
  const WindowSet landed = read_window(h, 250);
  findings.check(landed == window_of(last), "load after the error cases: " + window_difference(landed, window_of(last)));
  findings.check(h.memory.write_bursts() == 0, num(h.memory.write_bursts()) + " write bursts on m_axi");
  findings.check(h.axil.read(QH_CNT_WRITE_ERRORS) == 0, "CNT_WRITE_ERRORS not zero");
  h.step(2 * kBeatsPerSpectrum);
  finish_random(h);
  h.measure("ring_error_cases", double(number), num(cases.size() * 2), number == cases.size() * 2);
  findings.finish(h, "ring_error_each_beat");
}

// descriptor ignored bits and a small ring

// A ring of three entries above 4 GB, kept full (two entries queued) through 24 loads, so head
// and tail wrap eight times. Every descriptor carries random bits in address bits 2:0 and
// 63:40 and in bits 63:8 of its channel word, and RING_HEAD is written while loads are queued.
QH_TEST(ring_descriptor_ignored_bits, 800000) {
  constexpr unsigned kSize = 3, kLoads = 24;
  constexpr uint64_t kBase = 0xa500123450, kData = 0xfffff00000;
  Findings findings;

  // every read must fall on a ring entry or on a set placed
  std::vector<std::pair<uint64_t, uint64_t>> sets;
  h.memory.on_read = [&](unsigned, uint64_t address, unsigned beats) {
    const uint64_t end = address + 8 * beats;
    bool inside = address >= kBase && end <= kBase + kSize * kDescriptorBytes;
    for (const auto& [start, stop] : sets) inside = inside || (address >= start && end <= stop);
    findings.check(inside, "m_axi read of " + num(beats) + " beats at " + hex(address) + " outside the ring and the sets");
  };

  h.axil.write(QH_RING_BASE_LO, uint32_t(kBase));
  h.axil.write(QH_RING_BASE_HI, uint32_t(kBase >> 32));
  h.axil.write(QH_RING_SIZE, kSize);
  h.axil.write(QH_RING_TAIL, 0);
  h.axil.write(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK);
  h.source.set_rate(SourceRate::nominal_random);
  feed_random(h);
  h.step(2000);

  struct Load {
    unsigned channel, version;
    WeightSet weights;
  };
  std::vector<Load> queued;
  std::map<unsigned, WeightSet> newest;
  unsigned tail = 0, head = 0, head_writes = 0;
  auto track_head = [&] {
    const uint32_t seen = h.axil.read(QH_RING_HEAD);
    const unsigned moved = (seen + kSize - head) % kSize;
    findings.check(seen < kSize && moved <= queued.size(),
                   "RING_HEAD read " + num(seen) + " from " + num(head) + " with " + num(queued.size()) + " queued");
    for (unsigned n = 0; n < moved && !queued.empty(); ++n) {
      h.model.require_version(queued.front().channel, queued.front().version, h.model.spectrum_index() + 1);
      newest[queued.front().channel] = queued.front().weights;
      queued.erase(queued.begin());
    }
    head = seen;
  };

  for (unsigned n = 0; n < kLoads; ++n) {
    const uint64_t give_up = h.cycle() + 60000;
    while ((tail + 1) % kSize == head) {
      if (h.cycle() > give_up) fail("ring full for 60,000 cycles at load " + num(n));
      h.step(16);
      track_head();
    }

    // the set, 8-byte aligned anywhere in its own 8 KB, and its descriptor with junk in the ignored bits
    const unsigned channel = unsigned(h.rng()() % 8) * 31 + 5;
    const WeightSet weights = random_weight_set(h.rng());
    const uint64_t address = kData + uint64_t(n) * 8192 + 8 * (h.rng()() % 896);
    const std::vector<uint8_t> bytes = weights.to_host();
    h.memory.write(address, bytes.data(), bytes.size());
    sets.push_back({address, address + kWeightSetBytes});
    const uint64_t low = 1 + h.rng()() % 7, high = (h.rng()() | 1) << 40;
    const uint64_t entry = kBase + uint64_t(tail) * kDescriptorBytes;
    h.memory.write64(entry, address | low | high);
    h.memory.write64(entry + 8, channel | ((h.rng()() | 1) << 8));
    queued.push_back({channel, h.model.add_version(channel, weights, h.model.spectrum_index()), weights});
    tail = (tail + 1) % kSize;
    h.axil.write(QH_RING_TAIL, tail);

    // a write of the read-only head while the entry is queued
    if (n % 5 == 2) {
      const AxiResp resp = h.axil.write_resp(QH_RING_HEAD, (head + 2) % kSize);
      findings.check(resp == AxiResp::slverr, "RING_HEAD write answered resp " + num(unsigned(resp)) + ", expected SLVERR");
      ++head_writes;
    }
    track_head();
  }

  const uint64_t give_up = h.cycle() + 80000;
  while (head != tail || !queued.empty()) {
    if (h.cycle() > give_up) fail("ring did not drain, RING_HEAD " + num(head) + " RING_TAIL " + num(tail));
    h.step(32);
    track_head();
  }
  findings.check(poll_until(h, [&] { return !(h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_BUSY_MASK); }, 20000),
                 "RING_STATUS.BUSY still high with RING_HEAD at RING_TAIL");
  const uint32_t status = h.axil.read(QH_RING_STATUS);
  findings.check(!(status & QH_RING_STATUS_ERROR_MASK), "RING_STATUS.ERROR set");
  const uint32_t groups = h.axil.read(QH_CNT_WEIGHT_GROUPS);
  findings.check(groups == kLoads, "CNT_WEIGHT_GROUPS " + num(groups) + ", expected " + num(kLoads));
  findings.check(h.axil.read(QH_CNT_RING_ERRORS) == 0, "CNT_RING_ERRORS not zero");
  for (const auto& [channel, weights] : newest) {
    const WindowSet seen = read_window(h, channel);
    findings.check(seen == window_of(weights), "channel " + num(channel) + " off its newest set, " +
                                                   window_difference(seen, window_of(weights)));
  }
  h.log(num(kLoads) + " loads through a ring of " + num(kSize) + ", " + num(newest.size()) + " channels, " +
        num(head_writes) + " RING_HEAD writes");

  // the ring disabled while a set is read, with one more entry queued behind it
  const unsigned reading = tail, after = (tail + 1) % kSize;
  std::array<WeightSet, 2> last_sets = {random_weight_set(h.rng()), random_weight_set(h.rng())};
  std::array<uint64_t, 2> last_address{};
  std::array<uint64_t, 2> first_read = {0, 0};
  for (unsigned n = 0; n < 2; ++n) {
    last_address[n] = kData + uint64_t(kLoads + n) * 8192 + 8 * (h.rng()() % 896);
    const std::vector<uint8_t> bytes = last_sets[n].to_host();
    h.memory.write(last_address[n], bytes.data(), bytes.size());
    sets.push_back({last_address[n], last_address[n] + kWeightSetBytes});
    const uint64_t entry = kBase + uint64_t(n == 0 ? reading : after) * kDescriptorBytes;
    h.memory.write64(entry, last_address[n]);
    h.memory.write64(entry + 8, n == 0 ? 240 : 241);
  }
  const unsigned version = h.model.add_version(240, last_sets[0], h.model.spectrum_index());
  auto checked_read = h.memory.on_read;
  h.memory.on_read = [&, checked_read](unsigned id, uint64_t address, unsigned beats) {
    checked_read(id, address, beats);
    for (unsigned n = 0; n < 2; ++n)
      if (first_read[n] == 0 && address >= last_address[n] && address < last_address[n] + kWeightSetBytes)
        first_read[n] = h.cycle();
  };
  tail = (tail + 2) % kSize;
  h.axil.write(QH_RING_TAIL, tail);
  if (!h.wait([&] { return first_read[0] != 0; }, 20000)) fail("the set of channel 240 was not read");
  h.axil.write(QH_RING_CONTROL, 0);
  const uint64_t disabled = h.cycle();
  const bool idle = poll_until(h, [&] { return !(h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_BUSY_MASK); }, 20000);
  findings.check(idle, "RING_STATUS.BUSY high 20,000 cycles after the ring was disabled");
  h.step(2000);
  const uint32_t stopped_head = h.axil.read(QH_RING_HEAD);
  const uint32_t stopped_groups = h.axil.read(QH_CNT_WEIGHT_GROUPS);
  h.log("disabled at cycle " + num(disabled) + ", " + num(disabled - first_read[0]) +
        " cycles after the first read of the set, RING_HEAD " + num(stopped_head) + ", weight groups " +
        num(stopped_groups) + (first_read[1] ? ", the set behind read at " + num(first_read[1]) : ""));
  findings.check(stopped_head == after, "RING_HEAD " + num(stopped_head) + " after the ring was disabled during a set, " +
                                            "expected " + num(after) + ", past the entry being read");
  findings.check(stopped_groups == kLoads + 1, "CNT_WEIGHT_GROUPS " + num(stopped_groups) +
                                                   " after the ring was disabled during a set, expected " +
                                                   num(kLoads + 1));
  findings.check(first_read[1] == 0, "the set behind the entry being read was read after the ring was disabled");
  const WindowSet finished = read_window(h, 240);
  findings.check(finished == window_of(last_sets[0]),
                 "channel 240 after the ring was disabled during its set, " +
                     window_difference(finished, window_of(last_sets[0])));
  if (stopped_head == after) h.model.require_version(240, version, h.model.spectrum_index() + 1);

  h.step(2 * kBeatsPerSpectrum);
  finish_random(h);
  h.memory.on_read = nullptr;
  h.measure("ring_loads_landed", double(groups), num(kLoads), groups == kLoads);
  findings.finish(h, "ring_descriptor_ignored_bits");
}

// a weight load and a covariance export on m_axi together

namespace {

// samples of two mapped channels from a hash of the run, spectrum, channel and input
Vector hashed_vector(uint64_t seed, uint64_t spectrum, unsigned channel) {
  Vector x{};
  for (unsigned i = 0; i < kInputs; ++i) {
    uint64_t v = seed * 0x9e3779b97f4a7c15ull ^ (spectrum << 20) ^ (uint64_t(channel) << 8) ^ i;
    v ^= v >> 33;
    v *= 0xff51afd7ed558ccdull;
    v ^= v >> 29;
    x[i] = {int32_t(v % 121) - 60, int32_t((v >> 16) % 121) - 60};
  }
  return x;
}

}  // namespace

// Slots 0 and 1 mapped and exported, with stalls on every m_axi channel. A weight set read answered
// with an error while slot 0's record is on the bus, then four loads while slot 1's record is on the
// bus with an error response on one of its write bursts. Each error must act only on its own path.
QH_TEST(ring_export_errors_apart, 700000) {
  constexpr unsigned kChannel0 = 60, kChannel1 = 61;
  constexpr uint64_t kClose1 = 1055, kClose2 = 1087;
  const AxiResp read_resp = h.seed() % 2 ? AxiResp::slverr : AxiResp::decerr;
  const AxiResp write_resp = h.seed() % 2 ? AxiResp::decerr : AxiResp::slverr;
  Findings findings;

  CovBench bench(h);
  const uint64_t seed = h.seed();
  bench.sample = [seed](uint64_t spectrum, unsigned channel) {
    return channel == kChannel0 || channel == kChannel1 || (channel >= 100 && channel <= 160 && channel % 10 == 0)
               ? hashed_vector(seed, spectrum, channel)
               : Vector{};
  };
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(kExportBase, 0x7, 1);
  h.axil.write(QH_AW_TIMEOUT, 64);
  bench.map(kChannel0, 0);
  bench.map(kChannel1, 1);
  bench.commit_table();
  bench.enable(true);
  // filler spectra cut after channel 1, the first and last of every period whole
  for (uint64_t s = 1; s <= 991; ++s)
    if (s % 32 != 0 && s % 32 != 31) bench.aborts[s] = {Abort::early_sos, 1};
  for (uint64_t s = kClose1 + 9; s < kClose2 - 1; ++s)
    if (s % 32 != 0 && s % 32 != 31) bench.aborts[s] = {Abort::early_sos, 1};
  // slot 2's header address held past AW_TIMEOUT, and its one masked burst answered with an error
  bench.on_boundary = [&](uint64_t boundary) {
    if (boundary != kClose2 + 1) return;
    h.memory.hold_awready(400);
    h.memory.inject_write_error(0, write_resp);
  };

  h.ring.setup(kRingBase, kRingEntries, kWeightBase);
  h.ring.enable(true);
  std::map<unsigned, WeightSet> loaded;
  for (unsigned channel : {100u, 110u, 120u, 130u}) {
    loaded[channel] = random_weight_set(h.rng());
    h.ring.load(channel, loaded[channel]);
  }
  if (!h.ring.wait_drained(40000)) fail("first loads did not drain");

  // export headers and weight reads as they are issued
  uint64_t header[2] = {0, 0};
  h.monitors.push_back([&header](Harness& harness) {
    Vqh_top& top = harness.top();
    if (!(top.m_axi_awvalid && top.m_axi_awready)) return;
    for (unsigned slot = 0; slot < 2; ++slot)
      if (top.m_axi_awaddr == kExportBase + slot * 8192) header[slot] = harness.cycle();
  });
  std::vector<std::pair<uint64_t, uint64_t>> reads;   // cycle, address
  h.memory.on_read = [&](unsigned, uint64_t address, unsigned) { reads.push_back({h.cycle(), address}); };
  h.memory.keep_write_log = true;
  h.memory.set_stalls(AxiStalls{0.3, 0.3, 0.6, 0.3, 0.3});
  bench.start(SourceRate::nominal_regular, kClose2 + 1 + 24);

  // a weight read error while slot 0's record is on the bus
  if (!h.wait([&] { return header[0] != 0; }, 600000)) fail("no record header for slot 0");
  const uint64_t broken = h.ring.data_address(h.ring.tail());
  h.memory.inject_read_error(broken + 512, 8, read_resp);
  const unsigned lost = h.ring.load(140, random_weight_set(h.rng()));
  h.model.cancel_version(140, lost);
  uint64_t error_read = 0;
  if (!h.wait([&] {
        for (const auto& [cycle, address] : reads)
          if (address <= broken + 512 && broken + 512 < address + 128) error_read = cycle;
        return error_read != 0;
      }, 20000))
    fail("the failing weight burst was not read");
  if (!poll_until(h, [&] { return (h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_ERROR_MASK) != 0; }, 20000))
    fail("RING_STATUS.ERROR not set after a " + std::string(resp_name(read_resp)) + " on weight data");
  const uint32_t irq_read = h.axil.read(QH_IRQ_STATUS);
  findings.check((irq_read & kRingErrorBits) == QH_IRQ_RING_ERROR_MASK,
                 "after the read error IRQ_STATUS " + hex(irq_read) + ", expected RING_ERROR alone of the two");
  findings.check(h.axil.read(QH_CNT_RING_ERRORS) == 1, "CNT_RING_ERRORS not 1 after the read error");
  findings.check(h.axil.read(QH_CNT_WRITE_ERRORS) == 0, "CNT_WRITE_ERRORS raised by a read error");
  h.memory.clear_errors();
  h.ring.enable(false);
  h.ring.enable(true);
  h.axil.write(QH_IRQ_STATUS, kRingErrorBits);

  // four loads and a write error while slot 1's record is on the bus
  if (!h.wait([&] { return header[1] != 0; }, 600000)) fail("no record header for slot 1");
  h.memory.inject_write_error(3, write_resp);
  const size_t reads_before = reads.size();
  for (unsigned channel : {100u, 110u, 150u, 160u}) {
    loaded[channel] = random_weight_set(h.rng());
    h.ring.load(channel, loaded[channel]);
  }
  if (!h.ring.wait_drained(60000)) fail("loads beside slot 1's record did not drain");
  const uint64_t first_load_read = reads.size() > reads_before ? reads[reads_before].first : 0;
  const uint32_t ring_status = h.axil.read(QH_RING_STATUS);
  findings.check(!(ring_status & QH_RING_STATUS_ERROR_MASK), "RING_STATUS.ERROR set by a write error");
  findings.check(h.axil.read(QH_CNT_RING_ERRORS) == 1, "CNT_RING_ERRORS moved on a write error");
  auto status_response = [&h](unsigned slot) {
    const uint64_t status_beat = kExportBase + slot * 8192 + 529 * 8;
    for (const WriteBurst& burst : h.memory.write_log)
      if (burst.address <= status_beat && status_beat < burst.address + 8 * burst.beats) return burst.response_cycle;
    return uint64_t(0);
  };
  if (!h.wait([&] { return status_response(1) != 0; }, 200000)) fail("slot 1's record did not finish");
  const uint32_t irq_write = h.axil.read(QH_IRQ_STATUS);
  findings.check((irq_write & kRingErrorBits) == QH_IRQ_WRITE_ERROR_MASK,
                 "after the write error IRQ_STATUS " + hex(irq_write) + ", expected WRITE_ERROR alone of the two");
  const uint32_t write_errors = h.axil.read(QH_CNT_WRITE_ERRORS);
  findings.check(write_errors == 1, "CNT_WRITE_ERRORS " + num(write_errors) + " after slot 1's record, expected 1");
  h.axil.write(QH_IRQ_STATUS, kRingErrorBits);

  bench.finish();
  const uint32_t irq_masked = h.axil.read(QH_IRQ_STATUS);
  findings.check((irq_masked & kRingErrorBits) == QH_IRQ_WRITE_ERROR_MASK,
                 "after the error on slot 2's masked burst IRQ_STATUS " + hex(irq_masked) +
                     ", expected WRITE_ERROR alone of the two");
  const uint32_t masked_errors = h.axil.read(QH_CNT_WRITE_ERRORS);
  findings.check(masked_errors == 2, "CNT_WRITE_ERRORS " + num(masked_errors) +
                                         " after the error on slot 2's masked burst, expected 2");
  unsigned slot2_bursts = 0;
  for (const WriteBurst& burst : h.memory.write_log)
    if (burst.address >= kExportBase + 2 * 8192 && burst.address < kExportBase + 3 * 8192) {
      ++slot2_bursts;
      findings.check(burst.address == kExportBase + 2 * 8192 && burst.resp == write_resp &&
                         std::all_of(burst.strobes.begin(), burst.strobes.end(), [](uint8_t s) { return s == 0; }),
                     "slot 2's burst at " + hex(burst.address) + " is not its masked header answered with the error");
    }
  findings.check(slot2_bursts == 1, num(slot2_bursts) + " bursts in slot 2's record, expected its masked header alone");
  for (const auto& [channel, weights] : loaded) {
    const WindowSet seen = read_window(h, channel);
    findings.check(seen == window_of(weights), "channel " + num(channel) + " off its newest set, " +
                                                   window_difference(seen, window_of(weights)));
  }
  findings.check(h.axil.read(QH_CNT_WEIGHT_GROUPS) == 8, "CNT_WEIGHT_GROUPS not 8");

  // both errors fell inside their record's time on the bus
  h.log("slot 0 record " + num(header[0]) + " to " + num(status_response(0)) + ", failing weight read at " +
        num(error_read) + "; slot 1 record " + num(header[1]) + " to " + num(status_response(1)) +
        ", first weight read at " + num(first_load_read));
  findings.check(header[0] < error_read && error_read < status_response(0),
                 "the failing weight read did not fall inside slot 0's record");
  findings.check(header[1] < first_load_read && first_load_read < status_response(1),
                 "the loads did not start inside slot 1's record");

  // records exact, slot 2's export skipped
  try {
    const RecordSummary summary = bench.check_records(true);
    findings.check(summary.complete == 2 && summary.abandoned == 1 && summary.unmatched_due == 1,
                   "records: " + num(summary.complete) + " complete, " + num(summary.abandoned) + " abandoned, " +
                       num(summary.unmatched_due) + " due and missing, expected 2, 1 and 1");
    bench.check_outcome_counters();
  } catch (const TestFailure& failure) {
    findings.check(false, failure.what());
  }
  const uint32_t done = h.axil.read(QH_CNT_EXPORT_DONE), skipped = h.axil.read(QH_CNT_EXPORT_SKIPPED);
  findings.check(done == 2 && skipped == 1,
                 "CNT_EXPORT_DONE " + num(done) + " and CNT_EXPORT_SKIPPED " + num(skipped) + ", expected 2 and 1");
  h.memory.on_read = nullptr;
  findings.finish(h, "ring_export_errors_apart");
}

// ring settings at their edges

// Every ring setting that the interface document refuses is written and must answer SLVERR with
// the registers unchanged, and the settings it accepts must take effect. A queue frozen by a held
// read address gives a fixed RING_HEAD for the tail checks, once without and once with a wrap.
// Reads must stay on the ring entries and the sets placed, every set queued must land, and EXOKAY
// must act as an error on a descriptor, on weight data and on a record write.
QH_TEST(ring_settings_edges, 1500000) {
  constexpr unsigned kSize = 8, kSmallSize = 4;
  constexpr uint64_t kBase = 0x456789ab0, kSmallBase = 0x3ff0, kData = 0x5000000000;
  Findings findings;

  // every read must fall on the ring in force or on a set placed
  uint64_t ring_base = kBase, ring_size = kSize, reads = 0;
  std::vector<std::pair<uint64_t, uint64_t>> sets;
  h.memory.on_read = [&](unsigned, uint64_t address, unsigned beats) {
    ++reads;
    const uint64_t end = address + 8 * beats;
    bool inside = address >= ring_base && end <= ring_base + ring_size * kDescriptorBytes;
    for (const auto& [start, stop] : sets) inside = inside || (address >= start && end <= stop);
    findings.check(inside,
                   "m_axi read of " + num(beats) + " beats at " + hex(address) + " outside the ring and the sets");
  };

  auto write_expect = [&](uint32_t address, uint32_t value, AxiResp expected, const std::string& what) {
    const AxiResp resp = h.axil.write_resp(address, value);
    findings.check(resp == expected, what + " answered resp " + num(unsigned(resp)) + ", expected " +
                                         num(unsigned(expected)));
  };

  // loads placed by entry, and those RING_HEAD has passed
  struct Load {
    unsigned channel, version;
    WeightSet weights;
  };
  std::deque<Load> queued;
  std::map<unsigned, WeightSet> newest;
  unsigned head = 0, landed = 0;
  auto place = [&](unsigned entry, unsigned channel, bool lands) {
    const WeightSet weights = random_weight_set(h.rng());
    const uint64_t address = kData + uint64_t(sets.size()) * 8192;
    const std::vector<uint8_t> bytes = weights.to_host();
    h.memory.write(address, bytes.data(), bytes.size());
    sets.push_back({address, address + kWeightSetBytes});
    const auto descriptor = Descriptor{address, channel}.to_host();
    h.memory.write(ring_base + uint64_t(entry) * kDescriptorBytes, descriptor.data(), descriptor.size());
    if (lands) queued.push_back({channel, h.model.add_version(channel, weights, h.model.spectrum_index()), weights});
    return address;
  };
  auto track_head = [&] {
    const uint32_t seen = h.axil.read(QH_RING_HEAD);
    const unsigned moved = unsigned((seen + ring_size - head) % ring_size);
    findings.check(seen < ring_size && moved <= queued.size(),
                   "RING_HEAD read " + num(seen) + " from " + num(head) + " with " + num(queued.size()) + " queued");
    for (unsigned n = 0; n < moved && !queued.empty(); ++n) {
      h.model.require_version(queued.front().channel, queued.front().version, h.model.spectrum_index() + 1);
      newest[queued.front().channel] = queued.front().weights;
      queued.pop_front();
      ++landed;
    }
    head = seen;
  };
  auto drain = [&](unsigned tail, const std::string& what) {
    const uint64_t give_up = h.cycle() + 60000;
    while (head != tail || !queued.empty() || (h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_BUSY_MASK)) {
      if (h.cycle() > give_up) fail(what + ": ring did not drain, RING_HEAD " + num(head) + " RING_TAIL " + num(tail));
      h.step(32);
      track_head();
    }
  };
  auto channel_pick = [&] { return unsigned(h.rng()() % 16) * 16 + 3; };

  // reset: a ring of 0 entries, and of 1, cannot be enabled
  expect_read(h, findings, QH_RING_SIZE, 0, "RING_SIZE at reset");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::slverr, "enable with RING_SIZE 0");
  write_expect(QH_RING_BASE_LO, uint32_t(kBase), AxiResp::okay, "RING_BASE_LO while disabled");
  write_expect(QH_RING_BASE_HI, uint32_t(kBase >> 32), AxiResp::okay, "RING_BASE_HI while disabled");
  write_expect(QH_RING_SIZE, 1, AxiResp::okay, "RING_SIZE 1 while disabled");
  expect_read(h, findings, QH_RING_SIZE, 1, "RING_SIZE after a write of 1");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::slverr, "enable with RING_SIZE 1");
  write_expect(QH_RING_SIZE, 0, AxiResp::okay, "RING_SIZE 0 while disabled");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::slverr, "enable with RING_SIZE 0 written");
  expect_read(h, findings, QH_RING_CONTROL, 0, "RING_CONTROL after refused enables");

  // a tail outside the ring is taken while disabled, and then the enable is refused
  write_expect(QH_RING_SIZE, kSize, AxiResp::okay, "RING_SIZE while disabled");
  for (uint32_t tail : {kSize, kSize + 1, 0xffffu}) {
    write_expect(QH_RING_TAIL, tail, AxiResp::okay, "RING_TAIL " + num(tail) + " while disabled");
    expect_read(h, findings, QH_RING_TAIL, tail, "RING_TAIL after a write while disabled");
    write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::slverr,
                 "enable with RING_TAIL " + num(tail) + " in a ring of " + num(kSize));
  }
  expect_read(h, findings, QH_RING_CONTROL, 0, "RING_CONTROL after refused enables");
  expect_read(h, findings, QH_RING_STATUS, 0, "RING_STATUS after refused enables");
  findings.check(reads == 0, num(reads) + " m_axi reads before the ring was enabled");
  write_expect(QH_RING_TAIL, 0, AxiResp::okay, "RING_TAIL 0 while disabled");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::okay, "enable of a ring of " + num(kSize));

  // enabled: base and size locked, a tail outside the ring refused, a second enable accepted
  const uint32_t kOtherLo = 0x11110000, kOtherHi = 0x7;
  for (uint32_t tail : {kSize, kSize + 5, 0xffffu})
    write_expect(QH_RING_TAIL, tail, AxiResp::slverr, "RING_TAIL " + num(tail) + " while enabled");
  for (uint32_t size : {0u, 1u, kSize / 2, 2 * kSize, kSize})
    write_expect(QH_RING_SIZE, size, AxiResp::slverr, "RING_SIZE " + num(size) + " while enabled");
  write_expect(QH_RING_BASE_LO, kOtherLo, AxiResp::slverr, "RING_BASE_LO while enabled");
  write_expect(QH_RING_BASE_HI, kOtherHi, AxiResp::slverr, "RING_BASE_HI while enabled");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::okay, "enable while enabled");
  expect_read(h, findings, QH_RING_TAIL, 0, "RING_TAIL after refused writes");
  expect_read(h, findings, QH_RING_SIZE, kSize, "RING_SIZE after refused writes");
  expect_read(h, findings, QH_RING_BASE_LO, uint32_t(kBase) & QH_RING_BASE_LO_ADDR_MASK,
              "RING_BASE_LO after a refused write");
  expect_read(h, findings, QH_RING_BASE_HI, uint32_t(kBase >> 32), "RING_BASE_HI after a refused write");
  expect_read(h, findings, QH_RING_STATUS, 0, "RING_STATUS of an empty enabled ring");
  findings.check(reads == 0, num(reads) + " m_axi reads from an empty ring");

  h.source.set_rate(SourceRate::nominal_random);
  feed_random(h);
  h.step(2000);

  // Frozen queues: entries 0 to 6 placed, the descriptor address held, RING_TAIL 4, then
  // entries 7 and 0 to 5 with RING_HEAD at 7 and RING_TAIL 3. A tail on a queued entry is refused.
  struct Frozen {
    unsigned first, tail, later;
  };
  for (const Frozen& frozen : {Frozen{0, 4, 7}, Frozen{7, 3, 6}}) {
    const std::string label = "queue from " + num(frozen.first) + " to " + num(frozen.tail);
    for (unsigned n = 0; n < kSize - 1; ++n) place((frozen.first + n) % kSize, channel_pick(), true);
    h.memory.hold_arready(3000);
    write_expect(QH_RING_TAIL, frozen.tail, AxiResp::okay, label + ": RING_TAIL");
    for (unsigned entry = frozen.first; entry != frozen.tail; entry = (entry + 1) % kSize)
      write_expect(QH_RING_TAIL, entry, AxiResp::slverr, label + ": RING_TAIL moved back to " + num(entry));
    write_expect(QH_RING_TAIL, frozen.tail, AxiResp::okay, label + ": RING_TAIL rewritten unchanged");
    write_expect(QH_RING_TAIL, frozen.later, AxiResp::okay, label + ": RING_TAIL advanced to " + num(frozen.later));
    write_expect(QH_RING_TAIL, frozen.first, AxiResp::slverr, label + ": RING_TAIL onto RING_HEAD of a full ring");
    expect_read(h, findings, QH_RING_TAIL, frozen.later, label + ": RING_TAIL after the moves");
    const uint32_t held = h.axil.read(QH_RING_HEAD);
    require(held == frozen.first, label + ": RING_HEAD " + num(held) + " moved while the read address was held");
    drain(frozen.later, label);
  }

  // the ring disabled while a set is read: BUSY stays high, enabling is refused until it falls
  {
    const unsigned entry = head, channel = channel_pick();
    const uint64_t descriptor = ring_base + uint64_t(entry) * kDescriptorBytes;
    place(entry, channel, true);
    bool seen = false;
    auto checked_read = h.memory.on_read;
    h.memory.on_read = [&, checked_read](unsigned id, uint64_t address, unsigned beats) {
      checked_read(id, address, beats);
      if (address == descriptor && !seen) {
        seen = true;
        h.memory.hold_arready(2000);
      }
    };
    write_expect(QH_RING_TAIL, (entry + 1) % kSize, AxiResp::okay, "RING_TAIL past the entry read at disable");
    if (!h.wait([&] { return seen; }, 20000)) fail("descriptor of the entry read at disable not read");
    write_expect(QH_RING_CONTROL, 0, AxiResp::okay, "disable while a set is read");
    expect_read(h, findings, QH_RING_STATUS, QH_RING_STATUS_BUSY_MASK, "RING_STATUS while the set is read");
    write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::slverr, "enable while BUSY");
    expect_read(h, findings, QH_RING_CONTROL, 0, "RING_CONTROL after an enable refused while BUSY");
    const bool idle = poll_until(h, [&] { return !(h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_BUSY_MASK); }, 20000);
    require(idle, "RING_STATUS.BUSY high 20,000 cycles after the ring was disabled");
    track_head();
    findings.check(head == (entry + 1) % kSize, "RING_HEAD " + num(head) + " after the set read at disable");
    h.memory.on_read = checked_read;
  }

  // base and size rewritten while disabled take effect at the next enable
  write_expect(QH_RING_BASE_LO, uint32_t(kSmallBase), AxiResp::okay, "RING_BASE_LO while disabled");
  write_expect(QH_RING_BASE_HI, 0, AxiResp::okay, "RING_BASE_HI while disabled");
  write_expect(QH_RING_SIZE, kSmallSize, AxiResp::okay, "RING_SIZE " + num(kSmallSize) + " while disabled");
  write_expect(QH_RING_TAIL, kSmallSize, AxiResp::okay, "RING_TAIL " + num(kSmallSize) + " while disabled");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::slverr,
               "enable with RING_TAIL at RING_SIZE after a smaller size");
  ring_base = kSmallBase;
  ring_size = kSmallSize;
  head = 0;
  write_expect(QH_RING_TAIL, 0, AxiResp::okay, "RING_TAIL 0 while disabled");
  write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::okay, "enable of the smaller ring");
  for (unsigned entry = 0; entry < kSmallSize - 1; ++entry) place(entry, channel_pick(), true);
  write_expect(QH_RING_TAIL, kSmallSize - 1, AxiResp::okay, "RING_TAIL of the smaller ring");
  drain(kSmallSize - 1, "smaller ring");
  const uint32_t groups = h.axil.read(QH_CNT_WEIGHT_GROUPS);
  findings.check(groups == landed, "CNT_WEIGHT_GROUPS " + num(groups) + ", expected " + num(landed));

  // EXOKAY on a descriptor and on a middle beat of weight data stops the ring
  write_expect(QH_IRQ_STATUS, kRingErrorBits, AxiResp::okay, "IRQ_STATUS clear");
  for (unsigned pass = 0; pass < 2; ++pass) {
    const bool on_descriptor = pass == 0;
    const std::string name = on_descriptor ? "EXOKAY on a descriptor" : "EXOKAY on weight data";
    const unsigned entry = head, channel = newest.begin()->first;
    const uint64_t data = place(entry, channel, false);
    place((entry + 1) % kSmallSize, channel_pick(), false);
    if (on_descriptor)
      h.memory.inject_read_error(ring_base + uint64_t(entry) * kDescriptorBytes + 8, 8, AxiResp::exokay);
    else
      h.memory.inject_read_error(data + 512, 8, AxiResp::exokay);
    const uint32_t errors = h.axil.read(QH_CNT_RING_ERRORS);
    write_expect(QH_RING_TAIL, (entry + 2) % kSmallSize, AxiResp::okay, name + ": RING_TAIL");
    if (!poll_until(h, [&] { return (h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_ERROR_MASK) != 0; }, 20000))
      fail(name + ": RING_STATUS.ERROR not set");
    h.step(3000);
    expect_read(h, findings, QH_RING_STATUS, QH_RING_STATUS_ERROR_MASK, name + ": RING_STATUS");
    expect_read(h, findings, QH_RING_HEAD, entry, name + ": RING_HEAD");
    const uint32_t irq_status = h.axil.read(QH_IRQ_STATUS) & kRingErrorBits;
    findings.check(irq_status == QH_IRQ_RING_ERROR_MASK, name + ": IRQ_STATUS error bits " + hex(irq_status));
    expect_read(h, findings, QH_CNT_RING_ERRORS, errors + 1, name + ": CNT_RING_ERRORS");
    expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, landed, name + ": CNT_WEIGHT_GROUPS");
    const WindowSet kept = read_window(h, channel);
    findings.check(kept == window_of(newest[channel]), name + ": channel " + num(channel) + " off its last set, " +
                                                           window_difference(kept, window_of(newest[channel])));
    h.memory.clear_errors();
    write_expect(QH_RING_CONTROL, 0, AxiResp::okay, name + ": disable");
    write_expect(QH_RING_TAIL, 0, AxiResp::okay, name + ": RING_TAIL 0");
    write_expect(QH_RING_CONTROL, QH_RING_CONTROL_ENABLE_MASK, AxiResp::okay, name + ": enable again");
    write_expect(QH_IRQ_STATUS, kRingErrorBits, AxiResp::okay, name + ": IRQ_STATUS clear");
    head = 0;
  }
  const unsigned last_channel = channel_pick();
  place(0, last_channel, true);
  write_expect(QH_RING_TAIL, 1, AxiResp::okay, "RING_TAIL of the load after the errors");
  drain(1, "load after the errors");
  const WindowSet last = read_window(h, last_channel);
  findings.check(last == window_of(newest[last_channel]),
                 "load after the errors: " + window_difference(last, window_of(newest[last_channel])));

  // EXOKAY on a statistics record write counts as a write error
  h.memory.inject_write_error(0, AxiResp::exokay);
  h.axil.write(QH_STATS_BASE_LO, uint32_t(kStatsBase));
  h.axil.write(QH_STATS_BASE_HI, uint32_t(kStatsBase >> 32));
  h.axil.write(QH_STATS_PERIOD, 1);
  if (!poll_until(h, [&] { return h.axil.read(QH_CNT_STATS_DONE) != 0; }, 40000)) fail("no statistics record written");
  h.axil.write(QH_STATS_PERIOD, 0);
  expect_read(h, findings, QH_CNT_WRITE_ERRORS, 1, "CNT_WRITE_ERRORS after EXOKAY on a record write");
  const uint32_t irq_status = h.axil.read(QH_IRQ_STATUS) & kRingErrorBits;
  findings.check(irq_status == QH_IRQ_WRITE_ERROR_MASK, "IRQ_STATUS error bits " + hex(irq_status) +
                                                            " after EXOKAY on a record write");

  for (const auto& [channel, weights] : newest) {
    const WindowSet seen = read_window(h, channel);
    findings.check(seen == window_of(weights),
                   "channel " + num(channel) + " off its newest set, " + window_difference(seen, window_of(weights)));
  }
  expect_read(h, findings, QH_CNT_RING_ERRORS, 2, "CNT_RING_ERRORS");
  h.log(num(landed) + " loads landed, " + num(reads) + " m_axi reads, " + num(newest.size()) + " channels");
  h.step(2 * kBeatsPerSpectrum);
  finish_random(h);
  h.memory.on_read = nullptr;
  // two frozen queues, the set read at disable, the smaller ring and the load after the errors
  const unsigned expected = 2 * (kSize - 1) + 1 + (kSmallSize - 1) + 1;
  h.measure("ring_settings_loads", double(landed), num(expected), landed == expected);
  findings.finish(h, "ring_settings_edges");
}

// addresses across a 4 GB line

// A ring of 8 whose entries 4 to 7 lie above a 4 GB line, harness sets on another line with entry 1
// across it, and sets placed by hand at both ends of the address space and on each side of further
// lines. A carry lost from bit 31 to bit 32 sends a read below the line, which no set occupies.
QH_TEST(ring_4gb_line, 1500000) {
  constexpr unsigned kSize = 8, kRounds = 3, kHarnessLoads = 8;
  Findings findings;

  std::vector<uint64_t> lines(0xfe);
  for (uint64_t n = 0; n < lines.size(); ++n) lines[n] = (n + 1) << 32;
  std::shuffle(lines.begin(), lines.end(), h.rng());
  const uint64_t ring_base = lines[0] - 4 * kDescriptorBytes;
  const uint64_t data_base = lines[1] - 12288;
  const std::vector<uint64_t> placed = {
      (uint64_t(1) << 40) - kWeightSetBytes,   // ends on the top of the address space
      0,                                       // the bottom of the address space
      lines[2] - 8,                            // one beat below the line
      lines[3] - kWeightSetBytes,              // ends on the line
      lines[4] - kWeightSetBytes + 8,          // the shift word alone above the line
      lines[5] + 0x3000 - 8,                   // one beat below a 4 KB line
      lines[5] + 0x5000,                       // on a 4 KB line
  };
  h.log("ring at " + hex(ring_base) + ", harness sets from " + hex(data_base));

  // every read on the ring or on a set, and no exclusive access
  std::vector<std::pair<uint64_t, uint64_t>> sets = {{data_base, data_base + kSize * 8192}};
  for (uint64_t address : placed) sets.push_back({address, address + kWeightSetBytes});
  std::map<uint64_t, unsigned> line_starts;
  h.memory.on_read = [&](unsigned, uint64_t address, unsigned beats) {
    const uint64_t end = address + 8 * beats;
    bool inside = address >= ring_base && end <= ring_base + kSize * kDescriptorBytes;
    for (const auto& [start, stop] : sets) inside = inside || (address >= start && end <= stop);
    findings.check(inside, "m_axi read of " + num(beats) + " beats at " + hex(address) + " outside the ring and the sets");
    if (address % (uint64_t(1) << 32) == 0) ++line_starts[address];
  };
  ScopedMonitor lock_watch(h, [&](Harness& harness) {
    const Vqh_top& top = harness.top();
    findings.check(!(top.m_axi_arvalid && top.m_axi_arlock), "ARLOCK set at cycle " + num(harness.cycle()));
    findings.check(!(top.m_axi_awvalid && top.m_axi_awlock), "AWLOCK set at cycle " + num(harness.cycle()));
  });

  h.ring.setup(ring_base, kSize, data_base);
  h.axil.write(QH_RING_BASE_LO, uint32_t(ring_base) | uint32_t(1 + h.rng()() % 15));
  expect_read(h, findings, QH_RING_BASE_LO, uint32_t(ring_base), "RING_BASE_LO written with bits 3:0 set");
  h.ring.enable(true);
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_RING_ERROR_MASK);
  h.source.set_rate(SourceRate::nominal_random);
  feed_random(h);
  h.step(2000);

  std::map<unsigned, WeightSet> newest;
  unsigned loads = 0;
  auto pick_channel = [&] { return h.rng()() % 3 == 0 ? 77u : unsigned(h.rng()() % kChannels); };
  auto placed_load = [&](uint64_t address) {
    while ((h.ring.tail() + 1) % kSize == h.ring.head()) h.step(64);
    const unsigned channel = pick_channel();
    const WeightSet weights = random_weight_set(h.rng());
    const std::vector<uint8_t> bytes = weights.to_host();
    h.memory.write(address, bytes.data(), bytes.size());
    const auto entry = Descriptor{address, channel}.to_host();
    h.memory.write(h.ring.descriptor_address(h.ring.tail()), entry.data(), entry.size());
    h.ring.move_tail((h.ring.tail() + 1) % kSize);
    newest[channel] = weights;
  };

  for (unsigned round = 0; round < kRounds; ++round) {
    for (unsigned n = 0; n < kHarnessLoads; ++n) {
      const unsigned channel = pick_channel();
      const WeightSet weights = random_weight_set(h.rng());
      h.ring.load(channel, weights);
      newest[channel] = weights;
      ++loads;
      if (n < placed.size()) {
        placed_load(placed[n]);
        ++loads;
      }
      h.step(h.rng()() % 400);
      h.ring.head();
    }
    // a placed set is written again only after its entry has been read
    if (!h.ring.wait_drained(200000)) fail("ring did not drain in round " + num(round));
  }

  findings.check(poll_until(h, [&] { return !(h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_BUSY_MASK); }, 20000),
                 "RING_STATUS.BUSY still high with RING_HEAD at RING_TAIL");
  expect_read(h, findings, QH_RING_STATUS, 0, "RING_STATUS");
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, loads, "CNT_WEIGHT_GROUPS");
  expect_read(h, findings, QH_CNT_RING_ERRORS, 0, "CNT_RING_ERRORS");
  findings.check(!h.irq.level(), "irq high with RING_ERROR enabled");
  for (const auto& [channel, weights] : newest) {
    const WindowSet seen = read_window(h, channel);
    findings.check(seen == window_of(weights),
                   "channel " + num(channel) + " off its newest set, " + window_difference(seen, window_of(weights)));
  }

  // the bursts split on the lines that sets cross, where ring entry 1 carries a harness set once
  for (uint64_t line : {lines[2], lines[4]})
    findings.check(line_starts[line] >= kRounds, num(line_starts[line]) + " read bursts start on the line " + hex(line));
  for (uint64_t line : {lines[0], lines[1]})
    findings.check(line_starts[line] > 0, "no read burst starts on the line " + hex(line));
  h.log(num(loads) + " loads through a ring of " + num(kSize) + ", " + num(newest.size()) + " channels");

  h.step(2 * kBeatsPerSpectrum);
  finish_random(h);
  h.memory.on_read = nullptr;
  lock_watch.stop();
  h.measure("ring_4gb_loads", double(loads), num(kRounds * (kHarnessLoads + placed.size())),
            loads == kRounds * (kHarnessLoads + placed.size()));
  findings.finish(h, "ring_4gb_line");
}
