#include "harness.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <set>

#include "Vqh_top.h"
#include "qh_regs.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace qh {

void fail(const std::string& reason) { throw TestFailure(reason); }

void require(bool condition, const std::string& reason) {
  if (!condition) fail(reason);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// stream source

void StreamSource::set_rate(SourceRate rate, double duty) {
  rate_ = rate;
  duty_ = duty;
}

void StreamSource::push(const InBeat& beat) { queue_.push_back(beat); }

void StreamSource::push(const std::vector<InBeat>& beats) {
  queue_.insert(queue_.end(), beats.begin(), beats.end());
}

void StreamSource::push_spectrum(const Spectrum& spectrum) { push(spectrum_beats(spectrum)); }

void StreamSource::set_feeder(std::function<bool(StreamSource&)> feeder, size_t low_water) {
  feeder_ = std::move(feeder);
  low_water_ = low_water;
}

void StreamSource::pause(bool paused) { paused_ = paused; }

void StreamSource::clear() {
  valid_ = false;
  phase_ = 0;
}

void StreamSource::drive(Harness& harness) {
  if (feeder_ && queue_.size() < low_water_ && !feeder_(*this)) feeder_ = nullptr;
  ++phase_;
  const bool gated = sos_gate && !queue_.empty() && queue_.front().sos && queue_.front().channel == 0;
  if (!valid_ && !paused_ && !queue_.empty() && gated) {
    // the gate alone times an sos beat, so that a test can place a boundary on an exact cycle
    valid_ = sos_gate(harness);
  } else if (!valid_ && !paused_ && !queue_.empty()) {
    switch (rate_) {
      case SourceRate::full: valid_ = true; break;
      case SourceRate::nominal_regular: valid_ = (phase_ % 3) != 0; break;
      case SourceRate::nominal_random: valid_ = harness.uniform() < 2.0 / 3.0; break;
      case SourceRate::duty: valid_ = harness.uniform() < duty_; break;
    }
  }
  Vqh_top& top = harness.top();
  top.s_axis_tvalid = valid_;
  const InBeat beat = valid_ ? queue_.front() : InBeat{};
  for (unsigned w = 0; w < 4; ++w) top.s_axis_tdata[w] = beat.data[w];
  top.s_axis_tuser = beat.user();
}

void StreamSource::sample(Harness& harness) {
  Vqh_top& top = harness.top();
  if (!top.s_axis_tready) fail("s_axis_tready low out of reset at cycle " + std::to_string(harness.cycle()));
  if (!valid_) return;
  InBeat beat = queue_.front();
  queue_.pop_front();
  valid_ = false;
  ++accepted_;
  last_accept_cycle_ = harness.cycle();
  IngestEvent event = harness.model.accept(beat);
  while (!harness.model.finished.empty()) {
    harness.checker.expect(std::move(harness.model.finished.front()));
    harness.model.finished.pop_front();
  }
  if (on_accept) on_accept(beat, event);
}

// stream sink

void StreamSink::set_always_ready() { mode_ = Mode::always; }

void StreamSink::set_duty(double duty) {
  mode_ = Mode::duty;
  duty_ = duty;
}

void StreamSink::set_bursts(double duty, unsigned max_low) {
  mode_ = Mode::bursts;
  duty_ = duty;
  max_low_ = std::max(1u, max_low);
  low_left_ = high_left_ = 0;
}

void StreamSink::stall(bool stalled) { stalled_ = stalled; }

void StreamSink::clear() {
  current_ = OutSpectrum{};
  held_valid_ = false;
  ready_ = false;
}

void StreamSink::drive(Harness& harness) {
  switch (mode_) {
    case Mode::always: ready_ = true; break;
    case Mode::duty: ready_ = harness.uniform() < duty_; break;
    case Mode::bursts:
      // each low burst is followed by the high run that keeps the duty exact
      if (low_left_ == 0 && high_left_ == 0) {
        low_left_ = 1 + unsigned(harness.rng()() % max_low_);
        high_left_ = unsigned(low_left_ * duty_ / (1.0 - duty_) + 0.5);
      }
      if (high_left_ > 0) {
        ready_ = true;
        --high_left_;
      } else {
        ready_ = false;
        --low_left_;
      }
      break;
  }
  if (stalled_) ready_ = false;
  harness.top().m_axis_tready = ready_;
}

void StreamSink::sample(Harness& harness) {
  Vqh_top& top = harness.top();
  bool valid = top.m_axis_tvalid;
  uint64_t data = top.m_axis_tdata;
  unsigned user = top.m_axis_tuser;
  bool last = top.m_axis_tlast;

  // a beat offered must stay until taken
  if (held_valid_) {
    if (!valid || data != held_data_ || user != held_user_ || last != held_last_)
      fail("m_axis beat changed before it was accepted at cycle " + std::to_string(harness.cycle()));
  }
  held_valid_ = valid && !ready_;
  held_data_ = data;
  held_user_ = user;
  held_last_ = last;
  if (!valid || !ready_) return;

  ++beats_;
  if (current_.beats.empty()) {
    current_.drop_flag = user & 1;
    current_.first_cycle = harness.cycle();
  } else if (user & 1) {
    fail("m_axis drop flag on beat " + std::to_string(current_.beats.size()) + " of a spectrum");
  }
  if ((user & 2) && !last) fail("m_axis error flag without tlast");
  current_.beats.push_back(data);
  if (current_.beats.size() > kOutBeatsPerSpectrum)
    fail("m_axis spectrum longer than 1024 beats without tlast");
  if (last) {
    current_.error_flag = user & 2;
    current_.last_cycle = harness.cycle();
    ++spectra_;
    delivered.push_back(std::move(current_));
    current_ = OutSpectrum{};
  }
}

// axi4-lite master

void AxilMaster::start_read(uint32_t address) {
  require(!read_.active, "axil read started while one is outstanding");
  read_ = Read{};
  read_.active = true;
  read_.address = address;
  read_.start_cycle = harness_.cycle();
  read_.serial = ++reads_started_;
}

void AxilMaster::start_write(uint32_t address, uint32_t data, WriteOrder order, unsigned skew) {
  require(!write_.active, "axil write started while one is outstanding");
  write_ = Write{};
  write_.active = true;
  write_.address = address;
  write_.data = data;
  write_.order = order;
  write_.skew = skew;
  write_.start_cycle = harness_.cycle();
}

AxiResp AxilMaster::read_resp(uint32_t address, uint32_t* data) {
  while (read_.active) harness_.step();
  start_read(address);
  const uint64_t serial = read_.serial;
  while (read_.active && read_.serial == serial) harness_.step();
  const Read& done = finished_.serial == serial ? finished_ : read_;
  if (data) *data = done.data;
  return done.resp;
}

AxiResp AxilMaster::write_resp(uint32_t address, uint32_t data) {
  while (write_.active) harness_.step();
  // address and data in a random order, so that every test exercises all three
  uint64_t pick = harness_.rng()();
  start_write(address, data, WriteOrder(pick % 3), unsigned(pick >> 8) % 4);
  while (write_.active) harness_.step();
  return write_.resp;
}

uint32_t AxilMaster::read(uint32_t address, AxiResp expect) {
  uint32_t data = 0;
  AxiResp resp = read_resp(address, &data);
  if (resp != expect)
    fail("axil read " + hex(address) + " answered resp " + std::to_string(unsigned(resp)) +
         ", expected " + std::to_string(unsigned(expect)));
  return data;
}

void AxilMaster::write(uint32_t address, uint32_t data, AxiResp expect) {
  AxiResp resp = write_resp(address, data);
  if (resp != expect)
    fail("axil write " + hex(address) + " answered resp " + std::to_string(unsigned(resp)) +
         ", expected " + std::to_string(unsigned(expect)));
}

void AxilMaster::clear() {
  read_.active = false;
  write_.active = false;
}

void AxilMaster::drive(Harness& harness) {
  Vqh_top& top = harness.top();
  bool aw = false, w = false;
  if (write_.active) {
    uint64_t age = harness.cycle() - write_.start_cycle;
    switch (write_.order) {
      case WriteOrder::together:
        aw = !write_.addr_done;
        w = !write_.data_done;
        break;
      case WriteOrder::address_first:
        aw = !write_.addr_done;
        w = write_.addr_done && !write_.data_done && age >= write_.skew;
        break;
      case WriteOrder::data_first:
        w = !write_.data_done;
        aw = write_.data_done && !write_.addr_done && age >= write_.skew;
        break;
    }
  }
  top.s_axil_awvalid = aw;
  top.s_axil_awaddr = aw ? write_.address : 0;
  top.s_axil_awprot = 0;
  top.s_axil_wvalid = w;
  top.s_axil_wdata = w ? write_.data : 0;
  top.s_axil_wstrb = w ? 0xf : 0;
  bready_ = response_duty_ >= 1.0 || harness.uniform() < response_duty_;
  top.s_axil_bready = bready_;

  bool ar = read_.active && !read_.addr_done;
  top.s_axil_arvalid = ar;
  top.s_axil_araddr = ar ? read_.address : 0;
  top.s_axil_arprot = 0;
  rready_ = response_duty_ >= 1.0 || harness.uniform() < response_duty_;
  top.s_axil_rready = rready_;
}

void AxilMaster::sample(Harness& harness) {
  Vqh_top& top = harness.top();
  if (top.s_axil_bvalid && !write_.active) fail("axil bvalid with no write outstanding");
  if (top.s_axil_rvalid && !read_.active) fail("axil rvalid with no read outstanding");

  if (write_.active) {
    if (top.s_axil_bvalid && !(write_.addr_done && write_.data_done) &&
        !(top.s_axil_awvalid && top.s_axil_awready && top.s_axil_wvalid && top.s_axil_wready))
      fail("axil bvalid before address and data were both accepted");
    if (top.s_axil_awvalid && top.s_axil_awready) write_.addr_done = true;
    if (top.s_axil_wvalid && top.s_axil_wready) write_.data_done = true;
    if (top.s_axil_bvalid && bready_) {
      write_.resp = AxiResp(top.s_axil_bresp);
      write_.active = false;
    }
  }
  if (read_.active) {
    if (top.s_axil_rvalid && !read_.addr_done) fail("axil rvalid before the address was accepted");
    if (top.s_axil_arvalid && top.s_axil_arready) read_.addr_done = true;
    else if (top.s_axil_rvalid && rready_) {
      read_.data = top.s_axil_rdata;
      read_.resp = AxiResp(top.s_axil_rresp);
      read_.done_cycle = harness.cycle();
      read_.active = false;
      finished_ = read_;
    }
  }
}

// axi4 slave memory

static constexpr uint64_t kPage = 4096;

void AxiMemory::write(uint64_t address, const void* bytes, size_t length) {
  const uint8_t* source = static_cast<const uint8_t*>(bytes);
  for (size_t n = 0; n < length; ++n) {
    auto& page = pages_[(address + n) / kPage];
    if (page.empty()) page.assign(kPage, 0);
    page[(address + n) % kPage] = source[n];
  }
}

void AxiMemory::read(uint64_t address, void* bytes, size_t length) const {
  uint8_t* target = static_cast<uint8_t*>(bytes);
  for (size_t n = 0; n < length; ++n) {
    auto it = pages_.find((address + n) / kPage);
    target[n] = (it == pages_.end()) ? 0 : it->second[(address + n) % kPage];
  }
}

uint64_t AxiMemory::read64(uint64_t address) const {
  uint64_t value;
  read(address, &value, 8);
  return value;
}

uint32_t AxiMemory::read32(uint64_t address) const {
  uint32_t value;
  read(address, &value, 4);
  return value;
}

void AxiMemory::inject_read_error(uint64_t address, uint64_t length, AxiResp resp) {
  read_errors_.push_back({address, length, resp});
}

void AxiMemory::inject_write_error(uint64_t nth, AxiResp resp) {
  write_errors_[write_count_ + nth] = resp;
}

void AxiMemory::clear_errors() {
  read_errors_.clear();
  write_errors_.clear();
}

void AxiMemory::clear() {
  reads_.clear();
  write_addresses_.clear();
  write_responses_.clear();
  early_data_.clear();
  early_last_.clear();
  arready_ = awready_ = wready_ = rvalid_ = bvalid_ = false;
  prev_arvalid_ = prev_awvalid_ = prev_wvalid_ = false;
}

void AxiMemory::check_burst(Harness& harness, const char* channel, uint64_t address, unsigned len,
                            unsigned size, unsigned burst) {
  std::string where = std::string("m_axi ") + channel + " at " + hex(address) + " cycle " +
                      std::to_string(harness.cycle()) + ": ";
  if (len > 15) fail(where + "burst of " + std::to_string(len + 1) + " beats");
  if (size != 3) fail(where + "size " + std::to_string(size) + ", expected 8-byte beats");
  if (burst != 1) fail(where + "burst type " + std::to_string(burst) + ", expected INCR");
  if (address % 8) fail(where + "unaligned address");
  if (address / kPage != (address + 8 * (len + 1) - 1) / kPage) fail(where + "burst crosses 4 KB");
}

void AxiMemory::drive(Harness& harness) {
  Vqh_top& top = harness.top();

  if (arready_hold_) --arready_hold_;
  if (awready_hold_) --awready_hold_;
  arready_ = !arready_hold_ && harness.uniform() >= stalls_.ar;
  awready_ = !awready_hold_ && harness.uniform() >= stalls_.aw;
  wready_ = harness.uniform() >= stalls_.w;
  top.m_axi_arready = arready_;
  top.m_axi_awready = awready_;
  top.m_axi_wready = wready_;

  // read data, held once offered
  if (!rvalid_ && !reads_.empty()) rvalid_ = harness.uniform() >= stalls_.r;
  if (rvalid_) {
    const ReadBurst& burst = reads_.front();
    uint64_t address = burst.address + 8 * burst.done;
    AxiResp resp = AxiResp::okay;
    for (const ReadError& error : read_errors_)
      if (address < error.address + error.length && error.address < address + 8) resp = error.resp;
    top.m_axi_rvalid = 1;
    top.m_axi_rid = burst.id;
    top.m_axi_rdata = read64(address);
    top.m_axi_rresp = unsigned(resp);
    top.m_axi_rlast = burst.done + 1 == burst.beats;
  } else {
    top.m_axi_rvalid = 0;
    top.m_axi_rid = 0;
    top.m_axi_rdata = 0;
    top.m_axi_rresp = 0;
    top.m_axi_rlast = 0;
  }

  if (!bvalid_ && !write_responses_.empty()) {
    const bool offered = harness.uniform() >= stalls_.b;
    bvalid_ = offered && (!response_gate || response_gate(write_responses_.front()));
  }
  if (bvalid_) {
    const WriteBurst& burst = write_responses_.front();
    top.m_axi_bvalid = 1;
    top.m_axi_bid = burst.id;
    auto error = write_errors_.find(burst.sequence);
    top.m_axi_bresp = error == write_errors_.end() ? 0 : unsigned(error->second);
  } else {
    top.m_axi_bvalid = 0;
    top.m_axi_bid = 0;
    top.m_axi_bresp = 0;
  }
}

void AxiMemory::sample(Harness& harness) {
  Vqh_top& top = harness.top();
  std::string when = " at cycle " + std::to_string(harness.cycle());

  // address and data held until accepted
  uint64_t ar_ctl = (uint64_t(top.m_axi_arid) << 32) | (uint64_t(top.m_axi_arlen) << 16) |
                    (uint64_t(top.m_axi_arsize) << 8) | top.m_axi_arburst;
  uint64_t aw_ctl = (uint64_t(top.m_axi_awid) << 32) | (uint64_t(top.m_axi_awlen) << 16) |
                    (uint64_t(top.m_axi_awsize) << 8) | top.m_axi_awburst;
  uint64_t w_word = top.m_axi_wdata ^ (uint64_t(top.m_axi_wstrb) << 56) ^ (uint64_t(top.m_axi_wlast) << 55);
  if (prev_arvalid_ && !prev_arready_ && (!top.m_axi_arvalid || top.m_axi_araddr != prev_ar_ || ar_ctl != prev_ar_ctl_))
    fail("m_axi arvalid or its payload dropped before arready" + when);
  if (prev_awvalid_ && !prev_awready_ && (!top.m_axi_awvalid || top.m_axi_awaddr != prev_aw_ || aw_ctl != prev_aw_ctl_))
    fail("m_axi awvalid or its payload dropped before awready" + when);
  if (prev_wvalid_ && !prev_wready_ && (!top.m_axi_wvalid || w_word != prev_w_))
    fail("m_axi wvalid or its payload dropped before wready" + when);
  prev_arvalid_ = top.m_axi_arvalid;
  prev_arready_ = arready_;
  prev_ar_ = top.m_axi_araddr;
  prev_ar_ctl_ = ar_ctl;
  prev_awvalid_ = top.m_axi_awvalid;
  prev_awready_ = awready_;
  prev_aw_ = top.m_axi_awaddr;
  prev_aw_ctl_ = aw_ctl;
  prev_wvalid_ = top.m_axi_wvalid;
  prev_wready_ = wready_;
  prev_w_ = w_word;

  // read address
  if (top.m_axi_arvalid && arready_) {
    uint64_t address = top.m_axi_araddr;
    unsigned len = top.m_axi_arlen;
    check_burst(harness, "read", address, len, top.m_axi_arsize, top.m_axi_arburst);
    if (top.m_axi_arid != 0) fail("m_axi read with id " + std::to_string(top.m_axi_arid) + when);
    reads_.push_back({unsigned(top.m_axi_arid), address, len + 1, 0});
    ++read_bursts_;
    if (on_read) on_read(top.m_axi_arid, address, len + 1);
  }

  // read data
  if (rvalid_ && top.m_axi_rready) {
    ReadBurst& burst = reads_.front();
    ++read_beats_;
    if (++burst.done == burst.beats) reads_.pop_front();
    rvalid_ = false;
  }

  // write address
  if (top.m_axi_awvalid && awready_) {
    WriteBurst burst;
    burst.id = top.m_axi_awid;
    burst.address = top.m_axi_awaddr;
    burst.beats = unsigned(top.m_axi_awlen) + 1;
    burst.address_cycle = harness.cycle();
    burst.sequence = write_count_++;
    check_burst(harness, "write", burst.address, top.m_axi_awlen, top.m_axi_awsize, top.m_axi_awburst);
    if (burst.id != 1) fail("m_axi write with id " + std::to_string(burst.id) + when);
    ++write_bursts_;
    write_addresses_.push_back(burst);
  }

  // write data, which may run ahead of its address
  if (top.m_axi_wvalid && wready_) {
    early_data_.push_back({top.m_axi_wdata, uint8_t(top.m_axi_wstrb)});
    early_last_.push_back(top.m_axi_wlast);
  }
  while (!write_addresses_.empty() && !early_data_.empty()) {
    WriteBurst& burst = write_addresses_.front();
    auto [data, strobe] = early_data_.front();
    bool last = early_last_.front();
    early_data_.pop_front();
    early_last_.pop_front();
    uint64_t address = burst.address + 8 * burst.data.size();
    for (unsigned n = 0; n < 8; ++n)
      if (strobe >> n & 1) {
        uint8_t byte = uint8_t(data >> (8 * n));
        write(address + n, &byte, 1);
      }
    // records are whole 64-bit words, so a beat is either written or masked off
    if (strobe != 0xff && strobe != 0x00)
      fail("m_axi write beat " + std::to_string(burst.data.size()) + " of the burst at " + hex(burst.address) +
           " with strobes " + hex(strobe) + when);
    burst.data.push_back(data);
    burst.strobes.push_back(strobe);
    bool should_be_last = burst.data.size() == burst.beats;
    if (last != should_be_last)
      fail("m_axi wlast " + std::string(last ? "on" : "missing from") + " beat " +
           std::to_string(burst.data.size() - 1) + " of a " + std::to_string(burst.beats) + "-beat burst" + when);
    if (should_be_last) {
      write_responses_.push_back(std::move(burst));
      write_addresses_.pop_front();
    }
  }
  if (early_data_.size() > 64) fail("m_axi write data far ahead of its address" + when);

  // write response
  if (bvalid_ && top.m_axi_bready) {
    WriteBurst burst = std::move(write_responses_.front());
    write_responses_.pop_front();
    bvalid_ = false;
    auto error = write_errors_.find(burst.sequence);
    if (error != write_errors_.end()) burst.resp = error->second;
    write_errors_.erase(burst.sequence);
    burst.response_cycle = harness.cycle();
    if (on_write) on_write(burst);
    if (keep_write_log) write_log.push_back(std::move(burst));
  }
}

// interrupt line

void IrqMonitor::sample(Harness& harness) {
  bool level = harness.top().irq;
  if (level && !level_) {
    ++rises_;
    last_rise_ = harness.cycle();
  }
  level_ = level;
}

// output check

bool BeamChecker::matches(Harness& harness, const ExpectedSpectrum& expected, const OutSpectrum& seen,
                          std::string* why, bool commit) {
  size_t beats = expected.channels.size() * kOutBeatsPerChannel;
  std::string name = "spectrum " + std::to_string(expected.index);
  if (seen.beats.size() != beats) {
    *why = name + ": " + std::to_string(seen.beats.size()) + " beats delivered, expected " + std::to_string(beats);
    return false;
  }
  if (seen.error_flag != expected.aborted) {
    *why = name + ": error flag " + std::to_string(seen.error_flag) + ", expected " + std::to_string(expected.aborted);
    return false;
  }
  std::vector<unsigned> chosen(expected.channels.size());
  for (unsigned c = 0; c < expected.channels.size(); ++c) {
    const auto& versions = harness.model.versions(c);
    unsigned floor = current_[c];
    for (unsigned v = floor; v < versions.size(); ++v)
      if (versions[v].required_from <= expected.index) floor = v;
    bool found = false;
    std::array<uint64_t, kOutBeatsPerChannel> want{};
    for (unsigned v = floor; v < versions.size() && !found; ++v) {
      if (versions[v].eligible_from > expected.index) continue;
      want = channel_output(versions[v].weights, expected.channels[c]);
      if (std::equal(want.begin(), want.end(), seen.beats.begin() + c * kOutBeatsPerChannel)) {
        chosen[c] = v;
        found = true;
      }
    }
    if (!found) {
      unsigned m = 0;
      while (m + 1 < kOutBeatsPerChannel && want[m] == seen.beats[c * kOutBeatsPerChannel + m]) ++m;
      *why = name + " channel " + std::to_string(c) + " beat " + std::to_string(m) + ": seen " +
             hex(seen.beats[c * kOutBeatsPerChannel + m]) + ", expected " + hex(want[m]) +
             " (weight versions " + std::to_string(floor) + " to " + std::to_string(versions.size() - 1) + ")";
      return false;
    }
  }
  if (commit)
    for (unsigned c = 0; c < chosen.size(); ++c) {
      const auto& versions = harness.model.versions(c);
      if (chosen[c] > current_[c]) {
        ++switches;
        switch_log.push_back({c, current_[c], chosen[c], expected.index, last_seen_[c]});
      }
      last_seen_[c] = expected.index;
      for (unsigned v = chosen[c] + 1; v < versions.size(); ++v)
        if (versions[v].eligible_from <= expected.index) {
          ++kept_old;
          break;
        }
      current_[c] = chosen[c];
      if (chosen[c] > 0 || harness.model.versions(c).size() > 1) ++version_use[{c, chosen[c]}];
    }
  return true;
}

// copies of one spectrum can each match a flagged delivery. Each match (place) is followed through the
// later deliveries, flagged ones included, as the set of expected spectra the latest delivery can be.
std::optional<size_t> BeamChecker::choose(Harness& harness, const std::vector<size_t>& places, bool final) {
  const std::deque<OutSpectrum>& delivered = harness.sink.delivered;
  std::map<size_t, std::set<size_t>> open;
  for (size_t place : places) open[place] = {place};
  std::map<std::pair<size_t, size_t>, bool> fits;
  auto fit = [&](size_t at, size_t d) {
    auto [entry, added] = fits.try_emplace({at, d}, false);
    std::string ignored;
    if (added) entry->second = matches(harness, expected_[at], delivered[d], &ignored, false);
    return entry->second;
  };

  // places with the same positions are never told apart by later deliveries, and the latest is taken
  auto settled = [&]() -> std::optional<size_t> {
    for (const auto& [place, positions] : open)
      if (positions != open.begin()->second) return std::nullopt;
    return open.rbegin()->first;
  };

  for (size_t d = 1; d < delivered.size(); ++d) {
    if (const std::optional<size_t> place = settled()) return place;
    const bool flag = delivered[d].drop_flag;
    std::map<size_t, std::set<size_t>> kept;
    for (const auto& [place, positions] : open)
      for (size_t at : positions) {
        unsigned skipped = 0, skipped_empty = 0;
        for (size_t next = at + 1; next < expected_.size(); ++next) {
          if (expected_[next].channels.empty()) {
            ++skipped_empty;
            continue;
          }
          if (((skipped > 0) == flag || (flag && skipped_empty > 0)) && fit(next, d)) kept[place].insert(next);
          if (!flag) break;
          ++skipped;
        }
      }
    // no place fits, so the earliest is taken and the check of this delivery reports it
    if (kept.empty()) return open.begin()->first;
    open = std::move(kept);
  }
  if (const std::optional<size_t> place = settled()) return place;
  if (!final) return std::nullopt;

  // with nothing more to come, the latest position leaves the fewest accepted spectra undelivered
  // (none after a drain), and the latest place among those that reach it is taken.
  size_t best = open.begin()->first, reach = 0;
  for (const auto& [place, positions] : open)
    if (*positions.rbegin() >= reach) {
      reach = *positions.rbegin();
      best = place;
    }
  return best;
}

void BeamChecker::check_pending(Harness& harness, bool final) {
  StreamSink& sink = harness.sink;
  if (!sink.check) return;
  while (!sink.delivered.empty()) {
    if (!final && sink.spectra() == undecided_at_) return;
    const OutSpectrum& seen = sink.delivered.front();

    // aborted spectra that wrote nothing leave nothing
    unsigned skipped = 0, skipped_empty = 0;
    size_t k = 0;
    std::string why;
    std::vector<size_t> found;
    for (; k < expected_.size(); ++k) {
      const ExpectedSpectrum& candidate = expected_[k];
      if (candidate.channels.empty()) {
        ++skipped_empty;
        continue;
      }
      std::string reason;
      if ((skipped > 0) == seen.drop_flag || (seen.drop_flag && skipped_empty > 0)) {
        if (matches(harness, candidate, seen, &reason, false))
          found.push_back(k);
        else if (why.empty())
          why = reason;
      }
      if (!seen.drop_flag) break;
      ++skipped;
    }
    if (found.empty() && !seen.drop_flag) {
      std::string ignored;
      for (size_t later = k + 1; later < expected_.size(); ++later)
        if (!expected_[later].channels.empty() && matches(harness, expected_[later], seen, &ignored, false)) {
          why = "spectrum " + std::to_string(expected_[later].index) + " delivered after " +
                std::to_string(expected_[later].index - expected_[0].index) + " missing spectra without the drop flag";
          break;
        }
    }
    if (found.empty()) {
      if (why.empty())
        why = seen.drop_flag ? "drop flag set but no later spectrum matches"
                             : "no spectrum accepted by ingest is waiting for output";
      fail("output " + std::to_string(matched_ + aborted_) + " at cycle " +
           std::to_string(seen.last_cycle) + ": " + why);
    }

    // several identical candidates wait for the next delivery
    k = found.front();
    if (found.size() > 1) {
      const std::optional<size_t> place = choose(harness, found, final);
      if (!place) {
        undecided_at_ = sink.spectra();
        return;
      }
      k = *place;
    }
    undecided_at_ = kNever;
    skipped = skipped_empty = 0;
    for (size_t n = 0; n < k; ++n) ++(expected_[n].channels.empty() ? skipped_empty : skipped);

    matches(harness, expected_[k], seen, &why, true);
    if (expected_[k].aborted) ++aborted_; else ++matched_;
    dropped_ += skipped;
    for (size_t n = 0; n < k; ++n)
      if (!expected_[n].channels.empty()) dropped_spectra.push_back(expected_[n].index);
    flagged_after_empty_ += seen.drop_flag && skipped == 0;
    for (size_t n = 0; n < k; ++n) dropped_aborted_ += expected_[n].aborted && !expected_[n].channels.empty();
    empty_aborts_ += skipped_empty;
    expected_.erase(expected_.begin(), expected_.begin() + k + 1);
    sink.delivered.pop_front();
  }
}

// weight ring

void WeightRing::adopt(uint64_t ring_base, unsigned entries, uint64_t data_base) {
  ring_base_ = ring_base;
  entries_ = entries;
  data_base_ = data_base;
  tail_ = 0;
  outstanding_.clear();
}

void WeightRing::setup(uint64_t ring_base, unsigned entries, uint64_t data_base) {
  adopt(ring_base, entries, data_base);
  harness_.axil.write(QH_RING_BASE_LO, uint32_t(ring_base));
  harness_.axil.write(QH_RING_BASE_HI, uint32_t(ring_base >> 32));
  harness_.axil.write(QH_RING_SIZE, entries);
}

void WeightRing::enable(bool on) {
  if (on) {
    tail_ = 0;
    head_ = 0;
    outstanding_.clear();
    harness_.axil.write(QH_RING_TAIL, 0);
  }
  harness_.axil.write(QH_RING_CONTROL, on ? QH_RING_CONTROL_ENABLE_MASK : 0);
}

// odd entries put their weight set across a 4 KB boundary
uint64_t WeightRing::data_address(unsigned entry) const {
  return data_base_ + uint64_t(entry) * 8192 + (entry % 2 ? 3592 : 0);
}

uint32_t WeightRing::head() {
  uint32_t head = harness_.axil.read(QH_RING_HEAD);
  require(head < entries_, "RING_HEAD " + std::to_string(head) + " outside a ring of " + std::to_string(entries_));
  while (head_ != head) {
    require(!outstanding_.empty(), "RING_HEAD moved past RING_TAIL");
    auto [channel, version] = outstanding_.front();
    outstanding_.pop_front();
    // the channel's next spectrum must run on the new set unless the projector may hold its lock
    if (!harness_.model.active_slot(channel))
      harness_.model.require_version(channel, version, harness_.model.spectrum_index() + 1);
    head_ = (head_ + 1) % entries_;
  }
  return head;
}

unsigned WeightRing::load(unsigned channel, const WeightSet& weights) {
  while ((tail_ + 1) % entries_ == head_) {
    harness_.step(64);
    head();
  }
  std::vector<uint8_t> bytes = weights.to_host();
  uint64_t address = data_address(tail_);
  harness_.memory.write(address, bytes.data(), bytes.size());
  Descriptor descriptor{address, channel};
  auto entry = descriptor.to_host();
  harness_.memory.write(ring_base_ + uint64_t(tail_) * kDescriptorBytes, entry.data(), entry.size());
  unsigned version = harness_.model.add_version(channel, weights, harness_.model.spectrum_index());
  outstanding_.push_back({channel, version});
  tail_ = (tail_ + 1) % entries_;
  harness_.axil.write(QH_RING_TAIL, tail_);
  return version;
}

void WeightRing::move_tail(unsigned tail) {
  take_tail(tail);
  harness_.axil.write(QH_RING_TAIL, tail_);
}

void WeightRing::take_tail(unsigned tail) {
  for (unsigned entry = tail_; entry != tail; entry = (entry + 1) % entries_) {
    std::array<uint8_t, kDescriptorBytes> bytes{};
    harness_.memory.read(descriptor_address(entry), bytes.data(), bytes.size());
    const Descriptor descriptor = Descriptor::from_host(bytes.data());
    std::vector<uint8_t> set(kWeightSetBytes);
    harness_.memory.read(descriptor.address & ~uint64_t(7), set.data(), set.size());
    const WeightSet weights = WeightSet::from_host(set.data());
    const unsigned version = harness_.model.add_version(descriptor.channel, weights, harness_.model.spectrum_index());
    outstanding_.push_back({descriptor.channel, version});
  }
  tail_ = tail;
}

bool WeightRing::wait_drained(uint64_t max_cycles) {
  uint64_t end = harness_.cycle() + max_cycles;
  while (head() != tail_) {
    if (harness_.cycle() >= end) return false;
    harness_.step(32);
  }
  return true;
}

// harness

Harness::Harness(const Options& options, int argc, char** argv)
    : axil(*this), ring(*this), options_(options), rng_(options.seed) {
  context_ = std::make_unique<VerilatedContext>();
  if (argc > 0) context_->commandArgs(argc, argv);
  context_->randReset(2);
  context_->randSeed(int(options.seed & 0x7fffffff));
  context_->fatalOnError(false);
#if VM_TRACE
  if (!options.trace.empty()) context_->traceEverOn(true);
#endif
  top_ = std::make_unique<Vqh_top>(context_.get());
#if VM_TRACE
  if (!options.trace.empty()) {
    trace_ = new VerilatedVcdC;
    top_->trace(trace_, 99);
    trace_->open(options.trace.c_str());
  }
#endif
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Harness::~Harness() {
  top_->final();
#if VM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
}

void Harness::log(const std::string& text) {
  std::printf("[%" PRIu64 "] %s\n", cycle_, text.c_str());
  std::fflush(stdout);
}

void Harness::measure(const std::string& name, double value, const std::string& target, bool met) {
  std::printf("MEASURED %s %g target %s %s\n", name.c_str(), value, target.c_str(), met ? "met" : "MISSED");
  std::fflush(stdout);
  if (!met) misses_.push_back(name);
}

void drive_reset_inputs(Vqh_top& t) {
  t.s_axis_tvalid = 0;
  t.m_axis_tready = 0;
  t.s_axil_awvalid = 0;
  t.s_axil_wvalid = 0;
  t.s_axil_bready = 0;
  t.s_axil_arvalid = 0;
  t.s_axil_rready = 0;
  t.m_axi_awready = 0;
  t.m_axi_wready = 0;
  t.m_axi_bvalid = 0;
  t.m_axi_arready = 0;
  t.m_axi_rvalid = 0;
}

std::vector<PortLevel> handshake_outputs(const Vqh_top& t) {
  return {
      {"s_axis_tready", bool(t.s_axis_tready)},   {"m_axis_tvalid", bool(t.m_axis_tvalid)},
      {"s_axil_awready", bool(t.s_axil_awready)}, {"s_axil_wready", bool(t.s_axil_wready)},
      {"s_axil_bvalid", bool(t.s_axil_bvalid)},   {"s_axil_arready", bool(t.s_axil_arready)},
      {"s_axil_rvalid", bool(t.s_axil_rvalid)},   {"m_axi_awvalid", bool(t.m_axi_awvalid)},
      {"m_axi_wvalid", bool(t.m_axi_wvalid)},     {"m_axi_bready", bool(t.m_axi_bready)},
      {"m_axi_arvalid", bool(t.m_axi_arvalid)},   {"m_axi_rready", bool(t.m_axi_rready)},
  };
}

void Harness::check_reset_outputs() {
  for (const PortLevel& output : handshake_outputs(*top_))
    if (output.value) fail(std::string(output.name) + " high during reset at cycle " + std::to_string(cycle_));
}

void Harness::tick() {
  Vqh_top& t = *top_;
  bool reset_now = in_reset_;

  // inputs for this cycle
  t.rst_n = !reset_now;
  if (reset_now) {
    if (reset_drive)
      reset_drive(*this);
    else
      drive_reset_inputs(t);
  } else {
    source.drive(*this);
    sink.drive(*this);
    axil.drive(*this);
    memory.drive(*this);
  }
  t.clk = 0;
  t.eval();
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_);
#endif

  // sample before the edge
  if (reset_now) {
    if (reset_monitor) reset_monitor(*this);
    if (reset_cycles_++ > 0) check_reset_outputs();
  } else {
    if (first_after_reset_) {
      first_after_reset_ = false;
      first_ready_ = {bool(t.s_axis_tready), bool(t.s_axil_awready), bool(t.s_axil_wready), bool(t.s_axil_arready)};
    }
    source.sample(*this);
    sink.sample(*this);
    axil.sample(*this);
    memory.sample(*this);
    irq.sample(*this);
    checker.check_pending(*this);
    for (auto& monitor : monitors) monitor(*this);
  }

  t.clk = 1;
  t.eval();
  if (context_->gotError() || context_->gotFinish())
    fail("simulation stopped (assertion or $finish) at cycle " + std::to_string(cycle_));
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_ + 1);
#endif
  ++cycle_;
  context_->timeInc(1);
  if (cycle_ >= watchdog_) fail("watchdog expired at cycle " + std::to_string(cycle_));
}

