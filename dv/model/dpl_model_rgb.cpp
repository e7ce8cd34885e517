// Color map reference

#include "dpl_model_rgb.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "../../sw/dpl_regs.h"

namespace {

constexpr uint32_t kChannelMask = 0x00FFFFFFu;
constexpr uint32_t kFlagMask = 0x0F000000u;
constexpr uint32_t kUnusedMask = 0xF0000000u;

uint32_t round_channel(double value) {
  return static_cast<uint32_t>(std::clamp(std::floor(value + 0.5), 0.0, 255.0));
}

uint32_t pack(uint32_t red, uint32_t green, uint32_t blue) { return (red << 16) | (green << 8) | blue; }

uint32_t channel_of(uint32_t pixel, int index) { return (pixel >> (16 - 8 * index)) & 0xFFu; }

void set_why(std::string* why, const char* text) {
  if (why) *why = text;
}

}  // namespace

namespace DplRgb {

uint32_t flags(const DplPixel& pixel) {
  uint32_t result = 0;
  if (pixel.sat) result |= DPL_RGB_FLAG_SAT;
  if (pixel.clamp) result |= DPL_RGB_FLAG_CLAMP;
  if (pixel.floor) result |= DPL_RGB_FLAG_FLOOR;
  if (pixel.pad) result |= DPL_RGB_FLAG_PAD;
  return result;
}

uint32_t tone(const DplPixel& pixel, const DplRegs& regs, const DplTables& tables) {
  const uint32_t map = regs.get(DPL_MAP);
  const uint32_t shift = (map & DPL_MAP_SHIFT_MASK) >> DPL_MAP_SHIFT_SHIFT;
  const uint32_t bank = (map & DPL_MAP_TONE_BANK) != 0 ? 1 : 0;
  const uint32_t index = pixel.s0 > 0 ? std::min<uint32_t>(255, static_cast<uint32_t>(pixel.s0) >> shift) : 0;
  return tables.tone[bank][index];
}

void hexcone(double hue_deg, double saturation, double value, double channel[3]) {
  const double chroma = value * saturation;
  const double sector = std::fmod(hue_deg, 360.0) / 60.0;
  const double second = chroma * (1.0 - std::fabs(std::fmod(sector, 2.0) - 1.0));
  const double offset = value - chroma;
  double red = 0.0, green = 0.0, blue = 0.0;
  switch (static_cast<int>(sector)) {
    case 0: red = chroma; green = second; break;
    case 1: red = second; green = chroma; break;
    case 2: green = chroma; blue = second; break;
    case 3: green = second; blue = chroma; break;
    case 4: red = second; blue = chroma; break;
    default: red = chroma; blue = second; break;
  }
  channel[0] = 255.0 * (red + offset);
  channel[1] = 255.0 * (green + offset);
  channel[2] = 255.0 * (blue + offset);
}

uint32_t tolerance(const DplRegs& regs) {
  const uint32_t gain = (regs.get(DPL_MAP) & DPL_MAP_GAIN_MASK) >> DPL_MAP_GAIN_SHIFT;
  return 2 + (gain + 63) / 64;
}

uint32_t encode(const DplPixel& pixel, const DplRegs& regs, const DplTables& tables) {
  if (pixel.pad) return DPL_RGB_FLAG_PAD;

  // Below the floor the pixel shows the gray of its value
  const uint32_t value = tone(pixel, regs, tables);
  if (pixel.floor) return flags(pixel) | pack(value, value, value);

  const uint32_t gain = (regs.get(DPL_MAP) & DPL_MAP_GAIN_MASK) >> DPL_MAP_GAIN_SHIFT;
  const double saturation = std::min(1.0, std::min(pixel.dolp, 1.0) * gain / 16.0);
  double channel[3];
  hexcone(2.0 * pixel.aolp_deg, saturation, value / 255.0, channel);
  return flags(pixel) | pack(round_channel(channel[0]), round_channel(channel[1]), round_channel(channel[2]));
}

bool check(const DplPixel& pixel, uint32_t observed, const DplRegs& regs, const DplTables& tables,
           std::string* why) {
  char text[200];
  const uint32_t expected = encode(pixel, regs, tables);

  if ((observed & kUnusedMask) != 0) {
    std::snprintf(text, sizeof text, "bits 31:28 of 0x%08X are not zero", observed);
    set_why(why, text);
    return false;
  }

  // The clamp flag may go either way within 2^-11 of DoLP 1
  uint32_t flag_mask = kFlagMask;
  if (DplModel::clamp_may_differ(pixel)) flag_mask &= ~DPL_RGB_FLAG_CLAMP;
  if ((observed & flag_mask) != (expected & flag_mask)) {
    std::snprintf(text, sizeof text, "flags 0x%X, expected 0x%X (sat, clamp, floor, pad)",
                  (observed & kFlagMask) >> 24, (expected & kFlagMask) >> 24);
    set_why(why, text);
    return false;
  }

  // Pad and below-floor pixels are exact
  if (pixel.pad || pixel.floor) {
    if ((observed & kChannelMask) == (expected & kChannelMask)) return true;
    std::snprintf(text, sizeof text, "expected 0x%06X exactly (%s), observed 0x%06X", expected & kChannelMask,
                  pixel.pad ? "pad" : "below floor", observed & kChannelMask);
    set_why(why, text);
    return false;
  }

  // Reserved layouts leave the color undefined
  if (!DplModel::layout_valid(regs)) return true;

  const uint32_t limit = tolerance(regs);
  static const char* const kNames[3] = {"red", "green", "blue"};
  for (int index = 0; index < 3; index++) {
    const uint32_t seen = channel_of(observed, index);
    const uint32_t wanted = channel_of(expected, index);
    const uint32_t distance = seen > wanted ? seen - wanted : wanted - seen;
    if (distance > limit) {
      std::snprintf(text, sizeof text,
                    "%s %u is %u codes from %u (limit %u; DoLP %.5f, AoLP %.3f deg, tone %u)",
                    kNames[index], seen, distance, wanted, limit, pixel.dolp, pixel.aolp_deg,
                    tone(pixel, regs, tables));
      set_why(why, text);
      return false;
    }
  }
  return true;
}

}  // namespace DplRgb
