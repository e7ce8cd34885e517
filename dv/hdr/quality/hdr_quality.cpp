// HDR merge quality study on the reference model

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "hdr_model.h"

namespace {

// Sensor: 12-bit codes, black level, conversion gain and read noise
constexpr double kElectronsPerCode = 4.0;
constexpr double kReadNoise = 2.0;
constexpr uint32_t kBlack = 64;
constexpr uint32_t kFullScale = 4095;

// Block settings common to every run
constexpr uint32_t kClipLevel = 3968;
constexpr uint32_t kCMax = 32;
constexpr double kNoiseSigmas = 2.5;
constexpr uint32_t kOutMax = 65535;

// Bounds, fixed by the theory printed with them
constexpr double kBiasBound = 1.0;         // converged error in sigma_min
constexpr double kStdMargin = 0.03;         // noise ratio margin beyond the sampling error
constexpr double kTrackSigmas = 6.0;        // tracking tolerance in single-sample sigmas

struct Config {
  std::string name;
  std::vector<uint32_t> gains;    // Q8.8
  std::vector<uint32_t> weights;  // one weight an exposure, on every level
  uint32_t count() const { return static_cast<uint32_t>(gains.size()); }
  double gain(uint32_t e) const { return gains[e] / 256.0; }
};

// Sensor noise of a signal of s codes above black, in codes: shot, read and quantization
double sigma_code(double signal) {
  return std::sqrt(std::max(signal, 0.0) / kElectronsPerCode + kReadNoise * kReadNoise + 1.0 / 12.0);
}

// Noise of exposure e's sample of radiance r, in codes of the longest exposure
double sigma_radiance(const Config& config, uint32_t e, double radiance) {
  return config.gain(e) * sigma_code(radiance / config.gain(e));
}

// Distance of an exposure's mean sample below the clip level, in its own sigmas
double clip_margin(const Config& config, uint32_t e, double radiance) {
  double signal = radiance / config.gain(e);
  return (kClipLevel - kBlack - signal) / sigma_code(signal);
}

bool below_clip(const Config& config, uint32_t e, double radiance) {
  return clip_margin(config, e, radiance) > 0.0;
}

bool clips_always(const Config& config, double radiance) {
  for (uint32_t e = 0; e < config.count(); ++e)
    if (clip_margin(config, e, radiance) > -6.0) return false;
  return true;
}

double sigma_min(const Config& config, double radiance) {
  double best = 1e30;
  for (uint32_t e = 0; e < config.count(); ++e)
    if (below_clip(config, e, radiance)) best = std::min(best, sigma_radiance(config, e, radiance));
  return best;
}

// Largest single-sample noise among the exposures that sample r unclipped
double sigma_max_usable(const Config& config, double radiance) {
  double worst = 0.0;
  for (uint32_t e = 0; e < config.count(); ++e)
    if (clip_margin(config, e, radiance) > 6.0) worst = std::max(worst, sigma_radiance(config, e, radiance));
  return worst;
}

// Program the block for a run
HdrSet make_set(const Config& config, uint32_t width, uint32_t height, uint32_t phase) {
  HdrSet set;
  set.geom = width | height << DPL_HDR_GEOM_HEIGHT_SHIFT;
  set.format = DPL_HDR_FORMAT_BITS_12 | ((phase & 1) ? DPL_HDR_FORMAT_PHASE_X : 0) |
               ((phase & 2) ? DPL_HDR_FORMAT_PHASE_Y : 0);
  set.clip_level = kClipLevel;
  set.black0 = kBlack | kBlack << DPL_HDR_BLACK_HI_SHIFT;
  set.black1 = set.black0;
  set.expo = config.count() | DPL_HDR_EXPO_SOURCE_COUNT | DPL_HDR_EXPO_SYNC | kCMax << DPL_HDR_EXPO_C_MAX_SHIFT;
  for (uint32_t e = 0; e < 4; ++e) {
    set.gain[e] = e < config.count() ? config.gains[e] : 0x100;
    uint32_t weight = e < config.count() ? config.weights[e] : 0;
    set.weight[2 * e] = set.weight[2 * e + 1] = weight * 0x11111111u;
  }

  // Set each level's threshold a fixed number of sigmas above the noise at the top of the level
  for (uint32_t level = 0; level < 16; ++level) {
    double top = 256.0 * (level + 1) - 1 - kBlack;
    uint32_t noise = static_cast<uint32_t>(std::ceil(kNoiseSigmas * sigma_code(top)));
    set.noise[level >> 1] |= noise << DPL_HDR_NOISE_SHIFT(level);
  }
  uint32_t row_bytes = 32 * ((width + 7) / 8);
  set.state_stride = row_bytes;
  set.state_pitch = row_bytes * height;
  set.state_base_lo = 0x40000;
  set.out = DPL_HDR_OUT_WIDE;
  return set;
}

// One sensor sample of radiance r through exposure e
class Sensor {
 public:
  explicit Sensor(uint64_t seed) : random_(seed) {}

