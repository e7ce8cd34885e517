// Interpolation and Stokes unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_cpd_datapath_tb.h"
#include "tb_random.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 4;
constexpr int kRows = 7;
constexpr int kColumns = 10;
constexpr int kCenter = 3;
constexpr int kChannels = 16;
constexpr int kComponents = 9;
constexpr int kCellWidth = 14;
constexpr int kChannelWidth = 16;
constexpr int kComponentWidth = 16;
constexpr uint32_t kFullScale = 4095;
constexpr uint32_t kSatBit = 1u << 12;
constexpr uint32_t kBlackBit = 1u << 13;
constexpr uint64_t kResetMap = 0xCF8BDE9A47035612ull;

// Cycles from a beat at the unit input to its result at the unit output
constexpr uint64_t kInterpLatency = 3;
constexpr uint64_t kStokesLatency = 4;

// Origin of the beat in frame coordinates, far enough in that every tap is positive
constexpr int kBeatX = 32;
constexpr int kBeatY = 32;

struct Window {
  uint16_t cell[kRows][kColumns];
};

struct Setup {
  bool super = false;
  uint64_t map = kResetMap;
  std::array<uint32_t, 3> gain{{0x8000, 0x8000, 0x8000}};
  bool permutation = true;
};

struct Expected {
  uint64_t cycle = 0;
  int row = 0;
  bool defined = true;  // values are undefined for a map that is not a permutation
  bool super = false;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  std::array<std::array<uint32_t, kChannels>, kLanes> channel{};
  std::array<std::array<int32_t, kComponents>, kLanes> component{};
  std::array<bool, kLanes> sat{};
  std::array<bool, kLanes> black{};
};

uint32_t map_code(uint64_t map, int position) { return static_cast<uint32_t>((map >> (4 * position)) & 0xF); }

bool map_is_permutation(uint64_t map) {
  uint32_t seen = 0;
  for (int n = 0; n < kChannels; ++n) seen |= 1u << map_code(map, n);
  return seen == 0xFFFFu;
}

int modulo4(int value) { return ((value % 4) + 4) % 4; }

// Floor division by a power of two, for either sign
int64_t floor_divide(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && (numerator < 0)) --quotient;
  return quotient;
}

// Spec formulas, written from the interface document alone
class Reference {
 public:
  Reference(const Setup& setup, const Window& window, int row) : setup_(setup), window_(window), row_(row) {}

  // Cell at frame coordinates; the beat's first pixel is x = kBeatX, its row y = kBeatY + row
  uint16_t cell(int x, int y, bool* in_window) const {
    int r = y - (kBeatY + row_) + kCenter;
    int k = x - kBeatX + kCenter;
    *in_window = r >= 0 && r < kRows && k >= 0 && k < kColumns;
    return *in_window ? window_.cell[r][k] : 0;
  }

  // Position of channel c: its first occurrence in raster order
  void position(uint32_t channel, int* cx, int* cy) const {
    for (int n = 0; n < kChannels; ++n) {
      if (map_code(setup_.map, n) == channel) {
        *cx = n % 4;
        *cy = n / 4;
        return;
      }
    }
    *cx = 0;
    *cy = 0;
  }

  uint32_t bilinear(int lane, uint32_t channel, std::string* error) const {
    int x = kBeatX + lane;
    int y = kBeatY + row_;
    int cx = 0;
    int cy = 0;
    position(channel, &cx, &cy);
    int dx = modulo4(x - cx);
    int dy = modulo4(y - cy);
    int xa = x - dx;
    int ya = y - dy;
    const int weight[4] = {(4 - dx) * (4 - dy), dx * (4 - dy), (4 - dx) * dy, dx * dy};
    const int tap_x[4] = {xa, xa + 4, xa, xa + 4};
    const int tap_y[4] = {ya, ya, ya + 4, ya + 4};
    uint32_t sum = 0;
    for (int t = 0; t < 4; ++t) {
      if (weight[t] == 0) continue;
      bool inside = false;
      uint16_t value = cell(tap_x[t], tap_y[t], &inside);
      if (!inside) *error = "a tap with nonzero weight lies outside the window";
      sum += static_cast<uint32_t>(weight[t]) * (value & kFullScale);
    }
    return sum;
  }

