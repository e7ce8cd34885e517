// Calibration grid of the reference model

#include "dpl_model_cal.h"

#include <algorithm>

#include "../../sw/dpl_regs.h"

namespace {

constexpr uint32_t kKnotStride = 33;

int64_t floor_div(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) quotient--;
  return quotient;
}

// Read a knot past the end of a short table as zero
int64_t knot(const DplTables& tables, uint32_t bank, uint32_t kx, uint32_t ky, int c) {
  const size_t index = static_cast<size_t>(ky) * kKnotStride + kx;
  if (index >= tables.cal[bank].size()) return 0;
  return tables.cal[bank][index][c];
}

}  // namespace

DplCalSetup DplCalSetup::from_regs(const DplRegs& regs) {
  const uint32_t cal = regs.get(DPL_CAL);
  DplCalSetup setup;
  setup.bypass = (cal & DPL_CAL_BYPASS) != 0;
  setup.bank = (cal & DPL_CAL_BANK) ? 1 : 0;
  setup.knots_x = std::clamp<uint32_t>((cal & DPL_CAL_KNOTS_X_MASK) >> DPL_CAL_KNOTS_X_SHIFT, 2, 33);
  setup.knots_y = std::clamp<uint32_t>((cal & DPL_CAL_KNOTS_Y_MASK) >> DPL_CAL_KNOTS_Y_SHIFT, 2, 33);
  setup.spacing = std::clamp<uint32_t>((cal & DPL_CAL_SPACING_MASK) >> DPL_CAL_SPACING_SHIFT, 32, 256);
  return setup;
}

DplCal::Matrix DplCal::ideal() {
  Matrix m{};
  m[4 * 0 + DPL_ORI_0] = 16384;
  m[4 * 0 + DPL_ORI_90] = 16384;
  m[4 * 1 + DPL_ORI_0] = 16384;
  m[4 * 1 + DPL_ORI_90] = -16384;
  m[4 * 2 + DPL_ORI_45] = 16384;
  m[4 * 2 + DPL_ORI_135] = -16384;
  return m;
}

int64_t DplCal::reciprocal(uint32_t spacing) {
  const int64_t s = spacing;
  return floor_div((int64_t{1} << 22) + s, 2 * s);
}

DplCal::Matrix DplCal::matrix(const DplRegs& regs, const DplTables& tables, uint32_t sx, uint32_t sy) {
  return matrix(DplCalSetup::from_regs(regs), tables, sx, sy);
}

DplCal::Matrix DplCal::matrix(const DplCalSetup& setup, const DplTables& tables, uint32_t sx,
                              uint32_t sy) {
  if (setup.bypass) return ideal();

  const int64_t spacing = setup.spacing;
  const int64_t last_x = setup.knots_x - 1;
  const int64_t last_y = setup.knots_y - 1;
  const int64_t r = reciprocal(setup.spacing);

  // Locate the row and its vertical fraction
  const int64_t cy = std::min<int64_t>(sy / spacing, last_y);
  const int64_t cy_next = std::min<int64_t>(cy + 1, last_y);
  const int64_t t = cy < last_y ? sy - cy * spacing : 0;
  const int64_t fy = floor_div(t * r + 32, 64);

  // Locate the column and the offset into its cell
  const int64_t cx = std::min<int64_t>(sx / spacing, last_x);
  const int64_t j = cx < last_x ? sx - cx * spacing : 0;

  auto vertical = [&](int64_t k, int c) {
    const int64_t top = knot(tables, setup.bank, static_cast<uint32_t>(k), static_cast<uint32_t>(cy), c);
    const int64_t bottom = knot(tables, setup.bank, static_cast<uint32_t>(k), static_cast<uint32_t>(cy_next), c);
    return floor_div((bottom - top) * fy + top * 32768 + 16384 + 4096, 8192);
  };

  Matrix m{};
  for (int c = 0; c < 12; c++) {
    const int64_t left = vertical(cx, c);
    const int64_t slope = cx < last_x ? floor_div((vertical(cx + 1, c) - left) * r, 8192) : 0;
    m[c] = static_cast<int32_t>(floor_div(left * 256 + j * slope, 1024));
  }
  return m;
}

std::array<int32_t, 3> DplCal::stokes(const Matrix& matrix, const std::array<int32_t, 4>& code) {
  std::array<int32_t, 3> s{};
  for (int row = 0; row < 3; row++) {
    int64_t sum = 0;
    for (int i = 0; i < 4; i++) sum += static_cast<int64_t>(matrix[4 * row + i]) * code[i];
    s[row] = static_cast<int32_t>(floor_div(sum + 8192, 16384));
  }
  return s;
}
