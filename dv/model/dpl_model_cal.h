// Calibration grid of the reference model

#pragma once

#include <array>
#include <cstdint>

#include "dpl_model.h"

// CAL fields after the range rule
struct DplCalSetup {
  bool bypass = true;
  uint32_t bank = 0;
  uint32_t knots_x = 2;
  uint32_t knots_y = 2;
  uint32_t spacing = 32;
  static DplCalSetup from_regs(const DplRegs& regs);
};

class DplCal {
 public:
  // Coefficient 4r + i is row r (s0, s1, s2) and column i (I0, I45, I90, I135), signed Q2.14
  using Matrix = std::array<int32_t, 12>;

  static Matrix ideal();

  // 2^21 / S rounded to nearest
  static int64_t reciprocal(uint32_t spacing);

  // Matrix of the pixel evaluated at sensor position (sx, sy)
  static Matrix matrix(const DplRegs& regs, const DplTables& tables, uint32_t sx, uint32_t sy);
  static Matrix matrix(const DplCalSetup& setup, const DplTables& tables, uint32_t sx, uint32_t sy);

  // s0, s1 and s2 codes from the matrix and the 12.2 intensity codes
  static std::array<int32_t, 3> stokes(const Matrix& matrix, const std::array<int32_t, 4>& code);
};