  uint32_t superpixel(uint32_t channel) const {
    int cx = 0;
    int cy = 0;
    position(channel, &cx, &cy);
    return 16u * (window_.cell[kCenter + cy][kCenter + cx] & kFullScale);
  }

  void flags(int lane, bool* sat, bool* black) const {
    *sat = false;
    *black = false;
    int top = setup_.super ? kCenter : 0;
    int bottom = setup_.super ? kCenter + 3 : kRows - 1;
    int left = setup_.super ? kCenter : lane;
    int right = setup_.super ? kCenter + 3 : lane + 6;
    if (setup_.super && lane != 0) return;
    for (int r = top; r <= bottom; ++r) {
      for (int k = left; k <= right; ++k) {
        *sat = *sat || (window_.cell[r][k] & kSatBit);
        *black = *black || (window_.cell[r][k] & kBlackBit);
      }
    }
  }

 private:
  const Setup& setup_;
  const Window& window_;
  int row_;
};

// Per-color s0, s1, s2 codes of one pixel's sixteen channel values
std::array<int32_t, kComponents> stokes(const std::array<uint32_t, kChannels>& n, const std::array<uint32_t, 3>& gain) {
  std::array<int32_t, kComponents> out{};
  for (int color = 0; color < 3; ++color) {
    int64_t a[4];
    for (int angle = 0; angle < 4; ++angle) {
      if (color == 0) a[angle] = 2 * static_cast<int64_t>(n[angle]);
      if (color == 1) a[angle] = static_cast<int64_t>(n[4 + angle]) + n[8 + angle];
      if (color == 2) a[angle] = 2 * static_cast<int64_t>(n[12 + angle]);
    }
    // Angles 0, 45, 90, 135 degrees are a = 0, 1, 2, 3
    int64_t t[3] = {a[0] + a[2], a[0] - a[2], a[1] - a[3]};
    for (int k = 0; k < 3; ++k) {
      int64_t product = static_cast<int64_t>(gain[color]) * t[k];
      out[3 * color + k] = static_cast<int32_t>(floor_divide(product + (1 << 17), 1 << 18));
    }
  }
  return out;
}

