// Color-polarization scenes

#include "cpd_scene.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "../../tb/tb_random.h"

namespace {

const double kPi = 3.14159265358979323846;
const double kNoiseSpan = 6.0;
const char* const kColorName[3] = {"R", "G", "B"};
const char* const kComponentName[3] = {"s0", "s1", "s2"};

// Color of a quadrant: R, Gr and Gb both green, B
int color_of(uint32_t quadrant) { return quadrant == 0 ? 0 : quadrant == 3 ? 2 : 1; }

// Border rule of the window: four positions further in
int border(int u, int n) { return u < 0 ? u + 4 : u > n - 1 ? u - 4 : u; }

uint32_t gain_of(int color, uint32_t wb0, uint32_t wb1) {
  if (color == 0) return wb0 & 0xFFFFu;
  if (color == 1) return wb0 >> 16;
  return wb1 & 0xFFFFu;
}

}  // namespace

std::string CpdTruthReport::summary() const {
  char text[160];
  std::snprintf(text, sizeof text, "truth: %llu pixels checked, worst error %.3f (bound %.3f), %llu failures",
                static_cast<unsigned long long>(checked), worst, bound, static_cast<unsigned long long>(failures));
  std::string line = text;
  if (checked == 0) line += ", nothing checked";
  if (!first_failure.empty()) line += "; first: " + first_failure;
  return line;
}

CpdScene::CpdScene(const CpdSceneOptions& options) : options_(options) {
  if (options_.bits != 8 && options_.bits != 10) options_.bits = 12;
  full_scale_ = (1u << options_.bits) - 1;
  const uint32_t width = options_.width;
  const uint32_t height = options_.height;
  Random random(options_.seed * 7919 + 211);

  // Check that the map is a permutation
  uint32_t seen = 0;
  for (uint32_t n = 0; n < 16; ++n) seen |= 1u << code(n % 4, n / 4);
  permutation_ = seen == 0xFFFFu;

  // Draw the light of one region, keeping every angle below full scale and, with noise,
  // clear of zero by the noise span
  double black_max = 0.0;
  for (uint32_t quadrant = 0; quadrant < 4; ++quadrant) black_max = std::max<double>(black_max, black(quadrant));
  const double margin = options_.noise > 0.0 ? kNoiseSpan * options_.noise + 1.0 : 1.0;
  const double headroom = std::max(0.0, full_scale_ - black_max - margin);
  auto draw = [&](uint32_t index) {
    Region region;
    for (int color = 0; color < 3; ++color) {
      CpdLight& light = region.color[color];
      light.dolp = 0.95 * random.uniform();
      light.aolp_deg = 180.0 * random.uniform();

      // Place exact angles and the ends of the DoLP range on some regions
      if (index % 5 == 1) light.dolp = 0.0;
      if (index % 5 == 2) light.dolp = 1.0;
      if (index % 5 == 2 || index % 5 == 3) light.aolp_deg = 45.0 * ((index / 5 + color) % 4);
      light.intensity = (0.15 + 0.8 * random.uniform()) * 2.0 * headroom / (1.0 + light.dolp);
      if (options_.noise > 0.0 && light.intensity > 2.0 * margin)
        light.dolp = std::min(light.dolp, 1.0 - 2.0 * margin / light.intensity);
    }
    return region;
  };

  // Lay out the regions
  region_map_.assign(width * height, -1);
  const std::string& kind = options_.kind;
  if (kind == "uniform") {
    Region region = draw(0);
    if (options_.light.size() == 3) std::copy(options_.light.begin(), options_.light.end(), region.color);
    regions_.push_back(region);
    std::fill(region_map_.begin(), region_map_.end(), 0);
  } else if (kind == "malus") {
    const uint32_t tile_width = std::max<uint32_t>(18, width / 16);
    const uint32_t tile_height = height < 18 ? height : std::max<uint32_t>(9, height / 4);
    const uint32_t columns = std::max<uint32_t>(1, width / tile_width);
    const uint32_t rows = std::max<uint32_t>(1, height / tile_height);
    for (uint32_t index = 0; index < columns * rows; ++index) regions_.push_back(draw(index));
    for (uint32_t y = 0; y < height; ++y)
      for (uint32_t x = 0; x < width; ++x) {
        uint32_t column = std::min(x / tile_width, columns - 1);
        uint32_t row = std::min(y / tile_height, rows - 1);
        region_map_[y * width + x] = static_cast<int>(row * columns + column);
      }
  } else if (kind == "edges") {
    for (uint32_t index = 0; index < 6; ++index) regions_.push_back(draw(index));
    const int first = static_cast<int>(width / 3);
    const int second = static_cast<int>(2 * width / 3);
    const int step_x = static_cast<int>(width / 6) + 1;
    const int step_y = static_cast<int>(height / 2);
    const int center_x = (second + static_cast<int>(width)) / 2;
    for (int y = 0; y < static_cast<int>(height); ++y)
      for (int x = 0; x < static_cast<int>(width); ++x) {
        int region;
        if (x < first)
          region = x < step_x ? 0 : 1;
        else if (x < second)
          region = y < step_y ? 2 : 3;
        else
          region = (x - center_x) + (y - step_y) < 0 ? 4 : 5;
        region_map_[y * width + x] = region;
      }
  }

  // Render the noise-free levels, black level included
  level_.assign(width * height, 0.0);
  for (uint32_t y = 0; y < height; ++y)
    for (uint32_t x = 0; x < width; ++x) {
      const uint32_t channel = code(x, y);
      const uint32_t position = y * width + x;
      if (kind == "ramp") {
        double light = (full_scale_ + 32.0 - black(channel >> 2)) * (x + y) / (width + height - 2.0);
        level_[position] = black(channel >> 2) + std::max(0.0, light);
      } else if (region_map_[position] >= 0) {
        level_[position] = black(channel >> 2) + value(region_map_[position], channel);
      }
    }

  // Place saturating patches of 6 x 6 codes from full scale to the top of the lane
  fixed_.assign(width * height, 0);
  base_.assign(width * height, 0);
  for (uint32_t patch = 0; patch < options_.saturate; ++patch) {
    const uint32_t left = static_cast<uint32_t>(random.range(0, width > 6 ? width - 6 : 0));
    const uint32_t top = static_cast<uint32_t>(random.range(0, height > 6 ? height - 6 : 0));
    for (uint32_t y = top; y < std::min(top + 6, height); ++y)
      for (uint32_t x = left; x < std::min(left + 6, width); ++x) {
        const uint32_t position = y * width + x;
        const uint32_t pick = static_cast<uint32_t>(random.range(0, 3));
        fixed_[position] = 1;
        region_map_[position] = -1;
        base_[position] = static_cast<uint16_t>(pick == 0   ? full_scale_
                                                : pick == 1 ? full_scale_ + 1
                                                : pick == 2 ? 0xFFFFu
                                                            : random.range(full_scale_, 0xFFFF));
      }
  }

  // Quantize the rest
  for (uint32_t position = 0; position < width * height; ++position)
    if (!fixed_[position])
      base_[position] = static_cast<uint16_t>(std::clamp(std::floor(level_[position] + 0.5), 0.0, 65535.0));
}

