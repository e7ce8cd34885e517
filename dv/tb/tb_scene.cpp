// Synthetic polarization scenes

#include "tb_scene.h"

#include <algorithm>
#include <cmath>

#include "dpl_model_dpc.h"
#include "dpl_regs.h"
#include "tb_random.h"

namespace {

const double kPi = 3.14159265358979323846;

}  // namespace

Scene::Scene(const Options& options)
    : options_(options), width_(options.width), height_(options.height),
      full_scale_((1u << options.bits) - 1) {
  Random random(options.seed * 7919 + 17);
  const double full = full_scale_;
  const uint32_t shift = 12 - options.bits;
  pixel_error_ = 0.5 + 6.0 * options.noise;

  // Draw one region's light
  auto draw_patch = [&](uint32_t index) {
    Patch patch;
    double black_max = *std::max_element(options.black, options.black + 4);
    double headroom = full - black_max;
    patch.dolp = 0.05 + 0.85 * random.uniform();
    patch.aolp_deg = 180.0 * random.uniform();
    patch.s0 = (0.2 + 1.1 * random.uniform()) * headroom / (1.0 + patch.dolp);

    // Saturate about one region in eight
    if (index % 8 == 5) patch.s0 = 1.2 * 2.0 * headroom / (1.0 + patch.dolp);

    // Place exact-valued dark regions at, above and below the floor
    if (options.floor > 0 && index % 4 == 2) {
      double level = std::floor(options.floor / (8.0 * (1u << shift)));
      int kind = (index / 4) % 3;
      if (kind == 1) level += 1.0;
      if (kind == 2) level = std::floor(level / 2.0);
      patch.s0 = 2.0 * level;
      patch.dolp = 0.0;
      patch.aolp_deg = 0.0;
    }
    return patch;
  };

  // Lay out regions
  patch_map_.assign(width_ * height_, -1);
  if (options.scene == "uniform") {
    patches_.push_back(draw_patch(0));
    Patch& patch = patches_[0];
    patch.s0 = std::min(patch.s0, 0.9 * (full - 64.0) * 2.0 / (1.0 + patch.dolp));

    // Lift the region clear of zero and full scale by the noise margin, so its truth can be checked
    const double black_max = *std::max_element(options.black, options.black + 4);
    const double margin = pixel_error_ + 1.5;
    const double low = 0.5 * patch.s0 * (1.0 - patch.dolp);
    const double high = black_max + 0.5 * patch.s0 * (1.0 + patch.dolp);
    if (options.noise > 0.0 && (low < margin || high > full - margin) && full - black_max > 2.0 * margin) {
      patch.s0 = full - black_max;
      patch.dolp = std::min(patch.dolp, 1.0 - 2.0 * margin / patch.s0);
    }
    std::fill(patch_map_.begin(), patch_map_.end(), 0);
  } else if (options.scene == "malus") {
    uint32_t patch_w = std::max<uint32_t>(12, width_ / 16);
    uint32_t patch_h = std::max<uint32_t>(8, height_ / 4);
    uint32_t columns = (width_ + patch_w - 1) / patch_w;
    uint32_t rows = (height_ + patch_h - 1) / patch_h;
    for (uint32_t index = 0; index < columns * rows; ++index) patches_.push_back(draw_patch(index));
    for (uint32_t y = 0; y < height_; ++y)
      for (uint32_t x = 0; x < width_; ++x)
        patch_map_[y * width_ + x] = static_cast<int>((y / patch_h) * columns + x / patch_w);
  } else if (options.scene == "edges") {
    const int lines = 3;
    double line_x[lines], line_y[lines], line_angle[lines];
    for (int k = 0; k < lines; ++k) {
      line_x[k] = width_ * random.uniform();
      line_y[k] = height_ * random.uniform();
      line_angle[k] = kPi * random.uniform();
    }
    for (uint32_t index = 0; index < (1u << lines); ++index) patches_.push_back(draw_patch(index));
    for (uint32_t y = 0; y < height_; ++y)
      for (uint32_t x = 0; x < width_; ++x) {
        int side = 0;
        for (int k = 0; k < lines; ++k) {
          double cross = std::cos(line_angle[k]) * (y - line_y[k]) - std::sin(line_angle[k]) * (x - line_x[k]);
          if (cross > 0) side |= 1 << k;
        }
        patch_map_[y * width_ + x] = side;
      }
  } else {
    patch_map_.clear();
  }

  // Mark regions whose pixels stay clear of clipping
  for (Patch& patch : patches_) {
    patch.checkable = true;
    for (int k = 0; k < 4; ++k) {
      int degrees = options.mosaic[k];
      double raw = options.black[degrees / 45] + intensity(patch, degrees);
      double value = intensity(patch, degrees);
      if (raw > full - pixel_error_ - 1.0 || (value < pixel_error_ + 0.5 && options.noise > 0.0))
        patch.checkable = false;
    }
  }

  // Render the noise-free frame
  base_.assign(width_ * height_, 0);
  for (uint32_t y = 0; y < height_; ++y)
    for (uint32_t x = 0; x < width_; ++x) {
      uint32_t position = (y % 2) * 2 + (x % 2);
      int degrees = options.mosaic[position];
      double raw = 0.0;
      if (options.scene == "gratings") {
        Patch patch;
        patch.aolp_deg = 90.0 + 89.0 * std::sin(2.0 * kPi * x / 37.0);
        patch.dolp = 0.5 + 0.45 * std::sin(2.0 * kPi * y / 23.0);
        patch.s0 = 0.7 * (full - options.black[degrees / 45]);
        raw = options.black[degrees / 45] + intensity(patch, degrees);
      } else if (options.scene == "random") {
        raw = static_cast<double>(random.range(0, full_scale_));
      } else {
        raw = options.black[degrees / 45] + intensity(patches_[patch_map_[y * width_ + x]], degrees);
      }
      base_[y * width_ + x] = static_cast<uint16_t>(std::clamp(std::lround(raw), 0l, static_cast<long>(full_scale_)));
    }

  // Place defects in the chosen pattern, each position once, alternately full scale and zero
  dirty_.assign(width_ * height_, 0);
  const uint32_t wanted = std::min(options.defects, width_ * height_);
  std::vector<uint8_t> listed(width_ * height_, 0);
  auto place = [&](uint32_t x, uint32_t y, uint32_t k) {
    if (x >= width_ || y >= height_ || defect_list_.size() >= wanted || listed[y * width_ + x]) return;
    listed[y * width_ + x] = 1;
    defect_list_.push_back(y * width_ + x);
    base_[y * width_ + x] = (k % 2) ? 0 : static_cast<uint16_t>(full_scale_);
  };
  const std::string& pattern = options.defect_list;
  if (pattern == "rowstart")
    for (uint32_t x = 0; x < 8; ++x) place(x, options.roi_y, x);
  for (uint32_t k = 0; defect_list_.size() < wanted && k < 64 * wanted; ++k) {
    if (pattern == "cluster") {
      uint32_t x = static_cast<uint32_t>(random.range(0, width_ - 1));
      uint32_t y = static_cast<uint32_t>(random.range(0, height_ - 1));
      for (uint32_t j = 0; j < 9; ++j) place(x + j % 3, y + j / 3, static_cast<uint32_t>(defect_list_.size()));
    } else if (pattern == "beat") {
      uint32_t x = 4 * static_cast<uint32_t>(random.range(0, width_ / 4 - 1));
      uint32_t y = static_cast<uint32_t>(random.range(0, height_ - 1));
      for (uint32_t lane = 0; lane < 4; ++lane) place(x + lane, y, lane);
    } else if (pattern == "kept") {
      uint32_t x = static_cast<uint32_t>(random.range(0, width_ - 1));
      uint32_t y = static_cast<uint32_t>(random.range(options.roi_y, height_ - 1));
      place(x, y, k);
    } else if (pattern == "edges") {
      const uint32_t columns[6] = {0, 1, options.roi_x, options.roi_x + 1, width_ - 2, width_ - 1};
      const uint32_t rows[6] = {0, 1, options.roi_y, options.roi_y + 1, height_ - 2, height_ - 1};
      uint32_t pick = static_cast<uint32_t>(random.range(0, 5));
      if (random.chance(0.5))
        place(columns[pick], static_cast<uint32_t>(random.range(0, height_ - 1)), k);
      else
        place(static_cast<uint32_t>(random.range(0, width_ - 1)), rows[pick], k);
    } else {
      uint32_t position = static_cast<uint32_t>(random.range(0, width_ * height_ - 1));
      place(position % width_, position / width_, k);
    }
  }
  std::sort(defect_list_.begin(), defect_list_.end());

  // Write the list in raster order, or with some pairs swapped for an unsorted list
  for (uint32_t position : defect_list_)
    defect_entries_.push_back(position % width_ | (position / width_) << DPL_DEFECT_Y_SHIFT);
  if (pattern == "unsorted" && defect_entries_.size() > 1)
    for (size_t swaps = 0; swaps < std::max<size_t>(1, defect_entries_.size() / 8); ++swaps)
      std::swap(defect_entries_[random.range(0, defect_entries_.size() - 1)],
                defect_entries_[random.range(0, defect_entries_.size() - 1)]);

  // Place codes above full scale
  for (uint32_t k = 0; k < options.over; ++k) {
    uint32_t position = static_cast<uint32_t>(random.range(0, width_ * height_ - 1));
    over_list_.push_back(position);
    base_[position] = static_cast<uint16_t>(random.range(full_scale_ + 1, 0xFFFF));
    dirty_[position] = 1;
  }

  // Draw an earlier list for COUNT beyond the written entries. Its tail stays in the bank, so
  // place the tail past the last defect, where the walk can still reach it.
  const uint32_t count = std::max<uint32_t>(options.defect_count, static_cast<uint32_t>(defect_entries_.size()));
  if (options.defect_count > defect_entries_.size()) {
    const uint32_t last = defect_list_.empty() ? 0 : defect_list_.back() + 1;
    const uint32_t first = last < width_ * height_ ? last : 0;
    std::vector<uint32_t> earlier;
    for (uint32_t k = 0; k < std::min<uint32_t>(count, 4096); ++k)
      earlier.push_back(static_cast<uint32_t>(random.range(k < defect_entries_.size() ? 0 : first, width_ * height_ - 1)));
    std::sort(earlier.begin() + std::min(earlier.size(), defect_entries_.size()), earlier.end());
    for (uint32_t position : earlier) {
      earlier_entries_.push_back(position % width_ | (position / width_) << DPL_DEFECT_Y_SHIFT);
      dirty_[position] = 1;
    }
  }

  // Keep defects out of the truth where the list walk misses them, another defect
  // is near, or their own window spans two regions
  std::vector<uint32_t> effective = earlier_entries_;
  effective.resize(std::max(effective.size(), defect_entries_.size()));
  std::copy(defect_entries_.begin(), defect_entries_.end(), effective.begin());
  const std::vector<uint8_t> marked =
      DplDpc::walk(effective, options.dpc_static ? count : 0, width_, height_);
  if (!patch_map_.empty())
    for (uint32_t position : defect_list_) {
      int x = static_cast<int>(position % width_);
      int y = static_cast<int>(position / width_);
      if (!marked[position] || options.fault != Fault::none || options.disable_mid || options.reload_table == "defect")
        dirty_[position] = 1;
      for (int dy = -2; dy <= 2; ++dy)
        for (int dx = -2; dx <= 2; ++dx) {
          int nx = x + dx;
          int ny = y + dy;
          if (nx < 0 || ny < 0 || nx >= static_cast<int>(width_) || ny >= static_cast<int>(height_)) continue;
          if (patch_map_[ny * width_ + nx] != patch_map_[position]) dirty_[position] = 1;
          if ((dx != 0 || dy != 0) && listed[ny * width_ + nx]) dirty_[position] = 1;
        }
    }

  // Keep region borders out of the truth where noise can reach a dynamic threshold,
  // because a pixel found hot or cold there can take its median from another region
  const double reach = 2.0 * pixel_error_ * (1u << shift);
  if (!patch_map_.empty() && options.defects > 0 && options.dpc_dynamic &&
      std::min(options.dpc_hot, options.dpc_cold) < reach)
    for (uint32_t y = 0; y < height_; ++y)
      for (uint32_t x = 0; x < width_; ++x)
        for (int dy = -2; dy <= 2; ++dy)
          for (int dx = -2; dx <= 2; ++dx) {
            int nx = static_cast<int>(x) + dx;
            int ny = static_cast<int>(y) + dy;
            if (nx < 0 || ny < 0 || nx >= static_cast<int>(width_) || ny >= static_cast<int>(height_)) continue;
            if (patch_map_[ny * width_ + nx] != patch_map_[y * width_ + x]) dirty_[y * width_ + x] = 1;
          }
}

