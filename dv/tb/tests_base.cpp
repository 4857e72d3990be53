#include <algorithm>
#include <cstdio>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "Vqh_top.h"
#include "cov_bench.h"
#include "qh_regs.h"
#include "stats_bench.h"

using namespace qh;

namespace {

constexpr uint64_t kAddressTop = uint64_t(1) << 40;
constexpr unsigned kBurstBeats = 16;
constexpr unsigned kClipChannel = 5;

// where records of one kind are placed, and the register pair that holds their base
struct Layout {
  const char* name;
  unsigned beats;
  unsigned slots;
  uint64_t stride;
  uint64_t alignment;
  uint32_t lo_address;
  uint32_t hi_address;
  uint32_t lo_mask;
  uint32_t hi_mask;
};

const Layout kCovariance{"covariance", unsigned(qh_model::kRecordBeats), kSlots, qh_model::kRecordStride, 8192,
                         QH_EXPORT_BASE_LO, QH_EXPORT_BASE_HI, QH_EXPORT_BASE_LO_ADDR_MASK,
                         QH_EXPORT_BASE_HI_ADDR_MASK};
const Layout kStatistics{"statistics", QH_STATS_RECORD_BEATS, 1, 0, 4096,
                         QH_STATS_BASE_LO, QH_STATS_BASE_HI, QH_STATS_BASE_LO_ADDR_MASK,
                         QH_STATS_BASE_HI_ADDR_MASK};

// points of a record at which the base is rewritten
enum class Moment { header, mid_burst, between_bursts, before_status, idle };
constexpr unsigned kMoments = 5;
const char* const kMomentNames[kMoments] = {"header address", "inside a burst", "between bursts",
                                             "before the status burst", "between records"};

struct Trigger {
  Moment moment;
  unsigned beat;   // beats written when it fires
};

struct PlacedRecord {
  const Layout* layout = nullptr;
  uint64_t base = 0;
  unsigned slot = 0;
  uint64_t first_address = 0;   // first cycle of the header's awvalid
  uint64_t end = 0;             // response to the last burst
  unsigned rewrites = 0;        // base writes that took effect while it was on the bus
};

// Follows the base registers through every write the test makes, and holds each record on the write channel
// to a base of its kind in force between the end of the record before it and its header address. Bursts are
// passed on to the benches moved to the base they were set up with, so their content checks stand.
class PlacementWatch {
 public:
  // layouts with the base each bench expects its records at
  PlacementWatch(Harness& harness, std::vector<std::pair<const Layout*, uint64_t>> kinds) : h(harness) {
    for (const auto& [layout, bench_base] : kinds) {
      Register reg;
      reg.layout = layout;
      reg.bench_base = bench_base;
      reg.lo = h.axil.read(layout->lo_address);
      reg.hi = h.axil.read(layout->hi_address);
      reg.history.push_back({h.cycle(), reg.base()});
      if (reg.base() != bench_base)
        fail(std::string(layout->name) + " base reads " + hex(reg.base()) + ", set up as " + hex(bench_base));
      registers_.push_back(reg);
    }
    chained_ = h.memory.on_write;
    h.memory.on_write = [this](const WriteBurst& burst) { forward(burst); };
    monitor_.emplace(h, [this](Harness&) { sample(); });
  }

  ~PlacementWatch() { h.memory.on_write = chained_; }

  Harness& h;
  // the kind whose base is rewritten while its records are on the bus
  std::optional<size_t> rewriting;
  double idle_chance = 0.25;
  std::vector<PlacedRecord> records;
  unsigned moments[kMoments] = {};
  unsigned rewrites = 0;

  void finish_checks() {
    if (open_) fail(std::string(open_->reg->layout->name) + " record at " + hex(open_->base) + " still open at the end");
    if (writing()) fail("base write still in flight at the end");
    for (const Register& reg : registers_) {
      const uint32_t lo = h.axil.read(reg.layout->lo_address), hi = h.axil.read(reg.layout->hi_address);
      if (lo != reg.lo || hi != reg.hi)
        fail(std::string(reg.layout->name) + " base reads " + hex(uint64_t(hi) << 32 | lo) + ", last written " +
             hex(reg.base()));
    }
  }

