#include "cov_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <filesystem>
#include <fstream>

#include "qh_model_stats.h"
#include "qh_regs.h"

namespace qh {

namespace fs = std::filesystem;

// export layout of the register header
static_assert(QH_EXPORT_RECORD_BEATS == qh_model::kRecordBeats && QH_EXPORT_RECORD_BYTES == 8 * qh_model::kRecordBeats);
static_assert(QH_EXPORT_RECORD_STRIDE == qh_model::kRecordStride && QH_EXPORT_ENTRIES == qh_model::kTriEntries);
static_assert(QH_EXPORT_BEAT_ENTRY(0) == 1 && QH_EXPORT_BEAT_STATUS == qh_model::kRecordBeats - 1);
static_assert(QH_EXPORT_STATUS_BLANKED_SHIFT == 16 && QH_EXPORT_STATUS_BLANKED_MASK == 0x7fff0000ull);
static_assert(QH_BLANK_CONTROL_RESET == qh_model::kBlankControlReset && QH_BLANK_RUN_RESET == qh_model::kBlankRunReset);
static_assert(QH_BLANK_LIMIT_RESET == qh_model::kBlankLimitReset && QH_OUTCOME_BLANKED == 5);

// scripts are found from the repository root, which is the working folder or above it
static fs::path repository_root() {
  if (const char* root = std::getenv("QH_ROOT")) return root;
  for (fs::path folder = fs::current_path(); !folder.empty(); folder = folder.parent_path()) {
    if (fs::exists(folder / "dv/scenarios/qh_scenarios.py")) return folder;
    if (folder == folder.parent_path()) break;
  }
  fail("cannot find dv/scenarios/qh_scenarios.py above " + fs::current_path().string() + " (set QH_ROOT)");
}

// generated files go to the build folder, never into the source tree
std::string scenario_dir() {
  fs::path folder = std::getenv("QH_SCENARIO_DIR") ? fs::path(std::getenv("QH_SCENARIO_DIR"))
                                                   : repository_root() / "build" / "scenarios";
  fs::create_directories(folder);
  return folder.string();
}

void run_python(const std::string& script, const std::string& arguments) {
  const std::string command = "python3 " + (repository_root() / script).string() + " " + arguments;
  std::printf("$ %s\n", command.c_str());
  std::fflush(stdout);
  const int status = std::system(command.c_str());
  if (status != 0) fail("command failed (" + std::to_string(status) + "): " + command);
}

WeightSet load_weight_set(const std::string& folder, const std::string& stem) {
  std::ifstream in(folder + "/" + stem + ".weights", std::ios::binary);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (bytes.size() != kWeightSetBytes) fail(stem + ".weights is not one weight set");
  return WeightSet::from_host(bytes.data());
}

void SampleFile::load(const std::string& path, unsigned columns_per_spectrum) {
  std::ifstream in(path, std::ios::binary);
  if (!in) fail("cannot open " + path);
  bytes.assign(std::istreambuf_iterator<char>(in), std::istreambuf_iterator<char>());
  columns = columns_per_spectrum;
  const size_t per_spectrum = size_t(columns) * kInputs * 2;
  if (bytes.empty() || bytes.size() % per_spectrum) fail(path + ": size is not a whole number of spectra");
  spectra = unsigned(bytes.size() / per_spectrum);
}

Vector SampleFile::vector(unsigned spectrum, unsigned column) const {
  if (spectrum >= spectra || column >= columns) fail("sample file has no spectrum " + std::to_string(spectrum));
  Vector x;
  const int8_t* p = &bytes[(size_t(spectrum) * columns + column) * kInputs * 2];
  for (unsigned i = 0; i < kInputs; ++i) x[i] = {p[2 * i], p[2 * i + 1]};
  return x;
}

std::vector<float> load_pulses(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) fail("cannot open " + path);
  std::vector<char> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (bytes.empty() || bytes.size() % 4) fail(path + ": size is not a whole number of float32 values");
  std::vector<float> values(bytes.size() / 4);
  std::memcpy(values.data(), bytes.data(), bytes.size());
  return values;
}