double Scene::intensity(const Patch& patch, int degrees) const {
  double angle = 2.0 * (degrees - patch.aolp_deg) * kPi / 180.0;
  return 0.5 * patch.s0 * (1.0 + patch.dolp * std::cos(angle));
}

uint32_t Scene::raw_code(const Patch& patch, int degrees) const {
  double raw = options_.black[degrees / 45] + intensity(patch, degrees);
  return static_cast<uint32_t>(std::clamp(std::lround(raw), 0l, static_cast<long>(full_scale_)));
}

void Scene::frame(uint32_t index, std::vector<uint16_t>& raw) const {
  raw = base_;
  if (options_.noise <= 0.0) return;

  // Add fresh noise to every pixel but the defects and overrange codes
  Random random(options_.seed * 104729 + index * 31 + 3);
  for (uint32_t position = 0; position < raw.size(); ++position) {
    if (raw[position] > full_scale_) continue;
    if (std::binary_search(defect_list_.begin(), defect_list_.end(), position)) continue;
    double value = raw[position] + options_.noise * random.gaussian();
    raw[position] = static_cast<uint16_t>(std::clamp(std::lround(value), 0l, static_cast<long>(full_scale_)));
  }
}

bool Scene::uniform_at(uint32_t x, uint32_t y, uint32_t x0, uint32_t y0) const {
  if (patch_map_.empty() || x >= width_ || y >= height_) return false;
  int region = patch_map_[y * width_ + x];
  if (!patches_[region].checkable) return false;
  for (int dy = -2; dy <= 2; ++dy)
    for (int dx = -2; dx <= 2; ++dx) {
      int nx = static_cast<int>(x) + dx;
      int ny = static_cast<int>(y) + dy;
      if (nx < static_cast<int>(x0) || ny < static_cast<int>(y0) || nx >= static_cast<int>(width_) ||
          ny >= static_cast<int>(height_))
        continue;
      uint32_t position = ny * width_ + nx;
      if (patch_map_[position] != region || dirty_[position]) return false;
    }
  return true;
}
