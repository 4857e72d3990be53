#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <vector>

namespace qh {

constexpr unsigned kInputs = 32;
constexpr unsigned kBeams = 8;
constexpr unsigned kChannels = 256;
constexpr unsigned kSlots = 32;
constexpr unsigned kInputsPerBeat = 8;
constexpr unsigned kBeatsPerChannel = 4;
constexpr unsigned kBeatsPerSpectrum = kChannels * kBeatsPerChannel;
constexpr unsigned kOutBeatsPerChannel = kBeams / 2;
constexpr unsigned kOutBeatsPerSpectrum = kChannels * kOutBeatsPerChannel;
constexpr unsigned kOutFifoDepth = 1536;
constexpr unsigned kAdmitFree = kOutBeatsPerSpectrum;
constexpr unsigned kWeightSetBytes = 1032;
constexpr unsigned kDescriptorBytes = 16;
constexpr uint64_t kNever = ~uint64_t(0);

struct Complex {
  int32_t re = 0;
  int32_t im = 0;
  bool operator==(const Complex& other) const { return re == other.re && im == other.im; }
  bool operator!=(const Complex& other) const { return !(*this == other); }
};

// one channel's 32 samples, and one spectrum of them
using Vector = std::array<Complex, kInputs>;
using Spectrum = std::array<Vector, kChannels>;

struct InBeat {
  std::array<uint32_t, 4> data{};
  unsigned channel = 0;
  bool sos = false;

  Complex sample(unsigned j) const;
  void set_sample(unsigned j, Complex value);
  unsigned user() const { return (sos ? 0x100u : 0u) | (channel & 0xffu); }
};

std::array<InBeat, kBeatsPerChannel> channel_beats(unsigned channel, const Vector& x);
std::vector<InBeat> spectrum_beats(const Spectrum& spectrum);

// framing
enum class FrameError : unsigned { none = 0, early_sos = 1, missing_sos = 2, channel = 3 };

struct IngestEvent {
  bool discarded = false;      // not part of any spectrum
  bool boundary = false;       // a well-framed sos, the spectrum boundary
  FrameError error = FrameError::none;
  bool aborted = false;        // the spectrum in progress was aborted
  bool channel_done = false;   // beat 3 of a channel
  bool spectrum_done = false;  // beat 3 of channel 255
  unsigned channel = 0;
  unsigned beat = 0;
  uint64_t spectrum = 0;       // index of the spectrum the beat belongs to
};

// weights
struct WeightSet {
  // weight (beam, input), 12+12 bits
  std::array<std::array<Complex, kInputs>, kBeams> w{};
  uint32_t shift = 0;

  unsigned shift_of(unsigned beam) const { return (shift >> (4 * beam)) & 0xfu; }
  std::vector<uint8_t> to_host() const;
  static WeightSet from_host(const uint8_t* bytes);
  bool operator==(const WeightSet& other) const;
};

struct Descriptor {
  uint64_t address = 0;
  unsigned channel = 0;
  std::array<uint8_t, kDescriptorBytes> to_host() const;
  static Descriptor from_host(const uint8_t* bytes);
};

// beamformer
int32_t shift_round_saturate(int64_t sum, unsigned shift);
std::array<Complex, kBeams> form_beams(const WeightSet& weights, const Vector& x);
std::array<uint64_t, kOutBeatsPerChannel> pack_beams(const std::array<Complex, kBeams>& beams);
std::array<uint64_t, kOutBeatsPerChannel> channel_output(const WeightSet& weights, const Vector& x);
Complex unpack_beam(uint64_t beat, unsigned half);

// host read window formats
uint32_t weight_window_word(Complex weight);
int32_t sign_extend(uint32_t value, unsigned bits);

// a spectrum as ingest saw it, for the output check
struct ExpectedSpectrum {
  uint64_t index = 0;
  std::vector<Vector> channels;   // completed channels, in order from channel 0
  bool aborted = false;
};

// one weight set in force for a channel, from eligible_from on, and no older one
// from required_from on
struct WeightVersion {
  WeightSet weights;
  bool loaded = false;
  uint64_t eligible_from = 0;
  uint64_t required_from = kNever;
};

class Model {
 public:
  Model() { reset(); }
  void reset();

  // ingest
  IngestEvent accept(const InBeat& beat);
  // the spectrum in progress, or the next one between spectra
  uint64_t spectrum_index() const { return in_spectrum_ ? spectrum_ - 1 : spectrum_; }
  bool in_spectrum() const { return in_spectrum_; }
  bool hunting() const { return hunting_; }
  std::array<uint64_t, 4> frame_errors{};   // by FrameError
  std::array<uint64_t, kInputs> clips{};
  uint64_t spectra_started = 0;
  uint64_t spectra_completed = 0;
  uint64_t spectra_aborted = 0;
  std::deque<ExpectedSpectrum> finished;

  // weight versions, version 0 is the unloaded state after reset
  unsigned add_version(unsigned channel, const WeightSet& weights, uint64_t eligible_from);
  void require_version(unsigned channel, unsigned version, uint64_t from_spectrum);
  // a load that never reached the weight store
  void cancel_version(unsigned channel, unsigned version);
  const std::vector<WeightVersion>& versions(unsigned channel) const {
    return versions_[channel];
  }
  bool loaded(unsigned channel) const;

  // slot table
  bool slot_write(unsigned channel, std::optional<unsigned> slot);
  void slot_commit() { commit_pending_ = true; }
  bool slot_commit_pending() const { return commit_pending_; }
  std::optional<unsigned> active_slot(unsigned channel) const { return active_[channel]; }
  std::optional<unsigned> shadow_slot(unsigned channel) const { return shadow_[channel]; }
  std::optional<unsigned> slot_channel(unsigned slot) const;
  unsigned generation(unsigned slot) const { return generation_[slot]; }
  uint64_t slot_rejects = 0;
  std::vector<unsigned> remapped;   // slots remapped at the latest boundary

  // covariance and schedule

 private:
  void boundary();
  void finish(bool aborted);

  bool hunting_ = true;
  bool in_spectrum_ = false;
  unsigned position_ = 0;
  uint64_t spectrum_ = 0;
  ExpectedSpectrum current_;
  Vector vector_{};

  std::array<std::vector<WeightVersion>, kChannels> versions_;

  std::array<std::optional<unsigned>, kChannels> active_;
  std::array<std::optional<unsigned>, kChannels> shadow_;
  std::array<unsigned, kSlots> generation_{};
  bool commit_pending_ = false;
};

}  // namespace qh