uint32_t CpdScene::code(uint32_t x, uint32_t y) const {
  const uint32_t n = 4 * (y % 4) + (x % 4);
  return n < 8 ? (options_.map0 >> (4 * n)) & 15u : (options_.map1 >> (4 * (n - 8))) & 15u;
}

uint32_t CpdScene::black(uint32_t quadrant) const {
  const uint32_t word = quadrant < 2 ? options_.black0 : options_.black1;
  return (word >> (quadrant % 2 ? 16 : 0)) & 0xFFFu;
}

int CpdScene::region_of(uint32_t x, uint32_t y) const {
  if (x >= options_.width || y >= options_.height) return -1;
  return region_map_[y * options_.width + x];
}

double CpdScene::value(int region, uint32_t channel) const {
  const CpdLight& light = regions_[region].color[color_of(channel >> 2)];
  const double angle = 2.0 * (45.0 * (channel & 3u) - light.aolp_deg) * kPi / 180.0;
  return 0.5 * light.intensity * (1.0 + light.dolp * std::cos(angle));
}

std::vector<uint16_t> CpdScene::frame(uint32_t number) const {
  const uint32_t count = options_.width * options_.height;
  Random random(options_.seed * 104729 + number * 31 + 5);

  // Draw fresh codes over the whole lane
  if (options_.kind == "random") {
    std::vector<uint16_t> raw(count);
    for (uint16_t& pixel : raw) pixel = static_cast<uint16_t>(random.range(0, 0xFFFF));
    for (uint32_t position = 0; position < count; ++position)
      if (fixed_[position]) raw[position] = base_[position];
    return raw;
  }
  if (options_.noise <= 0.0) return base_;

  // Add fresh noise to every level before quantizing it
  std::vector<uint16_t> raw = base_;
  for (uint32_t position = 0; position < count; ++position) {
    if (fixed_[position]) continue;
    const double level = level_[position] + options_.noise * random.gaussian();
    raw[position] = static_cast<uint16_t>(std::clamp(std::floor(level + 0.5), 0.0, 65535.0));
  }
  return raw;
}