qh_model::Snapshot to_snapshot(const Vector& x) {
  qh_model::Snapshot snapshot;
  for (unsigned i = 0; i < kInputs; ++i) snapshot[i] = {int8_t(x[i].re), int8_t(x[i].im)};
  return snapshot;
}

CovBench::CovBench(Harness& harness) : h(harness) {
  sample = [](uint64_t, unsigned) { return Vector{}; };
  h.source.on_accept = [this](const InBeat& beat, const IngestEvent& event) { accept(beat, event); };
  monitor_.emplace(h, [this](Harness&) { monitor(); });
  h.memory.on_write = [this](const WriteBurst& burst) { on_write(burst); };
}

CovBench::~CovBench() {
  h.source.on_accept = nullptr;
  h.source.set_feeder(nullptr);
  h.memory.on_write = nullptr;
}

// host writes

void CovBench::host_event(std::function<void(qh_model::CovModel&)> action) {
  Event event{Event::Kind::host};
  event.host = std::move(action);
  events_.push_back(std::move(event));
}

// a write that meets a boundary has no defined order against it, so the test must avoid one
static void write_clear_of_boundary(CovBench& bench, uint32_t address, uint32_t data) {
  const uint64_t before = bench.boundaries();
  bench.h.axil.write(address, data);
  if (bench.boundaries() != before && bench.h.cycle() - bench.boundary_cycle(bench.boundaries() - 1) < 8)
    fail("register write at cycle " + std::to_string(bench.h.cycle()) + " landed on a spectrum boundary");
}

void CovBench::write_nint(unsigned nint) {
  write_clear_of_boundary(*this, QH_N_INT, nint);
  host_event([nint](qh_model::CovModel& m) { m.write_nint(nint); });
}

void CovBench::enable(bool on) {
  write_clear_of_boundary(*this, QH_CONTROL, on ? QH_CONTROL_ENABLE_MASK : 0);
  host_event([on](qh_model::CovModel& m) { m.write_enable(on); });
}

void CovBench::map(unsigned channel, unsigned slot) {
  write_clear_of_boundary(*this, QH_TABLE_WRITE,
                          channel | slot << QH_TABLE_WRITE_SLOT_SHIFT | QH_TABLE_WRITE_MAP_MASK);
  h.model.slot_write(channel, slot);
  host_event([channel, slot](qh_model::CovModel& m) { m.write_shadow(int(channel), int(slot)); });
}

void CovBench::unmap(unsigned channel) {
  write_clear_of_boundary(*this, QH_TABLE_WRITE, channel);
  h.model.slot_write(channel, std::nullopt);
  host_event([channel](qh_model::CovModel& m) { m.write_shadow(int(channel), -1); });
}

void CovBench::commit_table() {
  write_clear_of_boundary(*this, QH_TABLE_COMMIT, QH_TABLE_COMMIT_GO_MASK);
  h.model.slot_commit();
  host_event([](qh_model::CovModel& m) { m.commit_shadow(); });
}

void CovBench::clip_limit(unsigned limit) {
  write_clear_of_boundary(*this, QH_CLIP_LIMIT, limit);
  host_event([limit](qh_model::CovModel& m) { m.write_clip_limit(limit); });
}

void CovBench::stale_limit(unsigned limit) {
  write_clear_of_boundary(*this, QH_STALE_LIMIT, limit);
  host_event([limit](qh_model::CovModel& m) { m.write_stale_limit(limit); });
}

void CovBench::blank(const qh_model::BlankConfig& config) {
  blank_control(config.control());
  blank_run(config.run_limit);
  blank_floor(config.floor);
}

void CovBench::blank_control(uint32_t value) {
  write_clear_of_boundary(*this, QH_BLANK_CONTROL, value);
  host_event([value](qh_model::CovModel& m) { m.write_blank_control(value); });
}

void CovBench::blank_run(unsigned limit) {
  write_clear_of_boundary(*this, QH_BLANK_RUN, limit);
  host_event([limit](qh_model::CovModel& m) { m.write_blank_run(limit); });
}

void CovBench::blank_floor(uint32_t floor) {
  write_clear_of_boundary(*this, QH_BLANK_FLOOR, floor);
  host_event([floor](qh_model::CovModel& m) { m.write_blank_floor(floor); });
}

