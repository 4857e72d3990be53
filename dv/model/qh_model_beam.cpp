#include <algorithm>
#include <cstring>

#include "qh_model.h"

namespace qh {

int32_t sign_extend(uint32_t value, unsigned bits) {
  uint32_t mask = (bits >= 32) ? ~0u : ((1u << bits) - 1);
  value &= mask;
  if (bits < 32 && (value >> (bits - 1)) & 1) value |= ~mask;
  return static_cast<int32_t>(value);
}

// input beats

Complex InBeat::sample(unsigned j) const {
  uint32_t half = (data[j / 2] >> (16 * (j % 2))) & 0xffffu;
  return {sign_extend(half & 0xff, 8), sign_extend(half >> 8, 8)};
}

void InBeat::set_sample(unsigned j, Complex value) {
  uint32_t half = (uint32_t(value.re) & 0xff) | ((uint32_t(value.im) & 0xff) << 8);
  unsigned shift = 16 * (j % 2);
  data[j / 2] = (data[j / 2] & ~(0xffffu << shift)) | (half << shift);
}

std::array<InBeat, kBeatsPerChannel> channel_beats(unsigned channel, const Vector& x) {
  std::array<InBeat, kBeatsPerChannel> beats;
  for (unsigned b = 0; b < kBeatsPerChannel; ++b) {
    beats[b].channel = channel;
    beats[b].sos = (channel == 0 && b == 0);
    for (unsigned j = 0; j < kInputsPerBeat; ++j) beats[b].set_sample(j, x[b * kInputsPerBeat + j]);
  }
  return beats;
}

std::vector<InBeat> spectrum_beats(const Spectrum& spectrum) {
  std::vector<InBeat> beats;
  beats.reserve(kBeatsPerSpectrum);
  for (unsigned c = 0; c < kChannels; ++c)
    for (const InBeat& beat : channel_beats(c, spectrum[c])) beats.push_back(beat);
  return beats;
}

// host formats

std::vector<uint8_t> WeightSet::to_host() const {
  std::vector<uint8_t> bytes(kWeightSetBytes, 0);
  for (unsigned b = 0; b < kBeams; ++b)
    for (unsigned i = 0; i < kInputs; ++i) {
      uint32_t word = (uint32_t(w[b][i].re) & 0xfff) | ((uint32_t(w[b][i].im) & 0xfff) << 16);
      std::memcpy(&bytes[4 * (b * kInputs + i)], &word, 4);
    }
  std::memcpy(&bytes[1024], &shift, 4);
  return bytes;
}

WeightSet WeightSet::from_host(const uint8_t* bytes) {
  WeightSet set;
  for (unsigned b = 0; b < kBeams; ++b)
    for (unsigned i = 0; i < kInputs; ++i) {
      uint32_t word;
      std::memcpy(&word, bytes + 4 * (b * kInputs + i), 4);
      set.w[b][i] = {sign_extend(word & 0xfff, 12), sign_extend((word >> 16) & 0xfff, 12)};
    }
  std::memcpy(&set.shift, bytes + 1024, 4);
  return set;
}

bool WeightSet::operator==(const WeightSet& other) const {
  return shift == other.shift && w == other.w;
}

std::array<uint8_t, kDescriptorBytes> Descriptor::to_host() const {
  std::array<uint8_t, kDescriptorBytes> bytes{};
  uint64_t first = address & ((uint64_t(1) << 40) - 1);
  uint64_t second = channel & 0xff;
  std::memcpy(&bytes[0], &first, 8);
  std::memcpy(&bytes[8], &second, 8);
  return bytes;
}

Descriptor Descriptor::from_host(const uint8_t* bytes) {
  uint64_t first, second;
  std::memcpy(&first, bytes, 8);
  std::memcpy(&second, bytes + 8, 8);
  return {first & ((uint64_t(1) << 40) - 1), unsigned(second & 0xff)};
}

uint32_t weight_window_word(Complex weight) {
  return (uint32_t(weight.re) & 0xffff) | ((uint32_t(weight.im) & 0xffff) << 16);
}

// beamformer

int32_t shift_round_saturate(int64_t sum, unsigned shift) {
  if (shift > 0) sum = (sum + (int64_t(1) << (shift - 1))) >> shift;
  return int32_t(std::clamp<int64_t>(sum, -32768, 32767));
}

std::array<Complex, kBeams> form_beams(const WeightSet& weights, const Vector& x) {
  std::array<Complex, kBeams> beams;
  for (unsigned b = 0; b < kBeams; ++b) {
    int64_t re = 0, im = 0;
    for (unsigned i = 0; i < kInputs; ++i) {
      const Complex& w = weights.w[b][i];
      re += int64_t(w.re) * x[i].re + int64_t(w.im) * x[i].im;
      im += int64_t(w.re) * x[i].im - int64_t(w.im) * x[i].re;
    }
    beams[b] = {shift_round_saturate(re, weights.shift_of(b)),
                shift_round_saturate(im, weights.shift_of(b))};
  }
  return beams;
}

std::array<uint64_t, kOutBeatsPerChannel> pack_beams(const std::array<Complex, kBeams>& beams) {
  std::array<uint64_t, kOutBeatsPerChannel> out{};
  for (unsigned m = 0; m < kOutBeatsPerChannel; ++m)
    for (unsigned half = 0; half < 2; ++half) {
      const Complex& y = beams[2 * m + half];
      uint64_t word = (uint64_t(uint32_t(y.re) & 0xffff)) | (uint64_t(uint32_t(y.im) & 0xffff) << 16);
      out[m] |= word << (32 * half);
    }
  return out;
}

std::array<uint64_t, kOutBeatsPerChannel> channel_output(const WeightSet& weights, const Vector& x) {
  return pack_beams(form_beams(weights, x));
}

Complex unpack_beam(uint64_t beat, unsigned half) {
  uint32_t word = uint32_t(beat >> (32 * half));
  return {sign_extend(word & 0xffff, 16), sign_extend(word >> 16, 16)};
}

// model state

void Model::reset() {
  hunting_ = true;
  in_spectrum_ = false;
  position_ = 0;
  frame_errors.fill(0);
  clips.fill(0);
  spectra_started = spectra_completed = spectra_aborted = 0;
  finished.clear();
  current_ = ExpectedSpectrum{};
  for (auto& list : versions_) list.assign(1, WeightVersion{});
  active_.fill(std::nullopt);
  shadow_.fill(std::nullopt);
  generation_.fill(0);
  commit_pending_ = false;
  slot_rejects = 0;
  remapped.clear();
}

// ingest framing

void Model::finish(bool aborted) {
  current_.aborted = aborted;
  if (aborted)
    ++spectra_aborted;
  else
    ++spectra_completed;
  finished.push_back(std::move(current_));
  current_ = ExpectedSpectrum{};
  in_spectrum_ = false;
}

void Model::boundary() {
  remapped.clear();
  if (commit_pending_) {
    for (unsigned s = 0; s < kSlots; ++s) {
      std::optional<unsigned> before, after;
      for (unsigned c = 0; c < kChannels; ++c) {
        if (active_[c] == s) before = c;
        if (shadow_[c] == s) after = c;
      }
      if (before != after) {
        generation_[s] = (generation_[s] + 1) & 0xff;
        remapped.push_back(s);
      }
    }
    active_ = shadow_;
    commit_pending_ = false;
  }
  hunting_ = false;
  in_spectrum_ = true;
  position_ = 0;
  current_ = ExpectedSpectrum{};
  current_.index = spectrum_++;
  ++spectra_started;
}

IngestEvent Model::accept(const InBeat& beat) {
  IngestEvent event;
  event.channel = beat.channel;

  if (beat.sos && beat.channel == 0) {
    if (in_spectrum_ && position_ > 0) {
      event.error = FrameError::early_sos;
      event.aborted = true;
      ++frame_errors[unsigned(FrameError::early_sos)];
      finish(true);
    }
    boundary();
    event.boundary = true;
  } else if (hunting_) {
    event.discarded = true;
    return event;
  } else if (!in_spectrum_) {
    event.error = beat.sos ? FrameError::channel : FrameError::missing_sos;
  } else if (beat.sos || beat.channel != position_ / kBeatsPerChannel) {
    event.error = FrameError::channel;
    event.aborted = true;
  }

  if (!event.boundary && event.error != FrameError::none) {
    ++frame_errors[unsigned(event.error)];
    if (event.aborted) finish(true);
    hunting_ = true;
    event.discarded = true;
    return event;
  }

  // well-framed beat
  event.spectrum = current_.index;
  event.beat = position_ % kBeatsPerChannel;
  for (unsigned j = 0; j < kInputsPerBeat; ++j) {
    Complex x = beat.sample(j);
    unsigned input = event.beat * kInputsPerBeat + j;
    vector_[input] = x;
    if (x.re == -128 || x.re == 127 || x.im == -128 || x.im == 127) ++clips[input];
  }
  ++position_;
  if (event.beat == kBeatsPerChannel - 1) {
    event.channel_done = true;
    current_.channels.push_back(vector_);
  }
  if (position_ == kBeatsPerSpectrum) {
    event.spectrum_done = true;
    finish(false);
  }
  return event;
}

// weights

unsigned Model::add_version(unsigned channel, const WeightSet& weights, uint64_t eligible_from) {
  WeightVersion version;
  version.weights = weights;
  version.loaded = true;
  version.eligible_from = eligible_from;
  versions_[channel].push_back(version);
  return unsigned(versions_[channel].size() - 1);
}

void Model::require_version(unsigned channel, unsigned version, uint64_t from_spectrum) {
  auto& v = versions_[channel].at(version);
  v.required_from = std::min(v.required_from, from_spectrum);
}

void Model::cancel_version(unsigned channel, unsigned version) {
  auto& v = versions_[channel].at(version);
  v.eligible_from = kNever;
  v.required_from = kNever;
}

bool Model::loaded(unsigned channel) const { return versions_[channel].size() > 1; }

// slot table

bool Model::slot_write(unsigned channel, std::optional<unsigned> slot) {
  if (slot) {
    for (unsigned c = 0; c < kChannels; ++c)
      if (c != channel && shadow_[c] == slot) {
        ++slot_rejects;
        return false;
      }
  }
  shadow_[channel] = slot;
  return true;
}

std::optional<unsigned> Model::slot_channel(unsigned slot) const {
  for (unsigned c = 0; c < kChannels; ++c)
    if (active_[c] == slot) return c;
  return std::nullopt;
}

}  // namespace qh
