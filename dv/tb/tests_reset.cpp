#include <algorithm>
#include <cstdint>
#include <functional>
#include <iterator>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "cov_bench.h"
#include "harness.h"
#include "qh_regs.h"

using namespace qh;

namespace {

constexpr uint64_t kResetRingBase = 0x50000;
constexpr uint64_t kResetWeightBase = 0xA00000;
constexpr uint64_t kResetRingBaseAfter = 0x58000;
constexpr uint64_t kResetWeightBaseAfter = 0xC00000;
constexpr uint64_t kResetExportBase = 0x9000000;
constexpr uint64_t kResetExportBaseAfter = 0x9400000;

// the host port as HostPortWatch sees it, and the handshakes of m_axi, by cycle and counted
struct PortWatch : HostPortWatch {
  uint64_t m_axi_ar = 0, m_axi_aw = 0, m_axi_w = 0;
  uint64_t m_axi_ar_count = 0, m_axi_aw_count = 0, m_axi_w_count = 0;

  void attach(Harness& h) {
    h.monitors.push_back([this](Harness& harness) { sample(harness); });
  }

  void sample(Harness& h) {
    HostPortWatch::sample(h);
    Vqh_top& top = h.top();
    const uint64_t now = h.cycle();
    if (top.m_axi_arvalid && top.m_axi_arready) {
      m_axi_ar = now;
      ++m_axi_ar_count;
    }
    if (top.m_axi_awvalid && top.m_axi_awready) {
      m_axi_aw = now;
      ++m_axi_aw_count;
    }
    if (top.m_axi_wvalid && top.m_axi_wready) {
      m_axi_w = now;
      ++m_axi_w_count;
    }
  }
};

// every handshake output as seen in one cycle
struct OutputLevels {
  uint64_t cycle = 0;
  std::vector<PortLevel> levels;
  bool m_axi_valid = false;
  bool m_axi_rready = false, m_axi_bready = false;
};

// The cycle in which rst_n falls is evaluated here before the harness runs it, once with the inputs
// that the ports drove in the cycle before, as a source reset by the same rst_n still shows them, and
// once with every valid and ready input high. The harness drives its reset inputs from that cycle on.
void check_reset_entry(Harness& h, Findings& findings, const std::string& label) {
  Vqh_top& t = h.top();
  t.rst_n = 0;
  t.eval();
  for (const PortLevel& output : handshake_outputs(t))
    findings.check(!output.value,
                   label + ": " + output.name + " high in the first reset cycle with the inputs of the cycle before");

  t.s_axis_tvalid = 1;
  t.m_axis_tready = 1;
  t.s_axil_awvalid = 1;
  t.s_axil_wvalid = 1;
  t.s_axil_bready = 1;
  t.s_axil_arvalid = 1;
  t.s_axil_rready = 1;
  t.m_axi_awready = 1;
  t.m_axi_wready = 1;
  t.m_axi_bvalid = 1;
  t.m_axi_arready = 1;
  t.m_axi_rvalid = 1;
  t.m_axi_rlast = 1;
  t.eval();
  for (const PortLevel& output : handshake_outputs(t))
    findings.check(!output.value,
                   label + ": " + output.name + " high in the first reset cycle with every valid and ready input high");
  drive_reset_inputs(t);
  t.eval();
}

void hold_reset(Harness& h, Findings& findings, const std::string& label, uint64_t cycles) {
  check_reset_entry(h, findings, label);
  h.reset_asserted(true);
  h.step(cycles);
  h.reset_asserted(false);
}

// the outputs of the next cycle, which the caller runs
class FirstCycle {
 public:
  FirstCycle(Harness& h, OutputLevels& seen)
      : monitor_(h, [this, &seen](Harness& harness) {
          if (done_) return;
          done_ = true;
          Vqh_top& t = harness.top();
          seen.cycle = harness.cycle();
          seen.levels = handshake_outputs(t);
          seen.m_axi_valid = t.m_axi_arvalid || t.m_axi_awvalid || t.m_axi_wvalid;
          seen.m_axi_rready = t.m_axi_rready;
          seen.m_axi_bready = t.m_axi_bready;
        }) {}

