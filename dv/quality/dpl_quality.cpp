// Demosaic quality and transpose checks on the reference model

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "dms_frame.h"
#include "dms_symmetry.h"
#include "dpl_model.h"
#include "dpl_regs.h"
#include "tb_random.h"

namespace {

constexpr int32_t kFullScale = 4095;
constexpr uint32_t kResetRatio = 0x18;
constexpr double kPi = 3.14159265358979323846;

using Config = DmsFrameSetup;

const char* mode_name(const Config& config) {
  switch (config.demosaic) {
    case DPL_FORMAT_DMS_BILINEAR: return "bilinear";
    case DPL_FORMAT_DMS_EDGE: return "edge";
    default: return config.half ? "super half" : "super full";
  }
}

// Measurement

struct Truth {
  double s0 = 0.0;    // I0 + I90 in LSB
  double dolp = 0.0;
  double aolp = 0.0;  // degrees
};

struct Scene {
  std::string name;
  std::vector<Truth> truth;
  std::vector<uint8_t> scored;
};

// Regions on either side of an edge: brightness alone, or brightness and polarization
const Truth kBrightness[2] = {{1200.0, 0.4, 60.0}, {4000.0, 0.4, 60.0}};
const Truth kPolarization[2] = {{1200.0, 0.3, 20.0}, {4000.0, 0.6, 110.0}};

// Alternating stripes of two regions, each pixel taking the region of its centre
Scene stripes(const std::string& name, uint32_t size, int dx, int dy, const Truth* regions) {
  constexpr int kStripe = 27;
  constexpr int kBand = 2;
  Scene scene;
  scene.name = name;
  auto region_of = [&](int x, int y) { return ((dx * x + dy * y) / kStripe) & 1; };
  for (int y = 0; y < static_cast<int>(size); y++) {
    for (int x = 0; x < static_cast<int>(size); x++) {
      scene.truth.push_back(regions[region_of(x, y)]);

      // Score the pixels whose 5x5 window crosses an edge
      bool crosses = false;
      for (int j = -kBand; j <= kBand; j++)
        for (int i = -kBand; i <= kBand; i++) {
          const int u = std::clamp(x + i, 0, static_cast<int>(size) - 1);
          const int w = std::clamp(y + j, 0, static_cast<int>(size) - 1);
          crosses = crosses || region_of(u, w) != region_of(x, y);
        }
      scene.scored.push_back(crosses);
    }
  }
  return scene;
}

// Brightness rising along the diagonal, DoLP down the frame and AoLP across it
Scene ramp(uint32_t size) {
  Scene scene;
  scene.name = "ramp";
  for (uint32_t y = 0; y < size; y++) {
    for (uint32_t x = 0; x < size; x++) {
      const double along = static_cast<double>(x + y) / (2.0 * (size - 1));
      Truth truth;
      truth.s0 = 600.0 + 3000.0 * along;
      truth.dolp = 0.2 + 0.5 * y / (size - 1.0);
      truth.aolp = 180.0 * x / size;
      scene.truth.push_back(truth);
      scene.scored.push_back(1);
    }
  }
  return scene;
}

// Malus's law for each pixel's own orientation, quantized with optional noise
std::vector<uint32_t> sample(const Scene& scene, const Config& config, double noise, Random& random) {
  std::vector<uint32_t> raw(scene.truth.size());
  for (uint32_t y = 0; y < config.height; y++) {
    for (uint32_t x = 0; x < config.width; x++) {
      const size_t index = static_cast<size_t>(y) * config.width + x;
      const Truth& truth = scene.truth[index];
      const double angle = 45.0 * DmsSymmetry::orientation(config.layout, 0, 0, x, y);
      const double intensity = 0.5 * truth.s0 * (1.0 + truth.dolp * std::cos(2.0 * (angle - truth.aolp) * kPi / 180.0));
      const double noisy = intensity + noise * random.gaussian();
      raw[index] = static_cast<uint32_t>(std::clamp<long>(std::lround(noisy), 0, kFullScale));
    }
  }
  return raw;
}

struct Errors {
  double s0 = 0.0;
  double dolp = 0.0;
  double aolp = 0.0;
  size_t pixels = 0;
  size_t angles = 0;
  size_t clamped = 0;
};

bool measure(const Scene& scene, const Config& config, double noise, uint64_t seed, Errors* errors) {
  Random random(seed);
  const std::vector<uint32_t> raw = sample(scene, config, noise, random);
  DplFrameOut frame;
  if (!dms_model_frame(config, raw, &frame) || frame.wout != config.width || frame.hout != config.height) {
    std::printf("dms-quality: the model gave no %ux%u frame for %s in %s mode\n", config.width, config.height,
                scene.name.c_str(), mode_name(config));
    return false;
  }
  double s0_sum = 0.0;
  double dolp_sum = 0.0;
  double aolp_sum = 0.0;
  for (size_t i = 0; i < frame.pixels.size(); i++) {
    if (!scene.scored[i]) continue;
    const DplPixel& pixel = frame.pixels[i];
    const Truth& truth = scene.truth[i];
    if (pixel.pad) continue;
    const double s0_error = pixel.s0 / 4.0 - truth.s0;
    s0_sum += s0_error * s0_error;

    // Score DoLP as the planes carry it, clamped at 1
    const double dolp_error = std::min(pixel.dolp, 1.0) - truth.dolp;
    dolp_sum += dolp_error * dolp_error;
    errors->clamped += pixel.clamp;
    errors->pixels++;

    // Pixels at or below the floor carry no angle
    if (pixel.floor) continue;
    const double angle_error = std::remainder(pixel.aolp_deg - truth.aolp, 180.0);
    aolp_sum += angle_error * angle_error;
    errors->angles++;
  }
  if (errors->pixels == 0 || errors->angles == 0) {
    std::printf("dms-quality: scene %s scored no pixel\n", scene.name.c_str());
    return false;
  }
  errors->s0 = std::sqrt(s0_sum / errors->pixels);
  errors->dolp = std::sqrt(dolp_sum / errors->pixels);
  errors->aolp = std::sqrt(aolp_sum / errors->angles);
  if (!std::isfinite(errors->s0) || !std::isfinite(errors->dolp) || !std::isfinite(errors->aolp)) {
    std::printf("dms-quality: scene %s gave a non-finite error\n", scene.name.c_str());
    return false;
  }
  return true;
}

int quality_table(uint64_t seed) {
  constexpr uint32_t kSize = 128;
  const std::vector<Scene> scenes = {
      stripes("vertical, s0", kSize, 1, 0, kBrightness),     stripes("horizontal, s0", kSize, 0, 1, kBrightness),
      stripes("diagonal, s0", kSize, 1, 1, kBrightness),     stripes("vertical, all", kSize, 1, 0, kPolarization),
      stripes("horizontal, all", kSize, 0, 1, kPolarization), stripes("diagonal, all", kSize, 1, 1, kPolarization),
      ramp(kSize)};
  const double noises[] = {0.0, 3.0};
  std::printf("dms-quality: %ux%u frames, layout 90/45/135/0, DMS_RATIO %u, seed %llu\n", kSize, kSize, kResetRatio,
              static_cast<unsigned long long>(seed));
  std::printf("dms-quality: RMS error against Malus's law, over the pixels whose 5x5 window crosses an edge "
              "(every pixel of the ramp)\n");
  std::printf("dms-quality: an s0 edge steps brightness alone, an 'all' edge also DoLP and AoLP\n\n");
  std::printf("%-16s %5s %6s %8s %8s %9s %9s %8s %8s %6s %6s\n", "scene", "noise", "pixels", "s0 bil", "s0 edge",
              "DoLP bil", "DoLP edge", "AoLP bil", "AoLP edg", "clamp", "clamp");
  std::printf("%-16s %5s %6s %8s %8s %9s %9s %8s %8s %6s %6s\n", "", "LSB", "", "LSB", "LSB", "", "", "deg", "deg",
              "bil", "edge");
  for (const Scene& scene : scenes) {
    if (scene.truth.empty()) {
      std::printf("dms-quality: scene %s is empty\n", scene.name.c_str());
      return 1;
    }
    for (double noise : noises) {
      Errors results[2];
      for (int mode = 0; mode < 2; mode++) {
        Config config;
        config.width = kSize;
        config.height = kSize;
        config.demosaic = mode == 0 ? DPL_FORMAT_DMS_BILINEAR : DPL_FORMAT_DMS_EDGE;

        // Same noise in both modes
        if (!measure(scene, config, noise, seed, &results[mode])) return 1;
      }
      std::printf("%-16s %5.1f %6zu %8.2f %8.2f %9.4f %9.4f %8.2f %8.2f %6zu %6zu\n", scene.name.c_str(), noise,
                  results[0].pixels, results[0].s0, results[1].s0, results[0].dolp, results[1].dolp, results[0].aolp,
                  results[1].aolp, results[0].clamped, results[1].clamped);
    }
  }
  std::printf("\ndms-quality: done\n");
  return 0;
}

// Transpose check

struct TransposeCase {
  Config config;
  int scene = 0;
};

std::vector<uint32_t> random_scene(uint32_t size, int kind, Random& random) {
  std::vector<uint32_t> raw(static_cast<size_t>(size) * size);
  const double period = 3.0 + 8.0 * random.uniform();
  const double tilt = kPi * random.uniform();
  for (uint32_t y = 0; y < size; y++) {
    for (uint32_t x = 0; x < size; x++) {
      int64_t value;
      switch (kind) {
        case 0:
          // Full-range noise
          value = static_cast<int64_t>(random.range(0, kFullScale));
          break;
        case 1:
          // Values a few codes apart, so gradients often tie and fall back
          value = 1000 + static_cast<int64_t>(random.range(0, 3));
          break;
        default: {
          // Oblique grating with noise
          const double phase = (x * std::cos(tilt) + y * std::sin(tilt)) / period;
          value = std::lround(2000.0 + 1800.0 * std::sin(2.0 * kPi * phase) + 4.0 * random.gaussian());
          break;
        }
      }

      // Some pixels past full scale, so saturation flags travel too
      if (random.chance(0.01)) value = kFullScale + static_cast<int64_t>(random.range(0, 100));
      raw[static_cast<size_t>(y) * size + x] = static_cast<uint32_t>(std::clamp<int64_t>(value, 0, 65535));
    }
  }
  return raw;
}

// Conditioned values in output coordinates, for the tie test
std::vector<int32_t> conditioned(const Config& config, const std::vector<uint32_t>& raw) {
  const uint32_t size = config.width;
  std::vector<int32_t> value(static_cast<size_t>(size) * size, 0);
  for (uint32_t y = 0; y + config.y0 < size; y++) {
    for (uint32_t x = 0; x + config.x0 < size; x++) {
      const int32_t pixel = std::min<int32_t>(raw[static_cast<size_t>(y + config.y0) * size + x + config.x0], kFullScale);
      const uint32_t black = config.black[DmsSymmetry::orientation(config.layout, config.x0, config.y0, x, y)];
      value[static_cast<size_t>(y) * size + x] = std::max<int32_t>(0, pixel - static_cast<int32_t>(black));
    }
  }
  return value;
}

bool same_pixel(const DplPixel& first, const DplPixel& second) {
  return first.pad == second.pad && first.sat == second.sat && first.floor == second.floor &&
         first.clamp == second.clamp && first.intensity == second.intensity && first.s0 == second.s0 &&
         first.s1 == second.s1 && first.s2 == second.s2 && first.dolp == second.dolp &&
         first.aolp_deg == second.aolp_deg;
}

void print_pixel(const char* label, uint32_t x, uint32_t y, const DplPixel& pixel) {
  std::printf("    %s (%u, %u): I %d %d %d %d s %d %d %d DoLP %.6f AoLP %.4f sat %d pad %d\n", label, x, y,
              pixel.intensity[0], pixel.intensity[1], pixel.intensity[2], pixel.intensity[3], pixel.s0, pixel.s1,
              pixel.s2, pixel.dolp, pixel.aolp_deg, pixel.sat, pixel.pad);
}

bool transpose_case(const TransposeCase& test, uint64_t seed) {
  Random random(seed);
  const Config& first = test.config;
  const uint32_t size = first.width;
  const std::vector<uint32_t> raw = random_scene(size, test.scene, random);

  Config second = first;
  second.layout = DmsSymmetry::transpose_layout(first.layout);
  second.x0 = first.y0;
  second.y0 = first.x0;
  const std::vector<uint32_t> raw_transposed = DmsSymmetry::transpose(raw, size);

  std::printf("transpose %ux%u roi %u,%u layout 0x%02X %s ratio %u scene %d seed %llu\n", size, size, first.x0,
              first.y0, first.layout, mode_name(first), first.ratio, test.scene,
              static_cast<unsigned long long>(seed));
  DplFrameOut frame;
  DplFrameOut frame_transposed;
  if (!dms_model_frame(first, raw, &frame) || !dms_model_frame(second, raw_transposed, &frame_transposed) ||
      frame.wout != frame.hout || frame_transposed.wout != frame.wout || frame_transposed.hout != frame.hout) {
    std::printf("  FAIL the model gave no square frame\n");
    return false;
  }

  const std::vector<int32_t> value = conditioned(first, raw);
  const DmsSymmetry::Window window{value, static_cast<int32_t>(size), static_cast<int32_t>(size - first.x0),
                                   static_cast<int32_t>(size - first.y0)};
  const uint32_t out = frame.wout;
  size_t compared = 0;
  size_t ties = 0;
  size_t differences = 0;
  for (uint32_t y = 0; y < out; y++) {
    for (uint32_t x = 0; x < out; x++) {
      if (first.demosaic == DPL_FORMAT_DMS_EDGE && window.edge_tie(x, y, first.ratio)) {
        ties++;
        continue;
      }
      const DplPixel& pixel = frame.pixels[static_cast<size_t>(y) * out + x];
      const DplPixel& mirrored = frame_transposed.pixels[static_cast<size_t>(x) * out + y];
      compared++;
      if (same_pixel(pixel, mirrored)) continue;
      if (differences == 0) {
        std::printf("  first difference:\n");
        print_pixel("frame", x, y, pixel);
        print_pixel("transposed", y, x, mirrored);
      }
      differences++;
    }
  }
  if (differences != 0 || compared == 0) {
    std::printf("  FAIL %zu of %zu pixels differ from the transposed frame\n", differences, compared);
    return false;
  }
  std::printf("  PASS %zu pixels, %zu ties left out\n", compared, ties);
  return true;
}

int transpose_check(uint64_t seed) {
  Random random(seed);
  const uint32_t sizes[] = {64, 68, 100, 128};
  const uint32_t ratios[] = {0, 8, 16, 24, 255};
  std::vector<TransposeCase> cases;
  for (uint32_t size : sizes) {
    for (uint32_t choice = 0; choice < DmsSymmetry::kRoiChoices; choice++) {
      for (int mode = 0; mode < 4; mode++) {
        TransposeCase test;
        Config& config = test.config;
        config.width = size;
        config.height = size;
        const uint32_t draw_x = static_cast<uint32_t>(random.range(0, 2));
        const uint32_t draw_y = static_cast<uint32_t>(random.range(0, 2));
        DmsSymmetry::roi_origin(size, choice, draw_x, draw_y, &config.x0, &config.y0);
        config.demosaic = mode == 0 ? DPL_FORMAT_DMS_BILINEAR : mode == 1 ? DPL_FORMAT_DMS_EDGE : DPL_FORMAT_DMS_SUPER;
        config.half = mode == 3;
        int order[4] = {0, 1, 2, 3};
        for (int i = 3; i > 0; i--) std::swap(order[i], order[random.range(0, i)]);
        config.layout = order[0] | (order[1] << 2) | (order[2] << 4) | (order[3] << 6);
        for (uint32_t& level : config.black) level = static_cast<uint32_t>(random.range(0, 64));

        // Edge mode at every ratio
        for (uint32_t ratio : ratios) {
          config.ratio = mode == 1 ? ratio : kResetRatio;
          test.scene = static_cast<int>(random.range(0, 2));
          cases.push_back(test);
          if (mode != 1) break;
        }
      }
    }
  }

  int failed = 0;
  for (size_t i = 0; i < cases.size(); i++)
    if (!transpose_case(cases[i], seed * 1000 + i)) failed++;
  std::printf("dms-transpose: %zu cases, %d failed\n", cases.size(), failed);
  return failed == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string check;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--seed") == 0 && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 10);
    else if (std::strcmp(argv[i], "--table") == 0) check = "table";
    else if (std::strcmp(argv[i], "--transpose") == 0) check = "transpose";
    else {
      std::printf("usage: %s --table | --transpose [--seed N]\n", argv[0]);
      return 2;
    }
  }
  if (check == "table") return quality_table(seed);
  if (check == "transpose") return transpose_check(seed);
  std::printf("usage: %s --table | --transpose [--seed N]\n", argv[0]);
  return 2;
}