  unsigned count(const Layout& layout) const {
    unsigned total = 0;
    for (const PlacedRecord& record : records) total += record.layout == &layout;
    return total;
  }

  unsigned moved() const {
    unsigned total = 0;
    for (size_t n = 1; n < records.size(); ++n) total += records[n].base != records[n - 1].base;
    return total;
  }

  unsigned crossed() const {
    unsigned total = 0;
    for (const PlacedRecord& record : records) total += record.rewrites > 0;
    return total;
  }

  std::string summary() const {
    std::string text = num(records.size()) + " records, " + num(rewrites) + " rewrites (";
    for (unsigned m = 0; m < kMoments; ++m) text += (m ? ", " : "") + num(moments[m]) + " " + kMomentNames[m];
    return text + "), " + num(moved()) + " records at a new base, " + num(crossed()) + " records rewritten on the bus";
  }

 private:
  struct Register {
    const Layout* layout = nullptr;
    uint64_t bench_base = 0;
    uint32_t lo = 0, hi = 0;
    std::vector<std::pair<uint64_t, uint64_t>> history;   // effect cycle, base
    uint64_t target = 0;                                    // base once the queued writes land
    uint64_t base() const { return uint64_t(hi) << 32 | lo; }
    uint64_t span() const { return layout->stride ? layout->stride * layout->slots : layout->alignment; }
  };

  struct Open {
    Register* reg = nullptr;
    uint64_t base = 0;
    unsigned slot = 0;
    uint64_t first_address = 0;
    unsigned addressed = 0;   // beats whose address was seen
    unsigned written = 0;     // beats accepted on w
    unsigned bursts = 0;
    unsigned responses = 0;
    std::vector<Trigger> triggers;
  };

  struct HalfWrite {
    Register* reg;
    uint32_t address;
    uint32_t data;
  };

  bool writing() const { return !queue_.empty() || active_; }

  void sample() {
    Vqh_top& top = h.top();
    const uint64_t now = h.cycle();
    track_writes(top, now);

    // write address, checked in its first cycle
    if (top.m_axi_awvalid && !aw_waiting_) address(top.m_axi_awaddr, unsigned(top.m_axi_awlen) + 1, now);
    aw_waiting_ = top.m_axi_awvalid && !top.m_axi_awready;
    if (top.m_axi_awvalid && top.m_axi_awready) {
      ++open_->bursts;
      placed_.push_back({now, {open_->reg, open_->base}});
    }

    // write data, which the triggers count
    if (top.m_axi_wvalid && top.m_axi_wready) {
      if (open_) {
        ++open_->written;
        fire(top.m_axi_wlast);
      } else {
        ++early_beats_;
      }
    }

    // write response, the last one ends the record
    if (top.m_axi_bvalid && top.m_axi_bready) {
      if (!open_) fail("write response outside a record at cycle " + num(now));
      ++open_->responses;
      const unsigned beats = open_->reg->layout->beats;
      if (open_->addressed == beats && open_->responses == open_->bursts && open_->written == beats) {
        PlacedRecord record;
        record.layout = open_->reg->layout;
        record.base = open_->base;
        record.slot = open_->slot;
        record.first_address = open_->first_address;
        record.end = now;
        for (const auto& [effect, value] : open_->reg->history)
          record.rewrites += effect > open_->first_address && effect <= now;
        records.push_back(record);
        open_.reset();
        previous_end_ = now;
        if (rewriting && h.uniform() < idle_chance) rewrite(registers_[*rewriting], Moment::idle);
      }
    }
  }

  // bases a register held from the end of the last record to the header address
  std::vector<uint64_t> legal(const Register& reg, uint64_t first_address) const {
    std::vector<uint64_t> values;
    for (const auto& [effect, value] : reg.history) {
      if (effect > first_address) break;
      if (effect <= previous_end_) values.assign(1, value);
      else values.push_back(value);
    }
    return values;
  }