bool CpdScene::has_truth() const {
  const std::string& kind = options_.kind;
  return permutation_ && !regions_.empty() && (kind == "malus" || kind == "uniform" || kind == "edges");
}

double CpdScene::tolerance(int color, uint32_t wb0, uint32_t wb1) const {
  // Each raw code is within half a code of its level, which the shift to 12 bits scales by 16,
  // 4 or 1. Interpolation adds nothing in a uniform region, where every sample of a channel is
  // equal, and the green average of Gr and Gb stays within the same half code. A component adds
  // or subtracts two per-angle values and is scaled by four times the gain, then rounded, so the
  // bound is 4 * gain * shift + 1/2. Noise adds kNoiseSpan standard deviations of the component,
  // at most sqrt(2) * sigma * shift before scaling, because no sample weighs more than one.
  const double gain = gain_of(color, wb0, wb1) / 32768.0;
  const double shift = static_cast<double>(1u << (12 - options_.bits));
  const double noise = kNoiseSpan * std::sqrt(2.0) * options_.noise;
  return 4.0 * gain * shift * (1.0 + noise) + 0.5;
}

void CpdScene::support(uint32_t x, uint32_t y, bool superpixel, std::vector<uint32_t>& positions) const {
  const int width = static_cast<int>(options_.width);
  const int height = static_cast<int>(options_.height);
  positions.clear();
  if (superpixel) {
    for (int j = 0; j < 4; ++j)
      for (int i = 0; i < 4; ++i)
        positions.push_back(border(4 * static_cast<int>(y) + j, height) * width + 4 * static_cast<int>(x) + i);
    return;
  }
  for (int j = -3; j <= 3; ++j)
    for (int i = -3; i <= 3; ++i)
      positions.push_back(border(static_cast<int>(y) + j, height) * width + border(static_cast<int>(x) + i, width));
}

std::vector<uint8_t> CpdScene::unclean(const std::vector<uint16_t>& raw) const {
  // Mark 1 for a saturated code, 2 for one below its black level. With noise, a zero code
  // may have been clamped by the scene itself, so it is marked too.
  std::vector<uint8_t> bad(raw.size(), 0);
  for (uint32_t position = 0; position < raw.size(); ++position) {
    const uint32_t channel = code(position % options_.width, position / options_.width);
    if (raw[position] >= full_scale_)
      bad[position] = 1;
    else if (raw[position] < black(channel >> 2) || (options_.noise > 0.0 && raw[position] == 0))
      bad[position] = 2;
  }
  return bad;
}

bool CpdScene::checkable(const std::vector<uint8_t>& bad, uint32_t x, uint32_t y, bool superpixel,
                         std::vector<uint32_t>& positions, int& region) const {
  support(x, y, superpixel, positions);
  region = region_map_[positions[0]];
  if (region < 0) return false;
  for (uint32_t position : positions)
    if (region_map_[position] != region || bad[position]) return false;
  return true;
}

void CpdScene::truth(int region, uint32_t wb0, uint32_t wb1, double code[9]) const {
  const double shift = static_cast<double>(1u << (12 - options_.bits));
  for (int color = 0; color < 3; ++color) {
    const CpdLight& light = regions_[region].color[color];
    const double scale = 4.0 * gain_of(color, wb0, wb1) / 32768.0 * shift * light.intensity;
    const double angle = 2.0 * light.aolp_deg * kPi / 180.0;
    code[3 * color] = scale;
    code[3 * color + 1] = scale * light.dolp * std::cos(angle);
    code[3 * color + 2] = scale * light.dolp * std::sin(angle);
  }
}

bool CpdScene::expected(uint32_t number, uint32_t x, uint32_t y, bool superpixel, uint32_t wb0, uint32_t wb1,
                        double code[9]) const {
  const uint32_t out_width = superpixel ? options_.width / 4 : options_.width;
  const uint32_t out_height = superpixel ? (options_.height + 3) / 4 : options_.height;
  if (!has_truth() || x >= out_width || y >= out_height) return false;
  if (cached_bad_.empty() || cached_number_ != number) {
    cached_bad_ = unclean(frame(number));
    cached_number_ = number;
  }
  std::vector<uint32_t> positions;
  int region;
  if (!checkable(cached_bad_, x, y, superpixel, positions, region)) return false;
  truth(region, wb0, wb1, code);
  return true;
}