 private:
  bool done_ = false;
  ScopedMonitor monitor_;
};

bool level(const OutputLevels& seen, const std::string& name) {
  for (const PortLevel& output : seen.levels)
    if (name == output.name) return output.value;
  fail("no output named " + name);
}

void wait_host(Harness& h) {
  require(h.wait([&] { return !h.axil.read_busy() && !h.axil.write_busy(); }, 20000),
          "host access not answered within 20000 cycles");
}

uint32_t quiescent_address(unsigned channel, unsigned beam, unsigned input) {
  return QH_QUIESCENT_BASE + 4 * (channel * 256 + beam * 32 + input);
}

uint32_t bank_shift_address(unsigned bank, unsigned slot) { return QH_BANK_SHIFT_BASE + 4 * (bank * 32 + slot); }

uint32_t table_entry(unsigned channel, unsigned slot) {
  return channel | slot << QH_TABLE_WRITE_SLOT_SHIFT | QH_TABLE_WRITE_MAP_MASK;
}

// host port

enum class Target { none, register_id, register_unmapped, quiescent, bank_shift };

struct HostCase {
  std::string name;
  uint32_t write_address;   // written just before the reset
  uint32_t write_data;
  Target pre_read;          // read just before the reset
  uint64_t age;             // rst_n falls this many cycles after both handshakes
  uint64_t hold;
  bool first_write;         // a write started in the first cycle after reset
  WriteOrder first_order;
  bool first_write_refused;
  Target first_read;
};

struct Window {
  unsigned channel = 3, beam = 0, input = 0;
  uint32_t quiescent_word = 0;
  uint32_t bank_shift_word = 0;
  unsigned bank = 0, slot = 0;
};

uint32_t target_address(const Window& window, Target target) {
  switch (target) {
    case Target::register_id: return QH_ID;
    case Target::register_unmapped: return 0x00ffc;
    case Target::quiescent: return quiescent_address(window.channel, window.beam, window.input);
    case Target::bank_shift: return bank_shift_address(window.bank, window.slot);
    case Target::none: break;
  }
  fail("no address for an empty target");
}

void host_case(Harness& h, PortWatch& watch, Findings& findings, Window& window, const HostCase& c) {
  h.log("host case: " + c.name);
  h.source.set_rate(SourceRate::full);
  h.source.push_spectrum(random_spectrum(h.rng()));
  h.step(200 + h.rng()() % 400);

  // a write and a read inside the port when rst_n falls
  const uint64_t start = h.cycle();
  h.axil.start_write(c.write_address, c.write_data, WriteOrder::together);
  if (c.pre_read != Target::none) h.axil.start_read(target_address(window, c.pre_read));
  require(h.wait([&] { return watch.aw >= start && watch.w >= start; }, 50), c.name + ": write not taken");
  if (c.pre_read != Target::none) require(h.wait([&] { return watch.ar >= start; }, 50), c.name + ": read not taken");
  const uint64_t taken = std::max({watch.aw, watch.w, c.pre_read != Target::none ? watch.ar : 0});
  require(h.cycle() <= taken + c.age, c.name + ": handshakes came too late for the planned age");
  h.step(taken + c.age - h.cycle());
  if (c.age <= 4) findings.check(h.axil.write_busy(), c.name + ": write answered before the reset");
  hold_reset(h, findings, c.name, c.hold);

  // the first cycle after reset
  h.source.flush();
  const uint64_t c0 = h.cycle();
  const uint32_t limit = 1 + uint32_t(h.rng()() % 0x7ffe);
  if (c.first_write) {
    const uint32_t address = c.first_write_refused ? QH_ID : QH_CLIP_LIMIT;
    h.axil.start_write(address, limit, c.first_order, 3);
  }
  if (c.first_read != Target::none) h.axil.start_read(target_address(window, c.first_read));
  OutputLevels first;
  {
    FirstCycle probe(h, first);
    h.step();
  }
  findings.check(first.cycle == c0 && !level(first, "s_axil_bvalid") && !level(first, "s_axil_rvalid"),
                 c.name + ": a response valid high in the first cycle after reset");
  const PortReady& ready = h.first_cycle_after_reset();
  findings.check(ready.s_axil_awready && ready.s_axil_wready && ready.s_axil_arready,
                 c.name + ": an AXI4-Lite ready low in the first cycle after reset");
  if (c.first_write) {
    if (c.first_order != WriteOrder::data_first)
      findings.check(watch.aw == c0, c.name + ": AW not taken in the first cycle");
    if (c.first_order != WriteOrder::address_first)
      findings.check(watch.w == c0, c.name + ": W not taken in the first cycle");
  }
  if (c.first_read != Target::none) findings.check(watch.ar == c0, c.name + ": AR not taken in the first cycle");

  // answers at the documented latency, and no answer left over from before the reset
  const uint64_t bvalid_before = watch.bvalid, rvalid_before = watch.rvalid;
  h.step(40);
  wait_host(h);
  if (c.first_write) {
    const uint64_t later = std::max(watch.aw, watch.w);
    findings.check(watch.bvalid == later + 4, c.name + ": first write answered " + num(watch.bvalid - later) +
                                                  " cycles after its later half, expected 4");
    const AxiResp want = c.first_write_refused ? AxiResp::slverr : AxiResp::okay;
    findings.check(h.axil.last_write_resp() == want,
                   c.name + ": first write answered resp " + num(unsigned(h.axil.last_write_resp())));
  } else {
    findings.check(watch.bvalid == bvalid_before, c.name + ": a write response after the reset with no write");
  }
  if (c.first_read != Target::none) {
    const uint64_t latency = watch.rvalid - watch.ar;
    const uint32_t data = h.axil.last_read_data();
    const AxiResp resp = h.axil.last_read_resp();
    switch (c.first_read) {
      case Target::register_id:
        findings.check(latency == 4, c.name + ": ID read answered after " + num(latency) + " cycles, expected 4");
        findings.check(resp == AxiResp::okay && data == QH_ID_VALUE, c.name + ": ID reads " + hex(data));
        break;
      case Target::register_unmapped:
        findings.check(latency == 4, c.name + ": unmapped read answered after " + num(latency) + " cycles");
        findings.check(resp == AxiResp::slverr && data == 0,
                       c.name + ": unmapped read answered resp " + num(unsigned(resp)) + " data " + hex(data));
        break;
      case Target::quiescent:
        findings.check(latency >= 6 && latency <= 9,
                       c.name + ": quiescent read answered after " + num(latency) + " cycles, expected 6 to 9");
        findings.check(
            resp == AxiResp::okay && data == window.quiescent_word,
            c.name + ": quiescent word reads " + hex(data) + ", before the reset " + hex(window.quiescent_word));
        break;
      case Target::bank_shift:
        findings.check(latency == 6,
                       c.name + ": bank shift read answered after " + num(latency) + " cycles, expected 6");
        findings.check(
            resp == AxiResp::okay && data == window.bank_shift_word,
            c.name + ": bank shift word reads " + hex(data) + ", before the reset " + hex(window.bank_shift_word));
        break;
      case Target::none: break;
    }
  } else {
    findings.check(watch.rvalid == rvalid_before, c.name + ": a read response after the reset with no read");
  }

  // the write in flight is lost with everything else
  const uint32_t clip_limit = c.first_write && !c.first_write_refused ? limit : QH_CLIP_LIMIT_RESET;
  expect_read(h, findings, QH_CLIP_LIMIT, clip_limit, c.name + ": CLIP_LIMIT");
  expect_read(h, findings, QH_STALE_LIMIT, 0, c.name + ": STALE_LIMIT");
  expect_read(h, findings, QH_IRQ_ENABLE, 0, c.name + ": IRQ_ENABLE");
  expect_read(h, findings, QH_N_INT, QH_N_INT_RESET, c.name + ": N_INT");
  expect_read(h, findings, QH_ID, QH_ID_VALUE, c.name + ": ID");
  h.axil.write(QH_TABLE_READ_SELECT, 40 | QH_TABLE_READ_SELECT_SHADOW_MASK);
  expect_read(h, findings, QH_TABLE_READ, 0, c.name + ": shadow entry of channel 40");
  h.axil.write(QH_TABLE_READ_SELECT, 0);
  h.axil.write(QH_CLIP_LIMIT, QH_CLIP_LIMIT_RESET);

  // the memories keep their words
  expect_read(h, findings, target_address(window, Target::quiescent), window.quiescent_word,
              c.name + ": quiescent word");
  expect_read(h, findings, target_address(window, Target::bank_shift), window.bank_shift_word,
              c.name + ": bank shift word");
}

// stream ports

struct StreamCase {
  std::string name;
  bool stalled;   // output ready held low, else random at half duty
  uint64_t hold;
};

void stream_case(Harness& h, PortWatch& watch, Findings& findings, const StreamCase& c) {
  h.log("stream case: " + c.name);
  h.sink.set_always_ready();
  h.sink.stall(false);
  const WeightSet set0 = random_weight_set(h.rng()), set3 = random_weight_set(h.rng());
  load_ring(h, kResetRingBase, kResetWeightBase, {{0, set0}, {3, set3}, {200, random_weight_set(h.rng())}});
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_DROP_MASK | QH_IRQ_FRAME_ERROR_MASK);