  void address(uint64_t address, unsigned beats, uint64_t now) {
    std::string where = " (burst at " + hex(address) + ", cycle " + num(now) + ")";
    if (!open_) {
      std::string bases;
      for (Register& reg : registers_) {
        const Layout& layout = *reg.layout;
        for (uint64_t candidate : legal(reg, now)) {
          bases += std::string(" ") + layout.name + " " + hex(candidate);
          if (address < candidate || open_) continue;
          const uint64_t offset = address - candidate;
          const bool slot_start = layout.stride ? offset % layout.stride == 0 && offset / layout.stride < layout.slots
                                                : offset == 0;
          if (!slot_start) continue;
          open_ = Open{};
          open_->reg = &reg;
          open_->base = candidate;
          open_->slot = layout.stride ? unsigned(offset / layout.stride) : 0;
          open_->first_address = now;
          open_->written = early_beats_;
        }
      }
      if (!open_)
        fail("record header at no base in force since the last record ended at cycle " + num(previous_end_) +
             ", bases" + bases + where);
      early_beats_ = 0;
      if (rewriting && open_->reg == &registers_[*rewriting]) plan();
      fire(false);
    }

    const Layout& layout = *open_->reg->layout;
    where = " (" + std::string(layout.name) + " burst at " + hex(address) + ", cycle " + num(now) + ")";
    const uint64_t expected = open_->base + uint64_t(open_->slot) * layout.stride + 8 * uint64_t(open_->addressed);
    if (open_->addressed == layout.beats)
      fail("burst after the status beat, before the last response of the record at " + hex(open_->base) + where);
    if (address != expected)
      fail("burst for beat " + num(open_->addressed) + " of the record of slot " + num(open_->slot) + " at base " +
           hex(open_->base) + " expected at " + hex(expected) + where);
    const unsigned remaining = layout.beats - open_->addressed;
    if (beats > remaining || (layout.stride == 0 && beats != std::min(kBurstBeats, remaining)))
      fail("burst of " + num(beats) + " beats with " + num(remaining) + " left in the record" + where);
    open_->addressed += beats;
  }

  // a few rewrites per record, each at a point the write channel reaches
  void plan() {
    std::vector<Trigger>& triggers = open_->triggers;
    const unsigned last_burst = (open_->reg->layout->beats - 1) / kBurstBeats * kBurstBeats;
    if (h.uniform() < 0.3) triggers.push_back({Moment::header, 0});
    if (h.uniform() < 0.5) {
      unsigned beat = 1 + unsigned(h.rng()() % (last_burst - 1));
      if (beat % kBurstBeats == 0) ++beat;
      triggers.push_back({Moment::mid_burst, beat});
    }
    if (h.uniform() < 0.5)
      triggers.push_back({Moment::between_bursts, kBurstBeats * (1 + unsigned(h.rng()() % (last_burst / kBurstBeats - 1)))});
    if (h.uniform() < 0.5) triggers.push_back({Moment::before_status, last_burst});
  }

  void fire(bool last) {
    auto& triggers = open_->triggers;
    for (auto it = triggers.begin(); it != triggers.end();) {
      bool now = false;
      switch (it->moment) {
        case Moment::header: now = true; break;
        case Moment::mid_burst: now = open_->written == it->beat; break;
        case Moment::between_bursts:
        case Moment::before_status: now = last && open_->written >= it->beat; break;
        case Moment::idle: break;
      }
      if (!now) {
        ++it;
        continue;
      }
      rewrite(*open_->reg, it->moment);
      it = triggers.erase(it);
    }
  }

