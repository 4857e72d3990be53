#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "harness.h"
#include "qh_regs.h"
#include "stats_bench.h"

using namespace qh;

namespace {

// the register tests place their ring and export records away from the shared bases
constexpr uint64_t kRegsRingBase = 0x20000;
constexpr uint64_t kRegsWeightBase = 0x200000;
constexpr uint64_t kRegsExportBase = 0x8000000;

// a descriptor read answered with an error, which loses the load of channel 6 and stops the ring
void stop_ring_on_read_error(Harness& h) {
  h.memory.inject_read_error(h.ring.descriptor_address(h.ring.tail()), 16);
  const unsigned lost = h.ring.load(6, random_weight_set(h.rng()));
  h.model.cancel_version(6, lost);
  require(h.wait([&] { return bool(h.axil.read(QH_RING_STATUS) & QH_RING_STATUS_ERROR_MASK); }, 20000),
          "ring did not stop on a read error");
}

void wait_host(Harness& h) {
  require(h.wait([&] { return !h.axil.read_busy() && !h.axil.write_busy(); }, 20000),
          "host access not answered within 20000 cycles");
}

InBeat sos_beat(int input0_real = 0) {
  InBeat beat;
  beat.sos = true;
  beat.channel = 0;
  if (input0_real) beat.set_sample(0, {input0_real, 3});
  return beat;
}

InBeat plain_beat(unsigned channel, bool sos = false) {
  InBeat beat;
  beat.channel = channel;
  beat.sos = sos;
  beat.set_sample(1, {5, -7});
  return beat;
}

// sos of channel 0 followed by its other three beats
std::vector<InBeat> channel0_unit(int input0_real = 0, bool clip_input31 = false) {
  std::vector<InBeat> beats{sos_beat(input0_real)};
  for (unsigned b = 1; b < kBeatsPerChannel; ++b) beats.push_back(plain_beat(0));
  if (clip_input31) beats.back().set_sample(kInputsPerBeat - 1, {-9, -128});
  return beats;
}

std::vector<InBeat> quiet_spectrum() {
  std::vector<InBeat> beats;
  for (unsigned c = 0; c < kChannels; ++c)
    for (unsigned b = 0; b < kBeatsPerChannel; ++b) beats.push_back(plain_beat(c, c == 0 && b == 0));
  return beats;
}

// beats pushed in one cycle go out one a cycle from that cycle, at full rate into an empty queue
void push_at(Harness& h, Timeline& timeline, uint64_t cycle, std::vector<InBeat> beats) {
  timeline.at(cycle, [&h, cycle, beats] {
    require(h.source.queued() == 0, "input queue not empty at cycle " + num(cycle));
    h.source.push(beats);
  });
}

// a beat that puts ingest out of sync whatever its state
void lose_sync(Harness& h) {
  h.source.set_rate(SourceRate::full);
  h.source.push(plain_beat(200));
  require(h.wait([&] { return h.source.queued() == 0; }, 100), "input not taken");
  h.step(4);
}

uint32_t quiescent_address(unsigned channel, unsigned beam, unsigned input) {
  return QH_QUIESCENT_BASE + 4 * (channel * 256 + beam * 32 + input);
}

uint32_t projected_address(unsigned bank, unsigned slot, unsigned beam, unsigned input) {
  return QH_PROJECTED_BASE + 4 * (bank * 8192 + slot * 256 + beam * 32 + input);
}

uint32_t warm_address(unsigned slot, unsigned column, unsigned element) {
  return QH_WARM_Q_BASE + 4 * (slot * 128 + column * 32 + element);
}

// register map

enum class Access { ro, rw, w1c, wc, wo, table_status };

struct Reg {
  std::string name;
  uint32_t address;
  Access access;
  uint32_t reset;
  uint32_t mask;
};

std::vector<Reg> register_map() {
  std::vector<Reg> map = {
      {"ID", QH_ID, Access::ro, QH_ID_VALUE, ~0u},
      {"VERSION", QH_VERSION, Access::ro, QH_VERSION_VALUE, ~0u},
      {"CONTROL", QH_CONTROL, Access::rw, 0, QH_CONTROL_ENABLE_MASK},
      {"STATUS", QH_STATUS, Access::ro, 0, 0x7},
      {"N_INT", QH_N_INT, Access::rw, QH_N_INT_RESET, QH_N_INT_VALUE_MASK},
      {"CLIP_LIMIT", QH_CLIP_LIMIT, Access::rw, QH_CLIP_LIMIT_RESET, QH_CLIP_LIMIT_VALUE_MASK},
      {"STALE_LIMIT", QH_STALE_LIMIT, Access::rw, 0, QH_STALE_LIMIT_VALUE_MASK},
      {"IRQ_STATUS", QH_IRQ_STATUS, Access::w1c, 0, QH_IRQ_ALL_MASK},
      {"IRQ_ENABLE", QH_IRQ_ENABLE, Access::rw, 0, QH_IRQ_ALL_MASK},
      {"STALE_SLOTS", QH_STALE_SLOTS, Access::w1c, 0, ~0u},
      {"SOLVER_COLUMNS", QH_SOLVER_COLUMNS, Access::rw, QH_SOLVER_COLUMNS_RESET, QH_SOLVER_COLUMNS_VALUE_MASK},
      {"SOLVER_MAX_ITER", QH_SOLVER_MAX_ITER, Access::rw, QH_SOLVER_MAX_ITER_RESET, QH_SOLVER_MAX_ITER_VALUE_MASK},
      {"SOLVER_TOLERANCE", QH_SOLVER_TOLERANCE, Access::rw, 0, QH_SOLVER_TOLERANCE_VALUE_MASK},
      {"SOLVER_COLLAPSE", QH_SOLVER_COLLAPSE, Access::rw, 0, QH_SOLVER_COLLAPSE_VALUE_MASK},
      {"SOLVER_ALPHA", QH_SOLVER_ALPHA, Access::rw, 0, QH_SOLVER_ALPHA_VALUE_MASK},
      {"BLANK_CONTROL", QH_BLANK_CONTROL, Access::rw, QH_BLANK_CONTROL_RESET,
       QH_BLANK_CONTROL_ENABLE_MASK | QH_BLANK_CONTROL_THRESHOLD_MASK | QH_BLANK_CONTROL_SHIFT_MASK |
           QH_BLANK_CONTROL_HOLD_MASK},
      {"BLANK_RUN", QH_BLANK_RUN, Access::rw, QH_BLANK_RUN_RESET, QH_BLANK_RUN_VALUE_MASK},
      {"BLANK_FLOOR", QH_BLANK_FLOOR, Access::rw, 0, QH_BLANK_FLOOR_VALUE_MASK},
      {"BLANK_LIMIT", QH_BLANK_LIMIT, Access::rw, QH_BLANK_LIMIT_RESET, QH_BLANK_LIMIT_VALUE_MASK},
      {"TABLE_WRITE", QH_TABLE_WRITE, Access::rw, 0,
       QH_TABLE_WRITE_CHANNEL_MASK | QH_TABLE_WRITE_SLOT_MASK | QH_TABLE_WRITE_MAP_MASK},
      {"TABLE_COMMIT", QH_TABLE_COMMIT, Access::wo, 0, QH_TABLE_COMMIT_GO_MASK},
      {"TABLE_STATUS", QH_TABLE_STATUS, Access::table_status, 0,
       QH_TABLE_STATUS_PENDING_MASK | QH_TABLE_STATUS_REJECT_MASK},
      {"TABLE_READ_SELECT", QH_TABLE_READ_SELECT, Access::rw, 0,
       QH_TABLE_READ_SELECT_CHANNEL_MASK | QH_TABLE_READ_SELECT_SHADOW_MASK},
      {"TABLE_READ", QH_TABLE_READ, Access::ro, 0, QH_TABLE_READ_SLOT_MASK | QH_TABLE_READ_MAP_MASK},
      {"RING_BASE_LO", QH_RING_BASE_LO, Access::rw, 0, QH_RING_BASE_LO_ADDR_MASK},
      {"RING_BASE_HI", QH_RING_BASE_HI, Access::rw, 0, QH_RING_BASE_HI_ADDR_MASK},
      {"RING_SIZE", QH_RING_SIZE, Access::rw, 0, QH_RING_SIZE_VALUE_MASK},
      {"RING_TAIL", QH_RING_TAIL, Access::rw, 0, QH_RING_TAIL_VALUE_MASK},
      {"RING_HEAD", QH_RING_HEAD, Access::ro, 0, QH_RING_HEAD_VALUE_MASK},
      {"RING_CONTROL", QH_RING_CONTROL, Access::rw, 0, QH_RING_CONTROL_ENABLE_MASK},
      {"RING_STATUS", QH_RING_STATUS, Access::ro, 0, QH_RING_STATUS_BUSY_MASK | QH_RING_STATUS_ERROR_MASK},
      {"EXPORT_BASE_LO", QH_EXPORT_BASE_LO, Access::rw, 0, QH_EXPORT_BASE_LO_ADDR_MASK},
      {"EXPORT_BASE_HI", QH_EXPORT_BASE_HI, Access::rw, 0, QH_EXPORT_BASE_HI_ADDR_MASK},
      {"EXPORT_ENABLE", QH_EXPORT_ENABLE, Access::rw, 0, QH_EXPORT_ENABLE_SLOTS_MASK},
      {"EXPORT_PERIOD", QH_EXPORT_PERIOD, Access::rw, 0, QH_EXPORT_PERIOD_VALUE_MASK},
      {"AW_TIMEOUT", QH_AW_TIMEOUT, Access::rw, QH_AW_TIMEOUT_RESET, QH_AW_TIMEOUT_VALUE_MASK},
      {"STATS_BASE_LO", QH_STATS_BASE_LO, Access::rw, 0, QH_STATS_BASE_LO_ADDR_MASK},
      {"STATS_BASE_HI", QH_STATS_BASE_HI, Access::rw, 0, QH_STATS_BASE_HI_ADDR_MASK},
      {"STATS_PERIOD", QH_STATS_PERIOD, Access::rw, 0, QH_STATS_PERIOD_VALUE_MASK},
  };
  for (unsigned i = 0; i < kInputs; ++i) map.push_back({"CLIP_COUNT" + num(i), QH_CLIP_COUNT(i), Access::wc, 0, ~0u});
  const char* counters[] = {"CNT_FRAME_EARLY_SOS", "CNT_FRAME_MISSING_SOS", "CNT_FRAME_CHANNEL", "CNT_ACM_OVERRUN",
                            "CNT_SPECTRA_DROPPED", "CNT_SPECTRA_ABORTED", "CNT_SPECTRA_SENT", "CNT_COMMITS_APPLIED",
                            "CNT_COMMITS_DISCARDED", "CNT_OUTCOME_SOLVED", "CNT_OUTCOME_UNMAPPED", "CNT_OUTCOME_SHORT",
                            "CNT_OUTCOME_CLIPPED", "CNT_OUTCOME_OVERRUN", "CNT_SATURATIONS", "CNT_EXPORT_DONE",
                            "CNT_EXPORT_SKIPPED", "CNT_EXPORT_TRUNCATED", "CNT_WRITE_ERRORS", "CNT_RING_ERRORS",
                            "CNT_WEIGHT_GROUPS", "CNT_SOLVES_DONE", "CNT_STALE_EVENTS", "CNT_STATS_DONE",
                            "CNT_STATS_SKIPPED", "CNT_BLANKED", "CNT_BLANK_RESEEDS", "CNT_OUTCOME_BLANKED"};
  for (unsigned n = 0; n < sizeof counters / sizeof counters[0]; ++n)
    map.push_back({counters[n], QH_CNT_FIRST + 4 * n, Access::wc, 0, ~0u});
  for (unsigned s = 0; s < kSlots; ++s) map.push_back({"SLOT_STATUS" + num(s), QH_SLOT_STATUS(s), Access::ro, 0, ~0u});
  for (unsigned s = 0; s < kSlots; ++s) map.push_back({"SLOT_RESULT" + num(s), QH_SLOT_RESULT(s), Access::ro, 0, ~0u});
  return map;
}

uint32_t legal_value(Harness& h, const Reg& reg) {
  uint32_t value = uint32_t(h.rng()());
  switch (reg.address) {
    case QH_N_INT: return 1024 + 32 * unsigned(h.rng()() % 481);
    case QH_SOLVER_COLUMNS: return 1 + unsigned(h.rng()() % 4);
    // unmap only, because a mapping could be rejected against other shadow entries
    case QH_TABLE_WRITE: return value & ~QH_TABLE_WRITE_MAP_MASK;
    default: return value;
  }
}

void expect_slverr_read(Harness& h, Findings& findings, uint32_t address) {
  uint32_t data = 1;
  const AxiResp resp = h.axil.read_resp(address, &data);
  findings.check(resp == AxiResp::slverr, "read of " + hex(address) + " answered resp " + num(unsigned(resp)));
  findings.check(data == 0, "SLVERR read of " + hex(address) + " returned data " + hex(data));
}

void expect_slverr_write(Harness& h, Findings& findings, uint32_t address, uint32_t data) {
  const AxiResp resp = h.axil.write_resp(address, data);
  findings.check(resp == AxiResp::slverr, "write of " + hex(address) + " answered resp " + num(unsigned(resp)));
}

// one write placed by hand, with the cycles of its handshakes and response
struct WriteTiming {
  uint64_t last_half = 0;
  uint64_t bvalid = 0;
  AxiResp resp = AxiResp::okay;
};

WriteTiming timed_write(Harness& h, HostPortWatch& bus, uint32_t address, uint32_t data, WriteOrder order,
                        unsigned skew) {
  require(!h.axil.write_busy(), "write outstanding");
  h.axil.start_write(address, data, order, skew);
  const uint64_t start = h.cycle();
  while (h.axil.write_busy()) {
    h.step();
    require(h.cycle() - start < 1000, "write to " + hex(address) + " not answered");
  }
  return {std::max(bus.aw, bus.w), bus.bvalid, h.axil.last_write_resp()};
}

}  // namespace

