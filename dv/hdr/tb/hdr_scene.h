// HDR scenes

#pragma once

#include <cstdint>
#include <string>
#include <vector>

// Kind is static, moving, random, flat or ramp. Light is in input codes of the longest exposure
// and may lie far above full scale; a shorter exposure with gain g sees 256 / g of it.
struct HdrSceneOptions {
  std::string kind = "static";
  uint32_t full_scale = 4095;
  uint32_t black[4] = {0, 0, 0, 0};  // phases (0,0), (1,0), (0,1), (1,1)
  uint32_t max_gain = 0x100;
  double noise = 0.0;
  uint32_t value = 0;
  uint64_t seed = 1;
};

class HdrScene {
 public:
  explicit HdrScene(const HdrSceneOptions& options) : options_(options) {}

  // Raw 16-bit lane values of one frame in raster order, as exposure `gain` (Q8.8) sees it
  std::vector<uint16_t> frame(uint32_t index, uint32_t gain, uint32_t width, uint32_t height) const;

 private:
  double light(uint32_t index, uint32_t x, uint32_t y, uint32_t width, uint32_t height) const;

  HdrSceneOptions options_;
};