  // spectra dropped behind the held output, then a reset inside the fourth spectrum
  h.source.set_rate(SourceRate::full);
  if (c.stalled)
    h.sink.stall(true);
  else
    h.sink.set_duty(0.5);
  std::vector<Spectrum> spectra;
  for (unsigned n = 0; n < 4; ++n) spectra.push_back(random_spectrum(h.rng()));
  for (const Spectrum& spectrum : spectra) h.source.push_spectrum(spectrum);
  const uint64_t before = h.source.accepted();
  const uint64_t cut = 3 * kBeatsPerSpectrum + 100 + h.rng()() % 800;
  require(h.wait([&] { return h.source.accepted() >= before + cut; }, 20000), c.name + ": input stalled");
  findings.check(h.axil.read(QH_CNT_SPECTRA_DROPPED) > 0, c.name + ": no spectrum dropped before the reset");
  h.step(h.rng()() % 4);
  h.wait([&] { return bool(h.top().m_axis_tvalid); }, 100);
  findings.check(h.top().m_axis_tvalid, c.name + ": no output beat offered at the reset");
  findings.check(h.irq.level(), c.name + ": irq low at the reset, so no spectrum was dropped");
  const uint64_t taken = h.source.accepted() - before;
  require(taken > 3 * kBeatsPerSpectrum && taken < 4 * kBeatsPerSpectrum,
          c.name + ": reset outside the fourth spectrum");
  const uint64_t delivered = h.sink.spectra();
  hold_reset(h, findings, c.name, c.hold);

  // the rest of the cut spectrum from the first cycle after reset, then two whole spectra
  h.sink.set_always_ready();
  h.sink.stall(false);
  h.source.flush();
  const std::vector<InBeat> beats = spectrum_beats(spectra[taken / kBeatsPerSpectrum]);
  const size_t rest = taken % kBeatsPerSpectrum;
  h.source.push(std::vector<InBeat>(beats.begin() + long(rest), beats.end()));
  h.source.push_spectrum(random_spectrum(h.rng()));
  h.source.push_spectrum(random_spectrum(h.rng()));
  const uint64_t accepted = h.source.accepted();
  const uint64_t c0 = h.cycle();
  OutputLevels first;
  {
    FirstCycle probe(h, first);
    h.step();
  }
  findings.check(h.first_cycle_after_reset().s_axis_tready && h.source.accepted() == accepted + 1 &&
                     h.source.last_accept_cycle() == c0,
                 c.name + ": beat " + num(rest) + " of a spectrum not taken in the first cycle after reset");
  findings.check(first.cycle == c0 && !level(first, "m_axis_tvalid"),
                 c.name + ": m_axis_tvalid high in the first cycle after reset");
  findings.check(!h.top().irq, c.name + ": irq high in the first cycle after reset");

  // the beats before the sos are discarded without an error, and nothing from before the reset comes out
  uint64_t irq_cycles = 0, flagged_beats = 0;
  ScopedMonitor irq_watch(h, [&](Harness& harness) {
    Vqh_top& top = harness.top();
    if (top.irq) ++irq_cycles;
    if (top.m_axis_tvalid && top.m_axis_tready && top.m_axis_tuser) ++flagged_beats;
  });
  if (!h.drain(20000)) fail(c.name + ": output did not drain after the reset");
  findings.check(h.checker.matched() == 2 && h.checker.dropped() == 0 && h.checker.aborted() == 0,
                 c.name + ": " + num(h.checker.matched()) + " spectra matched, " + num(h.checker.dropped()) +
                     " dropped and " + num(h.checker.aborted()) + " aborted after the reset, expected 2, 0 and 0");
  findings.check(h.sink.spectra() == delivered + 2,
                 c.name + ": " + num(h.sink.spectra() - delivered) + " spectra delivered after the reset, expected 2");
  findings.check(flagged_beats == 0, c.name + ": " + num(flagged_beats) + " output beats with a drop or error flag");
  findings.check(irq_cycles == 0, c.name + ": irq high in " + num(irq_cycles) + " cycles after the reset");
  expect_read(h, findings, QH_CNT_FRAME_MISSING_SOS, 0, c.name + ": CNT_FRAME_MISSING_SOS");
  expect_read(h, findings, QH_CNT_FRAME_CHANNEL, 0, c.name + ": CNT_FRAME_CHANNEL");
  expect_read(h, findings, QH_CNT_FRAME_EARLY_SOS, 0, c.name + ": CNT_FRAME_EARLY_SOS");
  expect_read(h, findings, QH_CNT_SPECTRA_DROPPED, 0, c.name + ": CNT_SPECTRA_DROPPED");
  expect_read(h, findings, QH_CNT_SPECTRA_ABORTED, 0, c.name + ": CNT_SPECTRA_ABORTED");
  expect_read(h, findings, QH_CNT_SPECTRA_SENT, 2, c.name + ": CNT_SPECTRA_SENT");
  expect_read(h, findings, QH_IRQ_STATUS, 0, c.name + ": IRQ_STATUS");

  // a new load runs bit-exact
  const WeightSet fresh = random_weight_set(h.rng());
  load_ring(h, kResetRingBase, kResetWeightBase, {{3, fresh}});
  h.sink.set_duty(0.8);
  for (unsigned n = 0; n < 2; ++n) h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(40000)) fail(c.name + ": output did not drain after the load");
  findings.check(h.checker.matched() == 4 && h.checker.dropped() == 0,
                 c.name + ": " + num(h.checker.matched()) + " spectra matched after the load, expected 4");
  findings.check(h.checker_version(3) > 0, c.name + ": channel 3 not on its new set");
  findings.check(watch.m_axi_aw_count == 0, c.name + ": a write burst on m_axi");
  h.axil.write(QH_IRQ_ENABLE, 0);
}

// host memory reads

enum class ReadStage { descriptor_address_held, descriptor_data_owed, weight_data_owed, weight_data_offered };

struct LoadCase {
  std::string name;
  ReadStage stage;
  uint64_t hold;
};

// A register write and a read in the first cycle after reset, both taken in that cycle with every m_axi
// valid low, then answered.
void first_cycle_access(Harness& h, PortWatch& watch, Findings& findings, const std::string& name,
                        uint32_t write_address, uint32_t write_value, uint32_t read_address) {
  const uint64_t c0 = h.cycle();
  h.axil.start_write(write_address, write_value, WriteOrder::together);
  h.axil.start_read(read_address);
  OutputLevels first;
  {
    FirstCycle probe(h, first);
    h.step();
  }
  findings.check(watch.aw == c0 && watch.w == c0 && watch.ar == c0, name + ": a host handshake missing in the first cycle");
  findings.check(first.cycle == c0 && !first.m_axi_valid, name + ": an m_axi valid high in the first cycle after reset");
  h.log(name + ": m_axi_rready " + num(unsigned(first.m_axi_rready)) + " and m_axi_bready " +
        num(unsigned(first.m_axi_bready)) + " in the first cycle after reset");
  wait_host(h);
}