// every register of the map: reset value, access type, error responses and write orders
QH_TEST(regs_map, 400000) {
  HostPortWatch bus;
  bus.attach(h);
  Findings findings;
  const std::vector<Reg> map = register_map();
  std::set<uint32_t> mapped;
  for (const Reg& reg : map) mapped.insert(reg.address);

  // reset values
  for (const Reg& reg : map) expect_read(h, findings, reg.address, reg.reset, reg.name + " at reset");
  require(!h.irq.level(), "irq high out of reset");

  // read and write timing, every order and skew
  std::set<uint64_t> latencies;
  for (WriteOrder order : {WriteOrder::together, WriteOrder::address_first, WriteOrder::data_first})
    for (unsigned skew = 0; skew < 5; ++skew) {
      const uint32_t value = uint32_t(h.rng()()) & QH_CLIP_LIMIT_VALUE_MASK;
      const WriteTiming timing = timed_write(h, bus, QH_CLIP_LIMIT, value, order, skew);
      const std::string label = "order " + num(unsigned(order)) + " skew " + num(skew);
      findings.check(timing.resp == AxiResp::okay, "CLIP_LIMIT write, " + label + ", not OKAY");
      latencies.insert(timing.bvalid - timing.last_half);
      expect_read(h, findings, QH_CLIP_LIMIT, value, "CLIP_LIMIT after a write, " + label);
      findings.check(bus.rvalid - bus.ar == 4, "register read rvalid " + num(bus.rvalid - bus.ar) +
                                                   " cycles after the address handshake, expected 4");

      const WriteTiming refused = timed_write(h, bus, QH_ID, 0x12345678, order, skew);
      findings.check(refused.resp == AxiResp::slverr, "ID write, " + label + ", not SLVERR");
      latencies.insert(refused.bvalid - refused.last_half);
      const WriteTiming illegal = timed_write(h, bus, QH_N_INT, 1000, order, skew);
      findings.check(illegal.resp == AxiResp::slverr, "N_INT write of 1000, " + label + ", not SLVERR");
      latencies.insert(illegal.bvalid - illegal.last_half);
    }
  std::string seen;
  for (uint64_t latency : latencies) seen += " " + num(latency);
  h.log("write response latency after the later half, cycles:" + seen);
  findings.check(latencies.size() == 1, "write response latency not fixed:" + seen);
  const uint64_t write_latency = *latencies.begin();
  // two cycles after both halves are held: 3 if a half is held from its handshake cycle, 4 from the cycle after
  findings.check(write_latency == 3 || write_latency == 4,
                 "bvalid " + num(write_latency) + " cycles after the later half was taken, expected 3 or 4");
  {
    const WriteTiming table = timed_write(h, bus, QH_TABLE_WRITE, 7, WriteOrder::together, 0);
    findings.check(table.resp == AxiResp::okay, "TABLE_WRITE not OKAY");
    findings.check(table.bvalid - table.last_half == write_latency + 2,
                   "TABLE_WRITE response " + num(table.bvalid - table.last_half) + " cycles after both halves, expected " +
                       num(write_latency + 2));
  }

  // read and write in flight together
  {
    h.axil.start_read(QH_VERSION);
    h.axil.start_write(QH_STALE_LIMIT, 9, WriteOrder::together);
    wait_host(h);
    findings.check(h.axil.last_read_data() == QH_VERSION_VALUE && h.axil.last_read_resp() == AxiResp::okay,
                   "VERSION read beside a write returned " + hex(h.axil.last_read_data()));
    findings.check(h.axil.last_write_resp() == AxiResp::okay, "STALE_LIMIT write beside a read not OKAY");
    expect_read(h, findings, QH_STALE_LIMIT, 9, "STALE_LIMIT after a write beside a read");
  }

  // read and write, unlisted bits ignored
  for (const Reg& reg : map) {
    if (reg.access != Access::rw) continue;
    // the ring is enabled only with at least two entries
    if (reg.address == QH_RING_CONTROL) h.axil.write(QH_RING_SIZE, 2);
    for (unsigned n = 0; n < 3; ++n) {
      uint32_t value = n == 0 ? (reg.address == QH_N_INT ? 16384u : reg.address == QH_SOLVER_COLUMNS ? 4u : ~0u)
                              : legal_value(h, reg);
      if (reg.address == QH_TABLE_WRITE) value &= ~QH_TABLE_WRITE_MAP_MASK;
      const AxiResp resp = h.axil.write_resp(reg.address, value);
      findings.check(resp == AxiResp::okay, reg.name + " write of " + hex(value) + " answered resp " + num(unsigned(resp)));
      expect_read(h, findings, reg.address, value & reg.mask, reg.name + " after a write of " + hex(value));
    }
    h.axil.write(reg.address, reg.reset);
    if (reg.address == QH_RING_CONTROL) h.axil.write(QH_RING_SIZE, 0);
  }
  h.axil.write(QH_RING_TAIL, 0);
  h.axil.write(QH_RING_CONTROL, 0);

  // illegal window lengths and column counts
  h.axil.write(QH_N_INT, 2048);
  for (uint32_t value : {0u, 32u, 992u, 1000u, 1025u, 1040u, 2047u, 16385u, 16416u, 32736u, 0x7fffu}) {
    expect_slverr_write(h, findings, QH_N_INT, value);
    expect_read(h, findings, QH_N_INT, 2048, "N_INT after an illegal write of " + num(value));
  }
  for (uint32_t value : {1024u, 1056u, 16352u, 16384u}) {
    findings.check(h.axil.write_resp(QH_N_INT, value) == AxiResp::okay, "N_INT write of " + num(value) + " refused");
    expect_read(h, findings, QH_N_INT, value, "N_INT after a write of " + num(value));
  }
  h.axil.write(QH_N_INT, QH_N_INT_RESET);
  h.axil.write(QH_SOLVER_COLUMNS, 2);
  for (uint32_t value : {0u, 5u, 6u, 7u}) {
    expect_slverr_write(h, findings, QH_SOLVER_COLUMNS, value);
    expect_read(h, findings, QH_SOLVER_COLUMNS, 2, "SOLVER_COLUMNS after an illegal write of " + num(value));
  }
  h.axil.write(QH_SOLVER_COLUMNS, QH_SOLVER_COLUMNS_RESET);

  // read-only registers
  for (const Reg& reg : map) {
    if (reg.access != Access::ro) continue;
    expect_slverr_write(h, findings, reg.address, ~reg.reset);
    expect_read(h, findings, reg.address, reg.reset, reg.name + " after a refused write");
  }

  // write-only commit reads zero
  expect_read(h, findings, QH_TABLE_COMMIT, 0, "TABLE_COMMIT");

  // unused words of the register page, with the map unchanged by the writes
  std::vector<uint32_t> before;
  // the ring and the schedule stay off so that nothing moves while the holes are written
  for (const Reg& reg : map) {
    if (reg.access != Access::rw) continue;
    // STATS_PERIOD stays 0 too, because a record written later would raise a counter after its clear
    const bool hold = reg.address == QH_CONTROL || reg.address == QH_RING_CONTROL || reg.address == QH_RING_TAIL ||
                      reg.address == QH_STATS_PERIOD;
    h.axil.write(reg.address, hold ? 0 : legal_value(h, reg));
  }
  for (const Reg& reg : map) before.push_back(h.axil.read(reg.address));
  unsigned holes = 0;
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    if (mapped.count(address)) continue;
    ++holes;
    expect_slverr_read(h, findings, address);
    expect_slverr_write(h, findings, address, uint32_t(h.rng()()));
  }
  for (size_t n = 0; n < map.size(); ++n)
    expect_read(h, findings, map[n].address, before[n], map[n].name + " after writes to unused words");
  h.log("unused words of the register page checked: " + num(holes));
  for (const Reg& reg : map)
    if (reg.access == Access::rw) h.axil.write(reg.address, reg.reset);

  // outside the page and the windows, and the gap after the bank shift words
  std::vector<uint32_t> unmapped = {0x01000, 0x01004, 0x02000, 0x3fffc, 0x90500, 0x90504, 0x90ffc, 0x9fffc,
                                    0xa4000, 0xa4004, 0xffffc};
  for (unsigned n = 0; n < 24; ++n) {
    unmapped.push_back(0x01000 + 4 * uint32_t(h.rng()() % ((0x40000 - 0x01000) / 4)));
    unmapped.push_back(0x90500 + 4 * uint32_t(h.rng()() % ((0xa0000 - 0x90500) / 4)));
    unmapped.push_back(0xa4000 + 4 * uint32_t(h.rng()() % ((0x100000 - 0xa4000) / 4)));
  }
  for (uint32_t address : unmapped) {
    expect_slverr_read(h, findings, address);
    expect_slverr_write(h, findings, address, uint32_t(h.rng()()));
  }

  // memory windows: reads answered, writes refused without effect
  WeightSet set = random_weight_set(h.rng());
  load_ring(h, kRegsRingBase, kRegsWeightBase, {{5, set}});
  const std::vector<uint32_t> windows = {QH_QUIESCENT_BASE, QH_QUIESCENT_BASE + QH_QUIESCENT_SIZE - 4,
                                         QH_PROJECTED_BASE, QH_PROJECTED_BASE + QH_PROJECTED_SIZE - 4,
                                         QH_SHIFT_TABLE_BASE, QH_SHIFT_TABLE_BASE + QH_SHIFT_TABLE_SIZE - 4,
                                         QH_BANK_SHIFT_BASE, QH_BANK_SHIFT_BASE + QH_BANK_SHIFT_SIZE - 4,
                                         QH_WARM_Q_BASE, QH_WARM_Q_BASE + QH_WARM_Q_SIZE - 4};
  for (uint32_t address : windows) {
    uint32_t data = 0;
    const AxiResp resp = h.axil.read_resp(address, &data);
    findings.check(resp == AxiResp::okay, "window read of " + hex(address) + " answered resp " + num(unsigned(resp)));
    expect_slverr_write(h, findings, address, uint32_t(h.rng()()));
  }
  for (unsigned n = 0; n < 16; ++n) {
    const unsigned beam = unsigned(h.rng()() % kBeams), input = unsigned(h.rng()() % kInputs);
    const uint32_t address = quiescent_address(5, beam, input);
    expect_slverr_write(h, findings, address, ~weight_window_word(set.w[beam][input]));
    expect_read(h, findings, address, weight_window_word(set.w[beam][input]),
                "quiescent word of channel 5 beam " + num(beam) + " input " + num(input) + " after a refused write");
  }
  expect_slverr_write(h, findings, QH_SHIFT_TABLE_BASE + 4 * 5, ~set.shift);
  expect_read(h, findings, QH_SHIFT_TABLE_BASE + 4 * 5, set.shift, "shift word of channel 5 after a refused write");

  // address bits 1:0 and prot ignored
  for (uint32_t low = 1; low < 4; ++low) {
    expect_read(h, findings, QH_ID + low, QH_ID_VALUE, "ID at byte offset " + num(low));
    findings.check(h.axil.write_resp(QH_CLIP_LIMIT + low, 100 + low) == AxiResp::okay,
                   "CLIP_LIMIT write at byte offset " + num(low) + " refused");
    expect_read(h, findings, QH_CLIP_LIMIT, 100 + low, "CLIP_LIMIT after a write at byte offset " + num(low));
  }
  bus.prot = 7;
  findings.check(h.axil.write_resp(QH_STALE_LIMIT, 5) == AxiResp::okay, "STALE_LIMIT write with prot 7 refused");
  expect_read(h, findings, QH_STALE_LIMIT, 5, "STALE_LIMIT read with prot 7");
  bus.prot = 0;

  // interrupt status, write one to clear
  lose_sync(h);
  h.source.push(sos_beat());
  h.source.push(plain_beat(9));
  h.step(20);
  expect_read(h, findings, QH_IRQ_STATUS, QH_IRQ_FRAME_ERROR_MASK, "IRQ_STATUS after a framing error");
  for (uint32_t value : {0u, QH_IRQ_ALL_MASK & ~QH_IRQ_FRAME_ERROR_MASK}) {
    findings.check(h.axil.write_resp(QH_IRQ_STATUS, value) == AxiResp::okay, "IRQ_STATUS write not OKAY");
    expect_read(h, findings, QH_IRQ_STATUS, QH_IRQ_FRAME_ERROR_MASK, "IRQ_STATUS after a write of " + hex(value));
  }
  findings.check(h.axil.write_resp(QH_IRQ_STATUS, QH_IRQ_FRAME_ERROR_MASK) == AxiResp::okay, "IRQ_STATUS write not OKAY");
  expect_read(h, findings, QH_IRQ_STATUS, 0, "IRQ_STATUS after a write of one");
  findings.check(h.axil.write_resp(QH_STALE_SLOTS, ~0u) == AxiResp::okay, "STALE_SLOTS write not OKAY");
  expect_read(h, findings, QH_STALE_SLOTS, 0, "STALE_SLOTS after a write of ones");

  // table status: PENDING read only, REJECT write one to clear
  h.axil.write(QH_TABLE_WRITE, map_entry(1, 5));
  h.axil.write(QH_TABLE_WRITE, map_entry(2, 5));
  expect_read(h, findings, QH_TABLE_STATUS, QH_TABLE_STATUS_REJECT_MASK, "TABLE_STATUS after a duplicate slot");
  for (uint32_t value : {0u, QH_TABLE_STATUS_PENDING_MASK}) {
    findings.check(h.axil.write_resp(QH_TABLE_STATUS, value) == AxiResp::okay, "TABLE_STATUS write not OKAY");
    expect_read(h, findings, QH_TABLE_STATUS, QH_TABLE_STATUS_REJECT_MASK, "TABLE_STATUS after a write of " + hex(value));
  }
  findings.check(h.axil.write_resp(QH_TABLE_STATUS, QH_TABLE_STATUS_REJECT_MASK) == AxiResp::okay,
                 "TABLE_STATUS write not OKAY");
  expect_read(h, findings, QH_TABLE_STATUS, 0, "TABLE_STATUS after clearing REJECT");
  h.axil.write(QH_TABLE_WRITE, 1);

  // events for the counters: every framing error kind, clips on every input, sent, aborted, dropped, a ring error
  h.sink.check = false;
  lose_sync(h);
  {
    Spectrum loud{};
    for (unsigned i = 0; i < kInputs; ++i) loud[5][i] = {127, -128};
    h.source.push_spectrum(loud);
    h.source.push(channel0_unit());
    h.source.push(channel0_unit());
    h.source.push(plain_beat(3));
    h.source.push(quiet_spectrum());
    h.source.push(plain_beat(0));
    require(h.wait([&] { return h.source.queued() == 0; }, 4000), "input not taken");
    h.step(100);
    h.sink.stall(true);
    h.source.push(quiet_spectrum());
    h.source.push(channel0_unit());
    h.source.push(channel0_unit());
    require(h.wait([&] { return h.source.queued() == 0; }, 4000), "input not taken");
    h.step(100);
    h.sink.stall(false);
    h.source.push(quiet_spectrum());
    h.step(4000);
    stop_ring_on_read_error(h);
    h.memory.clear_errors();
  }

  // counters: partial strobes refused, any full write clears
  unsigned raised = 0;
  for (const Reg& reg : map) {
    if (reg.access != Access::wc) continue;
    const uint32_t value = h.axil.read(reg.address);
    if (value != 0) {
      ++raised;
      bus.strobe_armed = true;
      for (uint8_t strobe : {0x0, 0x1, 0x7, 0xe}) {
        bus.strobe = strobe;
        expect_slverr_write(h, findings, reg.address, 0);
        bus.strobe_armed = false;
        expect_read(h, findings, reg.address, value, reg.name + " after a write with strobe " + hex(strobe));
        bus.strobe_armed = true;
      }
      bus.strobe_armed = false;
    }
    findings.check(h.axil.write_resp(reg.address, uint32_t(h.rng()()) | 1) == AxiResp::okay, reg.name + " clear not OKAY");
    expect_read(h, findings, reg.address, 0, reg.name + " after a write");
  }
  h.log("counters raised before their clear: " + num(raised));
  findings.check(raised >= 32 + 7, "only " + num(raised) + " counters were raised by the stimulus");

  // partial strobes on other access types
  {
    bus.strobe = 0x3;
    expect_read(h, findings, QH_IRQ_STATUS, QH_IRQ_FRAME_ERROR_MASK | QH_IRQ_RING_ERROR_MASK | QH_IRQ_DROP_MASK,
                "IRQ_STATUS before partial writes");
    bus.strobe_armed = true;
    expect_slverr_write(h, findings, QH_IRQ_STATUS, QH_IRQ_ALL_MASK);
    expect_slverr_write(h, findings, QH_CLIP_LIMIT, 77);
    expect_slverr_write(h, findings, QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
    expect_slverr_write(h, findings, QH_TABLE_WRITE, map_entry(40, 12));
    expect_slverr_write(h, findings, QH_ID, 0);
    bus.strobe_armed = false;
    expect_read(h, findings, QH_IRQ_STATUS, QH_IRQ_FRAME_ERROR_MASK | QH_IRQ_RING_ERROR_MASK | QH_IRQ_DROP_MASK,
                "IRQ_STATUS after a partial write of ones");
    expect_read(h, findings, QH_CLIP_LIMIT, 103, "CLIP_LIMIT after a partial write");
    expect_read(h, findings, QH_TABLE_STATUS, 0, "TABLE_STATUS after a partial commit");
    h.axil.write(QH_TABLE_READ_SELECT, 40 | QH_TABLE_READ_SELECT_SHADOW_MASK);
    expect_read(h, findings, QH_TABLE_READ, 0, "shadow entry of channel 40 after a partial TABLE_WRITE");
  }

  findings.finish(h, "regs_map");
}