void CovBench::blank_limit(unsigned limit) {
  write_clear_of_boundary(*this, QH_BLANK_LIMIT, limit);
  host_event([limit](qh_model::CovModel& m) { m.write_blank_limit(limit); });
}

void CovBench::export_setup(uint64_t base, uint32_t slots, unsigned period) {
  h.axil.write(QH_EXPORT_BASE_LO, uint32_t(base));
  h.axil.write(QH_EXPORT_BASE_HI, uint32_t(base >> 32));
  h.axil.write(QH_EXPORT_PERIOD, period);
  write_clear_of_boundary(*this, QH_EXPORT_ENABLE, slots);
  export_base_ = base;
  export_configured_ = true;
  host_event([slots, period](qh_model::CovModel& m) { m.write_export(slots, period); });
}

void CovBench::export_enable(uint32_t slots) {
  write_clear_of_boundary(*this, QH_EXPORT_ENABLE, slots);
  host_event([slots](qh_model::CovModel& m) { m.write_export_enable(slots); });
}

void CovBench::export_period(unsigned period) {
  write_clear_of_boundary(*this, QH_EXPORT_PERIOD, period);
  host_event([period](qh_model::CovModel& m) { m.write_export_period(period); });
}

// stimulus

void CovBench::track_solver(uint64_t poll_delay) {
  track_ = true;
  commit_poll_delay_ = poll_delay;
  model.track_solver(true);
}

void CovBench::start(SourceRate rate, uint64_t spectra, bool poll_overruns) {
  spectra_to_push_ = pushed_ + spectra;
  poll_ = poll_overruns;
  poll_reads_.clear();
  poll_step_ = 0;
  if (poll_) {
    overruns_seen_ = h.axil.read(QH_CNT_ACM_OVERRUN);
    poll_reads_.push_back({QH_CNT_ACM_OVERRUN, 16});
  }
  if (track_) {
    applied_seen_ = h.axil.read(QH_CNT_COMMITS_APPLIED);
    discarded_seen_ = h.axil.read(QH_CNT_COMMITS_DISCARDED);
    poll_reads_.push_back({QH_CNT_COMMITS_APPLIED, commit_poll_delay_});
    poll_reads_.push_back({QH_CNT_COMMITS_DISCARDED, commit_poll_delay_});
  }
  if (!poll_reads_.empty()) next_poll_ = boundaries();
  h.source.set_rate(rate);
  h.source.set_feeder([this](StreamSource& source) { return feed(source); }, 2048);
}

bool CovBench::feed(StreamSource& source) {
  if (pushed_ >= spectra_to_push_) return false;
  Spectrum spectrum;
  for (unsigned c = 0; c < kChannels; ++c) spectrum[c] = sample(pushed_, c);
  std::vector<InBeat> beats = spectrum_beats(spectrum);

  // early sos: the spectrum stops after the given channel's beats
  auto abort = aborts.find(pushed_);
  if (abort != aborts.end()) {
    const unsigned channel = abort->second.second;
    if (abort->second.first == Abort::early_sos) {
      beats.resize(size_t(std::max(1u, channel)) * kBeatsPerChannel);
    } else if (abort->second.first == Abort::channel_error) {
      beats[channel * kBeatsPerChannel].channel = (channel + 1) % kChannels;
    }
  }
  if (strays.count(pushed_)) {
    InBeat stray;
    stray.channel = 0;
    source.push(stray);
  }
  source.push(beats);
  ++pushed_;
  return true;
}

void CovBench::accept(const InBeat& beat, const IngestEvent& event) {
  if (event.aborted) events_.push_back(Event{Event::Kind::abort});
  if (event.boundary) {
    boundary_cycles_.push_back(h.cycle());
    Event boundary{Event::Kind::boundary};
    boundary.index = boundary_cycles_.size() - 1;
    events_.push_back(boundary);
    auto rate = rate_at.find(boundary.index);
    if (rate != rate_at.end()) h.source.set_rate(rate->second);
    if (on_boundary) on_boundary(boundary.index);
  }
  if (event.discarded) return;
  for (unsigned j = 0; j < kInputsPerBeat; ++j) assembling_[event.beat * kInputsPerBeat + j] = beat.sample(j);
  if (event.channel_done) {
    Event channel{Event::Kind::channel};
    channel.channel = event.channel;
    channel.cycle = h.cycle();
    channel.x = assembling_;
    events_.push_back(channel);
  }
}