  uint16_t sample(double radiance, double gain) {
    double mean = radiance / gain * kElectronsPerCode;
    double electrons = mean < 1e6 ? static_cast<double>(std::poisson_distribution<int64_t>(mean)(random_))
                                  : mean + std::sqrt(mean) * normal_(random_);
    double code = kBlack + electrons / kElectronsPerCode + kReadNoise * normal_(random_);
    return static_cast<uint16_t>(std::clamp(std::round(code), 0.0, static_cast<double>(kFullScale)));
  }

 private:
  std::mt19937_64 random_;
  std::normal_distribution<double> normal_{0.0, 1.0};
};

using Scene = std::function<double(uint32_t x, uint32_t y, uint32_t frame)>;

// Run a scene through the model, frames in counted order starting at exposure 0
std::vector<HdrResult> run(const Config& config, const HdrSet& set, uint32_t frames, const Scene& scene,
                           uint64_t seed) {
  Sensor sensor(seed);
  HdrModel model(false);
  model.set_shadow(set);
  model.commit();
  model.set_enable(true);
  const uint32_t width = set.width(), height = set.height();
  std::vector<HdrResult> results;
  for (uint32_t f = 0; f < frames; ++f) {
    double gain = config.gain(f % config.count());
    for (uint32_t y = 0; y < height; ++y) {
      for (uint32_t b = 0; b < width / 4; ++b) {
        uint64_t data = 0;
        for (uint32_t lane = 0; lane < 4; ++lane)
          data |= static_cast<uint64_t>(sensor.sample(scene(4 * b + lane, y, f), gain)) << (16 * lane);
        model.beat(data, y == 0 && b == 0, b + 1 == width / 4);
      }
    }
    HdrResult result;
    while (model.pop_result(&result)) {
      if (result.exposure != f % config.count()) {
        std::printf("hdr_quality: frame %u has exposure %u, expected %u\n", f, result.exposure, f % config.count());
        std::exit(2);
      }
      result.old_state.clear();
      results.push_back(std::move(result));
    }
  }
  if (results.size() != frames) {
    std::printf("hdr_quality: the model formed %zu of %u frames\n", results.size(), frames);
    std::exit(2);
  }
  return results;
}

double value_of(const HdrResult& result, size_t index) {
  return (result.state[index] & DPL_HDR_STATE_V_MASK) / 16.0;
}

bool is_bound(const HdrResult& result, size_t index) {
  uint32_t word = result.state[index];
  return (word & DPL_HDR_STATE_C_MASK) == 0 && (word & DPL_HDR_STATE_B) != 0;
}

struct Verdict {
  int failed = 0;
  void judge(bool ok, const std::string& what) {
    std::printf("  %s %s\n", ok ? "pass" : "FAIL", what.c_str());
    failed += !ok;
  }
};

// Static ramp: convergence where some exposure is below its clip, and hold where all clip
void static_ramp(const Config& config, Verdict* verdict, uint64_t seed) {
  constexpr uint32_t kWidth = 256, kHeight = 32, kFrames = 144, kSettle = 48;
  const uint32_t n = config.count();
  const double top = config.gain(n - 1) * 4300.0;

  // Radiance of each column: a log ramp, with columns at each exposure's clip level and a few sigmas either side
  std::vector<double> radiance;
  const double offsets[] = {-2.0, -1.0, -0.5, 0.0, 0.5, 1.0, 2.0, 4.0};
  for (uint32_t e = 0; e < n; ++e) {
    double at_clip = config.gain(e) * (kClipLevel - kBlack);
    double sigma = sigma_radiance(config, e, at_clip);
    for (double offset : offsets) radiance.push_back(at_clip - offset * sigma);
  }
  while (radiance.size() < kWidth) {
    double step = static_cast<double>(radiance.size() - 8 * n) / (kWidth - 8 * n - 1);
    radiance.push_back(32.0 * std::pow(top / 32.0, step));
  }
  HdrSet set = make_set(config, kWidth, kHeight, 0);
  std::vector<HdrResult> results =
      run(config, set, kFrames, [&](uint32_t x, uint32_t, uint32_t) { return radiance[x]; }, seed);

  // Mean over whole cycles after settling, against the truth in units of sigma_min
  double worst = 0.0, worst_radiance = 0.0;
  uint32_t converged = 0, held = 0, between = 0, not_full_scale = 0;
  const uint32_t last = kSettle + (kFrames - kSettle) / n * n;
  for (uint32_t x = 0; x < kWidth; ++x) {
    double r = radiance[x];
    bool some_below = false;
    for (uint32_t e = 0; e < n; ++e) some_below |= below_clip(config, e, r);
    if (some_below) {
      double sum = 0.0;
      uint32_t samples = 0;
      for (uint32_t f = kSettle; f < last; ++f)
        for (uint32_t y = 0; y < kHeight; ++y, ++samples)
          sum += value_of(results[f], static_cast<size_t>(y) * kWidth + x);
      double error = std::fabs(sum / samples - r) / sigma_min(config, r);
      if (error > worst) {
        worst = error;
        worst_radiance = r;
      }
      ++converged;
    } else if (clips_always(config, r)) {
      for (uint32_t f = 0; f < kFrames; ++f)
        for (uint32_t y = 0; y < kHeight; ++y)
          not_full_scale += results[f].pixels[static_cast<size_t>(y) * kWidth + x] != kOutMax;
      ++held;
    } else {
      ++between;
    }
  }
  std::printf("  static ramp %u..%.0f: %u columns checked for convergence, %u that clip in every exposure, "
              "%u in between (not checked)\n",
              32, top, converged, held, between);
  char text[200];
  std::snprintf(text, sizeof text, "worst converged error %.3f sigma_min at radiance %.1f (bound %.2f)", worst,
                worst_radiance, kBiasBound);
  verdict->judge(worst <= kBiasBound, text);
  std::snprintf(text, sizeof text,
                "pixels that clip in every exposure: %u frame pixels off full scale in %u frames (bound 0)",
                not_full_scale, kFrames);
  verdict->judge(held > 0 && not_full_scale == 0, text);
}

// Theory of the estimate's variance after each frame of a static pixel, from the merge table's own q
double theory_sigma(const Config& config, double radiance, uint32_t frames) {
  double variance = 0.0;
  uint32_t confidence = 0;
  bool estimate = false;
  for (uint32_t f = 0; f < frames; ++f) {
    uint32_t e = f % config.count();
    if (!below_clip(config, e, radiance) || clip_margin(config, e, radiance) < 6.0) continue;
    double sample = std::pow(sigma_radiance(config, e, radiance), 2);
    uint32_t w = config.weights[e];
    if (!estimate || confidence == 0) {
      variance = sample;
      confidence = std::min(w, kCMax);
      estimate = true;
      continue;
    }
    double q = static_cast<double>(w) * hdr_reciprocal(confidence + w) / 65536.0;
    variance = (1 - q) * (1 - q) * variance + q * q * sample;
    confidence = std::min(confidence + w, kCMax);
  }
  return std::sqrt(variance);
}

// Flat patch: noise of the estimate after 32 frames against the recursion above
void noise_patch(const Config& config, const char* range, double radiance, Verdict* verdict, uint64_t seed) {
  constexpr uint32_t kWidth = 64, kHeight = 64, kFrames = 32;
  for (uint32_t e = 0; e < config.count(); ++e) {
    double margin = clip_margin(config, e, radiance);
    if (std::fabs(margin) < 6.0) {
      std::printf("hdr_quality: radiance %.0f sits within 6 sigma of exposure %u's clip level\n", radiance, e);
      std::exit(2);
    }
  }
  HdrSet set = make_set(config, kWidth, kHeight, 0);
  std::vector<HdrResult> results =
      run(config, set, kFrames, [&](uint32_t, uint32_t, uint32_t) { return radiance; }, seed);
  const HdrResult& final = results.back();
  double sum = 0.0, squares = 0.0;
  const size_t pixels = static_cast<size_t>(kWidth) * kHeight;
  for (size_t n = 0; n < pixels; ++n) {
    double v = value_of(final, n);
    sum += v;
    squares += v * v;
  }
  double mean = sum / pixels;
  double measured = std::sqrt(std::max(squares / pixels - mean * mean, 0.0) * pixels / (pixels - 1));
  double theory = theory_sigma(config, radiance, kFrames);
  double single = sigma_min(config, radiance);
  double bound = 4.0 / std::sqrt(2.0 * (pixels - 1)) + kStdMargin;
  char text[240];
  std::snprintf(text, sizeof text,
                "%s range, radiance %.0f: best single sample sigma %.2f, after %u frames %.3f (theory %.3f), "
                "reduction %.2fx (theory %.2fx), ratio %.3f (bound 1 +- %.3f)",
                range, radiance, single, kFrames, measured, theory, single / measured, single / theory,
                measured / theory, bound);
  verdict->judge(std::fabs(measured / theory - 1.0) <= bound, text);
}

// Moving objects and an edge over a static background
void moving(const Config& config, uint32_t phase, Verdict* verdict, uint64_t seed) {
  constexpr uint32_t kWidth = 128, kHeight = 48, kFrames = 72;
  const uint32_t n = config.count();
  const double background_low = 300.0, background_high = 1200.0, bright = 20000.0, dark = 60.0, edge_left = 6000.0;

  auto scene = [&](uint32_t x, uint32_t y, uint32_t f) {
    double r = background_low + (background_high - background_low) * x / (kWidth - 1);
    if (y >= 40 && static_cast<int>(x) < 10 + static_cast<int>(f)) r = edge_left;
    if (y >= 4 && y < 16 && x >= f + 2 && x < f + 14) r = bright;
    if (y >= 22 && y < 34 && x + f >= 100 && x + f < 112) r = dark;
    return r;
  };

  // Check the scene keeps clear of every clip level
  for (double r : {background_low, background_high, bright, dark, edge_left}) {
    for (uint32_t e = 0; e < n; ++e) {
      if (std::fabs(clip_margin(config, e, r)) < 6.0) {
        std::printf("hdr_quality: radiance %.0f sits within 6 sigma of exposure %u's clip level\n", r, e);
        std::exit(2);
      }
    }
  }
  HdrSet set = make_set(config, kWidth, kHeight, phase);
  std::vector<HdrResult> results = run(config, set, kFrames, scene, seed);

  // A pixel whose radiance has held for a whole cycle must show it within the tracking tolerance
  uint32_t behind = 0, checked = 0, split = 0, blocks = 0, bound_frames = 0;
  double worst = 0.0;
  std::string first_behind;
  const uint32_t px = phase & 1, py = (phase >> 1) & 1;
  for (uint32_t f = 0; f < kFrames; ++f) {
    const HdrResult& result = results[f];
    for (uint32_t y = 0; y < kHeight; ++y) {
      for (uint32_t x = 0; x < kWidth; ++x) {
        double r = scene(x, y, f);
        uint32_t since = f;
        while (since > 0 && scene(x, y, since - 1) == r) --since;
        if (f - since + 1 < n) continue;
        size_t index = static_cast<size_t>(y) * kWidth + x;
        ++checked;
        double tolerance = kTrackSigmas * sigma_max_usable(config, r);
        // A lower bound at or under the radiance reports saturation in this exposure, not an old scene
        double error = 0.0;
        if (is_bound(result, index)) {
          error = std::max(value_of(result, index) - r, 0.0) / tolerance;
          ++bound_frames;
        } else {
          error = std::fabs(value_of(result, index) - r) / tolerance;
        }
        worst = std::max(worst, error);
        if (error > 1.0) {
          if (behind++ == 0) {
            char text[160];
            std::snprintf(text, sizeof text,
                          "first at frame %u (%u, %u): radiance %.0f since frame %u, estimate %.1f%s", f, x, y, r,
                          since, value_of(result, index), is_bound(result, index) ? " (lower bound)" : "");
            first_behind = text;
          }
        }
      }
    }

    // The block of (x, y) spans columns 2 floor((x - px) / 2) + px and the next, rows alike
    for (int by = -static_cast<int>(py); by < static_cast<int>(kHeight); by += 2) {
      for (int bx = -static_cast<int>(px); bx < static_cast<int>(kWidth); bx += 2) {
        bool moved_row = false, kept_row = false, flags[2] = {false, false};
        for (int j = by; j <= by + 1; ++j) {
          for (int i = bx; i <= bx + 1; ++i) {
            if (i < 0 || j < 0 || i >= static_cast<int>(kWidth) || j >= static_cast<int>(kHeight)) continue;
            size_t index = static_cast<size_t>(j) * kWidth + i;
            uint8_t row = result.merge_row[index];
            moved_row |= row == kHdrFreshMoved || row == kHdrBoundMoved;
            kept_row |= row == kHdrAverage || row == kHdrHold;
            flags[result.moved[index] ? 1 : 0] = true;
          }
        }
        ++blocks;
        split += (moved_row && kept_row) || (flags[0] && flags[1]);
      }
    }
  }
  char text[320];
  std::snprintf(text, sizeof text,
                "phase (%u, %u): %u of %u pixel frames more than one cycle behind (%u lower bounds), worst error "
                "%.2f of the tolerance (bound 0 behind)%s%s",
                px, py, behind, checked, bound_frames, worst, behind ? ", " : "", first_behind.c_str());
  verdict->judge(behind == 0, text);
  std::snprintf(text, sizeof text, "phase (%u, %u): %u of %u block frames split by the motion decision (bound 0)", px,
                py, split, blocks);
  verdict->judge(split == 0, text);
}

void print_bounds(const Config& config) {
  std::printf("hdr_quality: %s, gains", config.name.c_str());
  for (uint32_t e = 0; e < config.count(); ++e) std::printf(" %g", config.gain(e));
  std::printf(", weights");
  for (uint32_t w : config.weights) std::printf(" %u", w);
  std::printf(", C_MAX %u, CLIP_LEVEL %u, black %u\n", kCMax, kClipLevel, kBlack);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int n = 1; n < argc; ++n) {
    if (std::strcmp(argv[n], "--seed") == 0 && n + 1 < argc) {
      seed = std::strtoull(argv[++n], nullptr, 0);
    } else {
      std::printf("usage: hdr_quality [--seed N]\n");
      return 2;
    }
  }