// Unlisted bits are ignored on write, so the legality checks of N_INT and SOLVER_COLUMNS, the slot field of
// TABLE_WRITE and the GO bit of TABLE_COMMIT judge the listed fields alone.
QH_TEST(regs_unlisted_bits_checked, 100000) {
  Findings findings;
  // each write answered as listed, the field read back after it, and the reset value written at the end
  auto check_field_writes = [&](uint32_t address, const std::string& name, uint32_t mask, uint32_t reset,
                                const std::vector<std::pair<uint32_t, AxiResp>>& writes) {
    uint32_t field = reset;
    for (const auto& [value, resp] : writes) {
      const AxiResp seen = h.axil.write_resp(address, value);
      findings.check(seen == resp, name + " write of " + hex(value) + " answered resp " + num(unsigned(seen)));
      if (resp == AxiResp::okay) field = value & mask;
      expect_read(h, findings, address, field, name + " after a write of " + hex(value));
    }
    h.axil.write(address, reset);
  };

  constexpr uint32_t kNintJunk = ~QH_N_INT_VALUE_MASK;
  const std::vector<std::pair<uint32_t, AxiResp>> nint_writes = {
      {kNintJunk | 2048u, AxiResp::okay}, {kNintJunk | 16384u, AxiResp::okay}, {0x8000u | 1000u, AxiResp::slverr},
      {0x8000u, AxiResp::slverr}, {0x10000u | 1056u, AxiResp::okay}, {kNintJunk | 16416u, AxiResp::slverr}};
  check_field_writes(QH_N_INT, "N_INT", QH_N_INT_VALUE_MASK, QH_N_INT_RESET, nint_writes);

  const std::vector<std::pair<uint32_t, AxiResp>> column_writes = {
      {0xfffffff9u, AxiResp::okay}, {0xfffffff8u, AxiResp::slverr}, {0x0000000cu, AxiResp::okay},
      {0x80000005u, AxiResp::slverr}, {0x00000102u, AxiResp::okay}};
  check_field_writes(QH_SOLVER_COLUMNS, "SOLVER_COLUMNS", QH_SOLVER_COLUMNS_VALUE_MASK, QH_SOLVER_COLUMNS_RESET,
                     column_writes);

  // slot 6 with every unlisted bit of TABLE_WRITE set, then a second channel on slot 6
  constexpr uint32_t kTableJunk = ~(QH_TABLE_WRITE_CHANNEL_MASK | QH_TABLE_WRITE_SLOT_MASK | QH_TABLE_WRITE_MAP_MASK);
  constexpr uint32_t kSelectJunk = ~(QH_TABLE_READ_SELECT_CHANNEL_MASK | QH_TABLE_READ_SELECT_SHADOW_MASK);
  auto shadow_entry = [&](unsigned channel) {
    h.axil.write(QH_TABLE_READ_SELECT, kSelectJunk | channel | QH_TABLE_READ_SELECT_SHADOW_MASK);
    return h.axil.read(QH_TABLE_READ);
  };
  findings.check(h.axil.write_resp(QH_TABLE_WRITE, kTableJunk | map_entry(50, 6)) == AxiResp::okay,
                 "TABLE_WRITE of channel 50 on slot 6 with unlisted bits not OKAY");
  findings.check(shadow_entry(50) == (6u | QH_TABLE_READ_MAP_MASK), "channel 50 not on slot 6 in the shadow");
  expect_read(h, findings, QH_TABLE_STATUS, 0, "TABLE_STATUS after the mapping");
  h.axil.write(QH_TABLE_WRITE, map_entry(51, 6));
  expect_read(h, findings, QH_TABLE_STATUS, QH_TABLE_STATUS_REJECT_MASK, "TABLE_STATUS after a second channel on slot 6");
  findings.check(shadow_entry(51) == 0, "channel 51 mapped next to channel 50 on slot 6");
  h.axil.write(QH_TABLE_STATUS, QH_TABLE_STATUS_REJECT_MASK);
  h.axil.write(QH_TABLE_WRITE, kTableJunk | 50u);
  findings.check(shadow_entry(50) == 0, "channel 50 still mapped after an unmap with unlisted bits");

  // a commit without GO, unlisted bits set, requests nothing
  findings.check(h.axil.write_resp(QH_TABLE_COMMIT, ~QH_TABLE_COMMIT_GO_MASK) == AxiResp::okay,
                 "TABLE_COMMIT without GO not OKAY");
  expect_read(h, findings, QH_TABLE_STATUS, 0, "TABLE_STATUS after a commit without GO");
  expect_read(h, findings, QH_STATUS, 0, "STATUS after a commit without GO");
  h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(20000)) fail("output did not drain");
  findings.check(h.axil.write_resp(QH_TABLE_WRITE, kTableJunk | map_entry(52, 6)) == AxiResp::okay,
                 "TABLE_WRITE of channel 52 on slot 6 not OKAY");
  findings.check(h.axil.write_resp(QH_TABLE_COMMIT, ~QH_TABLE_COMMIT_GO_MASK) == AxiResp::okay,
                 "second TABLE_COMMIT without GO not OKAY");
  h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(20000)) fail("output did not drain");
  h.axil.write(QH_TABLE_READ_SELECT, 52);
  findings.check(h.axil.read(QH_TABLE_READ) == 0, "channel 52 active after a boundary with no commit");
  expect_read(h, findings, QH_SLOT_STATUS(6), 0, "SLOT_STATUS 6 after a boundary with no commit");
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(20000)) fail("output did not drain");
  h.axil.write(QH_TABLE_READ_SELECT, 52);
  findings.check(h.axil.read(QH_TABLE_READ) == (6u | QH_TABLE_READ_MAP_MASK), "channel 52 not active on slot 6 after a commit");
  findings.finish(h, "regs_unlisted_bits_checked");
}

