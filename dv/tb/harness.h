#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "qh_model.h"

class Vqh_top;
class VerilatedContext;
class VerilatedVcdC;

namespace qh {

class Harness;

// failures
struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

[[noreturn]] void fail(const std::string& reason);
void require(bool condition, const std::string& reason);

// the valid and ready inputs held low in reset, and the valid and ready outputs that must be low in reset
struct PortLevel {
  const char* name;
  bool value;
};
void drive_reset_inputs(Vqh_top& top);
std::vector<PortLevel> handshake_outputs(const Vqh_top& top);

template <typename Integer, typename = std::enable_if_t<std::is_integral_v<Integer>>>
std::string num(Integer value) {
  return std::to_string(value);
}

// host memory placement shared by the tests
constexpr uint64_t kRingBase = 0x10000;
constexpr uint64_t kWeightBase = 0x100000;
constexpr uint64_t kExportBase = 0x4000000;
constexpr uint64_t kStatsBase = 0x7000000;
constexpr unsigned kRingEntries = 16;

// input stream source, TUSER = {sos, channel}
enum class SourceRate {
  full,              // one beat a cycle
  nominal_regular,   // two beats in every three cycles
  nominal_random,    // valid at 2/3 probability per cycle
  duty,              // valid at a chosen probability per cycle
};

class StreamSource {
 public:
  void set_rate(SourceRate rate, double duty = 2.0 / 3.0);
  void push(const InBeat& beat);
  void push(const std::vector<InBeat>& beats);
  void push_spectrum(const Spectrum& spectrum);
  // called whenever fewer than low_water beats are queued; return false when done
  void set_feeder(std::function<bool(StreamSource&)> feeder, size_t low_water = 2048);
  void pause(bool paused);
  // decides, in place of the rate, whether an sos beat of channel 0 is offered in this cycle
  std::function<bool(Harness&)> sos_gate;
  const InBeat* front() const { return queue_.empty() ? nullptr : &queue_.front(); }
  void flush() { queue_.clear(); }
  size_t queued() const { return queue_.size(); }
  bool idle() const { return queue_.empty() && !feeder_; }
  uint64_t accepted() const { return accepted_; }
  uint64_t last_accept_cycle() const { return last_accept_cycle_; }
  // every accepted beat, in order, after the model has seen it
  std::function<void(const InBeat&, const IngestEvent&)> on_accept;

 private:
  friend class Harness;
  void drive(Harness& harness);
  void sample(Harness& harness);
  void clear();

  std::deque<InBeat> queue_;
  std::function<bool(StreamSource&)> feeder_;
  size_t low_water_ = 2048;
  SourceRate rate_ = SourceRate::nominal_regular;
  double duty_ = 2.0 / 3.0;
  bool paused_ = false;
  bool valid_ = false;
  unsigned phase_ = 0;
  uint64_t accepted_ = 0;
  uint64_t last_accept_cycle_ = 0;
};

// output stream sink
struct OutSpectrum {
  std::vector<uint64_t> beats;
  bool drop_flag = false;    // tuser[0] on the first beat
  bool error_flag = false;   // tuser[1] on the tlast beat
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

class StreamSink {
 public:
  void set_always_ready();
  void set_duty(double duty);                       // random ready per cycle
  void set_bursts(double duty, unsigned max_low);   // ready-low bursts of 1..max_low cycles at this duty
  void stall(bool stalled);                         // hold ready low until released
  uint64_t beats() const { return beats_; }
  uint64_t spectra() const { return spectra_; }
  bool ready() const { return ready_; }
  size_t partial_beats() const { return current_.beats.size(); }
  // delivered spectra not yet taken by the checker
  std::deque<OutSpectrum> delivered;
  // false: delivered spectra are kept here only, the checker ignores them
  bool check = true;

 private:
  friend class Harness;
  void drive(Harness& harness);
  void sample(Harness& harness);
  void clear();