void load_case(Harness& h, PortWatch& watch, Findings& findings, const LoadCase& c) {
  h.log("weight-load case: " + c.name);
  h.memory.set_stalls({});
  h.sink.set_always_ready();
  h.sink.stall(false);
  const WeightSet kept = random_weight_set(h.rng());
  load_ring(h, kResetRingBase, kResetWeightBase, {{3, kept}});
  const unsigned beam = unsigned(h.rng()() % kBeams), input = unsigned(h.rng()() % kInputs);
  h.source.set_rate(SourceRate::full);
  for (unsigned n = 0; n < 3; ++n) h.source.push_spectrum(random_spectrum(h.rng()));
  h.step(300);

  // the load of channel 9 caught at its stage
  const unsigned entry = h.ring.tail();
  const uint64_t descriptor = h.ring.descriptor_address(entry);
  const uint64_t data = h.ring.data_address(entry);
  const uint64_t beats_before = h.memory.read_beats();
  const uint64_t stop_after = beats_before + 2 + 1 + h.rng()() % 100;
  bool caught = false;
  uint32_t ring_tail = 0;
  {
    ScopedMonitor stage(h, [&](Harness& harness) {
      Vqh_top& top = harness.top();
      switch (c.stage) {
        case ReadStage::descriptor_address_held: caught = top.m_axi_arvalid && top.m_axi_araddr == descriptor; break;
        case ReadStage::descriptor_data_owed:
          if (watch.m_axi_ar == harness.cycle() && top.m_axi_araddr == descriptor) {
            harness.memory.set_stalls({0, 0, 0, 1.0, 0});
            caught = true;
          }
          break;
        case ReadStage::weight_data_owed:
          if (harness.memory.read_beats() >= stop_after && !caught) {
            harness.memory.set_stalls({0, 0, 0, 1.0, 0});
            caught = true;
          }
          break;
        case ReadStage::weight_data_offered:
          caught = top.m_axi_rvalid && harness.memory.read_beats() >= stop_after;
          break;
      }
    });
    if (c.stage == ReadStage::descriptor_address_held) h.memory.hold_arready(100000);
    h.ring.load(9, random_weight_set(h.rng()));
    require(h.wait([&] { return caught; }, 20000), c.name + ": load not caught at its stage");
    if (c.stage != ReadStage::weight_data_offered) h.step(20 + h.rng()() % 100);
    if (c.stage == ReadStage::weight_data_owed || c.stage == ReadStage::weight_data_offered)
      require(h.memory.read_beats() < beats_before + 2 + 129, c.name + ": weight set finished before the reset");
    ring_tail = h.ring.tail();
    h.log(c.name + ": " + num(h.memory.read_beats() - beats_before) + " read beats of the load taken, data at " +
          hex(data));
    hold_reset(h, findings, c.name, c.hold);
  }
  h.memory.hold_arready(0);
  h.memory.set_stalls({});

  // the first cycle: a ring register written and the ring status read
  h.source.flush();
  const uint64_t reads_at_reset = watch.m_axi_ar_count;
  first_cycle_access(h, watch, findings, c.name, QH_RING_BASE_LO, uint32_t(kResetRingBaseAfter), QH_RING_STATUS);
  findings.check(h.axil.last_read_data() == 0,
                 c.name + ": RING_STATUS reads " + hex(h.axil.last_read_data()) + " in the first cycle after reset");

  // the abandoned load never resumes, and its channel stays unloaded
  h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(20000)) fail(c.name + ": output did not drain after the reset");
  findings.check(watch.m_axi_ar_count == reads_at_reset, c.name + ": " + num(watch.m_axi_ar_count - reads_at_reset) +
                                                             " read bursts with the ring off after the reset");
  expect_read(h, findings, QH_RING_CONTROL, 0, c.name + ": RING_CONTROL");
  expect_read(h, findings, QH_RING_HEAD, 0, c.name + ": RING_HEAD");
  expect_read(h, findings, QH_RING_TAIL, 0, c.name + ": RING_TAIL, " + num(ring_tail) + " before the reset");
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, 0, c.name + ": CNT_WEIGHT_GROUPS");
  expect_read(h, findings, QH_CNT_RING_ERRORS, 0, c.name + ": CNT_RING_ERRORS");
  expect_read(h, findings, QH_IRQ_STATUS, 0, c.name + ": IRQ_STATUS");
  expect_read(h, findings, quiescent_address(3, beam, input), weight_window_word(kept.w[beam][input]),
              c.name + ": quiescent word of channel 3 loaded before the reset");

  // a new ring: its first read is descriptor 0 at the new base
  std::vector<std::pair<uint64_t, unsigned>> reads;
  h.memory.on_read = [&reads](unsigned, uint64_t address, unsigned beats) { reads.push_back({address, beats}); };
  const WeightSet fresh = random_weight_set(h.rng());
  load_ring(h, kResetRingBaseAfter, kResetWeightBaseAfter, {{9, fresh}});
  h.memory.on_read = nullptr;
  findings.check(!reads.empty() && reads.front().first == kResetRingBaseAfter,
                 c.name + ": first read burst after the reset " +
                     (reads.empty() ? std::string("missing") : "at " + hex(reads.front().first)));
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, 1, c.name + ": CNT_WEIGHT_GROUPS after the new load");
  expect_read(h, findings, quiescent_address(9, beam, input), weight_window_word(fresh.w[beam][input]),
              c.name + ": quiescent word of channel 9 after the new load");
  for (unsigned n = 0; n < 2; ++n) h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(40000)) fail(c.name + ": output did not drain after the new load");
  findings.check(h.checker.matched() == 3 && h.checker.dropped() == 0,
                 c.name + ": " + num(h.checker.matched()) + " spectra matched after the reset, expected 3");
  findings.check(h.checker_version(9) > 0, c.name + ": channel 9 not on its new set");
}

// host memory writes

enum class WriteStage { address_held, data_part_way, response_owed };

struct ExportCase {
  std::string name;
  WriteStage stage;
  uint64_t hold;
};

// Slot 0 alone is exported and every slot is unmapped, so its first close is spectrum 1023 and its record
// is written in spectrum 1024. Filler spectra are cut after channel 0, except the first and last of every
// 32, which keep each mark on a captured spectrum.
void run_to_first_record(CovBench& bench, uint64_t base) {
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  bench.export_setup(base, 1, 1);
  bench.enable(true);
  for (uint64_t s = 1; s < 1023; ++s)
    if (s % 32 != 0 && s % 32 != 31) bench.aborts[s] = {Abort::early_sos, 1};
}