namespace {

// input stimulus that raises one event, anchored at cycle A and pushed at A - lead
struct Stimulus {
  std::string name;
  uint64_t lead;
  uint64_t spacing;   // anchor distance from the preceding event of the same kind
  std::function<std::vector<InBeat>()> beats;
};

Stimulus early_sos_unit(bool clip = false) {
  return {clip ? "sos with a clipped input 0" : "early sos", 0, 60, [clip] { return channel0_unit(clip ? 127 : 0); }};
}

Stimulus clip_last_input() {
  return {"beat 3 with a clipped input 31", 0, 60, [] { return channel0_unit(0, true); }};
}

Stimulus channel_error() {
  return {"channel error", 1, 30, [] { return std::vector<InBeat>{sos_beat(), plain_beat(7)}; }};
}

Stimulus missing_sos() {
  return {"missing sos", kBeatsPerSpectrum, kBeatsPerSpectrum + 1, [] {
            std::vector<InBeat> beats = quiet_spectrum();
            beats.push_back(plain_beat(0));
            return beats;
          }};
}

Stimulus whole_spectrum() {
  return {"whole spectrum", kBeatsPerSpectrum - 1, kBeatsPerSpectrum, [] { return quiet_spectrum(); }};
}

struct Target {
  std::string name;
  uint32_t address;
  uint32_t bit;   // status bit under test, 0 for a counter
};

// schedules the preceding event, the event at the anchor and returns the anchor
uint64_t plan_pair(Harness& h, Timeline& timeline, const Stimulus& stimulus, uint64_t margin) {
  const uint64_t anchor = h.cycle() + margin + stimulus.spacing + stimulus.lead;
  push_at(h, timeline, anchor - stimulus.spacing - stimulus.lead, stimulus.beats());
  push_at(h, timeline, anchor - stimulus.lead, stimulus.beats());
  return anchor;
}

// Event arrival for a counter, as the first read handshake offset whose value includes it. A read samples
// the counter in the cycle after its handshake, so this is the cycle in which the event reaches the counter.
int64_t arrival_by_reads(Harness& h, HostPortWatch& bus, const Target& target, const Stimulus& stimulus,
                         unsigned max_offset, Findings& findings) {
  // a first event leaves ingest in the state every later pair starts from
  h.source.push(stimulus.beats());
  h.step(stimulus.lead + 60);

  std::string pattern;
  int64_t first = -1;
  for (unsigned d = 0; d <= max_offset; ++d) {
    if (target.bit) h.axil.write(QH_IRQ_STATUS, target.bit);
    const uint32_t before = h.axil.read(target.address);
    Timeline timeline;
    const uint64_t anchor = plan_pair(h, timeline, stimulus, 8);
    if (target.bit) {
      // the preceding event has set the bit, so it is cleared again between the two
      timeline.at(anchor - stimulus.spacing / 2, [&h, &target] {
        h.axil.start_write(QH_IRQ_STATUS, target.bit, WriteOrder::together);
      });
      timeline.at(anchor - stimulus.spacing / 2 + 12, [&h, &target] { h.axil.start_read(target.address); });
    }
    timeline.at(anchor + d, [&h, &target] { h.axil.start_read(target.address); });
    timeline.run_to(h, anchor + max_offset + 40);
    wait_host(h);
    require(bus.ar == anchor + d, target.name + ": read not taken in its cycle");
    const uint32_t after = h.axil.last_read_data();
    bool included;
    if (target.bit) {
      included = after & target.bit;
    } else {
      const uint32_t delta = after - before;
      if (delta != 1 && delta != 2) {
        findings.check(false, target.name + ": " + num(delta) + " events counted for two " + stimulus.name + " events");
        return -1;
      }
      included = delta == 2;
    }
    pattern += included ? '1' : '0';
    if (included && first < 0) first = d;
  }
  const bool monotonic = first >= 0 && pattern.find('0', size_t(first)) == std::string::npos;
  findings.check(monotonic, target.name + ": reads at offsets 0.." + num(max_offset) + " include the " + stimulus.name +
                                " event as " + pattern);
  return monotonic ? first : -1;
}

// Status bit arrival from the irq pin: irq is registered from the status bits, so it rises two cycles after
// the cycle in which the set is applied.
int64_t arrival_by_irq(Harness& h, HostPortWatch& bus, const Target& target, const Stimulus& stimulus,
                       Findings& findings) {
  std::set<int64_t> seen;
  for (unsigned n = 0; n < 3; ++n) {
    Timeline timeline;
    const uint64_t anchor = plan_pair(h, timeline, stimulus, 8);
    timeline.at(anchor - stimulus.spacing / 2, [&h, &target] {
      h.axil.start_write(QH_IRQ_STATUS, target.bit, WriteOrder::together);
    });
    timeline.run_to(h, anchor + 60);
    wait_host(h);
    require(bus.irq_rise > anchor - stimulus.spacing / 2, target.name + ": irq did not rise after the event");
    seen.insert(int64_t(bus.irq_rise) - 2 - int64_t(anchor));
  }
  findings.check(seen.size() == 1, target.name + ": irq rise not at a fixed distance from the " + stimulus.name);
  return *seen.begin();
}

// clear writes carried out from offset -span to +span around the event's arrival
void sweep_clear(Harness& h, HostPortWatch& bus, const Target& target, const Stimulus& stimulus, int64_t arrival,
                 uint64_t write_latency, int span, Findings& findings) {
  std::string outcome;
  bool hit = false;
  int kept_last = -span - 1;
  bool ordered = true;
  for (int j = -span; j <= span; ++j) {
    Timeline timeline;
    const uint64_t anchor = plan_pair(h, timeline, stimulus, write_latency + span + 8);
    const uint64_t carry = uint64_t(int64_t(anchor) + arrival + j);
    const uint64_t start = carry - (write_latency - 1);
    const uint32_t data = target.bit ? target.bit : uint32_t(h.rng()());
    const uint64_t falls = bus.irq_falls;
    timeline.at(start, [&h, &target, data] { h.axil.start_write(target.address, data, WriteOrder::together); });
    timeline.run_to(h, anchor + arrival + span + 40);
    wait_host(h);
    const std::string label = target.name + " clear at event offset " + std::to_string(j);
    require(bus.aw == start && bus.w == start, label + ": write not taken in its cycle");
    require(h.axil.last_write_resp() == AxiResp::okay, label + ": write not OKAY");
    require(bus.bvalid - 1 == carry, label + ": response " + num(bus.bvalid - start) + " cycles after the handshake");
    hit |= j == 0;

    const uint32_t value = h.axil.read(target.address);
    bool kept;
    if (target.bit) {
      kept = value & target.bit;
      outcome += kept ? 'S' : 'c';
      if (j == 0 && kept) findings.check(bus.irq_falls == falls, label + ": irq fell although the bit stayed set");
    } else {
      findings.check(value <= 1, label + ": reads " + hex(value) + ", the clear was lost");
      kept = value == 1;
      outcome += std::to_string(value);
    }
    if (kept) {
      ordered &= kept_last == j - 1;
      kept_last = j;
    }
    outcome += ' ';
  }
  findings.check(hit, target.name + ": the event cycle was not hit");
  findings.check(ordered, target.name + ": the event is kept by a clear after one that removed it: " + outcome);
  if (ordered && kept_last < 0)
    findings.check(false, target.name + ": a clear carried out in the cycle the " + stimulus.name +
                              " event reaches it (first read that includes it) removed the event: " + outcome);
  if (ordered && kept_last > 0)
    findings.check(false, target.name + ": the " + stimulus.name + " event survives a clear carried out " +
                              num(kept_last) + " cycle(s) after the first read handshake that includes it, so reads " +
                              "and clears disagree on when it arrives: " + outcome);
  h.log(target.name + " by " + stimulus.name + ", event reaches it " + std::to_string(arrival) +
        " cycles after the anchor, clear offsets -" + num(span) + "..+" + num(span) + ": " + outcome);
}

uint64_t measure_write_latency(Harness& h, HostPortWatch& bus) {
  const WriteTiming timing = timed_write(h, bus, QH_STALE_LIMIT, 0, WriteOrder::together, 0);
  return timing.bvalid - timing.last_half;
}

// output held low with a whole spectrum in the FIFO, so every later spectrum is refused
void fill_output(Harness& h) {
  lose_sync(h);
  h.sink.stall(true);
  h.source.push(quiet_spectrum());
  require(h.wait([&] { return h.source.queued() == 0; }, 2000), "input not taken");
  h.step(40);
}

void release_output(Harness& h) {
  lose_sync(h);
  h.sink.stall(false);
  require(h.wait([&] { return !h.top().m_axis_tvalid; }, 4000), "output FIFO did not empty");
}

}  // namespace

