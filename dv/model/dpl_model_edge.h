// Edge-directed demosaic

#pragma once

#include <array>
#include <cstdint>

// 5x5 neighborhood of a pixel, indexed [j + 2][i + 2] by row and column offset
struct DplEdgeWindow {
  std::array<std::array<int32_t, 5>, 5> value{};
  std::array<std::array<bool, 5>, 5> sat{};
};

enum class DplEdgeDirection { fallback, horizontal, vertical };

struct DplEdgeResult {
  std::array<int32_t, 4> code{};  // I0, I45, I90, I135 as 12.2 codes
  bool sat = false;
  DplEdgeDirection direction = DplEdgeDirection::fallback;
};

// Orientations at the four offset parities: own, horizontal, vertical and diagonal neighbors
struct DplEdgeOrientations {
  uint32_t own = 0;
  uint32_t horizontal = 1;
  uint32_t vertical = 2;
  uint32_t diagonal = 3;
};

namespace DplEdge {

// Gather the window of real pixel (x, y); the maps give the mirrored coordinate of u at [u + 2], -1 for none
DplEdgeWindow gather(const int32_t* value, const uint8_t* saturated, int32_t real_width,
                     const int32_t* column_map, const int32_t* row_map, int32_t x, int32_t y);

// Orientations of the window from the effective layout [py][px]
DplEdgeOrientations orientations(const uint32_t effective[2][2], int32_t x, int32_t y);

// Codes and saturation flag of the centre pixel for DMS_RATIO = ratio
DplEdgeResult demosaic(const DplEdgeWindow& window, const DplEdgeOrientations& orientation,
                       uint32_t ratio);

}  // namespace DplEdge