  // a new base, aligned and clear of every region in use, written as one or both halves in either order
  void rewrite(Register& reg, Moment moment) {
    ++moments[unsigned(moment)];
    ++rewrites;
    const Layout& layout = *reg.layout;
    const uint64_t span = reg.span(), last = reg.target ? reg.target : reg.base();
    uint64_t next = 0;
    unsigned halves = 0;
    for (unsigned attempt = 0; attempt < 64 && !next; ++attempt) {
      halves = unsigned(h.rng()() % 4);   // 0 lo, 1 hi, 2 lo then hi, 3 hi then lo
      const uint64_t random = h.rng()() % (kAddressTop - span) / layout.alignment * layout.alignment;
      next = halves == 0   ? (last & ~uint64_t(0xffffffff)) | (random & 0xffffffff)
             : halves == 1 ? (random & ~uint64_t(0xffffffff)) | (last & 0xffffffff)
                           : random;
      bool clear = next + span <= kAddressTop && next >= 0x1000000;
      for (uint64_t used : used_) clear &= next + span <= used || used + 0x40000 <= next;
      for (const Register& other : registers_) clear &= next + span <= other.base() || other.base() + other.span() <= next;
      if (!clear) next = 0;
    }
    if (!next) fail("no free base found for a rewrite");
    used_.push_back(next);
    reg.target = next;
    const HalfWrite lo{&reg, layout.lo_address, uint32_t(next)}, hi{&reg, layout.hi_address, uint32_t(next >> 32)};
    if (halves == 0) queue_.push_back(lo);
    else if (halves == 1) queue_.push_back(hi);
    else if (halves == 2) queue_.insert(queue_.end(), {lo, hi});
    else queue_.insert(queue_.end(), {hi, lo});
  }

  // own writes take effect three cycles after their later half is accepted
  void track_writes(Vqh_top& top, uint64_t now) {
    if (active_) {
      if (top.s_axil_awvalid && top.s_axil_awready) address_done_ = now;
      if (top.s_axil_wvalid && top.s_axil_wready) data_done_ = now;
      if (address_done_ && data_done_ && !effect_) {
        effect_ = std::max(*address_done_, *data_done_) + 3;
        Register& reg = *current_.reg;
        if (current_.address == reg.layout->lo_address) reg.lo = current_.data & reg.layout->lo_mask;
        else reg.hi = current_.data & reg.layout->hi_mask;
        reg.history.push_back({*effect_, reg.base()});
      }
      if (!h.axil.write_busy()) {
        if (h.axil.last_write_resp() != AxiResp::okay) fail("base write at " + hex(current_.address) + " not OKAY");
        if (!effect_) fail("base write at " + hex(current_.address) + " answered before both halves were accepted");
        active_ = false;
      }
    }
    if (!active_ && !queue_.empty() && !h.axil.write_busy()) {
      current_ = queue_.front();
      queue_.erase(queue_.begin());
      h.axil.start_write(current_.address, current_.data, WriteOrder::together);
      active_ = true;
      address_done_.reset();
      data_done_.reset();
      effect_.reset();
    }
  }

  // bursts reach the benches after their response, moved back to the base the benches know
  void forward(const WriteBurst& burst) {
    auto placed = std::find_if(placed_.begin(), placed_.end(),
                               [&](const auto& entry) { return entry.first == burst.address_cycle; });
    if (placed == placed_.end()) fail("write burst at " + hex(burst.address) + " was never placed");
    WriteBurst moved = burst;
    moved.address = burst.address - placed->second.second + placed->second.first->bench_base;
    placed_.erase(placed);
    if (chained_) chained_(moved);
  }