// the acm overrun and commit counters are read once per spectrum, so each boundary's fate is known
void CovBench::poll_result(uint32_t address, uint32_t value) {
  if (address == QH_CNT_ACM_OVERRUN) {
    if (value < overruns_seen_ || value > overruns_seen_ + 1)
      fail("CNT_ACM_OVERRUN went from " + std::to_string(overruns_seen_) + " to " + std::to_string(value) +
           " across one spectrum boundary");
    overrun_at_[poll_index_] = value != overruns_seen_;
    overruns_seen_ = value;
  } else if (address == QH_CNT_COMMITS_APPLIED) {
    applied_now_ = value;
  } else {
    const uint32_t applied = applied_now_ - applied_seen_, discarded = value - discarded_seen_;
    if (applied + discarded > 1)
      fail(std::to_string(applied) + " commits applied and " + std::to_string(discarded) +
           " discarded at the one boundary " + std::to_string(poll_index_));
    commit_at_[poll_index_] = applied ? 1 : discarded ? 2 : 0;
    applied_seen_ = applied_now_;
    discarded_seen_ = value;
  }
}

void CovBench::monitor() {
  if (poll_reads_.empty()) return;
  if (poll_active_ && !h.axil.read_busy()) {
    poll_active_ = false;
    if (boundaries() > poll_index_ + 1)
      fail("poll for boundary " + std::to_string(poll_index_) + " returned after the next boundary");
    poll_result(poll_reads_[poll_step_].address, h.axil.last_read_data());
    if (++poll_step_ == poll_reads_.size()) {
      poll_step_ = 0;
      ++next_poll_;
    }
  }
  if (!poll_active_ && next_poll_ < boundaries() && !h.axil.read_busy() &&
      h.cycle() >= boundary_cycle(next_poll_) + poll_reads_[poll_step_].delay) {
    if (next_poll_ + 1 < boundaries()) fail("poll fell a spectrum behind at cycle " + std::to_string(h.cycle()));
    h.axil.start_read(poll_reads_[poll_step_].address);
    poll_index_ = next_poll_;
    poll_active_ = true;
  }
  if (events_.size() > 4096) pump();
}

bool CovBench::wait_boundaries(uint64_t count, uint64_t max_cycles) {
  const bool reached = h.wait([&] { return boundaries() >= count; }, max_cycles);
  pump();
  return reached;
}

void CovBench::pump() {
  while (!events_.empty()) {
    Event& event = events_.front();
    switch (event.kind) {
      case Event::Kind::boundary: {
        if (model_in_spectrum_ && poll_ && !overrun_at_.count(model_index_)) return;
        auto commit = commit_at_.find(event.index);
        if (track_ && commit == commit_at_.end()) return;
        if (model_in_spectrum_) {
          bool overrun = false;
          if (overrun_at_.count(model_index_)) overrun = overrun_at_[model_index_];
          model.end_spectrum(overrun ? qh_model::Fate::overrun
                                     : model_aborted_ ? qh_model::Fate::aborted : qh_model::Fate::captured);
        }
        const int solving = model.solving_slot();
        if (track_ && commit->second) {
          if (!model.solver_busy() || solving < 0 || model.commit_pending())
            fail("commit " + std::string(commit->second == 1 ? "applied" : "discarded") + " at boundary " +
                 std::to_string(event.index) + " with no solve in flight in the model");
          model.request_commit(solving, commit_projected && commit_projected(solving));
        }
        const uint64_t applied = model.counters().commits_applied, discarded = model.counters().commits_discarded;
        model.boundary();
        if (track_) {
          const int want = model.counters().commits_applied != applied       ? 1
                           : model.counters().commits_discarded != discarded ? 2
                                                                             : 0;
          if (want != commit->second)
            fail("at boundary " + std::to_string(event.index) + " the design " +
                 (commit->second == 1 ? "applied a commit" : commit->second == 2 ? "discarded a commit" : "decided no commit") +
                 " and the model " + (want == 1 ? "applied one" : want == 2 ? "discarded one" : "decided none"));
          if (want) commits.push_back({solving, event.index, want == 1});
        }
        model_in_spectrum_ = true;
        model_aborted_ = false;
        model_index_ = event.index;
        if (on_model_boundary) on_model_boundary(event.index);
        break;
      }
      case Event::Kind::channel:
        if (model_in_spectrum_ && !model_aborted_) {
          const int slot = model.slot_of_channel(int(event.channel));
          if (slot >= 0) {
            const qh_model::Snapshot x = to_snapshot(event.x);
            const qh_model::BlankDecision decision = model.snapshot(slot, x);
            if (decision != qh_model::BlankDecision::off)
              blank_log.push_back({event.cycle, model_index_, event.channel, slot, qh_model::snapshot_power(x), decision});
          }
        }
        break;
      case Event::Kind::abort:
        model_aborted_ = true;
        break;
      case Event::Kind::host:
        event.host(model);
        break;
    }
    events_.pop_front();
    while (!model.closes().empty()) {
      closes.push_back(model.closes().front());
      model.closes().pop_front();
    }
  }
}