  enum class Mode { always, duty, bursts } mode_ = Mode::always;
  double duty_ = 1.0;
  unsigned max_low_ = 0;
  unsigned low_left_ = 0;
  unsigned high_left_ = 0;
  bool stalled_ = false;
  bool ready_ = false;
  uint64_t beats_ = 0;
  uint64_t spectra_ = 0;
  OutSpectrum current_;
  bool held_valid_ = false;
  uint64_t held_data_ = 0;
  unsigned held_user_ = 0;
  bool held_last_ = false;
};

// axi4-lite master, one read and one write outstanding
enum class AxiResp : unsigned { okay = 0, exokay = 1, slverr = 2, decerr = 3 };

enum class WriteOrder { together, address_first, data_first };

class AxilMaster {
 public:
  // blocking: the clock runs, every other port keeps going
  uint32_t read(uint32_t address, AxiResp expect = AxiResp::okay);
  void write(uint32_t address, uint32_t data, AxiResp expect = AxiResp::okay);
  AxiResp read_resp(uint32_t address, uint32_t* data);
  AxiResp write_resp(uint32_t address, uint32_t data);

  // non-blocking
  void start_read(uint32_t address);
  void start_write(uint32_t address, uint32_t data, WriteOrder order = WriteOrder::together,
                   unsigned skew = 0);
  bool read_busy() const { return read_.active; }
  bool write_busy() const { return write_.active; }
  uint32_t last_read_data() const { return read_.data; }
  AxiResp last_read_resp() const { return read_.resp; }
  AxiResp last_write_resp() const { return write_.resp; }
  uint64_t last_read_latency() const { return read_.done_cycle - read_.start_cycle; }

  // random bready and rready at this probability
  void set_response_ready(double duty) { response_duty_ = duty; }

 private:
  friend class Harness;
  void drive(Harness& harness);
  void sample(Harness& harness);
  void clear();
  explicit AxilMaster(Harness& harness) : harness_(harness) {}

  struct Read {
    bool active = false, addr_done = false;
    uint32_t address = 0, data = 0;
    AxiResp resp = AxiResp::okay;
    uint64_t start_cycle = 0, done_cycle = 0;
    uint64_t serial = 0;
  } read_;
  // A monitor can start its own read in the cycle that a blocking read ends, so the blocking read takes
  // its answer from here.
  Read finished_;
  uint64_t reads_started_ = 0;
  struct Write {
    bool active = false, addr_done = false, data_done = false;
    uint32_t address = 0, data = 0;
    WriteOrder order = WriteOrder::together;
    unsigned skew = 0;
    AxiResp resp = AxiResp::okay;
    uint64_t start_cycle = 0;
  } write_;
  Harness& harness_;
  double response_duty_ = 1.0;
  bool bready_ = false, rready_ = false;
};

// axi4 slave memory on m_axi
struct AxiStalls {
  double ar = 0, aw = 0, w = 0;   // probability that ready is low in a cycle
  double r = 0, b = 0;            // probability that a valid response is held back
};

struct WriteBurst {
  unsigned id = 0;
  uint64_t address = 0;
  unsigned beats = 0;
  std::vector<uint64_t> data;
  std::vector<uint8_t> strobes;
  uint64_t sequence = 0;   // order of the address among all write bursts
  uint64_t address_cycle = 0;
  uint64_t response_cycle = 0;
  AxiResp resp = AxiResp::okay;
};

class AxiMemory {
 public:
  // sparse byte memory
  void write(uint64_t address, const void* bytes, size_t length);
  void read(uint64_t address, void* bytes, size_t length) const;
  void write64(uint64_t address, uint64_t value) { write(address, &value, 8); }
  uint64_t read64(uint64_t address) const;
  void write32(uint64_t address, uint32_t value) { write(address, &value, 4); }
  uint32_t read32(uint64_t address) const;
  void clear_memory() { pages_.clear(); }

  // stalls and errors
  void set_stalls(const AxiStalls& stalls) { stalls_ = stalls; }
  void hold_awready(uint64_t cycles) { awready_hold_ = cycles; }
  void hold_arready(uint64_t cycles) { arready_hold_ = cycles; }
  // any read burst touching [address, address + length) answers resp on that beat
  void inject_read_error(uint64_t address, uint64_t length = 8, AxiResp resp = AxiResp::slverr);
  // the nth write burst (0 = the next one) answers resp
  void inject_write_error(uint64_t nth, AxiResp resp = AxiResp::slverr);
  void clear_errors();