// a counter increment or a status event in exactly the cycle its clear takes effect
QH_TEST(regs_counter_collision, 1500000) {
  HostPortWatch bus;
  bus.attach(h);
  Findings findings;
  h.sink.check = false;
  h.source.set_rate(SourceRate::full);
  const uint64_t latency = measure_write_latency(h, bus);
  h.log("write carried out " + num(latency - 1) + " cycles after its handshake, from the response");
  constexpr int kSpan = 3;

  struct Case {
    Target target;
    Stimulus stimulus;
    bool stalled;
  };
  const std::vector<Case> counters = {
      {{"CNT_FRAME_EARLY_SOS", QH_CNT_FRAME_EARLY_SOS, 0}, early_sos_unit(), false},
      {{"CLIP_COUNT0", QH_CLIP_COUNT(0), 0}, early_sos_unit(true), false},
      {{"CLIP_COUNT31", QH_CLIP_COUNT(31), 0}, clip_last_input(), false},
      {{"CNT_SPECTRA_ABORTED", QH_CNT_SPECTRA_ABORTED, 0}, early_sos_unit(), false},
      {{"CNT_FRAME_CHANNEL", QH_CNT_FRAME_CHANNEL, 0}, channel_error(), false},
      {{"CNT_FRAME_MISSING_SOS", QH_CNT_FRAME_MISSING_SOS, 0}, missing_sos(), false},
      {{"CNT_SPECTRA_SENT", QH_CNT_SPECTRA_SENT, 0}, whole_spectrum(), false},
      {{"CNT_SPECTRA_DROPPED", QH_CNT_SPECTRA_DROPPED, 0}, early_sos_unit(), true},
  };
  for (const Case& c : counters) {
    if (c.stalled) fill_output(h);
    else lose_sync(h);
    const int64_t arrival = arrival_by_reads(h, bus, c.target, c.stimulus, 30, findings);
    if (arrival >= 0) sweep_clear(h, bus, c.target, c.stimulus, arrival, latency, kSpan, findings);
    if (c.stalled) release_output(h);
  }

  const std::vector<Case> bits = {
      {{"IRQ_STATUS.FRAME_ERROR", QH_IRQ_STATUS, QH_IRQ_FRAME_ERROR_MASK}, early_sos_unit(), false},
      {{"IRQ_STATUS.DROP", QH_IRQ_STATUS, QH_IRQ_DROP_MASK}, early_sos_unit(), true},
  };
  for (const Case& c : bits) {
    if (c.stalled) fill_output(h);
    else lose_sync(h);
    h.axil.write(QH_IRQ_ENABLE, c.target.bit);
    const int64_t arrival = arrival_by_irq(h, bus, c.target, c.stimulus, findings);
    const int64_t by_reads = arrival_by_reads(h, bus, c.target, c.stimulus, 30, findings);
    h.log(c.target.name + ": set applied " + std::to_string(arrival) + " cycles after the anchor by the irq pin, " +
          std::to_string(by_reads) + " by reads");
    sweep_clear(h, bus, c.target, c.stimulus, arrival, latency, kSpan, findings);
    h.axil.write(QH_IRQ_ENABLE, 0);
    if (c.stalled) release_output(h);
  }

  findings.finish(h, "regs_counter_collision");
}