void CovBench::finish(uint64_t settle_cycles) {
  if (!h.wait([&] { return h.source.idle(); }, 64 * 1024 * uint64_t(spectra_to_push_ - pushed_ + 4)))
    fail("source did not empty, " + std::to_string(boundaries()) + " boundaries");
  h.step(settle_cycles);
  pump();
  if (track_ && !events_.empty()) {
    if (!h.wait([&] { return commit_at_.count(boundaries() - 1) > 0; }, 2000)) fail("last commit poll missing");
    pump();
  }

  // the last boundary handed over the half before it, which the model does when the last spectrum ends
  if (model_in_spectrum_) {
    bool overrun = false;
    if (poll_) {
      if (!h.wait([&] { return overrun_at_.count(model_index_) > 0; }, 2000)) fail("last overrun poll missing");
      overrun = overrun_at_[model_index_];
    }
    model.end_spectrum(overrun ? qh_model::Fate::overrun
                               : model_aborted_ ? qh_model::Fate::aborted : qh_model::Fate::captured);
    model_in_spectrum_ = false;
    while (!model.closes().empty()) {
      closes.push_back(model.closes().front());
      model.closes().pop_front();
    }
  }
  poll_ = false;
  h.wait([&] { return !poll_active_ && !h.axil.read_busy(); }, 100);
  poll_reads_.clear();
}

// export records

void CovBench::on_write(const WriteBurst& burst) {
  if (!export_configured_ || burst.id != 1) return;
  if (burst.address < export_base_ || burst.address >= export_base_ + kSlots * qh_model::kRecordStride) return;
  const uint64_t spectrum =
      uint64_t(std::upper_bound(boundary_cycles_.begin(), boundary_cycles_.end(), burst.address_cycle) -
               boundary_cycles_.begin()) - 1;
  for (unsigned n = 0; n < burst.data.size(); ++n) {
    const uint64_t offset = burst.address + 8 * n - export_base_;
    const unsigned slot = unsigned(offset / qh_model::kRecordStride);
    const unsigned beat = unsigned(offset % qh_model::kRecordStride / 8);
    if (beat >= qh_model::kRecordBeats)
      fail("export write to beat " + std::to_string(beat) + " of the record of slot " + std::to_string(slot));
    if (beat == 0) {
      SeenRecord record;
      record.slot = slot;
      record.beats.assign(qh_model::kRecordBeats, 0);
      record.strobes.assign(qh_model::kRecordBeats, 0);
      record.header_cycle = burst.address_cycle;
      record.spectrum = spectrum;
      records.push_back(std::move(record));
      open_record_[slot] = records.size() - 1;
    }
    auto open = open_record_.find(slot);
    if (open == open_record_.end()) fail("export beat " + std::to_string(beat) + " of slot " + std::to_string(slot) +
                                         " before its header");
    SeenRecord& record = records[open->second];
    if (record.finished) fail("export beat " + std::to_string(beat) + " of slot " + std::to_string(slot) +
                              " after its status beat");
    record.beats[beat] = burst.data[n];
    record.strobes[beat] = burst.strobes[n];
    if (beat == qh_model::kRecordBeats - 1 && burst.strobes[n]) record.finished = true;
  }
}

