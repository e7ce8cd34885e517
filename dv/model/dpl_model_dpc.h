// Defect correction

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "dpl_model.h"

// Fields of the active set that defect correction uses
struct DplDpcSetup {
  bool static_enable = false;
  bool dynamic_enable = false;
  uint32_t bank = 0;
  uint32_t count = 0;  // entries the walk may take, at most 4,096
  int32_t hot = 4095;
  int32_t cold = 4095;
  static DplDpcSetup from_regs(const DplRegs& regs);
};

// Pixels of the real area, indexed y * real_width + x in output coordinates
struct DplDpcArea {
  int32_t real_width = 0;
  int32_t real_height = 0;
  int32_t* value = nullptr;
  uint8_t* saturated = nullptr;
  const uint8_t* pad = nullptr;

  // Mirrored coordinate of u at [u + 2], for u from -2 to n + 1, or -1 for none
  const int32_t* column_map = nullptr;
  const int32_t* row_map = nullptr;
};

namespace DplDpc {

// Median of eight values: the mean of the fourth and fifth, rounded down
int32_t median(std::array<int32_t, 8> values);

// Sensor pixels that the list walk marks, W x H in raster order; marks outside the ROI have no effect
std::vector<uint8_t> walk(const std::vector<uint32_t>& list, uint32_t count, uint32_t width,
                          uint32_t height);

// Correct the conditioned real area in place; returns the number of corrected pixels
uint32_t correct(const DplDpcSetup& setup, const DplTables& tables, uint32_t width, uint32_t height,
                 uint32_t x0, uint32_t y0, const DplDpcArea& area);

}  // namespace DplDpc
