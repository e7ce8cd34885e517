// Color-polarization scenes

#pragma once

#include <cstdint>
#include <string>
#include <vector>

// Light of one color, in input codes above the black level
struct CpdLight {
  double intensity = 0.0;
  double dolp = 0.0;
  double aolp_deg = 0.0;
};

// Kind is malus, uniform, edges, random or ramp. Map and black levels are register values.
struct CpdSceneOptions {
  std::string kind = "malus";
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t bits = 12;
  uint32_t map0 = 0x47035612u;
  uint32_t map1 = 0xCF8BDE9Au;
  uint32_t black0 = 0;
  uint32_t black1 = 0;
  double noise = 0.0;
  uint32_t saturate = 0;
  uint64_t seed = 1;

  // Light of R, G and B for a uniform scene; drawn from the seed when empty
  std::vector<CpdLight> light;
};

// One frame's truth check
struct CpdTruthReport {
  uint64_t checked = 0;
  uint64_t failures = 0;
  double worst = 0.0;
  double bound = 0.0;
  std::string first_failure;

  // Regions without a checkable pixel, noise widening and other skip reasons
  std::vector<std::string> notes;

  bool passed() const { return checked > 0 && failures == 0; }
  std::string summary() const;
};

class CpdScene {
 public:
  explicit CpdScene(const CpdSceneOptions& options);

  // Raw codes of one frame, W x H in raster order
  std::vector<uint16_t> frame(uint32_t number) const;

  // True for malus, uniform and edges scenes whose map is a permutation
  bool has_truth() const;

  // Expected R, G, B s0, s1, s2 codes of one output pixel, or false where the pixel is not checkable
  bool expected(uint32_t number, uint32_t x, uint32_t y, bool superpixel, uint32_t wb0, uint32_t wb1,
                double code[9]) const;

  // Allowed error of every component of color k (0 R, 1 G, 2 B), in output codes
  double tolerance(int color, uint32_t wb0, uint32_t wb1) const;

  // Check Wout x Hout output pixels: 9 components each in beat order, and flags with bit 0
  // saturated and bit 1 black-clamped (an empty flag vector skips the flag check)
  CpdTruthReport check(uint32_t number, const std::vector<uint16_t>& components,
                       const std::vector<uint8_t>& flags, bool superpixel, uint32_t wb0,
                       uint32_t wb1) const;

  // Region of a pixel, or -1 where the scene has no truth
  int region_of(uint32_t x, uint32_t y) const;
  const CpdLight& light(int region, int color) const { return regions_[region].color[color]; }
  uint32_t regions() const { return static_cast<uint32_t>(regions_.size()); }

  // Channel code, quadrant black level and full scale of the mosaic
  uint32_t code(uint32_t x, uint32_t y) const;
  uint32_t black(uint32_t quadrant) const;
  uint32_t full_scale() const { return full_scale_; }
  uint32_t width() const { return options_.width; }
  uint32_t height() const { return options_.height; }

 private:
  struct Region {
    CpdLight color[3];
  };

  double value(int region, uint32_t channel) const;
  void support(uint32_t x, uint32_t y, bool superpixel, std::vector<uint32_t>& positions) const;
  std::vector<uint8_t> unclean(const std::vector<uint16_t>& raw) const;
  bool checkable(const std::vector<uint8_t>& bad, uint32_t x, uint32_t y, bool superpixel,
                 std::vector<uint32_t>& positions, int& region) const;
  void truth(int region, uint32_t wb0, uint32_t wb1, double code[9]) const;

  CpdSceneOptions options_;
  uint32_t full_scale_;
  bool permutation_ = false;
  std::vector<Region> regions_;
  std::vector<int> region_map_;
  std::vector<double> level_;
  std::vector<uint8_t> fixed_;
  std::vector<uint16_t> base_;
  mutable uint32_t cached_number_ = 0;
  mutable std::vector<uint8_t> cached_bad_;
};