static std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016" PRIx64, value);
  return text;
}

bool CovBench::compare(SeenRecord& record, const qh_model::Close& close) {
  const std::string name = "export record of slot " + std::to_string(record.slot) + " written in spectrum " +
                           std::to_string(record.spectrum) + " (" + qh_model::describe(close) + ")";
  const uint64_t header = record.beats[0];
  const uint64_t status = record.beats[qh_model::kRecordBeats - 1];
  const unsigned sequence = unsigned(header >> 48);
  const bool truncated = status & 2;

  if (!close.export_due) fail(name + ": the close was not due for export");
  if (record.spectrum < close.handover_boundary || record.spectrum > close.handover_boundary + 1)
    fail(name + ": header written in spectrum " + std::to_string(record.spectrum) + ", close carried out at " +
         std::to_string(close.handover_boundary));
  if (record.strobes[0] != 0xff) fail(name + ": header written with strobes " + std::to_string(record.strobes[0]));
  qh_model::Close at_close = close;
  at_close.generation = close.slot_generation;
  if (either_generation && header != qh_model::record_header(close, sequence) &&
      header == qh_model::record_header(at_close, sequence))
    h.log(name + ": header carries the generation at the close, " + std::to_string(close.slot_generation));
  else if (header != qh_model::record_header(close, sequence))
    fail(name + ": header " + hex64(header) + ", expected " + hex64(qh_model::record_header(close, sequence)));
  if (unsigned(status >> 48) != sequence)
    fail(name + ": status sequence " + std::to_string(status >> 48) + ", header " + std::to_string(sequence));
  if (!truncated && status != qh_model::record_status(true, false, sequence, close.blanked))
    fail(name + ": status " + hex64(status) + " on a record that is not truncated, expected " +
         hex64(qh_model::record_status(true, false, sequence, close.blanked)));
  if (truncated && status != qh_model::record_status(false, true, sequence, close.blanked))
    fail(name + ": status " + hex64(status) + " on a truncated record, expected " +
         hex64(qh_model::record_status(false, true, sequence, close.blanked)));

  for (int n = 0; n < qh_model::kTriEntries; ++n) {
    const unsigned beat = 1 + n;
    if (record.strobes[beat] == 0 && truncated) continue;
    if (record.strobes[beat] != 0xff)
      fail(name + ": entry " + std::to_string(n) + " written with strobes " + std::to_string(record.strobes[beat]));
    const uint64_t want = qh_model::record_entry(close.sums[n]);
    if (record.beats[beat] != want) {
      int i = 0;
      while (qh_model::tri_index(i + 1, i + 1) <= n) ++i;
      const int j = i + n - qh_model::tri_index(i, i);
      fail(name + ": entry " + std::to_string(n) + " (" + std::to_string(i) + ", " + std::to_string(j) + ") " +
           hex64(record.beats[beat]) + ", expected " + hex64(want));
    }
  }
  return truncated;
}

RecordSummary CovBench::check_records(bool final) {
  pump();
  RecordSummary summary;
  std::set<const qh_model::Close*> matched;
  const uint64_t ended = model_in_spectrum_ ? model_index_ : boundaries();
  for (SeenRecord& record : records) {
    if (!record.finished) {
      if (final) ++summary.abandoned;
      continue;
    }
    if (record.spectrum >= ended) {
      if (final) fail("export record of slot " + std::to_string(record.slot) + " has no close in the model");
      continue;
    }
    const qh_model::Close* close = nullptr;
    for (const qh_model::Close& candidate : closes)
      if (candidate.slot == int(record.slot) && candidate.handover_boundary <= record.spectrum) close = &candidate;
    if (!close) fail("export record of slot " + std::to_string(record.slot) + " written in spectrum " +
                     std::to_string(record.spectrum) + " before any close of that slot");
    if (!record.matched) {
      const bool truncated = compare(record, *close);
      record.matched = true;
      if (on_record) on_record(record, *close);
      if (truncated) ++summary.truncated; else ++summary.complete;
    } else {
      if (record.beats[qh_model::kRecordBeats - 1] & 2) ++summary.truncated; else ++summary.complete;
    }
    matched.insert(close);
  }
  for (const qh_model::Close& close : closes) {
    if (!close.export_due) continue;
    ++summary.due;
    if (!matched.count(&close)) ++summary.unmatched_due;
  }
  return summary;
}