void Harness::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) tick();
}

void Harness::reset_asserted(bool low) {
  if (low && !in_reset_) {
    checker.check_pending(*this, true);
    in_reset_ = true;
    reset_cycles_ = 0;
    source.clear();
    sink.clear();
    axil.clear();
    memory.clear();
    irq.clear();
    checker.clear();
    model.reset();
  } else if (!low && in_reset_) {
    in_reset_ = false;
    first_after_reset_ = true;
  }
}

void Harness::reset(uint64_t cycles) {
  reset_asserted(true);
  step(cycles);
  reset_asserted(false);
}

bool Harness::wait(const std::function<bool()>& done, uint64_t max_cycles) {
  for (uint64_t n = 0; n < max_cycles; ++n) {
    if (done()) return true;
    step();
  }
  return done();
}

bool Harness::drain(uint64_t max_cycles) {
  return wait(
      [&] {
        if (checker.undecided() && output_quiet()) checker.check_pending(*this, true);
        return source.idle() && checker.outstanding() == 0 && (!sink.check || sink.delivered.empty());
      },
      max_cycles);
}

// the beamformer does not stall, so an accepted beat reaches the output FIFO within a few tens of
// cycles. kQuietCycles is set well above that, because the latency is not specified.
bool Harness::output_quiet() const {
  return source.idle() && sink.partial_beats() == 0 && !top_->m_axis_tvalid &&
         cycle_ >= source.last_accept_cycle() + kQuietCycles;
}

