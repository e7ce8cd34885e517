// Transpose symmetry of the demosaic

#pragma once

#include <cstdint>
#include <cstdlib>
#include <vector>

namespace DmsSymmetry {

// Orientation code of output pixel (x, y) for a FORMAT.LAYOUT field and an ROI origin
inline uint32_t orientation(uint32_t layout, uint32_t x0, uint32_t y0, uint32_t x, uint32_t y) {
  const uint32_t row = (y + y0) & 1;
  const uint32_t column = (x + x0) & 1;
  return (layout >> (2 * (2 * row + column))) & 3;
}

// Swap the (0, 1) and (1, 0) entries, so layout[py][px] becomes layout[px][py]
inline uint32_t transpose_layout(uint32_t layout) {
  const uint32_t right = (layout >> 2) & 3;
  const uint32_t below = (layout >> 4) & 3;
  return (layout & 0xC3) | (below << 2) | (right << 4);
}

// ROI origin for a square frame: four parities with small offsets, then real areas of one to three pixels
constexpr uint32_t kRoiChoices = 8;

inline void roi_origin(uint32_t size, uint32_t choice, uint32_t draw_x, uint32_t draw_y, uint32_t* x0, uint32_t* y0) {
  const uint32_t tiny[4][2] = {{size - 1, 0}, {size - 2, size - 1}, {1, size - 2}, {size - 3, size - 3}};
  if (choice < 4) {
    *x0 = (choice & 1) + 2 * draw_x;
    *y0 = (choice >> 1) + 2 * draw_y;
  } else {
    *x0 = tiny[choice - 4][0];
    *y0 = tiny[choice - 4][1];
  }
}

// Mirror coordinate u into a real extent of n pixels, or -1 where the neighbor has no pixel
inline int32_t mirror(int32_t u, int32_t n) {
  if (n == 1) return (u & 1) ? -1 : 0;
  if (n == 2) return u & 1;
  if (u < 0) return -u;
  if (u > n - 1) return 2 * (n - 1) - u;
  return u;
}

// Square frame of conditioned values in output coordinates, real area real_width x real_height
struct Window {
  const std::vector<int32_t>& value;
  int32_t size;
  int32_t real_width;
  int32_t real_height;

  int32_t at(int32_t x, int32_t y) const {
    const int32_t column = mirror(x, real_width);
    const int32_t row = mirror(y, real_height);
    if (column < 0 || row < 0) return 0;
    return value[static_cast<size_t>(row) * size + column];
  }

  // Edge mode picks the horizontal direction on a tie of nonzero gradients when the ratio is below 1.0
  bool edge_tie(int32_t x, int32_t y, uint32_t ratio) const {
    if (ratio >= 16 || x >= real_width || y >= real_height) return false;
    const int32_t center = at(x, y);
    const int32_t horizontal =
        std::abs(at(x - 1, y) - at(x + 1, y)) + std::abs(2 * center - at(x - 2, y) - at(x + 2, y));
    const int32_t vertical =
        std::abs(at(x, y - 1) - at(x, y + 1)) + std::abs(2 * center - at(x, y - 2) - at(x, y + 2));
    return horizontal == vertical && horizontal != 0;
  }
};

// Square raw frame with x and y swapped
template <typename T>
std::vector<T> transpose(const std::vector<T>& frame, uint32_t size) {
  std::vector<T> result(frame.size());
  for (uint32_t y = 0; y < size; y++)
    for (uint32_t x = 0; x < size; x++) result[static_cast<size_t>(x) * size + y] = frame[static_cast<size_t>(y) * size + x];
  return result;
}

}  // namespace DmsSymmetry
