#include "qh_model_blank.h"

#include <algorithm>
#include <stdexcept>
#include <string>

namespace qh_model {

// the mean update relies on an arithmetic right shift of a negative difference
static_assert((int64_t(-3) >> 1) == -2, "signed right shift must round towards minus infinity");

BlankConfig BlankConfig::from_registers(uint32_t control, uint32_t run, uint32_t floor) {
  BlankConfig config;
  config.enable = control & 1;
  config.threshold = control >> 8 & 0xff;
  config.shift = control >> 16 & 0xf;
  config.hold = control >> 24 & 0xf;
  config.run_limit = run & 0xff;
  config.floor = floor & 0x1fffff;
  return config;
}

uint32_t BlankConfig::control() const {
  return uint32_t(enable) | (threshold & 0xff) << 8 | (shift & 0xf) << 16 | (hold & 0xf) << 24;
}

bool BlankConfig::operator==(const BlankConfig& other) const {
  return enable == other.enable && threshold == other.threshold && shift == other.shift && hold == other.hold &&
         run_limit == other.run_limit && floor == other.floor;
}

const char* decision_name(BlankDecision decision) {
  switch (decision) {
    case BlankDecision::off: return "off";
    case BlankDecision::seeded: return "seeded";
    case BlankDecision::kept: return "kept";
    case BlankDecision::blanked: return "blanked";
    case BlankDecision::reseeded: return "reseeded";
  }
  return "?";
}

unsigned bit_length(uint32_t value) {
  unsigned bits = 0;
  while (value) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

bool Detector::operator==(const Detector& other) const {
  return mean == other.mean && kept == other.kept && hold == other.hold && run == other.run &&
         seeded == other.seeded;
}

void Detector::seed(uint32_t power) {
  mean = uint64_t(power) << kBlankFraction;
  kept = 1;
  hold = 0;
  run = 0;
  seeded = true;
}

bool Detector::detects(uint32_t power, const BlankConfig& config) const {
  const uint64_t product = uint64_t(config.threshold) * (mean >> kBlankMeanDrop);
  return (uint64_t(power) << 7) > product && power > config.floor;
}

BlankDecision Detector::step(uint32_t power, const BlankConfig& config) {
  if (power > (1u << 20)) throw std::logic_error("blank model: power " + std::to_string(power) + " above 2^20");
  if (!config.enable) return BlankDecision::off;
  if (!seeded) {
    seed(power);
    return BlankDecision::seeded;
  }

  const bool detect = detects(power, config);
  if (detect || hold != 0) {
    if (run >= config.run_limit) {
      seed(power);
      return BlankDecision::reseeded;
    }
    hold = detect ? config.hold : hold - 1;
    ++run;
    return BlankDecision::blanked;
  }

  const unsigned shift = std::min(config.shift, bit_length(kept));
  const int64_t difference = (int64_t(power) << kBlankFraction) - int64_t(mean);
  mean = uint64_t(int64_t(mean) + (difference >> shift));
  if (mean > kBlankMeanMask) throw std::logic_error("blank model: mean left 36 bits");
  kept = std::min(kept + 1, kBlankKeptMax);
  run = 0;
  return BlankDecision::kept;
}

void Blanker::reset() {
  control_ = kBlankControlReset;
  run_ = kBlankRunReset;
  floor_ = kBlankFloorReset;
  config_ = BlankConfig::from_registers(control_, run_, floor_);
  for (Detector& detector : detectors_) detector.unseed();
  blanked_ = 0;
  reseeds_ = 0;
  ever_enabled_ = false;
}

void Blanker::write_control(uint32_t value) { control_ = value; }
void Blanker::write_run(uint32_t value) { run_ = value; }
void Blanker::write_floor(uint32_t value) { floor_ = value; }

void Blanker::boundary(uint32_t remapped) {
  const bool was_enabled = config_.enable;
  config_ = BlankConfig::from_registers(control_, run_, floor_);
  ever_enabled_ |= config_.enable;
  for (int slot = 0; slot < kBlankSlots; ++slot)
    if ((config_.enable && !was_enabled) || (remapped >> slot & 1)) detectors_[slot].unseed();
}

BlankDecision Blanker::snapshot(int slot, uint32_t power) {
  const BlankDecision decision = detectors_.at(slot).step(power, config_);
  blanked_ += decision == BlankDecision::blanked;
  reseeds_ += decision == BlankDecision::reseeded;
  return decision;
}

}  // namespace qh_model