void Harness::settle_output(uint64_t max_cycles) {
  if (!checker.undecided()) return;
  if (!wait([&] { return output_quiet(); }, max_cycles))
    fail("output not quiet after " + std::to_string(max_cycles) + " cycles, with a flagged spectrum undecided");
  checker.check_pending(*this, true);
}

RawHost::RawHost(Harness& harness) : t_(harness.top()) {}

RawHost::Seen RawHost::tick() {
  t_.rst_n = 1;
  t_.s_axis_tvalid = 0;
  t_.m_axis_tready = 1;
  t_.m_axi_awready = 0;
  t_.m_axi_wready = 0;
  t_.m_axi_bvalid = 0;
  t_.m_axi_arready = 0;
  t_.m_axi_rvalid = 0;
  t_.s_axil_awvalid = awvalid;
  t_.s_axil_awaddr = awaddr;
  t_.s_axil_awprot = 0;
  t_.s_axil_wvalid = wvalid;
  t_.s_axil_wdata = wdata;
  t_.s_axil_wstrb = 0xf;
  t_.s_axil_bready = bready;
  t_.s_axil_arvalid = arvalid;
  t_.s_axil_araddr = araddr;
  t_.s_axil_arprot = 0;
  t_.s_axil_rready = rready;
  t_.clk = 0;
  t_.eval();

  Seen seen;
  seen.awready = t_.s_axil_awready;
  seen.wready = t_.s_axil_wready;
  seen.arready = t_.s_axil_arready;
  seen.bvalid = t_.s_axil_bvalid;
  seen.rvalid = t_.s_axil_rvalid;
  seen.bresp = t_.s_axil_bresp;
  seen.rresp = t_.s_axil_rresp;
  seen.rdata = t_.s_axil_rdata;
  seen.aw = awvalid && seen.awready;
  seen.w = wvalid && seen.wready;
  seen.ar = arvalid && seen.arready;
  seen.b = bready && seen.bvalid;
  seen.r = rready && seen.rvalid;

  t_.clk = 1;
  t_.eval();
  ++cycle;
  if (seen.aw) awvalid = false;
  if (seen.w) wvalid = false;
  if (seen.ar) arvalid = false;
  return seen;
}