namespace {

struct WindowReads {
  std::map<std::string, uint64_t> count, longest;

  uint32_t read(Harness& h, Findings& findings, const std::string& window, uint32_t address) {
    uint32_t data = 0;
    const AxiResp resp = h.axil.read_resp(address, &data);
    findings.check(resp == AxiResp::okay, window + " read of " + hex(address) + " answered resp " + num(unsigned(resp)));
    ++count[window];
    longest[window] = std::max(longest[window], h.axil.last_read_latency());
    return data;
  }

  void report(Harness& h) const {
    std::string text;
    for (const auto& [window, reads] : count)
      text += " " + window + " " + num(reads) + " reads, longest " + num(longest.at(window)) + " cycles;";
    h.log("window reads under full-rate input:" + text);
  }
};

}  // namespace

// read windows of every store under full-rate input, around a known load and a solve with a known result
QH_TEST(regs_memory_window, 1800000) {
  constexpr unsigned kChannel = 77, kSlot = 0, kInput = 13, kWindow = 1024;
  Findings findings;
  WindowReads reads;

  // weights: the nulled channel and four others
  const WeightSet nulled = nulled_channel_weights(h, kInput);
  std::vector<std::pair<unsigned, WeightSet>> sets = {{kChannel, nulled}};
  for (unsigned channel : {0u, 1u, 128u, 255u}) sets.push_back({channel, random_weight_set(h.rng())});
  load_ring(h, kRegsRingBase, kRegsWeightBase, sets);
  WeightSet projected = nulled;
  for (unsigned b = 0; b < kBeams; ++b) projected.w[b][kInput] = {0, 0};

  // one column, rank threshold 4 sigma^2, slot 0 closing after spectrum 1024
  write_solver(h, 1, 8);
  map_and_start(h, kChannel);
  h.model.add_version(kChannel, projected, kWindow + 1);
  const unsigned projected_version = unsigned(h.model.versions(kChannel).size() - 1);

  uint64_t pushed = 1;
  h.source.set_feeder([&](StreamSource& source) {
    Spectrum spectrum = random_spectrum(h.rng(), 100);
    if (pushed <= kWindow) {
      spectrum[kChannel] = Vector{};
      spectrum[kChannel][kInput] = {h.rng()() % 2 ? 90 : -90, h.rng()() % 2 ? 90 : -90};
    }
    source.push_spectrum(spectrum);
    ++pushed;
    return true;
  });

  // random window reads until the commit
  auto check_quiescent = [&](unsigned entry, unsigned beam, unsigned input) {
    const auto& [channel, set] = sets[entry];
    const uint32_t word = reads.read(h, findings, "quiescent", quiescent_address(channel, beam, input));
    findings.check(word == weight_window_word(set.w[beam][input]),
                   "quiescent channel " + num(channel) + " beam " + num(beam) + " input " + num(input) + " reads " +
                       hex(word) + ", expected " + hex(weight_window_word(set.w[beam][input])));
  };
  auto check_shift = [&](unsigned entry) {
    const auto& [channel, set] = sets[entry];
    const uint32_t word = reads.read(h, findings, "shift table", QH_SHIFT_TABLE_BASE + 4 * channel);
    findings.check(word == set.shift, "shift table channel " + num(channel) + " reads " + hex(word) + ", expected " +
                                          hex(set.shift));
  };
  bool committed = false;
  uint64_t next_poll = h.cycle();
  while (!committed) {
    if (pushed > kWindow + 80) fail("slot 0 did not commit within 80 spectra of its close");
    switch (h.rng()() % 6) {
      case 0:
      case 1: check_quiescent(unsigned(h.rng()() % sets.size()), unsigned(h.rng()() % kBeams), unsigned(h.rng()() % kInputs)); break;
      case 2: check_shift(unsigned(h.rng()() % sets.size())); break;
      case 3: reads.read(h, findings, "projected", projected_address(h.rng()() % 2, h.rng()() % kSlots, h.rng()() % kBeams, h.rng()() % kInputs)); break;
      case 4: reads.read(h, findings, "bank shift", QH_BANK_SHIFT_BASE + 4 * unsigned(h.rng()() % 64)); break;
      default: reads.read(h, findings, "warm-start", warm_address(h.rng()() % kSlots, h.rng()() % 4, h.rng()() % kInputs)); break;
    }
    h.step(h.rng()() % 200);
    if (h.cycle() >= next_poll) {
      committed = h.axil.read(QH_SLOT_STATUS(kSlot)) & QH_SLOT_STATUS_USE_PROJECTED_MASK;
      next_poll = h.cycle() + 2000;
    }
  }
  h.log("slot 0 committed while spectrum " + num(pushed) + " was queued");

  // the solve: rank 1 after eight iterations
  const uint32_t result = h.axil.read(QH_SLOT_RESULT(kSlot));
  findings.check((result & QH_SLOT_RESULT_VALID_MASK) && (result & QH_SLOT_RESULT_RANK_MASK) == 1 &&
                     ((result & QH_SLOT_RESULT_ITERATIONS_MASK) >> QH_SLOT_RESULT_ITERATIONS_SHIFT) == 8,
                 "SLOT_RESULT " + hex(result) + ", expected valid, rank 1, 8 iterations");

  // the projection lands in bank 1, the idle bank out of reset
  for (unsigned b = 0; b < kBeams; ++b)
    for (unsigned i = 0; i < kInputs; ++i) {
      const uint32_t word = reads.read(h, findings, "projected", projected_address(1, kSlot, b, i));
      findings.check(word == weight_window_word(projected.w[b][i]),
                     "projected bank 1 slot 0 beam " + num(b) + " input " + num(i) + " reads " + hex(word) +
                         ", expected " + hex(weight_window_word(projected.w[b][i])));
    }
  const uint32_t bank_shift = reads.read(h, findings, "bank shift", QH_BANK_SHIFT_BASE + 4 * (32 + kSlot));
  findings.check(bank_shift == nulled.shift, "bank shift bank 1 slot 0 reads " + hex(bank_shift) + ", expected " +
                                                 hex(nulled.shift));

  // warm start of column 0
  for (unsigned e = 0; e < kInputs; ++e)
    check_warm_element(findings, e, kInput, reads.read(h, findings, "warm-start", warm_address(kSlot, 0, e)));
  for (unsigned column = 1; column < 4; ++column) reads.read(h, findings, "warm-start", warm_address(kSlot, column, 5));

  // the whole quiescent set and its shift word once more under traffic
  for (unsigned b = 0; b < kBeams; ++b)
    for (unsigned i = 0; i < kInputs; ++i) check_quiescent(0, b, i);
  check_shift(0);

  // output on the projected weights from the commit on
  h.source.set_feeder(nullptr);
  if (!h.drain(400000)) fail("output did not drain");
  findings.check(h.checker_version(kChannel) == projected_version,
                 "channel 77 output not on the projected weights after the commit");
  findings.check(h.checker.dropped() == 0, num(h.checker.dropped()) + " spectra dropped");
  findings.check(h.axil.read(QH_CNT_SPECTRA_SENT) == h.checker.matched(), "CNT_SPECTRA_SENT differs from the output");
  reads.report(h);
  for (const auto& [window, longest] : reads.longest)
    findings.check(longest < kBeatsPerSpectrum, window + " read took " + num(longest) + " cycles under traffic");
  findings.finish(h, "regs_memory_window");
}