  // observation
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t read_beats() const { return read_beats_; }
  std::function<void(const WriteBurst&)> on_write;   // after the b response is accepted
  // false keeps the response of the front write burst back in this cycle
  std::function<bool(const WriteBurst&)> response_gate;
  std::function<void(unsigned id, uint64_t address, unsigned beats)> on_read;   // at ar
  std::vector<WriteBurst> write_log;
  bool keep_write_log = false;

 private:
  friend class Harness;
  void drive(Harness& harness);
  void sample(Harness& harness);
  void clear();
  void check_burst(Harness& harness, const char* channel, uint64_t address, unsigned len,
                   unsigned size, unsigned burst);

  std::map<uint64_t, std::vector<uint8_t>> pages_;
  AxiStalls stalls_;
  uint64_t awready_hold_ = 0, arready_hold_ = 0;
  struct ReadError { uint64_t address, length; AxiResp resp; };
  std::vector<ReadError> read_errors_;
  std::map<uint64_t, AxiResp> write_errors_;

  struct ReadBurst { unsigned id; uint64_t address; unsigned beats, done; };
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> write_addresses_;
  std::deque<WriteBurst> write_responses_;
  std::deque<std::pair<uint64_t, uint8_t>> early_data_;   // w beats ahead of their aw
  std::deque<bool> early_last_;
  bool arready_ = false, awready_ = false, wready_ = false;
  bool rvalid_ = false, bvalid_ = false;
  bool r_hold_ = false, b_hold_ = false;
  // master-side stability checks
  bool prev_arvalid_ = false, prev_arready_ = false, prev_awvalid_ = false, prev_awready_ = false;
  bool prev_wvalid_ = false, prev_wready_ = false;
  uint64_t prev_ar_ = 0, prev_aw_ = 0, prev_ar_ctl_ = 0, prev_aw_ctl_ = 0, prev_w_ = 0;
  uint64_t read_bursts_ = 0, write_bursts_ = 0, read_beats_ = 0, write_count_ = 0;
};

// interrupt line
class IrqMonitor {
 public:
  bool level() const { return level_; }
  uint64_t rises() const { return rises_; }
  uint64_t last_rise_cycle() const { return last_rise_; }

 private:
  friend class Harness;
  void sample(Harness& harness);
  void clear() { level_ = false; }
  bool level_ = false;
  uint64_t rises_ = 0, last_rise_ = 0;
};

// output check against the model: every delivered spectrum bit-exact, whole-spectrum
// drops counted and flagged, per channel one weight version per spectrum
class BeamChecker {
 public:
  // final: no later delivery will come for the spectra accepted so far
  void check_pending(Harness& harness, bool final = false);
  // a flagged delivery is waiting for later ones to tell identical expected spectra apart
  bool undecided() const { return undecided_at_ != kNever; }
  uint64_t matched() const { return matched_; }
  uint64_t dropped() const { return dropped_; }
  uint64_t aborted() const { return aborted_; }
  // aborted spectra that wrote no beat, passed over without a drop
  uint64_t empty_aborts() const { return empty_aborts_; }
  // dropped spectra that ingest had aborted
  uint64_t dropped_aborted() const { return dropped_aborted_; }
  // spectra flagged as following a drop when only empty aborts came before them
  uint64_t flagged_after_empty() const { return flagged_after_empty_; }
  // spectra that used each weight version of a channel, keyed by {channel, version}
  std::map<std::pair<unsigned, unsigned>, uint64_t> version_use;
  // channel spectra that changed to a newer set, and that kept the old one while a newer was
  // already eligible
  uint64_t switches = 0;
  uint64_t kept_old = 0;
  // spectra accepted by ingest and not yet delivered or known dropped
  size_t outstanding() const { return expected_.size(); }
  // indices of the spectra passed over by a drop flag, in order
  std::vector<uint64_t> dropped_spectra;
  // a channel's first delivered spectrum on a newer weight version, and its last one on the older
  struct VersionSwitch {
    unsigned channel = 0;
    unsigned from = 0, to = 0;
    uint64_t spectrum = 0;
    uint64_t previous = kNever;
  };
  std::vector<VersionSwitch> switch_log;