void expect_register(Harness& h, uint32_t address, uint64_t expected, const std::string& name) {
  const uint32_t seen = h.axil.read(address);
  if (seen != expected) fail(name + " reads " + num(seen) + ", expected " + num(expected));
}

void load_ring(Harness& h, uint64_t ring_base, uint64_t weight_base,
               const std::vector<std::pair<unsigned, WeightSet>>& sets) {
  // a ring left enabled would run through stale entries once RING_TAIL is rewound
  h.ring.enable(false);
  h.ring.setup(ring_base, kRingEntries, weight_base);
  h.ring.enable(true);
  for (const auto& [channel, set] : sets) h.ring.load(channel, set);
  require(h.ring.wait_drained(40000 + 2000 * sets.size()), "weight ring did not drain");
}

WeightSet nulled_channel_weights(Harness& h, unsigned k) {
  auto part = [&](int limit) { return int(h.rng()() % unsigned(2 * limit + 1)) - limit; };
  WeightSet set;
  for (unsigned b = 0; b < kBeams; ++b) {
    for (unsigned i = 0; i < kInputs; ++i) set.w[b][i] = {part(1000), part(1000)};
    set.w[b][(k + 1 + b) % kInputs] = {1100 + int(h.rng()() % 900), part(300)};
    set.w[b][k] = {part(2047), part(2047)};
    set.shift |= uint32_t(h.rng()() % 16) << (4 * b);
  }
  return set;
}

