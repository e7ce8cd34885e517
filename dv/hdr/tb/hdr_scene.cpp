// HDR scenes

#include "hdr_scene.h"

#include <algorithm>
#include <cmath>

#include "tb_random.h"

double HdrScene::light(uint32_t index, uint32_t x, uint32_t y, uint32_t width, uint32_t height) const {
  const double top = options_.full_scale * std::max(1.0, options_.max_gain / 256.0) * 2.0;
  if (options_.kind == "ramp") return top * (x + 0.5) / width;

  // Bands on a log scale from deep shadow to twice the top of the longest exposure's range
  const double span = std::log2(top) + 4.0;
  const double band = std::floor(16.0 * x / width) / 15.0;
  double level = std::exp2(span * band - 4.0) * (1.0 + 0.15 * std::sin(0.7 * y + 0.3 * x));

  // A square that moves a few pixels a frame, bright in the dark half and dark in the bright half
  if (options_.kind == "moving") {
    const uint32_t side = std::max<uint32_t>(6, std::min(width, height) / 3);
    const uint32_t left = (7 * index) % std::max<uint32_t>(1, width - side);
    const uint32_t upper = (3 * index) % std::max<uint32_t>(1, height - std::min(height, side) + 1);
    if (x >= left && x < left + side && y >= upper && y < upper + side) level = band < 0.5 ? top / 3.0 : 2.0;
  }
  return level;
}

std::vector<uint16_t> HdrScene::frame(uint32_t index, uint32_t gain, uint32_t width, uint32_t height) const {
  std::vector<uint16_t> raw(static_cast<size_t>(width) * height);
  Random random(options_.seed * 1000003ull + index * 7919ull + gain);
  const double scale = gain ? 256.0 / gain : 256.0;
  for (uint32_t y = 0; y < height; ++y)
    for (uint32_t x = 0; x < width; ++x) {
      const uint32_t black = options_.black[(x & 1) + 2 * (y & 1)];
      double code = 0.0;
      if (options_.kind == "flat") {
        code = options_.value;
      } else if (options_.kind == "random") {
        // A quarter of the codes anywhere in the lane, the rest up to just past full scale
        code = random.chance(0.25) ? static_cast<double>(random.next() & 0xFFFF)
                                   : static_cast<double>(random.range(0, options_.full_scale + black + 8));
      } else {
        code = black + light(index, x, y, width, height) * scale + options_.noise * random.gaussian();
      }
      raw[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::min(65535.0, std::max(0.0, std::round(code))));
    }
  return raw;
}