  std::vector<Register> registers_;
  std::function<void(const WriteBurst&)> chained_;
  std::optional<ScopedMonitor> monitor_;
  std::vector<uint64_t> used_;
  std::vector<HalfWrite> queue_;
  HalfWrite current_{nullptr, 0, 0};
  bool active_ = false;
  std::optional<uint64_t> address_done_, data_done_, effect_;
  std::optional<Open> open_;
  uint64_t previous_end_ = 0;
  unsigned early_beats_ = 0;
  bool aw_waiting_ = false;
  std::vector<std::pair<uint64_t, std::pair<Register*, uint64_t>>> placed_;   // address cycle, register, base
};

// one generator column on each of slots 0 to mapped - 1, every other channel zero
void cov_setup(CovBench& bench, uint64_t scenario_seed, unsigned mapped) {
  Harness& h = bench.h;
  const std::string folder = scenario_dir();
  const std::string name = h.options().test + "_" + num(h.seed());
  run_python("dv/scenarios/qh_scenarios.py", "cov --seed " + num(scenario_seed * 1000 + h.seed()) + " --spectra " +
                                                 num(1024 + 32 * 33 + 8) + " --channels " + num(mapped) +
                                                 " --out " + folder + " --name " + name);
  auto samples = std::make_shared<SampleFile>();
  samples->load(folder + "/" + name + ".samples", mapped);
  auto channel_of = [](unsigned column) { return (37 * column + 11) % kChannels; };
  std::vector<int> column(kChannels, -1);
  for (unsigned c = 0; c < mapped; ++c) column[channel_of(c)] = int(c);
  bench.sample = [samples, column](uint64_t spectrum, unsigned channel) {
    return column[channel] < 0 ? Vector{} : samples->vector(unsigned(spectrum), unsigned(column[channel]));
  };
  bench.clip_limit(QH_CLIP_LIMIT_VALUE_MASK);
  for (unsigned c = 0; c < mapped; ++c) bench.map(channel_of(c), c);
  bench.commit_table();
}

void cov_counters(CovBench& bench, const RecordSummary& summary) {
  Harness& h = bench.h;
  h.log("records: " + num(summary.complete) + " complete, " + num(summary.truncated) + " truncated, " +
        num(summary.abandoned) + " abandoned, " + num(summary.due) + " due in the model");
  bench.check_outcome_counters();
  expect_register(h, QH_CNT_EXPORT_DONE, summary.complete + summary.truncated, "CNT_EXPORT_DONE");
  expect_register(h, QH_CNT_EXPORT_TRUNCATED, summary.truncated, "CNT_EXPORT_TRUNCATED");
  expect_register(h, QH_CNT_EXPORT_SKIPPED, summary.unmatched_due, "CNT_EXPORT_SKIPPED");
  expect_register(h, QH_CNT_WRITE_ERRORS, 0, "CNT_WRITE_ERRORS");
}

// Cuts each spectrum below the given one after the given number of channels, except the first and
// the last of every 32-spectrum period and those kept whole, so that every window starts and closes in
// its own spectrum at N_int 1024.
void cut_spectra(CovBench& bench, uint64_t below, unsigned channels, const std::function<bool(uint64_t)>& whole) {
  for (uint64_t s = 0; s < below; ++s)
    if (s % 32 != 0 && s % 32 != 31 && !whole(s)) bench.aborts[s] = {Abort::early_sos, channels};
}

void require_moments(const PlacementWatch& watch, std::initializer_list<Moment> wanted) {
  for (Moment moment : wanted)
    if (!watch.moments[unsigned(moment)])
      fail(std::string("no rewrite ") + kMomentNames[unsigned(moment)] + ", the case was not exercised");
}

// a clipping stream on one unmapped channel with a gap before every sos, the schedule off
void plain_stream(Harness& h, CovBench& bench) {
  bench.sample = [](uint64_t spectrum, unsigned channel) {
    Vector x{};
    if (channel != kClipChannel) return x;
    for (unsigned i = 0; i < kInputs; ++i)
      x[i] = {int((spectrum * 37 + i * 11) % 201) - 100, int((spectrum * 53 + i * 7) % 201) - 100};
    x[spectrum % kInputs].re = 127;
    return x;
  };
  h.source.sos_gate = [](Harness& harness) { return harness.cycle() > harness.source.last_accept_cycle() + 64; };
}

}  // namespace

// EXPORT_BASE rewritten while covariance records are on the bus: each record at the base it started with
// spectra cut after channel 0 between the first window's edges, with statistics every third spectrum from
// the fourth boundary to the fortieth
void stats_stream(Harness& h, CovBench& bench, StatsBench& stats, uint64_t spectra) {
  cut_spectra(bench, 1024, 1, [](uint64_t spectrum) { return spectrum < 48 || spectrum >= 1016; });
  bench.start(SourceRate::full, spectra);
  if (!bench.wait_boundaries(4, 20000)) fail("stream did not start");
  h.step(300);
  stats.write_period(3);
  if (!bench.wait_boundaries(40, 100000)) fail("stream stalled");
  h.step(300);
  stats.write_period(0);
  bench.finish(6000);
}