void write_solver(Harness& h, unsigned columns, unsigned max_iter, uint32_t tolerance, uint32_t collapse,
                  uint32_t alpha, SolverOrder order) {
  h.axil.write(QH_SOLVER_COLUMNS, columns);
  h.axil.write(QH_SOLVER_MAX_ITER, max_iter);
  if (order == SolverOrder::alpha_first) h.axil.write(QH_SOLVER_ALPHA, alpha & QH_SOLVER_ALPHA_VALUE_MASK);
  h.axil.write(QH_SOLVER_TOLERANCE, tolerance & QH_SOLVER_TOLERANCE_VALUE_MASK);
  h.axil.write(QH_SOLVER_COLLAPSE, collapse & QH_SOLVER_COLLAPSE_VALUE_MASK);
  if (order == SolverOrder::tolerance_first) h.axil.write(QH_SOLVER_ALPHA, alpha & QH_SOLVER_ALPHA_VALUE_MASK);
}

uint32_t map_entry(unsigned channel, unsigned slot) {
  return channel | (slot << QH_TABLE_WRITE_SLOT_SHIFT) | QH_TABLE_WRITE_MAP_MASK;
}

bool map_channel(Harness& h, unsigned channel, unsigned slot) {
  h.axil.write(QH_TABLE_WRITE, map_entry(channel, slot));
  return h.model.slot_write(channel, slot);
}

