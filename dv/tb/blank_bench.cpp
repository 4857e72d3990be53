#include "blank_bench.h"

#include <cstdio>
#include <random>

#include "Vqh_top.h"
#include "qh_regs.h"

namespace qh {

qh_model::BlankConfig enabled_blanking(unsigned threshold, unsigned hold) {
  qh_model::BlankConfig config;
  config.enable = true;
  config.threshold = threshold;
  config.hold = hold;
  return config;
}

void write_blank(CovBench& bench, const qh_model::BlankConfig& config) { bench.blank(config); }

BlankCounts check_blank_counters(CovBench& bench) {
  Harness& h = bench.h;
  const qh_model::Counters& want = bench.model.counters();
  BlankCounts seen;
  seen.blanked = h.axil.read(QH_CNT_BLANKED);
  seen.reseeds = h.axil.read(QH_CNT_BLANK_RESEEDS);
  seen.outcome_blanked = h.axil.read(QH_CNT_OUTCOME_BLANKED);
  h.log("CNT_BLANKED " + num(seen.blanked) + ", CNT_BLANK_RESEEDS " + num(seen.reseeds) + ", CNT_OUTCOME_BLANKED " +
        num(seen.outcome_blanked) + "; model " + num(want.snapshots_blanked) + ", " + num(want.blank_reseeds) + ", " +
        num(want.blanked));
  if (seen.blanked != want.snapshots_blanked || seen.reseeds != want.blank_reseeds || seen.outcome_blanked != want.blanked)
    fail("blanking counters differ from the model");
  return seen;
}

uint64_t logged(const CovBench& bench, qh_model::BlankDecision decision, uint64_t handshake) {
  uint64_t count = 0;
  for (const BlankSeen& seen : bench.blank_log)
    count += seen.decision == decision && seen.cycle + kBlankCounterDelay <= handshake;
  return count;
}

CounterWatch::CounterWatch(CovBench& bench, uint64_t interval) : bench_(bench), interval_(interval) {
  monitor_.emplace(bench.h, [this](Harness& h) { sample(h); });
}

void CounterWatch::sample(Harness& h) {
  Vqh_top& top = h.top();
  if (active_) {
    Read& read = reads_[*active_];
    if (read.handshake == kNever && top.s_axil_arvalid && top.s_axil_arready && top.s_axil_araddr == read.address)
      read.handshake = h.cycle();
    // the answer is taken from the port, because another monitor may start a read in the same cycle
    else if (read.handshake != kNever && top.s_axil_rvalid && top.s_axil_rready) {
      read.value = top.s_axil_rdata;
      active_.reset();
    }
    return;
  }
  // a read started by the test or the bench itself is left to finish first
  if (h.axil.read_busy() || h.cycle() < next_) return;
  const uint32_t address = toggle_ ? QH_CNT_BLANK_RESEEDS : QH_CNT_BLANKED;
  toggle_ = !toggle_;
  h.axil.start_read(address);
  reads_.push_back({address, kNever, 0});
  active_ = reads_.size() - 1;
  next_ = h.cycle() + interval_;
}

size_t CounterWatch::check() {
  bench_.pump();
  size_t checked = 0;
  for (const Read& read : reads_) {
    if (read.handshake == kNever || (active_ && &read == &reads_[*active_])) continue;
    const qh_model::BlankDecision decision =
        read.address == QH_CNT_BLANKED ? qh_model::BlankDecision::blanked : qh_model::BlankDecision::reseeded;
    const uint64_t want = logged(bench_, decision, read.handshake);
    if (read.value != want)
      fail(std::string(read.address == QH_CNT_BLANKED ? "CNT_BLANKED" : "CNT_BLANK_RESEEDS") + " read with its handshake in cycle " +
           num(read.handshake) + " returned " + num(read.value) + ", the model's decisions give " + num(want));
    ++checked;
  }
  bench_.h.log("counter watch: " + num(checked) + " reads of CNT_BLANKED and CNT_BLANK_RESEEDS as modelled");
  return checked;
}

TimedWrite::TimedWrite(CovBench& bench, uint32_t address, uint32_t data, uint64_t effect, uint64_t seen_from,
                       std::function<void(qh_model::CovModel&)> model, std::function<void()> also)
    : bench_(bench),
      address_(address),
      data_(data),
      effect_(effect),
      seen_from_(seen_from),
      model_(std::move(model)),
      also_(std::move(also)),
      monitor_(bench.h, [this](Harness& h) {
        Vqh_top& top = h.top();
        const uint64_t now = h.cycle();
        if (now + 4 == effect_) {
          if (h.axil.write_busy()) fail("timed write of " + hex(address_) + ": the write port is busy");
          h.axil.start_write(address_, data_, WriteOrder::together);
        }
        if (now + 3 == effect_ && top.s_axil_awvalid && top.s_axil_awready && top.s_axil_wvalid && top.s_axil_wready)
          handshake_ = now;
        if (now + 1 == seen_from_ && !queued_) {
          queued_ = true;
          if (model_) bench_.host_event(model_);
          if (also_) also_();
        }
      }) {
  if (effect < bench.h.cycle() + 5) fail("timed write of " + hex(address) + " planned too late");
}

void TimedWrite::check() const {
  if (handshake_ == kNever)
    fail("timed write of " + hex(address_) + " was not taken in cycle " + num(effect_ - 3));
  if (bench_.h.axil.last_write_resp() != AxiResp::okay) fail("timed write of " + hex(address_) + " was refused");
}

TimedRead::TimedRead(Harness& h, uint32_t address, uint64_t handshake)
    : address_(address), planned_(handshake), monitor_(h, [this](Harness& harness) {
        Vqh_top& top = harness.top();
        const uint64_t now = harness.cycle();
        if (now + 1 == planned_) {
          if (harness.axil.read_busy()) fail("timed read of " + hex(address_) + ": the read port is busy");
          harness.axil.start_read(address_);
        }
        if (handshake_ == kNever && top.s_axil_arvalid && top.s_axil_arready && top.s_axil_araddr == address_)
          handshake_ = now;
        else if (handshake_ != kNever && !value_ && top.s_axil_rvalid && top.s_axil_rready)
          value_ = top.s_axil_rdata;
      }) {
  if (handshake < h.cycle() + 2) fail("timed read of " + hex(address) + " planned too late");
}

uint32_t TimedRead::value() const {
  if (handshake_ != planned_)
    fail("timed read of " + hex(address_) + " taken in cycle " + num(handshake_) + ", planned " + num(planned_));
  if (!value_) fail("timed read of " + hex(address_) + " not answered");
  return *value_;
}

SosGate::SosGate(Harness& h) : h_(h) {
  h.source.sos_gate = [this](Harness& harness) { return harness.cycle() >= open_at_; };
}

SosGate::~SosGate() { h_.source.sos_gate = nullptr; }

void SosGate::hold(uint64_t max_cycles) {
  open_at_ = kNever;
  const bool stopped = h_.wait(
      [&] {
        const InBeat* front = h_.source.front();
        return front && front->sos && front->channel == 0 && h_.cycle() > h_.source.last_accept_cycle() + 16;
      },
      max_cycles);
  if (!stopped) fail("the source did not reach an sos to hold");
}

void report(Harness& h, const std::string& name, double value, const std::string& note) {
  std::printf("MEASURED %s %g printed%s%s\n", name.c_str(), value, note.empty() ? "" : ", ", note.c_str());
  std::fflush(stdout);
}

Vector noise_vector(uint64_t seed, uint64_t spectrum, unsigned channel, int amplitude) {
  std::mt19937_64 rng(seed * 0x9e3779b97f4a7c15ull ^ (spectrum << 8 | channel));
  std::uniform_int_distribution<int> part(-amplitude, amplitude);
  Vector x;
  for (Complex& sample : x) sample = {part(rng), part(rng)};
  return x;
}

Vector flat_vector(int re, int im) {
  Vector x;
  x.fill({re, im});
  return x;
}

}  // namespace qh