 private:
  friend class Harness;
  friend class StreamSource;
  void expect(ExpectedSpectrum spectrum) { expected_.push_back(std::move(spectrum)); }
  // the design's counters restart at reset, and so do these
  void clear() {
    expected_.clear();
    current_.fill(0);
    version_use.clear();
    dropped_spectra.clear();
    switch_log.clear();
    last_seen_.fill(kNever);
    undecided_at_ = kNever;
    matched_ = dropped_ = aborted_ = empty_aborts_ = dropped_aborted_ = flagged_after_empty_ = switches = kept_old = 0;
  }
  bool matches(Harness& harness, const ExpectedSpectrum& expected, const OutSpectrum& seen,
               std::string* why, bool commit);
  std::optional<size_t> choose(Harness& harness, const std::vector<size_t>& places, bool final);

  std::deque<ExpectedSpectrum> expected_;
  std::array<unsigned, kChannels> current_{};
  std::array<uint64_t, kChannels> last_seen_ = filled_never();
  static std::array<uint64_t, kChannels> filled_never() {
    std::array<uint64_t, kChannels> values;
    values.fill(kNever);
    return values;
  }
  uint64_t matched_ = 0, dropped_ = 0, aborted_ = 0, empty_aborts_ = 0, dropped_aborted_ = 0,
           flagged_after_empty_ = 0;
  // sink.spectra() when the front delivery was left undecided
  uint64_t undecided_at_ = kNever;
};

// weight-load descriptor ring on host memory
class WeightRing {
 public:
  void setup(uint64_t ring_base, unsigned entries, uint64_t data_base);
  // the same without the register writes, for a ring the test has programmed itself
  void adopt(uint64_t ring_base, unsigned entries, uint64_t data_base);
  void enable(bool on);
  // writes the set and its descriptor, advances RING_TAIL, records a new model version
  unsigned load(unsigned channel, const WeightSet& weights);
  uint64_t descriptor_address(unsigned entry) const { return ring_base_ + uint64_t(entry) * kDescriptorBytes; }
  uint64_t data_address(unsigned entry) const;
  // reads RING_HEAD and marks the loads it passed as required from the next spectrum
  uint32_t head();
  unsigned tail() const { return tail_; }
  // RING_TAIL moved to any entry while enabled: the entries from the old tail up to it are queued with what
  // host memory holds in them now. take_tail is the same for a write the test has made itself.
  void move_tail(unsigned tail);
  void take_tail(unsigned tail);
  bool wait_drained(uint64_t max_cycles);

 private:
  friend class Harness;
  explicit WeightRing(Harness& harness) : harness_(harness) {}
  Harness& harness_;
  uint64_t ring_base_ = kRingBase, data_base_ = kWeightBase;
  unsigned entries_ = 64, tail_ = 0, head_ = 0;
  std::deque<std::pair<unsigned, unsigned>> outstanding_;   // {channel, version} past the head
};

// readies seen in the first cycle after reset
struct PortReady {
  bool s_axis_tready = false;
  bool s_axil_awready = false;
  bool s_axil_wready = false;
  bool s_axil_arready = false;
};

struct Options {
  std::string test;
  uint64_t seed = 1;
  std::string trace;   // vcd file, needs a build with --trace
  bool verbose = false;
};

class Harness {
 public:
  explicit Harness(const Options& options, int argc = 0, char** argv = nullptr);
  ~Harness();

  // clock and reset
  void step(uint64_t cycles = 1);
  void reset(uint64_t cycles = 16);
  void reset_asserted(bool low);   // hold rst_n low from the next cycle until released
  // steps until done() or max_cycles; false on time-out
  bool wait(const std::function<bool()>& done, uint64_t max_cycles);
  // waits for the source to empty and every accepted spectrum to be delivered or dropped
  bool drain(uint64_t max_cycles = 200000);
  // input idle, the output FIFO empty and kQuietCycles since the last input beat
  static constexpr uint64_t kQuietCycles = 256;
  bool output_quiet() const;
  // an undecided flagged delivery is settled once the output is quiet, before the drop counter is read
  void settle_output(uint64_t max_cycles = 20000);
  uint64_t cycle() const { return cycle_; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }

  // ports
  StreamSource source;
  StreamSink sink;
  AxilMaster axil;
  AxiMemory memory;
  IrqMonitor irq;
  BeamChecker checker;
  WeightRing ring;

  // reference model, fed with every accepted input beat
  Model model;

  std::mt19937_64& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
  uint64_t seed() const { return options_.seed; }
  const Options& options() const { return options_; }
  Vqh_top& top() { return *top_; }
  bool in_reset() const { return in_reset_; }
  const PortReady& first_cycle_after_reset() const { return first_ready_; }
  // weight version the checker last matched for a channel
  unsigned checker_version(unsigned channel) const { return checker.current_[channel]; }

  // called every cycle after the ports are sampled, before the clock edge
  std::vector<std::function<void(Harness&)>> monitors;

  // In reset, reset_drive replaces drive_reset_inputs where it is set, and reset_monitor sees the outputs
  // of every reset cycle before the clock edge.
  std::function<void(Harness&)> reset_drive;
  std::function<void(Harness&)> reset_monitor;

  // "MEASURED name value target" lines, and a failure if a measured target was missed
  void measure(const std::string& name, double value, const std::string& target, bool met);
  void log(const std::string& text);
  const std::vector<std::string>& misses() const { return misses_; }

 private:
  void tick();
  void check_reset_outputs();

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vqh_top> top_;
  VerilatedVcdC* trace_ = nullptr;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 2000000;
  bool in_reset_ = false;
  uint64_t reset_cycles_ = 0;
  bool first_after_reset_ = false;
  PortReady first_ready_;
  std::vector<std::string> misses_;
};

// A monitor for the life of its owner. It is left as a no-op afterwards, so the indices of later monitors hold.
class ScopedMonitor {
 public:
  ScopedMonitor(Harness& h, std::function<void(Harness&)> body) : h_(h), index_(h.monitors.size()) {
    h.monitors.push_back(std::move(body));
  }
  ~ScopedMonitor() { stop(); }
  ScopedMonitor(const ScopedMonitor&) = delete;
  ScopedMonitor& operator=(const ScopedMonitor&) = delete;
  void stop() { h_.monitors[index_] = [](Harness&) {}; }

 private:
  Harness& h_;
  size_t index_;
};

// The host port is driven pin by pin and the clock is run here, because the testbench master holds
// one write at a time. Nothing else may be in flight while it runs.
class RawHost {
 public:
  explicit RawHost(Harness& harness);

  struct Seen {
    bool awready = false, wready = false, arready = false;
    bool bvalid = false, rvalid = false;
    unsigned bresp = 0, rresp = 0;
    uint32_t rdata = 0;
    bool aw = false, w = false, ar = false, b = false, r = false;   // handshakes in this cycle
  };

  bool awvalid = false, wvalid = false, arvalid = false, bready = false, rready = true;
  uint32_t awaddr = 0, wdata = 0, araddr = 0;
  uint64_t cycle = 0;

  Seen tick();

 private:
  Vqh_top& t_;
};

// host port handshakes, the rises of the two responses and the irq edges, by cycle
struct HostPortWatch {
  uint64_t aw = 0, w = 0, ar = 0;
  uint64_t bvalid = 0, rvalid = 0;
  uint64_t irq_rise = 0, irq_fall = 0, irq_rises = 0, irq_falls = 0;
  bool last_bvalid = false, last_rvalid = false, last_irq = false;

  // overrides of the master's drive, applied in the same cycle
  bool strobe_armed = false;
  uint8_t strobe = 0xf;
  unsigned prot = 0;