  // State the bounds before any run
  std::printf("hdr_quality: sensor %.0f e-/code, read noise %.1f codes, 12 bits, black %u, threshold %.1f sigma "
              "a pixel\n",
              kElectronsPerCode, kReadNoise, kBlack, kNoiseSigmas);
  std::printf("hdr_quality: bounds, fixed before the runs:\n");
  std::printf("  converged mean within %.2f sigma_min of the radiance: clip truncation leaves at most 0.86 sigma\n"
              "  (weights 8:1 at 1 sigma over the long clip, 0.80 for a lone exposure at its clip), black clamping\n"
              "  under 0.1 sigma, and the rest covers the mean's sampling error and rounding\n",
              kBiasBound);
  std::printf("  noise after 32 frames within 4 standard errors of a 4,096-pixel sigma plus %.2f of the\n"
              "  variance recursion P' = (1 - q)^2 P + q^2 s^2 with q = w R[C + w] / 65536\n",
              kStdMargin);
  std::printf("  pixels that clip in every exposure: the full-scale code in every frame\n");
  std::printf("  moving scenes: after one whole cycle at a new radiance, every estimate within %.0f sigma of its\n"
              "  noisiest usable exposure and every lower bound no more than that above it; no block with both\n"
              "  a moved and a kept row\n",
              kTrackSigmas);

  const Config configs[] = {
      {"two exposures", {0x100, 0x800}, {8, 1}},
      {"three exposures", {0x100, 0x400, 0x1000}, {8, 2, 1}},
  };
  Verdict verdict;
  uint64_t run_seed = seed * 1000;
  for (const Config& config : configs) {
    print_bounds(config);
    static_ramp(config, &verdict, ++run_seed);
    noise_patch(config, "dark", 400.0, &verdict, ++run_seed);
    double bright = config.gain(config.count() - 1) * 2000.0;
    noise_patch(config, "bright", bright, &verdict, ++run_seed);
    moving(config, 0, &verdict, ++run_seed);
    moving(config, 3, &verdict, ++run_seed);
  }
  std::printf("hdr_quality: %d bounds missed\n", verdict.failed);
  return verdict.failed ? 1 : 0;
}