void export_case(Harness& h, PortWatch& watch, Findings& findings, const ExportCase& c) {
  h.log("export case: " + c.name);
  h.memory.set_stalls({});
  h.sink.set_always_ready();
  uint64_t bursts_at_reset = 0;
  {
    CovBench bench(h);
    run_to_first_record(bench, kResetExportBase);
    bench.on_boundary = [&](uint64_t boundary) {
      if (boundary != 1023) return;
      if (c.stage == WriteStage::address_held) h.memory.hold_awready(100000);
      if (c.stage == WriteStage::data_part_way) h.memory.set_stalls({0, 0, 0.7, 0, 0});
      if (c.stage == WriteStage::response_owed) h.memory.response_gate = [](const WriteBurst&) { return false; };
    };
    bench.start(SourceRate::full, 1100);
    if (!bench.wait_boundaries(1025, 2000000)) fail(c.name + ": stream stalled");
    const uint64_t target = h.memory.write_bursts() + 2 + h.rng()() % 24;
    switch (c.stage) {
      case WriteStage::address_held:
        require(h.wait([&] { return bool(h.top().m_axi_awvalid); }, 20000), c.name + ": no write address offered");
        h.step(50 + h.rng()() % 200);
        require(h.top().m_axi_awvalid, c.name + ": write address withdrawn");
        break;
      case WriteStage::data_part_way:
        require(h.wait([&] { return h.memory.write_bursts() >= target && h.top().m_axi_wvalid; }, 20000),
                c.name + ": record did not reach burst " + num(target));
        break;
      case WriteStage::response_owed:
        require(h.wait([&] { return watch.m_axi_w_count > 0; }, 20000), c.name + ": no write data");
        require(h.wait([&] { return h.cycle() > watch.m_axi_w + 200 && h.cycle() > watch.m_axi_aw + 200; }, 20000),
                c.name + ": write side did not stop for its responses");
        break;
    }
    bursts_at_reset = h.memory.write_bursts();
    h.log(c.name + ": " + num(bursts_at_reset) + " write bursts and " + num(watch.m_axi_w_count) +
          " write beats before the reset");
    // the bench sees a burst once its response is taken
    findings.check(std::none_of(bench.records.begin(), bench.records.end(),
                                [](const SeenRecord& record) { return record.finished; }),
                   c.name + ": the record was finished before the reset");
    hold_reset(h, findings, c.name, c.hold);
  }
  h.memory.hold_awready(0);
  h.memory.response_gate = nullptr;
  h.memory.set_stalls({});
  h.source.set_feeder(nullptr);
  h.source.flush();

  // the first cycle: the export base written and the export counter read
  const uint64_t aw_at_reset = watch.m_axi_aw_count, w_at_reset = watch.m_axi_w_count;
  first_cycle_access(h, watch, findings, c.name, QH_EXPORT_BASE_LO, uint32_t(kResetExportBaseAfter),
                     QH_CNT_EXPORT_DONE);
  findings.check(h.axil.last_read_data() == 0, c.name + ": CNT_EXPORT_DONE reads " + hex(h.axil.last_read_data()));
  for (uint32_t address : {QH_EXPORT_ENABLE, QH_EXPORT_PERIOD, QH_CONTROL, QH_CNT_EXPORT_SKIPPED, QH_CNT_WRITE_ERRORS})
    expect_read(h, findings, address, 0, c.name + ": register " + hex(address));
  expect_read(h, findings, QH_AW_TIMEOUT, QH_AW_TIMEOUT_RESET, c.name + ": AW_TIMEOUT");

  // nothing more of the abandoned record, then a whole record from sequence 0 at the new base
  CovBench bench(h);
  uint64_t old_range = 0, early = 0;
  ScopedMonitor strays(h, [&](Harness& harness) {
    Vqh_top& top = harness.top();
    if (top.m_axi_awvalid && top.m_axi_awaddr >= kResetExportBase &&
        top.m_axi_awaddr < kResetExportBase + kSlots * qh_model::kRecordStride)
      ++old_range;
    if ((top.m_axi_awvalid || top.m_axi_wvalid) && bench.boundaries() < 1025) ++early;
  });
  run_to_first_record(bench, kResetExportBaseAfter);
  bench.start(SourceRate::full, 1026);
  bench.finish(6000);
  const RecordSummary summary = bench.check_records(true);
  findings.check(old_range == 0, c.name + ": a write address in the old record range in " + num(old_range) + " cycles");
  findings.check(early == 0, c.name + ": a write address or data offered in " + num(early) +
                                 " cycles before the first record after the reset was due");
  findings.check(watch.m_axi_aw_count > aw_at_reset && watch.m_axi_w_count > w_at_reset,
                 c.name + ": no write after the reset");
  findings.check(
      summary.complete == 1 && summary.truncated == 0 && summary.abandoned == 0 && summary.unmatched_due == 0,
      c.name + ": after the reset " + num(summary.complete) + " complete, " + num(summary.truncated) + " truncated, " +
          num(summary.abandoned) + " abandoned and " + num(summary.unmatched_due) +
          " missing records, expected one complete");
  if (!bench.records.empty()) {
    const unsigned sequence = unsigned(bench.records.front().beats[0] >> 48);
    findings.check(sequence == 0, c.name + ": first record after the reset has sequence " + num(sequence));
  }
  expect_read(h, findings, QH_CNT_EXPORT_DONE, 1, c.name + ": CNT_EXPORT_DONE");
  expect_read(h, findings, QH_CNT_EXPORT_SKIPPED, 0, c.name + ": CNT_EXPORT_SKIPPED");
  expect_read(h, findings, QH_CNT_WRITE_ERRORS, 0, c.name + ": CNT_WRITE_ERRORS");
  h.axil.write(QH_CONTROL, 0);
  h.axil.write(QH_EXPORT_ENABLE, 0);
  if (!h.drain(100000)) fail(c.name + ": output did not drain");
}

// live inputs in reset

struct LiveWrite {
  uint32_t address;
  uint32_t value;   // offered in reset
  uint32_t reset_value;
};

// values that would show in a read after the reset if a write offered in reset were carried out
const LiveWrite kLiveWrites[] = {
    {QH_CONTROL, 1, 0},
    {QH_N_INT, 2048, QH_N_INT_RESET},
    {QH_CLIP_LIMIT, 5, QH_CLIP_LIMIT_RESET},
    {QH_STALE_LIMIT, 3, 0},
    {QH_IRQ_ENABLE, QH_IRQ_ALL_MASK, 0},
    {QH_SOLVER_COLUMNS, 2, QH_SOLVER_COLUMNS_RESET},
    {QH_TABLE_WRITE, 0x10705, 0},
    {QH_TABLE_COMMIT, 1, 0},
    {QH_RING_TAIL, 4, 0},
    {QH_RING_CONTROL, 1, 0},
    {QH_EXPORT_ENABLE, 0xffffffff, 0},
    {QH_STATS_PERIOD, 3, 0},
    {QH_AW_TIMEOUT, 77, QH_AW_TIMEOUT_RESET},
};

// Inputs driven in reset as a neighbour outside the reset would drive them. The request valids stay high,
// and the other valid and ready inputs are all high in the first reset cycle and toggle at random after it.
class LiveReset {
 public:
  LiveReset(Harness& h, Findings& findings, const std::string& label) : h_(h), findings_(findings), label_(label) {
    h.reset_drive = [this](Harness& harness) { drive(harness); };
    h.reset_monitor = [this](Harness& harness) { sample(harness); };
  }
  ~LiveReset() {
    h_.reset_drive = nullptr;
    h_.reset_monitor = nullptr;
  }
  LiveReset(const LiveReset&) = delete;
  LiveReset& operator=(const LiveReset&) = delete;