QH_TEST(export_base_rewrite, 1700000) {
  constexpr unsigned kClosing = 20;
  CovBench bench(h);
  cov_setup(bench, 83, kClosing);
  bench.export_setup(kExportBase, 0xffffffffu, 1);
  bench.enable(true);
  PlacementWatch watch(h, {{&kCovariance, kExportBase}});
  h.memory.set_stalls({0, 0.1, 0.2, 0, 0.3});

  // The spectra before the closes are cut after 16 channels, which leaves the overrun poll its
  // time, and from the closes on every spectrum is whole, so that each solve ends before the next close.
  cut_spectra(bench, 1000, 16, [](uint64_t) { return false; });
  bench.start(SourceRate::full, 1024 + 32 * kClosing + 4, true);
  if (!bench.wait_boundaries(1000, 1400000)) fail("stream stalled before the first close");
  watch.rewriting = 0;
  bench.finish(20000);
  watch.rewriting.reset();
  h.memory.set_stalls({});
  h.step(2000);
  watch.finish_checks();

  const RecordSummary summary = bench.check_records(true);
  h.log("covariance " + watch.summary());
  cov_counters(bench, summary);
  if (watch.records.size() != summary.complete + summary.truncated)
    fail(num(watch.records.size()) + " records placed, " + num(summary.complete + summary.truncated) +
         " matched to the model");
  if (summary.complete < kClosing) fail("only " + num(summary.complete) + " complete records");
  require_moments(watch, {Moment::header, Moment::mid_burst, Moment::between_bursts, Moment::before_status});
  if (watch.crossed() < kClosing / 2 || watch.moved() < kClosing / 2) fail("too few records met a rewrite");
}

// STATS_BASE rewritten while statistics records are on the bus
QH_TEST(stats_base_rewrite, 900000) {
  CovBench bench(h);
  StatsBench stats(h, bench, kStatsBase);
  stats.program_base();
  plain_stream(h, bench);
  PlacementWatch watch(h, {{&kStatistics, kStatsBase}});
  h.memory.set_stalls({0, 0.1, 0.2, 0, 0.3});

  stats.write_period(1);
  watch.rewriting = 0;
  bench.start(SourceRate::full, 160);
  bench.finish(4000);
  watch.rewriting.reset();
  h.memory.set_stalls({});
  h.step(2000);
  watch.finish_checks();

  const StatsCheck summary = stats.check(true);
  h.log("statistics " + watch.summary());
  if (watch.records.size() != summary.records)
    fail(num(watch.records.size()) + " records placed, " + num(summary.records) + " checked");
  if (summary.records < 140) fail("only " + num(summary.records) + " records checked");
  require_moments(watch, {Moment::header, Moment::mid_burst, Moment::between_bursts, Moment::before_status});
  if (watch.crossed() < 60 || watch.moved() < 60) fail("too few records met a rewrite");
  stats.check_counter_reads();
}

// low bits written to both bases read back as zero and move no record
QH_TEST(export_base_alignment, 350000) {
  const uint64_t export_base = (0x40ull + h.rng()() % 0x80) << 32 | (uint32_t(h.rng()()) | 0x1000u);
  const uint64_t stats_base = (0x40ull + h.rng()() % 0x80) << 32 | (uint32_t(h.rng()()) | 0x800u);
  const uint64_t export_aligned = export_base & ~uint64_t(8191), stats_aligned = stats_base & ~uint64_t(4095);

  CovBench bench(h);
  StatsBench stats(h, bench, stats_aligned);
  cov_setup(bench, 89, 2);
  h.axil.write(QH_STATS_BASE_LO, uint32_t(stats_base));
  h.axil.write(QH_STATS_BASE_HI, uint32_t(stats_base >> 32));
  bench.export_setup(export_aligned, 0x3, 1);
  h.axil.write(QH_EXPORT_BASE_LO, uint32_t(export_base));
  h.log("EXPORT_BASE written " + hex(export_base) + ", STATS_BASE written " + hex(stats_base));

  struct Readback { uint32_t address; uint32_t want; const char* name; } readbacks[] = {
      {QH_EXPORT_BASE_LO, uint32_t(export_aligned), "EXPORT_BASE_LO"},
      {QH_EXPORT_BASE_HI, uint32_t(export_aligned >> 32), "EXPORT_BASE_HI"},
      {QH_STATS_BASE_LO, uint32_t(stats_aligned), "STATS_BASE_LO"},
      {QH_STATS_BASE_HI, uint32_t(stats_aligned >> 32), "STATS_BASE_HI"},
  };
  std::string wrong;
  for (const Readback& readback : readbacks) {
    const uint32_t seen = h.axil.read(readback.address);
    if (seen != readback.want) wrong += std::string(" ") + readback.name + " " + hex(seen) + " (expected " + hex(readback.want) + ")";
  }
  if (!wrong.empty()) fail("base read back with low bits:" + wrong);

  // statistics records in the first spectra, covariance records of slots 0 and 1 after the first
  // window, and the spectra between them cut after channel 0
  bench.enable(true);
  PlacementWatch watch(h, {{&kCovariance, export_aligned}, {&kStatistics, stats_aligned}});
  stats_stream(h, bench, stats, 1024 + 32 + 4);
  watch.finish_checks();

  const StatsCheck checked = stats.check(false);
  const RecordSummary summary = bench.check_records(true);
  cov_counters(bench, summary);
  h.log(num(watch.count(kCovariance)) + " covariance records at " + hex(export_aligned) + ", " +
        num(watch.count(kStatistics)) + " statistics records at " + hex(stats_aligned));
  if (checked.records < 10 || watch.count(kStatistics) != checked.records)
    fail(num(checked.records) + " statistics records checked, " + num(watch.count(kStatistics)) + " placed");
  if (summary.complete != 2 || watch.count(kCovariance) != 2)
    fail(num(summary.complete) + " covariance records matched, " + num(watch.count(kCovariance)) + " placed, expected 2");
}