namespace {

struct ResetCase {
  std::string name;
  bool stream;        // input at one beat a cycle
  bool backpressure;  // output held low with beats waiting
  bool ring;          // weight-set bursts in flight
  int host;           // 1 write address held, 2 write data held, 3 both responses held
  unsigned hold;
  WriteOrder first_write;
};

struct FirstCycle {
  bool armed = false;
  uint64_t cycle = 0;
  bool m_axis_tvalid = true, bvalid = true, rvalid = true, m_axi_valid = true;
};

// Every valid and ready output in the cycle rst_n falls. The harness checks the later reset cycles, so
// the first one is evaluated here with the inputs the harness applies in reset.
void check_reset_entry(Harness& h, Findings& findings, const std::string& name) {
  Vqh_top& t = h.top();
  t.rst_n = 0;
  drive_reset_inputs(t);
  t.eval();
  for (const PortLevel& output : handshake_outputs(t))
    findings.check(!output.value, name + ": " + output.name + " high in the first cycle of reset");
}

void reset_case(Harness& h, HostPortWatch& bus, Findings& findings, const ResetCase& c) {
  h.log("reset case: " + c.name);
  h.memory.set_stalls({});
  h.sink.set_always_ready();
  h.sink.stall(false);
  h.axil.set_response_ready(1.0);
  load_ring(h, kRegsRingBase, kRegsWeightBase,
            {{0, random_weight_set(h.rng())}, {3, random_weight_set(h.rng())}, {200, random_weight_set(h.rng())}});

  // traffic in flight
  h.source.set_rate(SourceRate::full);
  if (c.stream) for (unsigned n = 0; n < 3; ++n) h.source.push_spectrum(random_spectrum(h.rng()));
  h.step(600 + h.rng()() % 900);
  if (c.backpressure) {
    h.sink.stall(true);
    h.step(50 + h.rng()() % 200);
  }
  const uint64_t beats_before_ring = h.memory.read_beats();
  if (c.ring) {
    h.memory.set_stalls({0, 0, 0, 0.7, 0});
    const uint64_t beats = beats_before_ring;
    h.ring.load(9, random_weight_set(h.rng()));
    h.ring.load(10, random_weight_set(h.rng()));
    require(h.wait([&] { return h.memory.read_beats() >= beats + 24; }, 20000), c.name + ": ring load did not start");
    require(h.ring.head() != h.ring.tail(), c.name + ": ring load finished before the reset");
  }
  if (c.host) {
    h.axil.set_response_ready(0.0);
    const uint64_t start = h.cycle();
    if (c.host == 1) h.axil.start_write(QH_STALE_LIMIT, 3, WriteOrder::address_first, 100000);
    if (c.host == 2) h.axil.start_write(QH_STALE_LIMIT, 3, WriteOrder::data_first, 100000);
    if (c.host == 3) h.axil.start_write(QH_STALE_LIMIT, 3, WriteOrder::together);
    h.axil.start_read(QH_VERSION);
    h.step(12);
    if (c.host == 1) require(bus.aw >= start && bus.w < start, c.name + ": write address not held alone");
    if (c.host == 2) require(bus.w >= start && bus.aw < start, c.name + ": write data not held alone");
    if (c.host == 3) require(h.top().s_axil_bvalid, c.name + ": write response not waiting");
    require(h.top().s_axil_rvalid, c.name + ": read response not waiting");
  }
  if (c.stream) require(h.source.queued() > 0, c.name + ": input stream ended before the reset");
  if (c.backpressure) require(h.top().m_axis_tvalid, c.name + ": no output beat waiting at the reset");
  if (c.ring) require(h.memory.read_beats() < beats_before_ring + 2 * 129, c.name + ": ring load finished before the reset");

  // reset
  check_reset_entry(h, findings, c.name);
  h.reset_asserted(true);
  h.step(c.hold);
  h.reset_asserted(false);

  // a transfer on every port in the first cycle
  h.source.flush();
  h.memory.set_stalls({});
  h.sink.stall(false);
  h.axil.set_response_ready(1.0);
  h.source.push_spectrum(random_spectrum(h.rng()));
  const uint32_t limit = 1 + uint32_t(h.rng()() % 0x7ffe);
  h.axil.start_write(QH_CLIP_LIMIT, limit, c.first_write, 2);
  h.axil.start_read(QH_ID);
  FirstCycle first;
  first.armed = true;
  h.monitors.push_back([&first](Harness& harness) {
    if (!first.armed) return;
    Vqh_top& t = harness.top();
    first = {false, harness.cycle(), bool(t.m_axis_tvalid), bool(t.s_axil_bvalid), bool(t.s_axil_rvalid),
             t.m_axi_arvalid || t.m_axi_awvalid || t.m_axi_wvalid};
  });
  const uint64_t accepted = h.source.accepted();
  const uint64_t c0 = h.cycle();
  h.step();
  h.monitors.pop_back();

  const PortReady& ready = h.first_cycle_after_reset();
  findings.check(ready.s_axis_tready && h.source.accepted() == accepted + 1 && h.source.last_accept_cycle() == c0,
                 c.name + ": s_axis beat not accepted in the first cycle after reset");
  const bool address_now = c.first_write != WriteOrder::data_first, data_now = c.first_write != WriteOrder::address_first;
  if (address_now) findings.check(ready.s_axil_awready && bus.aw == c0, c.name + ": AW not accepted in the first cycle");
  if (data_now) findings.check(ready.s_axil_wready && bus.w == c0, c.name + ": W not accepted in the first cycle");
  findings.check(ready.s_axil_arready && bus.ar == c0, c.name + ": AR not accepted in the first cycle");
  findings.check(first.cycle == c0 && !first.m_axis_tvalid && !first.bvalid && !first.rvalid && !first.m_axi_valid,
                 c.name + ": a valid output high in the first cycle after reset");
  wait_host(h);
  findings.check(h.axil.last_read_resp() == AxiResp::okay && h.axil.last_read_data() == QH_ID_VALUE,
                 c.name + ": first-cycle ID read returned " + hex(h.axil.last_read_data()));
  findings.check(h.axil.last_write_resp() == AxiResp::okay, c.name + ": first-cycle write not OKAY");
  expect_read(h, findings, QH_CLIP_LIMIT, limit, c.name + ": CLIP_LIMIT written in the first cycle");

  // nothing survives from before the reset
  expect_read(h, findings, QH_STALE_LIMIT, 0, c.name + ": STALE_LIMIT");
  expect_read(h, findings, QH_RING_CONTROL, 0, c.name + ": RING_CONTROL");
  expect_read(h, findings, QH_RING_HEAD, 0, c.name + ": RING_HEAD");
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, 0, c.name + ": CNT_WEIGHT_GROUPS");
  expect_read(h, findings, QH_IRQ_STATUS, 0, c.name + ": IRQ_STATUS");

  // and the block works
  const WeightSet loaded = random_weight_set(h.rng());
  load_ring(h, kRegsRingBase, kRegsWeightBase, {{3, loaded}, {77, random_weight_set(h.rng())}});
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, 2, c.name + ": CNT_WEIGHT_GROUPS after the load");
  expect_read(h, findings, quiescent_address(3, 6, 21), weight_window_word(loaded.w[6][21]),
              c.name + ": quiescent word loaded after the reset");
  for (unsigned n = 0; n < 2; ++n) h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(100000)) fail(c.name + ": output did not drain after the reset");
  findings.check(h.checker.matched() == 3 && h.checker.dropped() == 0,
                 c.name + ": " + num(h.checker.matched()) + " spectra delivered bit-exact after the reset, expected 3");
  expect_read(h, findings, QH_CNT_SPECTRA_SENT, 3, c.name + ": CNT_SPECTRA_SENT");
  expect_read(h, findings, QH_CNT_FRAME_EARLY_SOS, 0, c.name + ": CNT_FRAME_EARLY_SOS");
}

}  // namespace

// reset under traffic on each port, then a transfer on every port in the first cycle after it
QH_TEST(reset_each_port_first_cycle, 1500000) {
  HostPortWatch bus;
  bus.attach(h);
  Findings findings;
  const ResetCase cases[] = {
      {"input at one beat a cycle, write address held", true, false, false, 1, 3, WriteOrder::together},
      {"output held with beats waiting, write data held", true, true, false, 2, 1, WriteOrder::address_first},
      {"weight-set burst in flight, both responses held", false, false, true, 3, 5, WriteOrder::data_first},
      {"every port at once", true, true, true, 3, 2, WriteOrder::together},
  };
  for (const ResetCase& c : cases) reset_case(h, bus, findings, c);
  findings.finish(h, "reset_each_port_first_cycle");
}

namespace {

// enable or clear write, and the irq edge one cycle after the register changes
void irq_edge_write(Harness& h, HostPortWatch& bus, Findings& findings, uint32_t address, uint32_t data, bool rise,
                    const std::string& label) {
  const uint64_t rises = bus.irq_rises, falls = bus.irq_falls;
  const WriteTiming timing = timed_write(h, bus, address, data, WriteOrder::together, 0);
  h.step(4);
  findings.check(timing.resp == AxiResp::okay, label + ": write not OKAY");
  if (rise)
    findings.check(bus.irq_rises == rises + 1 && bus.irq_rise == timing.bvalid + 1,
                   label + ": irq did not rise in the cycle after the write response");
  else
    findings.check(bus.irq_falls == falls + 1 && bus.irq_fall == timing.bvalid + 1,
                   label + ": irq did not fall in the cycle after the write response");
}

// a source raised masked, enabled, cleared by a write of one, then raised again unmasked
void masked_then_unmasked(Harness& h, HostPortWatch& bus, Findings& findings, const std::string& name, uint32_t bit,
                          const std::function<void()>& raise) {
  h.axil.write(QH_IRQ_ENABLE, 0);
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_ALL_MASK);
  h.step(4);
  require(!h.irq.level(), name + ": irq high with every status bit clear");

  const uint64_t rises = bus.irq_rises;
  raise();
  findings.check(h.axil.read(QH_IRQ_STATUS) & bit, name + ": status bit not set by its event");
  findings.check(bus.irq_rises == rises && !h.irq.level(), name + ": irq rose from a masked source");

  irq_edge_write(h, bus, findings, QH_IRQ_ENABLE, bit, true, name + " enabled");
  for (uint32_t value : {0u, QH_IRQ_ALL_MASK & ~bit}) {
    findings.check(h.axil.write_resp(QH_IRQ_STATUS, value) == AxiResp::okay, name + ": status write not OKAY");
    findings.check((h.axil.read(QH_IRQ_STATUS) & bit) && h.irq.level(),
                   name + ": bit or irq dropped by a write of " + hex(value));
  }
  irq_edge_write(h, bus, findings, QH_IRQ_STATUS, bit, false, name + " cleared");
  findings.check(!(h.axil.read(QH_IRQ_STATUS) & bit), name + ": bit still set after a write of one");

  raise();
  findings.check(bus.irq_rises == rises + 2 && h.irq.level(), name + ": irq did not rise from an enabled source");
  findings.check(h.axil.read(QH_IRQ_STATUS) & bit, name + ": status bit not set by its second event");
  irq_edge_write(h, bus, findings, QH_IRQ_STATUS, bit, false, name + " cleared again");
  h.axil.write(QH_IRQ_ENABLE, 0);
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_ALL_MASK);
}

}  // namespace