  void hold(uint64_t cycles) {
    h_.reset_asserted(true);
    h_.step(cycles);
    h_.reset_asserted(false);
    h_.log(label_ + ": " + num(cycles) + " reset cycles, sos offered in " + num(sos_) + ", m_axis_tready high in " +
           num(output_ready_) + ", m_axi_rvalid high in " + num(read_data_) + ", m_axi_bvalid high in " +
           num(write_response_));
  }

 private:
  void drive(Harness& h) {
    Vqh_top& t = h.top();
    auto coin = [&] { return cycle_ == 0 || h.rng()() % 2 == 0; };

    for (unsigned w = 0; w < 4; ++w) t.s_axis_tdata[w] = uint32_t(h.rng()());
    t.s_axis_tuser = h.rng()() % 2 ? 0x100u : unsigned(h.rng()() % 0x200);
    t.s_axis_tvalid = 1;
    if (t.s_axis_tuser == 0x100u) ++sos_;
    t.m_axis_tready = coin();
    output_ready_ += t.m_axis_tready;

    const LiveWrite& write = kLiveWrites[h.rng()() % std::size(kLiveWrites)];
    t.s_axil_awvalid = 1;
    t.s_axil_awaddr = write.address;
    t.s_axil_awprot = unsigned(h.rng()() % 8);
    t.s_axil_wvalid = 1;
    t.s_axil_wdata = write.value;
    t.s_axil_wstrb = 0xf;
    t.s_axil_bready = coin();
    t.s_axil_arvalid = 1;
    t.s_axil_araddr = kLiveWrites[h.rng()() % std::size(kLiveWrites)].address;
    t.s_axil_arprot = unsigned(h.rng()() % 8);
    t.s_axil_rready = coin();

    t.m_axi_awready = coin();
    t.m_axi_wready = coin();
    t.m_axi_arready = coin();
    t.m_axi_bvalid = coin();
    t.m_axi_bid = unsigned(h.rng()() % 16);
    t.m_axi_bresp = unsigned(h.rng()() % 4);
    t.m_axi_rvalid = coin();
    t.m_axi_rid = unsigned(h.rng()() % 16);
    t.m_axi_rdata = h.rng()();
    t.m_axi_rresp = unsigned(h.rng()() % 4);
    t.m_axi_rlast = h.rng()() % 2;
    read_data_ += t.m_axi_rvalid;
    write_response_ += t.m_axi_bvalid;
  }

  void sample(Harness& h) {
    Vqh_top& t = h.top();
    for (const PortLevel& output : handshake_outputs(t))
      findings_.check(!output.value, label_ + ": " + output.name + " high in reset cycle " + num(cycle_));
    // irq is a register, so it is low from the first clock edge in reset
    if (cycle_ > 0) findings_.check(!t.irq, label_ + ": irq high in reset cycle " + num(cycle_));
    ++cycle_;
  }

  Harness& h_;
  Findings& findings_;
  std::string label_;
  uint64_t cycle_ = 0;
  uint64_t sos_ = 0, output_ready_ = 0, read_data_ = 0, write_response_ = 0;
};

// the run after a reset with live inputs
// The m_axi slave is taken as reset with the block, as the interface document asks of the interconnect, so it
// offers no response before a request.
void after_live_reset(Harness& h, PortWatch& watch, Findings& findings, const std::string& name, bool sos_first) {
  h.source.set_feeder(nullptr);
  h.source.flush();
  h.source.set_rate(SourceRate::full);
  h.sink.stall(false);
  h.sink.set_duty(0.8);
  h.axil.set_response_ready(1.0);
  h.memory.set_stalls({0.3, 0.3, 0.3, 0.3, 0.3});

  // the rest of a spectrum or an sos from the first cycle, then two whole spectra
  const std::vector<InBeat> cut = spectrum_beats(random_spectrum(h.rng()));
  const size_t rest = sos_first ? 0 : 1 + h.rng()() % (cut.size() - 1);
  if (!sos_first) h.source.push(std::vector<InBeat>(cut.begin() + long(rest), cut.end()));
  for (unsigned n = 0; n < 2; ++n) h.source.push_spectrum(random_spectrum(h.rng()));

  // the first cycle after reset
  const uint64_t c0 = h.cycle();
  const uint64_t aw_at_reset = watch.m_axi_aw_count, w_at_reset = watch.m_axi_w_count;
  const uint64_t ar_at_reset = watch.m_axi_ar_count;
  bool beat_taken = false, output_valid = true, irq_first = true;
  uint64_t irq_cycles = 0, flagged_beats = 0;
  ScopedMonitor port_watch(h, [&](Harness& harness) {
    Vqh_top& t = harness.top();
    if (harness.cycle() == c0) {
      beat_taken = t.s_axis_tvalid && t.s_axis_tready;
      output_valid = t.m_axis_tvalid;
      irq_first = t.irq;
    }
    if (t.irq) ++irq_cycles;
    if (t.m_axis_tvalid && t.m_axis_tready && t.m_axis_tuser) ++flagged_beats;
  });
  const uint32_t iterations = 9 + uint32_t(h.rng()() % 200);
  first_cycle_access(h, watch, findings, name, QH_SOLVER_MAX_ITER, iterations, QH_ID);
  const uint32_t id = h.axil.last_read_data();
  findings.check(beat_taken && h.first_cycle_after_reset().s_axis_tready,
                 name + ": " + (sos_first ? std::string("an sos beat") : "beat " + num(rest)) +
                     " not taken in the first cycle after reset");
  findings.check(!output_valid, name + ": m_axis_tvalid high in the first cycle after reset");
  findings.check(!irq_first, name + ": irq high in the first cycle after reset");
  findings.check(watch.rvalid == c0 + 4 && h.axil.last_read_resp() == AxiResp::okay && id == QH_ID_VALUE,
                 name + ": first-cycle ID read answered " + num(watch.rvalid - c0) + " cycles after its address with " +
                     hex(id) + ", expected 4 cycles and " + hex(QH_ID_VALUE));
  findings.check(watch.bvalid == c0 + 4 && h.axil.last_write_resp() == AxiResp::okay,
                 name + ": first-cycle write answered " + num(watch.bvalid - c0) + " cycles after its handshake");
  expect_read(h, findings, QH_SOLVER_MAX_ITER, iterations, name + ": SOLVER_MAX_ITER written in the first cycle");

  // no write offered in reset was carried out
  for (const LiveWrite& write : kLiveWrites)
    if (write.address != QH_TABLE_COMMIT)
      expect_read(h, findings, write.address, write.reset_value, name + ": register " + hex(write.address));
  expect_read(h, findings, QH_TABLE_STATUS, 0, name + ": TABLE_STATUS");
  expect_read(h, findings, QH_STATUS, 0, name + ": STATUS");
  expect_read(h, findings, QH_RING_HEAD, 0, name + ": RING_HEAD");
  expect_read(h, findings, QH_RING_STATUS, 0, name + ": RING_STATUS");
  h.axil.write(QH_TABLE_READ_SELECT, 5);
  expect_read(h, findings, QH_TABLE_READ, 0, name + ": active entry of channel 5");
  h.axil.write(QH_TABLE_READ_SELECT, 5 | QH_TABLE_READ_SELECT_SHADOW_MASK);
  expect_read(h, findings, QH_TABLE_READ, 0, name + ": shadow entry of channel 5");
  h.axil.write(QH_TABLE_READ_SELECT, 0);

  // beats before the first sos dropped without an error, then two spectra on unloaded channels
  if (!h.drain(40000)) fail(name + ": output did not drain after the reset");
  findings.check(h.checker.matched() == 2 && h.checker.dropped() == 0 && h.checker.aborted() == 0,
                 name + ": " + num(h.checker.matched()) + " spectra matched, " + num(h.checker.dropped()) +
                     " dropped and " + num(h.checker.aborted()) + " aborted after the reset, expected 2, 0 and 0");
  findings.check(watch.m_axi_ar_count == ar_at_reset,
                 name + ": " + num(watch.m_axi_ar_count - ar_at_reset) + " read bursts with the ring off");

  // a load from a new ring, whose first read is descriptor 0, and two spectra on it
  std::vector<uint64_t> reads;
  h.memory.on_read = [&reads](unsigned, uint64_t address, unsigned) { reads.push_back(address); };
  const WeightSet fresh = random_weight_set(h.rng());
  load_ring(h, kResetRingBaseAfter, kResetWeightBaseAfter, {{9, fresh}});
  h.memory.on_read = nullptr;
  findings.check(!reads.empty() && reads.front() == kResetRingBaseAfter,
                 name + ": first read burst after the reset " +
                     (reads.empty() ? std::string("missing") : "at " + hex(reads.front())));
  for (unsigned n = 0; n < 2; ++n) h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(40000)) fail(name + ": output did not drain after the load");
  findings.check(h.checker.matched() == 4 && h.checker.dropped() == 0,
                 name + ": " + num(h.checker.matched()) + " spectra matched after the load, expected 4");
  findings.check(h.checker_version(9) > 0, name + ": channel 9 not on its new set");

  // counters from zero, and nothing written to host memory
  for (uint32_t address : {QH_CNT_FRAME_EARLY_SOS, QH_CNT_FRAME_MISSING_SOS, QH_CNT_FRAME_CHANNEL,
                           QH_CNT_SPECTRA_DROPPED, QH_CNT_SPECTRA_ABORTED, QH_CNT_RING_ERRORS, QH_CNT_EXPORT_DONE,
                           QH_CNT_EXPORT_SKIPPED, QH_CNT_WRITE_ERRORS, QH_CNT_STATS_DONE, QH_CNT_ACM_OVERRUN})
    expect_read(h, findings, address, 0, name + ": counter " + hex(address));
  expect_read(h, findings, QH_CNT_SPECTRA_SENT, 4, name + ": CNT_SPECTRA_SENT");
  expect_read(h, findings, QH_CNT_WEIGHT_GROUPS, 1, name + ": CNT_WEIGHT_GROUPS");
  expect_read(h, findings, QH_IRQ_STATUS, 0, name + ": IRQ_STATUS");
  findings.check(watch.m_axi_aw_count == aw_at_reset && watch.m_axi_w_count == w_at_reset,
                 name + ": " + num(watch.m_axi_aw_count - aw_at_reset) + " write addresses and " +
                     num(watch.m_axi_w_count - w_at_reset) + " write beats on m_axi after the reset");
  findings.check(flagged_beats == 0, name + ": " + num(flagged_beats) + " output beats with a drop or error flag");
  findings.check(irq_cycles == 0, name + ": irq high in " + num(irq_cycles) + " cycles after the reset");
  h.memory.set_stalls({});
  h.sink.set_always_ready();
}

