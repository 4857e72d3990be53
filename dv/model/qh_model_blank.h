#pragma once

#include <array>
#include <cstdint>

namespace qh_model {

constexpr int kBlankSlots = 32;
constexpr int kBlankInputs = 32;
constexpr int kBlankFraction = 15;               // fraction bits of the mean
constexpr int kBlankMeanDrop = 12;               // mean bits below the threshold product
constexpr unsigned kBlankKeptMax = 1u << 15;
constexpr uint64_t kBlankMeanMask = (uint64_t(1) << 36) - 1;

// register reset values
constexpr uint32_t kBlankControlReset = 0x010A8000u;
constexpr uint32_t kBlankRunReset = 8;
constexpr uint32_t kBlankFloorReset = 0;
constexpr uint32_t kBlankLimitReset = 0x7FFF;

// BLANK_CONTROL, BLANK_RUN and BLANK_FLOOR as the detectors use them
struct BlankConfig {
  bool enable = false;
  unsigned threshold = 0x80;   // T, unsigned 4.4
  unsigned shift = 10;         // a
  unsigned hold = 1;           // H
  unsigned run_limit = 8;      // L
  uint32_t floor = 0;

  static BlankConfig from_registers(uint32_t control, uint32_t run, uint32_t floor);
  uint32_t control() const;
  bool operator==(const BlankConfig& other) const;
  bool operator!=(const BlankConfig& other) const { return !(*this == other); }
};

enum class BlankDecision {
  off,        // blanking disabled, nothing changed
  seeded,     // an unseeded detector took the snapshot as its mean
  kept,       // mean updated
  blanked,
  reseeded    // a candidate at the run limit, kept and taken as the new mean
};

const char* decision_name(BlankDecision decision);
inline bool is_blanked(BlankDecision decision) { return decision == BlankDecision::blanked; }

// sum over the 32 inputs of re^2 + im^2, at most 2^20
template <typename Vector>
uint32_t snapshot_power(const Vector& x) {
  uint32_t power = 0;
  for (int i = 0; i < kBlankInputs; ++i) power += uint32_t(int(x[i].re) * int(x[i].re) + int(x[i].im) * int(x[i].im));
  return power;
}

// bit length of kept: 1 for 1, 2 for 2 and 3, up to 16 for 2^15
unsigned bit_length(uint32_t value);

struct Detector {
  uint64_t mean = 0;   // unsigned 21.15
  unsigned kept = 0;
  unsigned hold = 0;
  unsigned run = 0;
  bool seeded = false;

  void unseed() { *this = Detector{}; }
  void seed(uint32_t power);
  // threshold test alone, without hold, run limit or state change
  bool detects(uint32_t power, const BlankConfig& config) const;
  BlankDecision step(uint32_t power, const BlankConfig& config);
  bool operator==(const Detector& other) const;
  bool operator!=(const Detector& other) const { return !(*this == other); }
};

// the 32 detectors, in stream order: register writes, boundaries and complete snapshots
class Blanker {
 public:
  Blanker() { reset(); }
  void reset();

  // register writes, seen from the next boundary
  void write_control(uint32_t value);
  void write_run(uint32_t value);
  void write_floor(uint32_t value);
  uint32_t control_register() const { return control_; }
  uint32_t run_register() const { return run_; }
  uint32_t floor_register() const { return floor_; }

  // a boundary samples the registers, then unseeds every detector when the sampled enable rises and the
  // detectors of the remapped slots (bit s for slot s)
  void boundary(uint32_t remapped = 0);
  // a complete snapshot of a mapped slot, captured or not
  BlankDecision snapshot(int slot, uint32_t power);
  template <typename Vector>
  BlankDecision snapshot_of(int slot, const Vector& x) { return snapshot(slot, snapshot_power(x)); }

  // values in force for the spectrum the latest boundary started
  const BlankConfig& config() const { return config_; }
  const Detector& detector(int slot) const { return detectors_.at(slot); }
  Detector& detector(int slot) { return detectors_.at(slot); }

  // CNT_BLANKED and CNT_BLANK_RESEEDS, unsaturated
  uint64_t blanked() const { return blanked_; }
  uint64_t reseeds() const { return reseeds_; }
  // the sampled enable was set at some boundary
  bool ever_enabled() const { return ever_enabled_; }

 private:
  uint32_t control_ = kBlankControlReset;
  uint32_t run_ = kBlankRunReset;
  uint32_t floor_ = kBlankFloorReset;
  BlankConfig config_{};
  std::array<Detector, kBlankSlots> detectors_{};
  uint64_t blanked_ = 0;
  uint64_t reseeds_ = 0;
  bool ever_enabled_ = false;
};

}  // namespace qh_model