// Bit fields of Verilator's wide signals
template <typename Wide>
uint32_t get_bits(const Wide& wide, int lsb, int width) {
  uint64_t word = wide[lsb / 32];
  if (lsb % 32 + width > 32) word |= static_cast<uint64_t>(wide[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>((word >> (lsb % 32)) & ((1ull << width) - 1));
}

template <typename Wide>
void set_bits(Wide& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

enum class Scene { uniform, channels, full_scale, saturated, sparse, zero };

const char* scene_name(Scene scene) {
  switch (scene) {
    case Scene::uniform: return "uniform";
    case Scene::channels: return "channels";
    case Scene::full_scale: return "full-scale";
    case Scene::saturated: return "saturated";
    case Scene::sparse: return "sparse";
    default: return "zero";
  }
}

struct Case {
  std::string name;
  Setup setup;
  Scene scene = Scene::uniform;
  double flag_rate = 0.0;  // chance of each flag per cell
  double gap_rate = 0.0;   // chance of an idle cycle before a beat
  int beats = 0;
  int reset_at = -1;       // beat before which a reset is applied, or none
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : random_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    // Count a failed assertion as an error of the running case instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vdpl_cpd_datapath_tb>(context_.get());
  }

  ~Bench() { top_->final(); }

  void start() {
    drive_idle();
    top_->aresetn = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->aresetn = 1;
    tick();
  }

  Random& random() { return random_; }

  // The largest s0 and the widest s1 and s2 that matched
  bool reached_range_ends() const {
    std::printf("range ends: s0 up to %d, s1 and s2 from %d to %d\n", s0_top_, linear_bottom_, linear_top_);
    return s0_top_ == 65519 && linear_top_ == 32760 && linear_bottom_ == -32760;
  }

  // Run one case; true when every output matched
  bool run(const Case& c) {
    errors_ = 0;
    first_error_.clear();
    compared_ = 0;
    std::printf("case %s: %s, %s map%s, gains %04X %04X %04X, %s, %d beats\n", c.name.c_str(),
                c.setup.super ? "superpixel" : "bilinear", c.setup.map == kResetMap ? "reset" : "random",
                c.setup.permutation ? "" : " (not a permutation)", c.setup.gain[0], c.setup.gain[1],
                c.setup.gain[2], scene_name(c.scene), c.beats);

    // Change settings with the pipeline empty, as the frame barrier does
    drain();
    top_->act_mode = c.setup.super;
    top_->act_map = c.setup.map;
    top_->act_gain = (static_cast<uint64_t>(c.setup.gain[2]) << 32) | (static_cast<uint64_t>(c.setup.gain[1]) << 16) |
                     c.setup.gain[0];
    for (int i = 0; i < 2; ++i) tick();

    for (int b = 0; b < c.beats; ++b) {
      if (b == c.reset_at) apply_reset();
      drive_idle();
      while (random_.uniform() < c.gap_rate) tick();
      Window window = make_window(c, random_.range(0, 3));
      drive_beat(c, window);
      tick();
    }
    drive_idle();
    drain();
    if (!interp_queue_.empty() || !stokes_queue_.empty()) error("beats never came out of the pipeline");

    if (errors_ == 0) {
      std::printf("  PASS %s: %llu beats compared\n", c.name.c_str(), static_cast<unsigned long long>(compared_));
    } else {
      std::printf("  FAIL %s: %u errors, first: %s\n", c.name.c_str(), errors_, first_error_.c_str());
    }
    return errors_ == 0;
  }

 private:
  void error(const std::string& text) {
    if (errors_ == 0) first_error_ = text;
    if (errors_ < 4) std::printf("  ERROR [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
    ++errors_;
  }

  void apply_reset() {
    std::printf("  reset with %zu beats in flight\n", interp_queue_.size() + stokes_queue_.size());
    drive_idle();
    top_->aresetn = 0;
    int cycles = static_cast<int>(random_.range(1, 3));
    for (int i = 0; i < cycles; ++i) {
      tick();
      interp_queue_.clear();
      stokes_queue_.clear();
    }
    top_->aresetn = 1;
  }

  Window make_window(const Case& c, int row) {
    Window window{};
    row_ = row;
    std::array<uint32_t, kChannels> level{};
    for (auto& value : level) {
      uint64_t pick = random_.range(0, 2);
      value = pick == 0 ? 0 : pick == 1 ? kFullScale : static_cast<uint32_t>(random_.range(0, kFullScale));
    }
    for (int r = 0; r < kRows; ++r) {
      for (int k = 0; k < kColumns; ++k) {
        int x = kBeatX - kCenter + k;
        int y = kBeatY + row - kCenter + r;
        uint32_t value = 0;
        uint32_t flags = 0;
        switch (c.scene) {
          case Scene::uniform: value = static_cast<uint32_t>(random_.range(0, kFullScale)); break;
          case Scene::channels: value = level[map_code(c.setup.map, 4 * modulo4(y) + modulo4(x))]; break;
          case Scene::full_scale: value = kFullScale; break;
          case Scene::saturated:
            value = random_.uniform() < 0.5 ? kFullScale : static_cast<uint32_t>(random_.range(0, kFullScale));
            if (value == kFullScale) flags |= kSatBit;
            break;
          case Scene::sparse:
            value = random_.uniform() < 0.05 ? static_cast<uint32_t>(random_.range(0, kFullScale)) : 0;
            break;
          default: value = 0; break;
        }
        if (random_.uniform() < c.flag_rate) flags |= kSatBit;
        if (random_.uniform() < c.flag_rate) flags |= kBlackBit;
        window.cell[r][k] = static_cast<uint16_t>(value | flags);
      }
    }
    return window;
  }

  void drive_idle() {
    top_->s_valid = 0;
    top_->s_sof = 0;
    top_->s_eol = 0;
    top_->s_eof = 0;
  }

  void drive_beat(const Case& c, const Window& window) {
    Expected expected;
    expected.cycle = cycle_;
    expected.row = row_;
    expected.defined = c.setup.permutation;
    expected.super = c.setup.super;
    expected.sof = random_.uniform() < 0.1;
    expected.eol = random_.uniform() < 0.2;
    expected.eof = random_.uniform() < 0.05;

    Reference reference(c.setup, window, row_);
    std::string tap_error;
    for (int lane = 0; lane < kLanes; ++lane) {
      for (uint32_t channel = 0; channel < kChannels; ++channel) {
        uint32_t value = 0;
        if (c.setup.super) {
          value = lane == 0 ? reference.superpixel(channel) : 0;
        } else {
          value = reference.bilinear(lane, channel, &tap_error);
        }
        expected.channel[lane][channel] = value;
      }
      expected.component[lane] = stokes(expected.channel[lane], c.setup.gain);
      bool sat = false;
      bool black = false;
      reference.flags(lane, &sat, &black);
      expected.sat[lane] = sat;
      expected.black[lane] = black;
    }
    if (!tap_error.empty()) error(tap_error);
    check_ranges(expected);

    top_->s_valid = 1;
    top_->s_sof = expected.sof;
    top_->s_eol = expected.eol;
    top_->s_eof = expected.eof;
    top_->s_row = static_cast<uint8_t>(row_);
    for (int r = 0; r < kRows; ++r) {
      for (int k = 0; k < kColumns; ++k) {
        set_bits(top_->s_window, (kColumns * r + k) * kCellWidth, kCellWidth, window.cell[r][k]);
      }
    }
    interp_queue_.push_back(expected);
    stokes_queue_.push_back(expected);
  }

  // The spec's ranges hold for every value the reference computes
  void check_ranges(const Expected& expected) {
    for (int lane = 0; lane < kLanes; ++lane) {
      for (int k = 0; k < kComponents; ++k) {
        int32_t value = expected.component[lane][k];
        bool total = k % 3 == 0;
        if (total ? (value < 0 || value > 65519) : (value < -32760 || value > 32760)) {
          error("reference component " + std::to_string(k) + " out of the spec range: " + std::to_string(value));
        }
      }
    }
  }

  void tick() {
    top_->aclk = 0;
    top_->eval();
    top_->aclk = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotError() && !assertion_seen_) {
      assertion_seen_ = true;
      error("an assertion failed");
    }
    compare_interp();
    compare_stokes();
  }

  void drain() {
    for (uint64_t i = 0; i < kInterpLatency + kStokesLatency + 4; ++i) tick();
  }

  void compare_interp() {
    if (!top_->int_valid) return;
    if (interp_queue_.empty()) {
      error("interpolation output without an input beat");
      return;
    }
    Expected expected = interp_queue_.front();
    interp_queue_.pop_front();
    char text[200];
    if (cycle_ - expected.cycle != kInterpLatency) {
      std::snprintf(text, sizeof text, "interpolation latency %llu, expected %llu",
                    static_cast<unsigned long long>(cycle_ - expected.cycle),
                    static_cast<unsigned long long>(kInterpLatency));
      error(text);
    }
    if (top_->int_sof != expected.sof || top_->int_eol != expected.eol || top_->int_eof != expected.eof) {
      error("interpolation markers differ");
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      bool sat = (top_->int_sat >> lane) & 1;
      bool black = (top_->int_black >> lane) & 1;
      if (sat != expected.sat[lane] || black != expected.black[lane]) {
        std::snprintf(text, sizeof text, "lane %d interpolation flags sat %d black %d, expected %d %d", lane, sat,
                      black, expected.sat[lane], expected.black[lane]);
        error(text);
      }
      // Values of a map that is not a permutation are undefined, except superpixel lanes 1 to 3
      if (!expected.defined && !(expected.super && lane != 0)) continue;
      for (int channel = 0; channel < kChannels; ++channel) {
        uint32_t value = get_bits(top_->int_channels, (kChannels * lane + channel) * kChannelWidth, kChannelWidth);
        if (value != expected.channel[lane][channel]) {
          std::snprintf(text, sizeof text, "lane %d channel %d row %d: %u, expected %u", lane, channel, expected.row,
                        value, expected.channel[lane][channel]);
          error(text);
        }
      }
    }
    ++compared_;
  }

  void compare_stokes() {
    if (!top_->stk_valid) return;
    if (stokes_queue_.empty()) {
      error("Stokes output without an input beat");
      return;
    }
    Expected expected = stokes_queue_.front();
    stokes_queue_.pop_front();
    char text[200];
    uint64_t latency = kInterpLatency + kStokesLatency;
    if (cycle_ - expected.cycle != latency) {
      std::snprintf(text, sizeof text, "Stokes latency %llu, expected %llu",
                    static_cast<unsigned long long>(cycle_ - expected.cycle), static_cast<unsigned long long>(latency));
      error(text);
    }
    if (top_->stk_sof != expected.sof || top_->stk_eol != expected.eol || top_->stk_eof != expected.eof) {
      error("Stokes markers differ");
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      bool sat = (top_->stk_sat >> lane) & 1;
      bool black = (top_->stk_black >> lane) & 1;
      if (sat != expected.sat[lane] || black != expected.black[lane]) {
        std::snprintf(text, sizeof text, "lane %d Stokes flags sat %d black %d, expected %d %d", lane, sat, black,
                      expected.sat[lane], expected.black[lane]);
        error(text);
      }
      if (!expected.defined && !(expected.super && lane != 0)) continue;
      for (int k = 0; k < kComponents; ++k) {
        uint32_t raw = get_bits(top_->stk_pixels, (kComponents * lane + k) * kComponentWidth, kComponentWidth);
        int32_t value = k % 3 == 0 ? static_cast<int32_t>(raw) : static_cast<int16_t>(raw);
        if (value != expected.component[lane][k]) {
          std::snprintf(text, sizeof text, "lane %d component %d: %d, expected %d", lane, k, value,
                        expected.component[lane][k]);
          error(text);
        } else if (k % 3 == 0) {
          s0_top_ = std::max(s0_top_, value);
        } else {
          linear_top_ = std::max(linear_top_, value);
          linear_bottom_ = std::min(linear_bottom_, value);
        }
      }
    }
  }

  Random random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdpl_cpd_datapath_tb> top_;
  std::deque<Expected> interp_queue_;
  std::deque<Expected> stokes_queue_;
  uint64_t cycle_ = 0;
  uint64_t compared_ = 0;
  unsigned errors_ = 0;
  std::string first_error_;
  int row_ = 0;
  bool assertion_seen_ = false;
  int32_t s0_top_ = 0;
  int32_t linear_top_ = 0;
  int32_t linear_bottom_ = 0;
};

uint64_t random_permutation(Random& random) {
  std::array<uint32_t, kChannels> codes{};
  for (int i = 0; i < kChannels; ++i) codes[i] = i;
  for (int i = kChannels - 1; i > 0; --i) std::swap(codes[i], codes[random.range(0, i)]);
  uint64_t map = 0;
  for (int n = 0; n < kChannels; ++n) map |= static_cast<uint64_t>(codes[n]) << (4 * n);
  return map;
}

uint32_t random_gain(Random& random) {
  switch (random.range(0, 5)) {
    case 0: return 0;
    case 1: return 0x8000;
    case 2: return 0xFFFF;
    case 3: return 1;
    default: return static_cast<uint32_t>(random.range(0, 0xFFFF));
  }
}

// Run every case of one seed on a fresh bench
void run_seed(uint64_t seed, int cases, int* passed, int* failed) {
  std::printf("interp unit: seed %llu, %d random cases after the directed ones\n",
              static_cast<unsigned long long>(seed), cases);
  Bench bench(seed);
  Random& random = bench.random();
  bench.start();

  std::vector<Case> plan;
  auto directed = [&](const std::string& name, bool super, uint64_t map, std::array<uint32_t, 3> gain, Scene scene,
                      double flag_rate) {
    Case c;
    c.name = name;
    c.setup.super = super;
    c.setup.map = map;
    c.setup.gain = gain;
    c.setup.permutation = map_is_permutation(map);
    c.scene = scene;
    c.flag_rate = flag_rate;
    c.beats = 64;
    plan.push_back(c);
  };

  // Directed: reset map, extreme gains, full-scale and saturated cells
  const std::array<uint32_t, 3> unity{{0x8000, 0x8000, 0x8000}};
  const std::array<uint32_t, 3> top{{0xFFFF, 0xFFFF, 0xFFFF}};
  const std::array<uint32_t, 3> none{{0, 0, 0}};
  directed("bilinear_reset_map", false, kResetMap, unity, Scene::uniform, 0.01);
  directed("super_reset_map", true, kResetMap, unity, Scene::uniform, 0.02);
  directed("full_scale_top_gain", false, kResetMap, top, Scene::full_scale, 0.0);
  directed("full_scale_top_gain_super", true, kResetMap, top, Scene::full_scale, 0.0);
  directed("channel_extremes_top_gain", false, kResetMap, top, Scene::channels, 0.0);
  directed("channel_extremes_super", true, kResetMap, top, Scene::channels, 0.0);
  directed("saturated_cells", false, random_permutation(random), unity, Scene::saturated, 0.0);
  directed("zero_gain", false, random_permutation(random), none, Scene::uniform, 0.05);
  directed("zero_window", false, random_permutation(random), top, Scene::zero, 0.0);
  directed("sparse_flags", false, random_permutation(random), unity, Scene::sparse, 0.003);
  directed("not_a_permutation", false, 0x0123456789ABCDE0ull, unity, Scene::uniform, 0.02);
  directed("not_a_permutation_super", true, 0x1111111111111111ull, unity, Scene::uniform, 0.05);

  // Reset in mid-traffic, then a beat in the first cycle after it
  Case reset_case;
  reset_case.name = "reset_in_traffic";
  reset_case.setup.map = random_permutation(random);
  reset_case.scene = Scene::uniform;
  reset_case.flag_rate = 0.01;
  reset_case.beats = 64;
  reset_case.reset_at = 20;
  plan.push_back(reset_case);

  // Random cases
  const Scene scenes[] = {Scene::uniform, Scene::uniform, Scene::channels, Scene::channels,
                          Scene::full_scale, Scene::saturated, Scene::sparse};
  const double flag_rates[] = {0.0, 0.002, 0.01, 0.05, 0.3};
  for (int i = 0; i < cases; ++i) {
    Case c;
    char name[40];
    std::snprintf(name, sizeof name, "random_%02d", i);
    c.name = name;
    c.setup.super = random.uniform() < 0.35;
    uint64_t pick = random.range(0, 9);
    c.setup.map = pick == 0 ? kResetMap : pick == 1 ? random.next() : random_permutation(random);
    c.setup.permutation = map_is_permutation(c.setup.map);
    for (auto& gain : c.setup.gain) gain = random_gain(random);
    c.scene = scenes[random.range(0, 6)];
    c.flag_rate = flag_rates[random.range(0, 4)];
    c.gap_rate = random.uniform() < 0.5 ? 0.0 : random.uniform() * 0.5;
    c.beats = static_cast<int>(random.range(50, 300));
    c.reset_at = random.uniform() < 0.1 ? static_cast<int>(random.range(1, c.beats - 1)) : -1;
    plan.push_back(c);
  }

  for (const Case& c : plan) (bench.run(c) ? *passed : *failed) += 1;

  // The directed cases must drive every component to both ends of its range
  std::printf("case range_ends: full-scale channels with the largest gain\n");
  if (bench.reached_range_ends()) {
    std::printf("  PASS range_ends\n");
    ++*passed;
  } else {
    std::printf("  FAIL range_ends: a component never reached an end of its range\n");
    ++*failed;
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<uint64_t> seeds;
  int cases = 48;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--seed") == 0 && i + 1 < argc) seeds.push_back(std::strtoull(argv[++i], nullptr, 0));
    if (std::strcmp(argv[i], "--cases") == 0 && i + 1 < argc) cases = std::atoi(argv[++i]);
  }
  if (seeds.empty()) seeds.push_back(1);

  int passed = 0;
  int failed = 0;
  for (uint64_t seed : seeds) run_seed(seed, cases, &passed, &failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