// reset inside a spectrum with irq high and the output backed up
void live_reset_case(Harness& h, PortWatch& watch, Findings& findings, uint64_t hold, bool sos_first) {
  const std::string name = "reset of " + num(hold) + " cycles with live inputs";
  h.log(name);
  load_ring(h, kResetRingBase, kResetWeightBase, {{3, random_weight_set(h.rng())}});
  h.axil.write(QH_IRQ_ENABLE, QH_IRQ_ALL_MASK);
  h.axil.write(QH_CLIP_LIMIT, 100);
  h.axil.write(QH_AW_TIMEOUT, 300);
  h.axil.write(QH_N_INT, 2048);
  h.source.set_rate(SourceRate::full);
  h.sink.set_duty(0.5);
  h.source.push_spectrum(random_spectrum(h.rng()));
  InBeat stray = spectrum_beats(random_spectrum(h.rng())).front();
  stray.channel = 7;
  h.source.push(stray);
  h.source.push_spectrum(random_spectrum(h.rng()));
  h.step(1400 + h.rng()() % 500);
  findings.check(h.irq.level(), name + ": irq low before the reset, so the framing error was not raised");
  findings.check(h.source.queued() > 0, name + ": input ended before the reset");

  LiveReset live(h, findings, name);
  live.hold(hold);
  after_live_reset(h, watch, findings, name, sos_first);
}

// reset inside an export record, a weight load and a memory-window read
void live_traffic_case(Harness& h, PortWatch& watch, Findings& findings, uint64_t hold) {
  const std::string name = "reset of " + num(hold) + " cycles in traffic with live inputs";
  h.log(name);
  h.memory.set_stalls({});
  h.sink.set_always_ready();
  const WeightSet kept = random_weight_set(h.rng());
  load_ring(h, kResetRingBase, kResetWeightBase, {{3, kept}});
  const unsigned beam = unsigned(h.rng()() % kBeams), input = unsigned(h.rng()() % kInputs);
  {
    CovBench bench(h);
    run_to_first_record(bench, kResetExportBase);
    bench.on_boundary = [&](uint64_t boundary) {
      if (boundary == 1023) h.memory.set_stalls({0, 0, 0.5, 0.5, 0.3});
    };
    bench.start(SourceRate::full, 1100);
    if (!bench.wait_boundaries(1025, 2000000)) fail(name + ": stream stalled");
    const uint64_t target = h.memory.write_bursts() + 2 + h.rng()() % 8;
    require(h.wait([&] { return h.memory.write_bursts() >= target && h.top().m_axi_wvalid; }, 20000),
            name + ": record did not reach burst " + num(target));

    // a weight load part way through its set
    const uint64_t beats = h.memory.read_beats();
    h.ring.load(9, random_weight_set(h.rng()));
    const uint64_t loaded_beats = beats + 3 + h.rng()() % 60;
    require(h.wait([&] { return h.memory.read_beats() >= loaded_beats; }, 20000), name + ": load did not start");

    // a quiescent word read owed, its answer due 6 to 9 cycles after its address
    const uint64_t start = h.cycle();
    h.axil.start_read(quiescent_address(3, beam, input));
    require(h.wait([&] { return watch.ar >= start; }, 50), name + ": window read not taken");
    h.step(h.rng()() % 4);
    require(h.axil.read_busy() && !h.top().s_axil_rvalid, name + ": window read answered before the reset");
    require(h.memory.read_beats() < beats + 2 + 129, name + ": weight set finished before the reset");
    require(std::none_of(bench.records.begin(), bench.records.end(),
                         [](const SeenRecord& record) { return record.finished; }),
            name + ": record finished before the reset");
    require(h.top().s_axis_tvalid, name + ": no input beat offered at the reset");
    h.log(name + ": " + num(h.memory.write_bursts()) + " write bursts and " + num(h.memory.read_beats() - beats) +
          " read beats of the load taken at the reset");

    LiveReset live(h, findings, name);
    live.hold(hold);
  }
  h.source.set_feeder(nullptr);
  after_live_reset(h, watch, findings, name, false);

  // the weight store keeps its words through the reset
  expect_read(h, findings, quiescent_address(3, beam, input), weight_window_word(kept.w[beam][input]),
              name + ": quiescent word of channel 3 loaded before the reset");
}

