// Synthetic polarization scenes

#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "tb_options.h"

// Light of one region, in input codes after the black level
struct Patch {
  double s0 = 0.0;
  double dolp = 0.0;
  double aolp_deg = 0.0;
  bool checkable = false;
};

class Scene {
 public:
  explicit Scene(const Options& options);

  // Raw sensor codes of one frame, W x H in raster order
  void frame(uint32_t index, std::vector<uint16_t>& raw) const;

  // Region of a sensor pixel, or -1 where the scene is not piecewise uniform
  int patch_of(uint32_t x, uint32_t y) const { return patch_map_.empty() ? -1 : patch_map_[y * width_ + x]; }
  const Patch& patch(int index) const { return patches_[index]; }

  // True when every real pixel within two of (x, y) shares its region and is clean
  bool uniform_at(uint32_t x, uint32_t y, uint32_t x0, uint32_t y0) const;

  // Sensor coordinates of the listed defects, in raster order
  const std::vector<uint32_t>& defects() const { return defect_list_; }

  // Defect list entries in the order they are written
  const std::vector<uint32_t>& defect_entries() const { return defect_entries_; }

  // Entries of an earlier list, written before the defect list, and the COUNT to program
  const std::vector<uint32_t>& earlier_entries() const { return earlier_entries_; }
  uint32_t defect_count() const {
    return std::max<uint32_t>(options_.defect_count, static_cast<uint32_t>(defect_entries_.size()));
  }

  // Worst error of one conditioned pixel against the truth, in input codes
  double pixel_error() const { return pixel_error_; }

  // Noise-free raw code of one orientation in a region
  uint32_t raw_code(const Patch& patch, int degrees) const;

  uint32_t full_scale() const { return full_scale_; }
  bool has_patches() const { return !patch_map_.empty(); }
  bool any_checkable() const {
    return std::any_of(patches_.begin(), patches_.end(), [](const Patch& patch) { return patch.checkable; });
  }
  uint32_t width() const { return width_; }
  uint32_t height() const { return height_; }

 private:
  double intensity(const Patch& patch, int degrees) const;

  Options options_;
  uint32_t width_;
  uint32_t height_;
  uint32_t full_scale_;
  double pixel_error_ = 0.5;
  std::vector<Patch> patches_;
  std::vector<int> patch_map_;
  std::vector<uint8_t> dirty_;
  std::vector<uint32_t> defect_list_;
  std::vector<uint32_t> defect_entries_;
  std::vector<uint32_t> earlier_entries_;
  std::vector<uint32_t> over_list_;
  std::vector<uint16_t> base_;
};