// Covariance records of slots 0 to 3 from an EXPORT_BASE one to three records below a 4 GB line, so that
// the later slots' records lie above it, and statistics records in the last 4 KB of the address space.
QH_TEST(export_base_4gb_line, 400000) {
  const uint64_t line = (1 + h.rng()() % 0xfe) << 32;
  const unsigned below = 1 + unsigned(h.rng()() % 3);
  const uint64_t export_base = line - below * qh_model::kRecordStride;
  const uint64_t stats_base = kAddressTop - 4096;
  h.log("EXPORT_BASE " + hex(export_base) + " with " + num(below) + " records below the line " + hex(line) +
        ", STATS_BASE " + hex(stats_base));

  CovBench bench(h);
  StatsBench stats(h, bench, stats_base);
  cov_setup(bench, 97, 4);
  stats.program_base();
  bench.export_setup(export_base, 0xf, 1);
  bench.enable(true);
  PlacementWatch watch(h, {{&kCovariance, export_base}, {&kStatistics, stats_base}});
  std::vector<std::pair<unsigned, uint64_t>> headers;
  unsigned locked = 0;
  ScopedMonitor header_watch(h, [&](Harness& harness) {
    const Vqh_top& top = harness.top();
    locked += (top.m_axi_awvalid && top.m_axi_awlock) || (top.m_axi_arvalid && top.m_axi_arlock);
    if (top.m_axi_awvalid && top.m_axi_awready && top.m_axi_awaddr >= export_base &&
        top.m_axi_awaddr < export_base + 4 * qh_model::kRecordStride &&
        (top.m_axi_awaddr - export_base) % qh_model::kRecordStride == 0)
      headers.push_back({unsigned((top.m_axi_awaddr - export_base) / qh_model::kRecordStride), top.m_axi_awaddr});
  });

  stats_stream(h, bench, stats, 1024 + 3 * 32 + 4);
  watch.finish_checks();
  header_watch.stop();

  const StatsCheck checked = stats.check(false);
  const RecordSummary summary = bench.check_records(true);
  cov_counters(bench, summary);
  for (const auto& [slot, address] : headers) h.log("slot " + num(slot) + " header at " + hex(address));
  if (locked) fail("AWLOCK or ARLOCK set in " + num(locked) + " cycles of a valid address");
  if (checked.records < 10 || watch.count(kStatistics) != checked.records)
    fail(num(checked.records) + " statistics records checked, " + num(watch.count(kStatistics)) + " placed");
  if (summary.complete != 4 || watch.count(kCovariance) != 4 || headers.size() != 4)
    fail(num(summary.complete) + " covariance records matched, " + num(watch.count(kCovariance)) + " placed, " +
         num(headers.size()) + " headers at their slot offsets, expected 4");
}