// every interrupt source raised from the ports, masked and unmasked, cleared by a write of one
QH_TEST(irq_sources, 300000) {
  HostPortWatch bus;
  bus.attach(h);
  Findings findings;
  h.sink.check = false;
  h.source.set_rate(SourceRate::full);

  masked_then_unmasked(h, bus, findings, "FRAME_ERROR", QH_IRQ_FRAME_ERROR_MASK, [&] {
    lose_sync(h);
    h.source.push(sos_beat());
    h.source.push(plain_beat(9));
    h.step(40);
  });
  const uint32_t frame_errors = h.axil.read(QH_CNT_FRAME_CHANNEL);
  findings.check(frame_errors == 2, "CNT_FRAME_CHANNEL reads " + num(frame_errors) + " after two channel errors");

  masked_then_unmasked(h, bus, findings, "DROP", QH_IRQ_DROP_MASK, [&] {
    fill_output(h);
    h.source.push(channel0_unit());
    h.step(60);
    release_output(h);
  });
  findings.check(h.axil.read(QH_CNT_SPECTRA_DROPPED) == 2, "CNT_SPECTRA_DROPPED is not 2 after two drops");

  load_ring(h, kRegsRingBase, kRegsWeightBase, {{5, random_weight_set(h.rng())}});
  masked_then_unmasked(h, bus, findings, "RING_ERROR", QH_IRQ_RING_ERROR_MASK, [&] {
    h.memory.clear_errors();
    h.ring.enable(false);
    h.ring.enable(true);
    stop_ring_on_read_error(h);
  });
  h.memory.clear_errors();
  findings.check(h.axil.read(QH_CNT_RING_ERRORS) == 2, "CNT_RING_ERRORS is not 2 after two ring errors");

  // Slot 0 exports with an error on its first burst and is solved, slots 1 and 2 each hold one clipped
  // snapshot. With a stale limit of 1 each clipped close raises STALE, and the solved close does not, because
  // a solved close is not a failure. The channels are unloaded, so the output stays zero.
  constexpr unsigned kSolved = 77, kStale = 90, kStaleSecond = 110, kClipAt = 200, kWindow = 1024, kLast = 1100;
  h.axil.write(QH_EXPORT_BASE_LO, uint32_t(kRegsExportBase));
  h.axil.write(QH_EXPORT_BASE_HI, uint32_t(kRegsExportBase >> 32));
  h.axil.write(QH_EXPORT_PERIOD, 1);
  h.axil.write(QH_EXPORT_ENABLE, 1);
  h.axil.write(QH_CLIP_LIMIT, 0);
  h.axil.write(QH_STALE_LIMIT, 1);
  h.axil.write(QH_TABLE_WRITE, kSolved | (0 << QH_TABLE_WRITE_SLOT_SHIFT) | QH_TABLE_WRITE_MAP_MASK);
  h.axil.write(QH_TABLE_WRITE, kStale | (1 << QH_TABLE_WRITE_SLOT_SHIFT) | QH_TABLE_WRITE_MAP_MASK);
  h.axil.write(QH_TABLE_WRITE, kStaleSecond | (2 << QH_TABLE_WRITE_SLOT_SHIFT) | QH_TABLE_WRITE_MAP_MASK);
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  lose_sync(h);
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  h.step(kBeatsPerSpectrum + 100);
  h.memory.inject_write_error(0);
  h.axil.write(QH_IRQ_STATUS, QH_IRQ_ALL_MASK);
  uint32_t enabled = QH_IRQ_SOLVE_DONE_MASK;
  h.axil.write(QH_IRQ_ENABLE, enabled);
  h.axil.write(QH_CONTROL, QH_CONTROL_ENABLE_MASK);

  // Until 24 spectra before slot 0's close, only every 32nd spectrum and the clipped one are whole. The
  // others are cut after channel 0 by an early sos and take no snapshot.
  uint64_t pushed = 1;
  h.source.set_feeder([&](StreamSource& source) {
    Spectrum spectrum = random_spectrum(h.rng(), 100);
    if (pushed == kClipAt) {
      spectrum[kStale][3] = {127, 0};
      spectrum[kStaleSecond][3] = {127, 0};
    }
    std::vector<InBeat> beats = spectrum_beats(spectrum);
    if (pushed % 32 != 0 && pushed != kClipAt && pushed + 24 < kWindow) beats.resize(kBeatsPerChannel);
    source.push(beats);
    ++pushed;
    return true;
  });

  bool write_error = false, solve_done = false, combined = false;
  unsigned stale_events = 0;
  uint64_t consistent = 0;
  while (!(combined && stale_events == 2) && pushed <= kLast) {
    h.step(1024);
    const uint32_t status = h.axil.read(QH_IRQ_STATUS);
    h.step(3);
    if (h.axil.read(QH_IRQ_STATUS) == status) {
      findings.check(h.irq.level() == bool(status & enabled),
                     "irq " + num(h.irq.level()) + " with IRQ_STATUS " + hex(status) + " and IRQ_ENABLE " + hex(enabled));
      ++consistent;
    }

    if (!write_error && (status & QH_IRQ_WRITE_ERROR_MASK)) {
      write_error = true;
      h.log("WRITE_ERROR set while spectrum " + num(pushed) + " was queued");
    }
    if (!solve_done && (status & QH_IRQ_SOLVE_DONE_MASK)) {
      solve_done = true;
      h.log("SOLVE_DONE set while spectrum " + num(pushed) + " was queued");
    }
    if (write_error && solve_done && !combined) {
      // irq is the OR of the enabled bits, so it holds while either is set
      combined = true;
      enabled = QH_IRQ_SOLVE_DONE_MASK | QH_IRQ_WRITE_ERROR_MASK;
      h.axil.write(QH_IRQ_ENABLE, enabled);
      h.axil.write(QH_IRQ_STATUS, QH_IRQ_SOLVE_DONE_MASK);
      h.step(4);
      findings.check(h.irq.level(), "irq dropped with WRITE_ERROR still set and enabled");
      irq_edge_write(h, bus, findings, QH_IRQ_STATUS, QH_IRQ_WRITE_ERROR_MASK, false, "WRITE_ERROR cleared");
      enabled = 0;
      h.axil.write(QH_IRQ_ENABLE, enabled);
    }
    if (status & QH_IRQ_STALE_MASK) {
      const uint32_t slots = h.axil.read(QH_STALE_SLOTS);
      const uint32_t expected = stale_events == 0 ? 2u : 4u;
      ++stale_events;
      h.log("STALE set while spectrum " + num(pushed) + " was queued, STALE_SLOTS " + hex(slots));
      findings.check(slots == expected, "STALE_SLOTS reads " + hex(slots) + ", expected " + hex(expected));
      findings.check(h.axil.write_resp(QH_STALE_SLOTS, 0) == AxiResp::okay && h.axil.read(QH_STALE_SLOTS) == slots,
                     "STALE_SLOTS changed by a write of zero");
      findings.check(h.axil.write_resp(QH_STALE_SLOTS, slots) == AxiResp::okay && h.axil.read(QH_STALE_SLOTS) == 0,
                     "STALE_SLOTS not cleared by a write of one");
      if (stale_events == 1) {
        h.axil.write(QH_IRQ_STATUS, QH_IRQ_STALE_MASK);
      } else {
        irq_edge_write(h, bus, findings, QH_IRQ_ENABLE, enabled | QH_IRQ_STALE_MASK, true, "STALE enabled");
        irq_edge_write(h, bus, findings, QH_IRQ_STATUS, QH_IRQ_STALE_MASK, false, "STALE cleared");
        h.axil.write(QH_IRQ_ENABLE, enabled);
      }
    }
  }
  h.source.set_feeder(nullptr);
  findings.check(write_error, "WRITE_ERROR never set after an export write error");
  findings.check(solve_done, "SOLVE_DONE never set after the close of slot 0");
  findings.check(stale_events == 2, num(stale_events) + " STALE events seen, expected one per clipped close");
  findings.check(consistent > 20, "irq compared with the enabled status bits only " + num(consistent) + " times");

  const struct {
    const char* name;
    uint32_t address;
    uint32_t expected;
  } counts[] = {
      {"CNT_WRITE_ERRORS", QH_CNT_WRITE_ERRORS, 1},     {"CNT_SOLVES_DONE", QH_CNT_SOLVES_DONE, 1},
      {"CNT_OUTCOME_SOLVED", QH_CNT_OUTCOME_SOLVED, 1}, {"CNT_OUTCOME_CLIPPED", QH_CNT_OUTCOME_CLIPPED, 2},
      {"CNT_STALE_EVENTS", QH_CNT_STALE_EVENTS, 2},     {"CNT_COMMITS_APPLIED", QH_CNT_COMMITS_APPLIED, 1},
  };
  for (const auto& count : counts) expect_read(h, findings, count.address, count.expected, count.name);
  const uint32_t solved = h.axil.read(QH_SLOT_STATUS(0)), clipped = h.axil.read(QH_SLOT_STATUS(1));
  auto field = [](uint32_t word, uint32_t mask, unsigned shift) { return (word & mask) >> shift; };
  findings.check(field(solved, QH_SLOT_STATUS_FAIL_COUNT_MASK, QH_SLOT_STATUS_FAIL_COUNT_SHIFT) == 0,
                 "SLOT_STATUS 0 reads " + hex(solved) + ", its commit did not clear the failure count");
  findings.check(field(clipped, QH_SLOT_STATUS_FAIL_COUNT_MASK, QH_SLOT_STATUS_FAIL_COUNT_SHIFT) == 1 &&
                     field(clipped, QH_SLOT_STATUS_LAST_OUTCOME_MASK, QH_SLOT_STATUS_LAST_OUTCOME_SHIFT) ==
                         QH_OUTCOME_CLIPPED &&
                     (clipped & QH_SLOT_STATUS_OUTCOME_SEEN_MASK),
                 "SLOT_STATUS 1 reads " + hex(clipped) + ", expected one clipped failure");
  findings.check(h.axil.read(QH_SLOT_RESULT(0)) & QH_SLOT_RESULT_VALID_MASK, "SLOT_RESULT 0 not valid");
  findings.finish(h, "irq_sources");
}