void commit_table(Harness& h) {
  h.axil.write(QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.model.slot_commit();
}

void map_and_start(Harness& h, unsigned channel) {
  map_channel(h, channel, 0);
  commit_table(h);
  h.source.set_rate(SourceRate::full);
  h.source.push_spectrum(random_spectrum(h.rng(), 100));
  require(h.drain(20000), "first spectrum not delivered");
  h.axil.write(QH_CONTROL, QH_CONTROL_ENABLE_MASK);
}

void check_warm_element(Findings& findings, unsigned element, unsigned k, uint32_t word) {
  const int re = sign_extend(word & 0xffff, 16), im = sign_extend(word >> 16, 16);
  if (element == k) {
    const double power = double(re) * re + double(im) * im;
    findings.check(std::abs(power / double(1 << 28) - 1.0) < 0.01,
                   "warm-start element " + num(element) + " reads " + hex(word) + ", expected unit magnitude");
  } else {
    findings.check(std::abs(re) <= 2 && std::abs(im) <= 2,
                   "warm-start element " + num(element) + " reads " + hex(word) + ", expected zero");
  }
}

void HostPortWatch::attach(Harness& h) {
  h.monitors.push_back([this](Harness& harness) { sample(harness); });
}

void HostPortWatch::sample(Harness& h) {
  Vqh_top& top = h.top();
  const uint64_t now = h.cycle();
  if (top.s_axil_awvalid && top.s_axil_awready) aw = now;
  if (top.s_axil_wvalid && top.s_axil_wready) w = now;
  if (top.s_axil_arvalid && top.s_axil_arready) ar = now;
  if (top.s_axil_bvalid && !last_bvalid) bvalid = now;
  if (top.s_axil_rvalid && !last_rvalid) rvalid = now;
  if (top.irq && !last_irq) {
    irq_rise = now;
    ++irq_rises;
  }
  if (!top.irq && last_irq) {
    irq_fall = now;
    ++irq_falls;
  }
  last_bvalid = top.s_axil_bvalid;
  last_rvalid = top.s_axil_rvalid;
  last_irq = top.irq;

  // the master drives a full strobe and zero prot, so these are changed ahead of the clock edge
  if (strobe_armed && top.s_axil_wvalid) top.s_axil_wstrb = strobe;
  if (top.s_axil_awvalid) top.s_axil_awprot = prot;
  if (top.s_axil_arvalid) top.s_axil_arprot = prot;
}

WeightSet read_bank(Harness& h, unsigned bank, unsigned slot) {
  WeightSet set;
  for (unsigned beam = 0; beam < kBeams; ++beam)
    for (unsigned i = 0; i < kInputs; ++i) {
      const uint32_t word = h.axil.read(QH_PROJECTED_BASE + 4 * (bank * 8192 + slot * 256 + beam * 32 + i));
      set.w[beam][i] = {sign_extend(word & 0xfff, 12), sign_extend((word >> 16) & 0xfff, 12)};
    }
  set.shift = h.axil.read(QH_BANK_SHIFT_BASE + 4 * (bank * 32 + slot));
  return set;
}

WindowSet read_window(Harness& h, unsigned channel) {
  WindowSet set;
  for (unsigned n = 0; n < kBeams * kInputs; ++n) set.words[n] = h.axil.read(QH_QUIESCENT_BASE + 4 * (channel * 256 + n));
  set.shift = h.axil.read(QH_SHIFT_TABLE_BASE + 4 * channel);
  return set;
}

WindowSet window_of(const WeightSet& weights) {
  WindowSet set;
  for (unsigned b = 0; b < kBeams; ++b)
    for (unsigned i = 0; i < kInputs; ++i) set.words[b * kInputs + i] = weight_window_word(weights.w[b][i]);
  set.shift = weights.shift;
  return set;
}

std::string window_difference(const WindowSet& seen, const WindowSet& expected) {
  unsigned wrong = 0;
  std::string first;
  for (unsigned n = 0; n < seen.words.size(); ++n)
    if (seen.words[n] != expected.words[n] && wrong++ == 0)
      first = ", first beam " + num(n / kInputs) + " input " + num(n % kInputs) + " " + hex(seen.words[n]) +
              " against " + hex(expected.words[n]);
  return num(wrong) + " words differ" + first + (seen.shift != expected.shift ? ", shift word differs" : "");
}

void feed_random(Harness& h) {
  h.source.set_feeder([&h](StreamSource& source) {
    source.push_spectrum(random_spectrum(h.rng(), 100));
    return true;
  });
}

void finish_random(Harness& h) {
  h.source.set_feeder(nullptr);
  if (!h.drain(400000)) fail("output did not drain");
  expect_register(h, QH_CNT_SPECTRA_SENT, h.checker.matched(), "CNT_SPECTRA_SENT");
}

bool poll_until(Harness& h, const std::function<bool()>& done, uint64_t max_cycles) {
  const uint64_t end = h.cycle() + max_cycles;
  while (h.cycle() < end) {
    if (done()) return true;
    h.step(8);
  }
  return false;
}

void write_projector_files(const std::string& stem, const WeightSet& bank,
                           const std::vector<const OutSpectrum*>& probes, unsigned channel) {
  std::ofstream readback(stem + ".readback", std::ios::binary);
  for (const auto& beam : bank.w)
    for (const Complex& weight : beam) {
      const uint32_t word = weight_window_word(weight);
      readback.write(reinterpret_cast<const char*>(&word), 4);
    }
  readback.write(reinterpret_cast<const char*>(&bank.shift), 4);
  std::ofstream outputs(stem + ".probe_out", std::ios::binary);
  for (const OutSpectrum* probe : probes)
    outputs.write(reinterpret_cast<const char*>(&probe->beats[channel * kOutBeatsPerChannel]), 8 * kOutBeatsPerChannel);
}

void Findings::finish(Harness& h, const char* test) {
  for (const std::string& item : items) h.log(std::string(test) + ": " + item);
  if (!items.empty()) fail(num(items.size()) + " deviations, first: " + items.front());
}

void expect_read(Harness& h, Findings& findings, uint32_t address, uint32_t expected, const std::string& name) {
  uint32_t data = 0;
  const AxiResp resp = h.axil.read_resp(address, &data);
  findings.check(resp == AxiResp::okay, name + " read answered resp " + num(unsigned(resp)));
  findings.check(data == expected, name + " reads " + hex(data) + ", expected " + hex(expected));
}

void Timeline::run_to(Harness& h, uint64_t end) {
  if (!actions_.empty() && actions_.begin()->first < h.cycle())
    fail("timeline action for cycle " + num(actions_.begin()->first) + " planned after cycle " + num(h.cycle()));
  while (h.cycle() < end) {
    auto range = actions_.equal_range(h.cycle());
    for (auto it = range.first; it != range.second; ++it) it->second();
    actions_.erase(range.first, range.second);
    h.step();
  }
}

// stimulus

static int uniform_int(std::mt19937_64& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

Vector random_vector(std::mt19937_64& rng, int amplitude) {
  Vector x;
  for (Complex& sample : x)
    sample = {std::clamp(uniform_int(rng, -amplitude, amplitude - 1), -128, 127),
              std::clamp(uniform_int(rng, -amplitude, amplitude - 1), -128, 127)};
  return x;
}

Spectrum random_spectrum(std::mt19937_64& rng, int amplitude) {
  Spectrum spectrum;
  for (Vector& x : spectrum) x = random_vector(rng, amplitude);
  return spectrum;
}

WeightSet random_weight_set(std::mt19937_64& rng, int amplitude, unsigned min_shift, unsigned max_shift) {
  WeightSet set;
  for (auto& beam : set.w)
    for (Complex& weight : beam)
      weight = {std::clamp(uniform_int(rng, -amplitude, amplitude - 1), -2048, 2047),
                std::clamp(uniform_int(rng, -amplitude, amplitude - 1), -2048, 2047)};
  for (unsigned b = 0; b < kBeams; ++b)
    set.shift |= uint32_t(uniform_int(rng, int(min_shift), int(max_shift))) << (4 * b);
  return set;
}

// test registry

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> tests;
  return tests;
}

int register_test(const char* name, std::function<void(Harness&)> body, uint64_t watchdog) {
  test_registry().push_back({name, std::move(body), watchdog});
  return int(test_registry().size());
}

}  // namespace qh
