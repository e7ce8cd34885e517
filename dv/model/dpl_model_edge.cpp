// Edge-directed demosaic

#include "dpl_model_edge.h"

#include <algorithm>
#include <cstdlib>

namespace {

constexpr int32_t kCodeMax = 16383;

int32_t floor_half(int32_t value) { return value >= 0 ? value / 2 : -((1 - value) / 2); }

int32_t clamp_code(int32_t value) { return std::clamp(value, 0, kCodeMax); }

}  // namespace

namespace DplEdge {

DplEdgeWindow gather(const int32_t* value, const uint8_t* saturated, int32_t real_width,
                     const int32_t* column_map, const int32_t* row_map, int32_t x, int32_t y) {
  DplEdgeWindow window;
  for (int32_t j = -2; j <= 2; j++) {
    const int32_t row = row_map[y + j + 2];
    for (int32_t i = -2; i <= 2; i++) {
      const int32_t column = column_map[x + i + 2];

      // A one-pixel real area has no pixel at odd offsets
      if (row < 0 || column < 0) continue;
      const size_t index = static_cast<size_t>(row) * real_width + column;
      window.value[j + 2][i + 2] = value[index];
      window.sat[j + 2][i + 2] = saturated[index] != 0;
    }
  }
  return window;
}

DplEdgeOrientations orientations(const uint32_t effective[2][2], int32_t x, int32_t y) {
  DplEdgeOrientations result;
  result.own = effective[y & 1][x & 1];
  result.horizontal = effective[y & 1][(x + 1) & 1];
  result.vertical = effective[(y + 1) & 1][x & 1];
  result.diagonal = effective[(y + 1) & 1][(x + 1) & 1];
  return result;
}

DplEdgeResult demosaic(const DplEdgeWindow& window, const DplEdgeOrientations& orientation,
                       uint32_t ratio) {
  auto P = [&](int i, int j) { return window.value[j + 2][i + 2]; };
  auto S = [&](int i, int j) { return window.sat[j + 2][i + 2]; };
  DplEdgeResult result;

  // Gradients and the fall-back test
  const int32_t gh = std::abs(P(-1, 0) - P(1, 0)) + std::abs(2 * P(0, 0) - P(-2, 0) - P(2, 0));
  const int32_t gv = std::abs(P(0, -1) - P(0, 1)) + std::abs(2 * P(0, 0) - P(0, -2) - P(0, 2));
  const int64_t larger = std::max(gh, gv);
  const int64_t smaller = std::min(gh, gv);
  if (16 * larger <= static_cast<int64_t>(ratio) * smaller)
    result.direction = DplEdgeDirection::fallback;
  else
    result.direction = gh <= gv ? DplEdgeDirection::horizontal : DplEdgeDirection::vertical;

  if (result.direction == DplEdgeDirection::fallback) {
    // Bilinear kernel by offset parity
    const int32_t own = 4 * P(0, 0);
    const int32_t horizontal = 2 * (P(-1, 0) + P(1, 0));
    const int32_t vertical = 2 * (P(0, -1) + P(0, 1));
    const int32_t diagonal = P(-1, -1) + P(1, -1) + P(-1, 1) + P(1, 1);
    result.code[orientation.own] = own;
    result.code[orientation.horizontal] = horizontal;
    result.code[orientation.vertical] = vertical;
    result.code[orientation.diagonal] = diagonal;
  } else {
    // Interpolate differences to the own orientation
    const int32_t estimate_h = 2 * (P(-1, 0) + P(1, 0)) + 2 * P(0, 0) - P(-2, 0) - P(2, 0);
    const int32_t estimate_v = 2 * (P(0, -1) + P(0, 1)) + 2 * P(0, 0) - P(0, -2) - P(0, 2);
    const int32_t diagonal_sum = P(-1, -1) + P(1, -1) + P(-1, 1) + P(1, 1);
    int32_t estimate_d;
    if (result.direction == DplEdgeDirection::horizontal) {
      const int32_t q = P(-2, -1) + 2 * P(0, -1) + P(2, -1) + P(-2, 1) + 2 * P(0, 1) + P(2, 1);
      estimate_d = estimate_v + floor_half(2 * diagonal_sum - q + 1);
    } else {
      const int32_t q = P(-1, -2) + 2 * P(-1, 0) + P(-1, 2) + P(1, -2) + 2 * P(1, 0) + P(1, 2);
      estimate_d = estimate_h + floor_half(2 * diagonal_sum - q + 1);
    }
    result.code[orientation.own] = 4 * P(0, 0);
    result.code[orientation.horizontal] = clamp_code(estimate_h);
    result.code[orientation.vertical] = clamp_code(estimate_v);
    result.code[orientation.diagonal] = clamp_code(estimate_d);
  }

  // Saturation over the positions the result used
  bool sat = false;
  for (int j = -2; j <= 2; j++) {
    for (int i = -2; i <= 2; i++) {
      bool used;
      switch (result.direction) {
        case DplEdgeDirection::fallback:
          used = (std::abs(i) <= 1 && std::abs(j) <= 1) || (j == 0) || (i == 0);
          break;
        case DplEdgeDirection::horizontal:
          used = std::abs(j) <= 1 || i == 0;
          break;
        default:
          used = std::abs(i) <= 1 || j == 0;
          break;
      }
      if (used && S(i, j)) sat = true;
    }
  }
  result.sat = sat;
  return result;
}

}  // namespace DplEdge