CpdTruthReport CpdScene::check(uint32_t number, const std::vector<uint16_t>& components,
                               const std::vector<uint8_t>& flags, bool superpixel, uint32_t wb0,
                               uint32_t wb1) const {
  CpdTruthReport report;
  char text[256];
  for (int color = 0; color < 3; ++color) report.bound = std::max(report.bound, tolerance(color, wb0, wb1));
  if (!has_truth()) {
    report.notes.push_back(permutation_ ? "scene " + options_.kind + " has no uniform region"
                                        : std::string("map is not a permutation, so the values are undefined"));
    return report;
  }

  // Check the output size
  const uint32_t out_width = superpixel ? options_.width / 4 : options_.width;
  const uint32_t out_height = superpixel ? (options_.height + 3) / 4 : options_.height;
  const size_t pixels = static_cast<size_t>(out_width) * out_height;
  if (components.size() != 9 * pixels || (!flags.empty() && flags.size() != pixels)) {
    std::snprintf(text, sizeof text, "frame %u has %zu components and %zu flags, expected %zu and %zu", number,
                  components.size(), flags.size(), 9 * pixels, pixels);
    report.failures = 1;
    report.first_failure = text;
    return report;
  }
  if (options_.noise > 0.0) {
    std::snprintf(text, sizeof text, "noise sigma %.2f widens the bound by %.0f standard deviations to %.3f",
                  options_.noise, kNoiseSpan, report.bound);
    report.notes.push_back(text);
  }

  // Compare every checkable pixel with the truth
  const std::vector<uint8_t> bad = unclean(frame(number));
  std::vector<uint64_t> per_region(regions_.size(), 0);
  std::vector<uint32_t> positions;
  for (uint32_t y = 0; y < out_height; ++y)
    for (uint32_t x = 0; x < out_width; ++x) {
      int region;
      if (!checkable(bad, x, y, superpixel, positions, region)) continue;
      double truth_code[9];
      truth(region, wb0, wb1, truth_code);
      ++report.checked;
      ++per_region[region];
      const size_t pixel = static_cast<size_t>(y) * out_width + x;
      bool pixel_failed = false;
      for (int k = 0; k < 9; ++k) {
        const uint16_t word = components[9 * pixel + k];
        const double got = k % 3 == 0 ? word : static_cast<int16_t>(word);
        const double error = std::fabs(got - truth_code[k]);

        // Allow for the rounding of the truth's own arithmetic at an exact tie
        const double allowed = tolerance(k / 3, wb0, wb1) + 1e-6;
        report.worst = std::max(report.worst, error);
        if (error <= allowed) continue;
        pixel_failed = true;
        if (report.first_failure.empty()) {
          std::snprintf(text, sizeof text, "frame %u pixel (%u,%u) %s %s expected %.3f got %.0f (bound %.3f)",
                        number, x, y, kColorName[k / 3], kComponentName[k % 3], truth_code[k], got, allowed);
          report.first_failure = text;
        }
      }
      if (!flags.empty() && (flags[pixel] & 3u)) {
        if (report.first_failure.empty()) {
          std::snprintf(text, sizeof text, "frame %u pixel (%u,%u) flags %u, expected none", number, x, y,
                        flags[pixel] & 3u);
          report.first_failure = text;
        }
        pixel_failed = true;
      }
      if (pixel_failed) ++report.failures;
    }

  // Name each region that had nothing checkable, with its extent and reason
  for (uint32_t region = 0; region < regions_.size(); ++region) {
    if (per_region[region]) continue;
    uint32_t left = options_.width, right = 0, top = options_.height, bottom = 0;
    int reason = 0;
    for (uint32_t position = 0; position < region_map_.size(); ++position) {
      if (region_map_[position] != static_cast<int>(region)) continue;
      const uint32_t x = position % options_.width;
      const uint32_t y = position / options_.width;
      left = std::min(left, x);
      right = std::max(right, x);
      top = std::min(top, y);
      bottom = std::max(bottom, y);
      if (bad[position]) reason |= bad[position];
    }
    if (left > right) {
      std::snprintf(text, sizeof text, "region %u is covered by saturating patches", region);
      report.notes.push_back(text);
      continue;
    }
    std::snprintf(text, sizeof text, "region %u (x %u-%u, y %u-%u) has no checkable pixel: %s", region, left, right,
                  top, bottom,
                  reason & 1   ? "saturated codes"
                  : reason & 2 ? "codes below the black level"
                               : "no output pixel has its whole support inside it and clear of patches");
    report.notes.push_back(text);
  }
  return report;
}