void CovBench::check_outcome_counters() {
  const qh_model::Counters& want = model.counters();
  struct Row { uint32_t address; const char* name; uint64_t expected; } rows[] = {
      {QH_CNT_OUTCOME_SOLVED, "CNT_OUTCOME_SOLVED", want.solved},
      {QH_CNT_OUTCOME_UNMAPPED, "CNT_OUTCOME_UNMAPPED", want.unmapped},
      {QH_CNT_OUTCOME_SHORT, "CNT_OUTCOME_SHORT", want.short_window},
      {QH_CNT_OUTCOME_CLIPPED, "CNT_OUTCOME_CLIPPED", want.clipped},
      {QH_CNT_OUTCOME_OVERRUN, "CNT_OUTCOME_OVERRUN", want.overrun},
      {QH_CNT_ACM_OVERRUN, "CNT_ACM_OVERRUN", want.acm_overrun},
      {QH_CNT_STALE_EVENTS, "CNT_STALE_EVENTS", want.stale_events},
      {QH_CNT_COMMITS_APPLIED, "CNT_COMMITS_APPLIED", want.commits_applied},
      {QH_CNT_COMMITS_DISCARDED, "CNT_COMMITS_DISCARDED", want.commits_discarded},
      {QH_CNT_OUTCOME_BLANKED, "CNT_OUTCOME_BLANKED", want.blanked},
      {QH_CNT_BLANKED, "CNT_BLANKED", want.snapshots_blanked},
      {QH_CNT_BLANK_RESEEDS, "CNT_BLANK_RESEEDS", want.blank_reseeds},
  };
  std::string mismatches;
  for (const Row& row : rows) {
    if (!check_blank_counters && (row.address == QH_CNT_OUTCOME_BLANKED || row.address == QH_CNT_BLANKED ||
                                  row.address == QH_CNT_BLANK_RESEEDS))
      continue;
    // without tracking the model hears only of the commits a test reports
    if (!track_ && (row.address == QH_CNT_COMMITS_APPLIED || row.address == QH_CNT_COMMITS_DISCARDED)) continue;
    const uint32_t seen = h.axil.read(row.address);
    h.log(std::string(row.name) + " " + std::to_string(seen) + ", model " + std::to_string(row.expected));
    if (seen != row.expected)
      mismatches += std::string(" ") + row.name + " " + std::to_string(seen) + " (model " +
                    std::to_string(row.expected) + ")";
  }
  if (!mismatches.empty()) fail("counters differ from the model:" + mismatches);
}

void CovBench::check_slot_words() {
  std::string mismatches;
  for (int s = 0; s < 32; ++s) {
    qh_model::SlotStatus want;
    want.mapped = model.channel_of_slot(s) >= 0;
    want.channel = want.mapped ? unsigned(model.channel_of_slot(s)) : 0;
    want.use_projected = model.use_projected(s);
    want.window_open = model.window_open(s);
    want.start_pending = model.pending_start() >> s & 1;
    want.close_pending = model.pending_close() >> s & 1;
    want.solving = model.solving_slot() == s;
    want.short_window = model.window_short(s);
    want.active_bank = model.active_bank(s);
    want.fail_count = model.failure_count(s);
    want.last_outcome = model.last_outcome(s) < 0 ? 0 : unsigned(model.last_outcome(s));
    want.outcome_seen = model.last_outcome(s) >= 0;
    want.generation = model.generation(s);
    const uint32_t expected = want.word();
    const uint32_t seen = h.axil.read(QH_SLOT_STATUS(s));
    if ((seen ^ expected) & qh_model::slot_status_defined_bits(expected))
      mismatches += "\n  slot " + num(s) + ": " + qh_model::describe_slot_status(seen) + ", model " +
                    qh_model::describe_slot_status(expected);
  }
  if (!mismatches.empty()) fail("SLOT_STATUS differs from the model:" + mismatches);
}

}  // namespace qh