// a weight load caught by the reset at one stage of its reads on m_axi
void load_test(Harness& h, const LoadCase& c, const char* test) {
  PortWatch watch;
  watch.attach(h);
  Findings findings;
  load_case(h, watch, findings, c);
  findings.finish(h, test);
}

// a covariance export record caught by the reset at one stage of its bursts on m_axi
void export_test(Harness& h, const ExportCase& c, const char* test) {
  PortWatch watch;
  watch.attach(h);
  Findings findings;
  export_case(h, watch, findings, c);
  findings.finish(h, test);
}

}  // namespace

// a write and a read inside the host port at reset, then one of each in the first cycle after it
QH_TEST(reset_host_port_in_flight, 600000) {
  PortWatch watch;
  watch.attach(h);
  Findings findings;
  Window window;
  const WeightSet set = random_weight_set(h.rng());
  load_ring(h, kResetRingBase, kResetWeightBase, {{window.channel, set}});
  window.beam = unsigned(h.rng()() % kBeams);
  window.input = unsigned(h.rng()() % kInputs);
  window.quiescent_word = weight_window_word(set.w[window.beam][window.input]);
  window.bank = unsigned(h.rng()() % 2);
  window.slot = unsigned(h.rng()() % kSlots);
  window.bank_shift_word = h.axil.read(bank_shift_address(window.bank, window.slot));
  h.axil.write(QH_RING_CONTROL, 0);

  const uint32_t limit = 1 + uint32_t(h.rng()() % 0x7ffe);
  const HostCase cases[] = {
      {"write and register read one cycle in", QH_CLIP_LIMIT, limit, Target::register_id, 1, 1, true,
       WriteOrder::together, false, Target::register_id},
      {"table write and quiescent read two cycles in", QH_TABLE_WRITE, table_entry(40, 5), Target::quiescent, 2, 2,
       true, WriteOrder::address_first, false, Target::quiescent},
      {"write in its effect cycle, quiescent read three cycles in", QH_STALE_LIMIT, 7, Target::quiescent, 3, 1, true,
       WriteOrder::data_first, false, Target::bank_shift},
      {"write in its response cycle, bank shift read four cycles in", QH_IRQ_ENABLE, QH_IRQ_ALL_MASK,
       Target::bank_shift, 4, 3, false, WriteOrder::together, false, Target::none},
      {"N_INT write and bank shift read five cycles in", QH_N_INT, 2048, Target::bank_shift, 5, 1, true,
       WriteOrder::together, true, Target::register_unmapped},
      {"table write in its response cycle, quiescent read six cycles in", QH_TABLE_WRITE, table_entry(40, 9),
       Target::quiescent, 6, 2, false, WriteOrder::together, false, Target::quiescent},
  };
  for (const HostCase& c : cases) host_case(h, watch, findings, window, c);

  h.source.push_spectrum(random_spectrum(h.rng()));
  if (!h.drain(20000)) fail("output did not drain");
  findings.finish(h, "reset_host_port_in_flight");
}

// the output held with spectra dropped and an input spectrum cut by the reset, which goes on after it
QH_TEST(reset_stream_backpressure, 800000) {
  PortWatch watch;
  watch.attach(h);
  Findings findings;
  const StreamCase cases[] = {
      {"output held low", true, 1},
      {"output ready at half duty", false, 3},
  };
  for (const StreamCase& c : cases) stream_case(h, watch, findings, c);
  findings.finish(h, "reset_stream_backpressure");
}

QH_TEST(reset_load_address_held, 200000) {
  load_test(h, {"descriptor address held by arready", ReadStage::descriptor_address_held, 1},
            "reset_load_address_held");
}

QH_TEST(reset_load_descriptor_owed, 200000) {
  load_test(h, {"descriptor data owed", ReadStage::descriptor_data_owed, 2}, "reset_load_descriptor_owed");
}

QH_TEST(reset_load_data_owed, 200000) {
  load_test(h, {"weight data owed part way through the set", ReadStage::weight_data_owed, 1}, "reset_load_data_owed");
}

QH_TEST(reset_load_data_offered, 200000) {
  load_test(h, {"weight data offered in the reset cycle", ReadStage::weight_data_offered, 4},
            "reset_load_data_offered");
}

QH_TEST(reset_export_address_held, 400000) {
  export_test(h, {"first address held by awready", WriteStage::address_held, 2}, "reset_export_address_held");
}

QH_TEST(reset_export_data_part_way, 400000) {
  export_test(h, {"write data part way through the record", WriteStage::data_part_way, 1},
              "reset_export_data_part_way");
}

QH_TEST(reset_export_data_part_way_2_cycles, 400000) {
  export_test(h, {"write data part way through the record, reset of two cycles", WriteStage::data_part_way, 2},
              "reset_export_data_part_way_2_cycles");
}

QH_TEST(reset_export_responses_owed, 400000) {
  export_test(h, {"responses owed", WriteStage::response_owed, 3}, "reset_export_responses_owed");
}

// rst_n low for 1, 2 and 16 cycles with every input live, then the block as after a quiet reset
QH_TEST(reset_live_inputs, 600000) {
  PortWatch watch;
  watch.attach(h);
  Findings findings;
  live_reset_case(h, watch, findings, 1, true);
  live_reset_case(h, watch, findings, 2, false);
  live_reset_case(h, watch, findings, 16, false);
  findings.finish(h, "reset_live_inputs");
}

// rst_n low for 1 and 16 cycles with every input live, each falling inside an export record, a weight load
// and a memory-window read under input at one beat a cycle
QH_TEST(reset_live_mid_traffic, 600000) {
  PortWatch watch;
  watch.attach(h);
  Findings findings;
  live_traffic_case(h, watch, findings, 1);
  live_traffic_case(h, watch, findings, 16);
  findings.finish(h, "reset_live_mid_traffic");
}