  // the monitor stays for the rest of the test
  void attach(Harness& h);
  void sample(Harness& h);
};

// fails unless the register reads expected
void expect_register(Harness& h, uint32_t address, uint64_t expected, const std::string& name);

std::string hex(uint64_t value);

// failures are collected so that one run reports every deviation
struct Findings {
  std::vector<std::string> items;
  void check(bool ok, const std::string& what) {
    if (!ok) items.push_back(what);
  }
  void finish(Harness& h, const char* test);
};

// a register read that must answer OKAY with the expected value
void expect_read(Harness& h, Findings& findings, uint32_t address, uint32_t expected, const std::string& name);

// the ring set up again at the given bases, loaded with the sets and drained
void load_ring(Harness& h, uint64_t ring_base, uint64_t weight_base,
               const std::vector<std::pair<unsigned, WeightSet>>& sets);

// One interferer on input k alone gives Q = e_k exactly, so the projection zeroes input k and keeps every
// other weight. A largest part between 1100 and 2047 keeps each beam's power and shift unchanged.
WeightSet nulled_channel_weights(Harness& h, unsigned k);

// Solver registers, each value masked to its field. The solver, review and statistics tests write ALPHA
// ahead of TOLERANCE and COLLAPSE, and they keep that order so that every write stays in its cycle.
enum class SolverOrder { tolerance_first, alpha_first };
void write_solver(Harness& h, unsigned columns, unsigned max_iter, uint32_t tolerance = 0, uint32_t collapse = 16,
                  uint32_t alpha = 4 << 8, SolverOrder order = SolverOrder::tolerance_first);

// a TABLE_WRITE word that maps the channel to the slot
uint32_t map_entry(unsigned channel, unsigned slot);

// table writes mirrored in the model, where map_channel returns whether the model takes the mapping
bool map_channel(Harness& h, unsigned channel, unsigned slot);
void commit_table(Harness& h);

// slot 0 on one channel from the first spectrum, which applies the table, and the schedule from the
// next, so slot 0's first window is spectra 1 to 1024
void map_and_start(Harness& h, unsigned channel);

// One interferer on input k gives warm-start column 0 as e_k times a unit phase, in 16+16 bits at 2^-14.
void check_warm_element(Findings& findings, unsigned element, unsigned k, uint32_t word);

// a projected bank read back over the memory window
WeightSet read_bank(Harness& h, unsigned bank, unsigned slot);

// a channel's quiescent words and shift word as the memory windows return them
struct WindowSet {
  std::array<uint32_t, kBeams * kInputs> words{};
  uint32_t shift = 0;
  bool operator==(const WindowSet& other) const { return words == other.words && shift == other.shift; }
};

WindowSet read_window(Harness& h, unsigned channel);
WindowSet window_of(const WeightSet& weights);
std::string window_difference(const WindowSet& seen, const WindowSet& expected);

// random spectra behind the stream until stopped, and the drain after it with the sent count checked
void feed_random(Harness& h);
void finish_random(Harness& h);

// register polls until the condition holds; false on time-out
bool poll_until(Harness& h, const std::function<bool()>& done, uint64_t max_cycles);

// the bank in force and the channel's probe outputs, as stem.readback and stem.probe_out for the
// reference projector
void write_projector_files(const std::string& stem, const WeightSet& bank,
                           const std::vector<const OutSpectrum*>& probes, unsigned channel);

// actions fired at the start of exact cycles
class Timeline {
 public:
  void at(uint64_t cycle, std::function<void()> action) { actions_.emplace(cycle, std::move(action)); }
  void run_to(Harness& h, uint64_t end);

 private:
  std::multimap<uint64_t, std::function<void()>> actions_;
};

// stimulus
Vector random_vector(std::mt19937_64& rng, int amplitude = 128);
Spectrum random_spectrum(std::mt19937_64& rng, int amplitude = 128);
// weights up to magnitude amplitude, shifts from min_shift to max_shift
WeightSet random_weight_set(std::mt19937_64& rng, int amplitude = 2048, unsigned min_shift = 0,
                            unsigned max_shift = 15);

// test registry, usable from any .cpp file linked into the testbench
struct TestCase {
  std::string name;
  std::function<void(Harness&)> body;
  uint64_t watchdog;
};

std::vector<TestCase>& test_registry();
int register_test(const char* name, std::function<void(Harness&)> body, uint64_t watchdog);

}  // namespace qh

#define QH_TEST(name, watchdog_cycles)                                              \
  static void qh_test_##name(qh::Harness& h);                                      \
  [[maybe_unused]] static const int qh_test_registered_##name =                    \
      qh::register_test(#name, qh_test_##name, watchdog_cycles);                   \
  static void qh_test_##name(qh::Harness& h)
