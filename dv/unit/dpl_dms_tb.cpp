// Demosaic unit testbench

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_dms.h"
#include "dms_frame.h"
#include "dms_symmetry.h"
#include "dpl_model.h"
#include "dpl_regs.h"
#include "tb_random.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWatchdogCycles = 20000;
constexpr int kLanes = 4;
constexpr int kCodeWidth = 14;
constexpr int32_t kFullScale = 4095;
constexpr double kPi = 3.14159265358979323846;

enum class Scene { edges, grating_0, grating_90, grating_45, noise, extremes, flat, close };

const char* scene_name(Scene scene) {
  switch (scene) {
    case Scene::edges: return "edges";
    case Scene::grating_0: return "grating 0";
    case Scene::grating_90: return "grating 90";
    case Scene::grating_45: return "grating 45";
    case Scene::noise: return "noise";
    case Scene::extremes: return "extremes";
    case Scene::close: return "close";
    default: return "flat";
  }
}

// Geometry and mode from the model's setup, with the scene and the pace of the stream
struct FrameSpec : DmsFrameSetup {
  Scene scene = Scene::edges;
  double saturate = 0.0;       // share of pixels driven past full scale
  uint32_t black_max = 0;      // black levels drawn from 0 to this
  double beat_gap = 0.0;       // chance of an idle cycle before a beat
  uint32_t line_gap = 0;       // idle cycles after a line, at most
  double space_low = 0.0;      // chance of space_ok low in a cycle

  std::string text() const {
    char buffer[200];
    std::snprintf(buffer, sizeof buffer, "%ux%u roi %u,%u layout 0x%02X dms %u%s ratio %u %s sat %.3f black %u",
                  width, height, x0, y0, layout, demosaic, half ? " half" : "", ratio, scene_name(scene),
                  saturate, black_max);
    return buffer;
  }
};

struct CaseFailure {};

// One output pixel as the unit delivered it
struct OutputPixel {
  uint32_t codes[4] = {0, 0, 0, 0};
  bool sat = false;
  bool pad = false;
};

// Every permutation of the four orientations, in field order
std::vector<uint32_t> all_layouts() {
  std::vector<uint32_t> layouts;
  int order[4] = {0, 1, 2, 3};
  do {
    layouts.push_back(order[0] | (order[1] << 2) | (order[2] << 4) | (order[3] << 6));
  } while (std::next_permutation(order, order + 4));
  return layouts;
}

uint32_t orientation_at(uint32_t layout, uint32_t column, uint32_t row) {
  return (layout >> (2 * (2 * (row & 1) + (column & 1)))) & 3;
}

class DmsBench {
 public:
  DmsBench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vdpl_dms(context, "dpl_dms")), random_(seed), seed_(seed) {
    dut_->aclk = 0;
    dut_->aresetn = 0;
    dut_->space_ok = 1;
    dut_->eval();
  }

  ~DmsBench() { dut_->final(); }

  Random& random() { return random_; }

  // Clear a failed assertion of the previous case, so each case reports its own
  void reset() {
    context_->gotError(false);
    context_->gotFinish(false);
    idle_inputs();
    dut_->aresetn = 0;
    for (int i = 0; i < 8; i++) tick();
    dut_->aresetn = 1;
    tick();
  }

  // One case: drive the frames back to back and compare every output pixel
  bool run_case(const std::string& name, const std::vector<FrameSpec>& frames) {
    return run_checked(name, frames.front().text() + (frames.size() > 1 ? " and more" : ""), frames.size(), [&] {
      for (size_t i = 0; i < frames.size(); i++) run_frame(frames[i], i);
    });
  }

  // A square scene and its transpose, with the transposed layout and ROI, must give transposed outputs
  bool run_transpose_case(const std::string& name, const FrameSpec& spec) {
    return run_checked(name, "transpose " + spec.text(), 2, [&] {
      FrameSpec transposed = spec;
      transposed.layout = DmsSymmetry::transpose_layout(spec.layout);
      transposed.x0 = spec.y0;
      transposed.y0 = spec.x0;
      uint32_t black[4];
      for (uint32_t& level : black) level = static_cast<uint32_t>(random_.range(0, spec.black_max));
      const std::vector<uint32_t> raw = make_scene(spec);
      const std::vector<uint32_t> raw_transposed = DmsSymmetry::transpose(raw, spec.width);
      std::vector<OutputPixel> first;
      std::vector<OutputPixel> second;
      run_frame(spec, 0, &raw, black, &first);
      run_frame(transposed, 1, &raw_transposed, black, &second);
      compare_transposed(spec, condition(spec, raw, black), first, second);
    });
  }

 private:
  struct Lane {
    int32_t value = 0;
    bool sat = false;
    bool pad = false;
  };

  template <typename Body>
  bool run_checked(const std::string& name, const std::string& description, size_t frames, Body body) {
    errors_ = 0;
    first_error_.clear();
    std::printf("case %s (seed %llu): %s\n", name.c_str(), static_cast<unsigned long long>(seed_),
                description.c_str());
    std::fflush(stdout);
    try {
      reset();
      body();
    } catch (const CaseFailure&) {
    }
    if (errors_ == 0)
      std::printf("  PASS %s, %zu frames, %llu pixels compared\n", name.c_str(), frames,
                  static_cast<unsigned long long>(compared_));
    else
      std::printf("  FAIL %s: %u errors, first: %s\n", name.c_str(), errors_, first_error_.c_str());
    std::fflush(stdout);
    compared_ = 0;
    return errors_ == 0;
  }

  // Compare the unit's outputs at (x, y) and (y, x); a tie in edge mode may change the diagonal code and the flag
  void compare_transposed(const FrameSpec& spec, const std::vector<Lane>& stream, const std::vector<OutputPixel>& first,
                          const std::vector<OutputPixel>& second) {
    std::vector<int32_t> value(stream.size());
    for (size_t i = 0; i < stream.size(); i++) value[i] = stream[i].value;
    const DmsSymmetry::Window window{value, static_cast<int32_t>(spec.width),
                                     static_cast<int32_t>(spec.width - spec.x0),
                                     static_cast<int32_t>(spec.height - spec.y0)};
    const uint32_t size = static_cast<uint32_t>(std::sqrt(static_cast<double>(first.size())) + 0.5);
    if (first.size() != second.size() || static_cast<size_t>(size) * size != first.size())
      fatal("transpose: the two frames are not square outputs of one size");
    uint32_t ties = 0;
    for (uint32_t y = 0; y < size; y++) {
      for (uint32_t x = 0; x < size; x++) {
        const OutputPixel& pixel = first[static_cast<size_t>(y) * size + x];
        const OutputPixel& mirrored = second[static_cast<size_t>(x) * size + y];
        const bool tie = spec.demosaic == DPL_FORMAT_DMS_EDGE && window.edge_tie(x, y, spec.ratio);
        const uint32_t diagonal = DmsSymmetry::orientation(spec.layout, spec.x0, spec.y0, x + 1, y + 1);
        ties += tie;
        bool same = pixel.pad == mirrored.pad && (tie || pixel.sat == mirrored.sat);
        for (uint32_t o = 0; o < 4; o++) same = same && ((tie && o == diagonal) || pixel.codes[o] == mirrored.codes[o]);
        if (same) continue;
        char text[240];
        std::snprintf(text, sizeof text,
                      "transpose: pixel (%u, %u) codes %u %u %u %u sat %u pad %u, at (%u, %u) of the transposed "
                      "frame %u %u %u %u sat %u pad %u%s",
                      x, y, pixel.codes[0], pixel.codes[1], pixel.codes[2], pixel.codes[3], pixel.sat, pixel.pad, y, x,
                      mirrored.codes[0], mirrored.codes[1], mirrored.codes[2], mirrored.codes[3], mirrored.sat,
                      mirrored.pad, tie ? " (tie)" : "");
        error(text);
      }
    }
    std::printf("  transpose: %u pixels, %u ties with the diagonal code and flag left out\n", size * size, ties);
  }

  void error(const std::string& text) {
    if (errors_ == 0) first_error_ = "[cycle " + std::to_string(cycle_) + "] " + text;
    if (errors_ < 6) std::printf("  ERROR [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
    errors_++;
  }

  void fatal(const std::string& text) {
    error(text);
    throw CaseFailure{};
  }

  void idle_inputs() {
    dut_->s_valid = 0;
    dut_->s_sof = 0;
    dut_->s_eol = 0;
    dut_->s_eof = 0;
    dut_->s_data = 0;
    dut_->s_sat = 0;
    dut_->s_pad = 0;
  }

  void tick() {
    dut_->aclk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->aclk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
    if (context_->gotError() || context_->gotFinish()) fatal("a checker assertion failed");
  }

  // Sensor frame of 12-bit codes, some of them past full scale
  std::vector<uint32_t> make_scene(const FrameSpec& spec) {
    std::vector<uint32_t> raw(static_cast<size_t>(spec.width) * spec.height);
    const double period = 2.5 + 6.0 * random_.uniform();
    const double phase = 2.0 * kPi * random_.uniform();
    const double angle = kPi * random_.uniform();
    const double dolp = 0.2 + 0.7 * random_.uniform();
    const int32_t edge_x = static_cast<int32_t>(random_.range(0, spec.width - 1));
    const int32_t edge_y = static_cast<int32_t>(random_.range(0, spec.height - 1));
    const int32_t edge_d = static_cast<int32_t>(random_.range(0, spec.width + spec.height));
    for (uint32_t y = 0; y < spec.height; y++) {
      for (uint32_t x = 0; x < spec.width; x++) {
        const int orientation = static_cast<int>(orientation_at(spec.layout, x, y));
        double level = 0.0;
        double local_angle = angle;
        switch (spec.scene) {
          case Scene::edges: {
            // Three regions cut by a vertical, a horizontal and a diagonal edge
            const int region = (static_cast<int32_t>(x) >= edge_x) + (static_cast<int32_t>(y) >= edge_y) +
                               (static_cast<int32_t>(x + y) >= edge_d);
            level = 400.0 + 900.0 * region;
            local_angle = angle + 0.6 * region;
            break;
          }
          case Scene::grating_0:
            level = 1800.0 + 1500.0 * std::sin(2.0 * kPi * x / period + phase);
            break;
          case Scene::grating_90:
            level = 1800.0 + 1500.0 * std::sin(2.0 * kPi * y / period + phase);
            break;
          case Scene::grating_45:
            level = 1800.0 + 1500.0 * std::sin(2.0 * kPi * (x + y) / (period * std::sqrt(2.0)) + phase);
            break;
          case Scene::noise:
          case Scene::extremes:
          case Scene::close:
            level = -1.0;
            break;
          case Scene::flat:
            level = 2000.0;
            break;
        }
        int32_t value;
        if (spec.scene == Scene::extremes) {
          // Drive the estimates past both ends of the code range
          const int32_t choices[4] = {0, 1, kFullScale - 1, kFullScale};
          value = choices[random_.range(0, 3)];
        } else if (spec.scene == Scene::close) {
          // Codes a few apart, so gradients often tie or fall back
          value = 1000 + static_cast<int32_t>(random_.range(0, 3));
        } else if (level < 0.0) {
          value = static_cast<int32_t>(random_.range(0, kFullScale));
        } else {
          const double malus = 1.0 + dolp * std::cos(2.0 * (orientation * kPi / 4.0 - local_angle));
          value = static_cast<int32_t>(std::lround(level * malus / 1.6 + 3.0 * random_.gaussian()));
        }
        if (random_.chance(spec.saturate)) value = kFullScale + static_cast<int32_t>(random_.range(0, 200));
        raw[static_cast<size_t>(y) * spec.width + x] = static_cast<uint32_t>(std::clamp(value, 0, 65535));
      }
    }
    return raw;
  }

  // Reference frame from the model, fed through its own front end
  DplFrameOut reference(const FrameSpec& spec, const std::vector<uint32_t>& raw, const uint32_t black[4]) {
    DmsFrameSetup setup = spec;
    std::copy(black, black + 4, setup.black);
    DplFrameOut frame;
    if (!dms_model_frame(setup, raw, &frame)) fatal("the model produced no frame");
    return frame;
  }

  // Conditioned stream in output coordinates, as the crop delivers it
  std::vector<Lane> condition(const FrameSpec& spec, const std::vector<uint32_t>& raw, const uint32_t black[4]) {
    std::vector<Lane> stream(static_cast<size_t>(spec.width) * spec.height);
    const uint32_t beats = spec.width / 4;
    for (uint32_t y = 0; y < spec.height; y++) {
      for (uint32_t x = 0; x < spec.width; x++) {
        Lane& lane = stream[static_cast<size_t>(y) * spec.width + x];
        const uint32_t sx = x + spec.x0;
        const uint32_t sy = y + spec.y0;
        const bool checker_pad = spec.short_line != 0 && sy == spec.short_line && sx >= 4 * (beats / 2 + 1);
        if (sx >= spec.width || sy >= spec.height || checker_pad) {
          lane.pad = true;
          continue;
        }
        int32_t p = static_cast<int32_t>(raw[static_cast<size_t>(sy) * spec.width + sx]);
        if (p >= kFullScale) {
          p = kFullScale;
          lane.sat = true;
        }
        lane.value = std::max<int32_t>(0, p - static_cast<int32_t>(black[orientation_at(spec.layout, sx, sy)]));
      }
    }
    return stream;
  }

  void configure(const FrameSpec& spec) {
    dut_->act_width = spec.width;
    dut_->act_height = spec.height;
    dut_->act_x0 = spec.x0;
    dut_->act_y0 = spec.y0;
    dut_->act_dms = spec.demosaic;
    dut_->act_half = spec.half;
    dut_->act_dms_ratio = spec.ratio;
    uint32_t effective = 0;
    for (uint32_t py = 0; py < 2; py++)
      for (uint32_t px = 0; px < 2; px++)
        effective |= orientation_at(spec.layout, px + spec.x0, py + spec.y0) << (2 * (2 * py + px));
    dut_->eff_layout = effective;
  }

  // Compare one output beat with the reference
  void compare_beat(const DplFrameOut& frame, uint32_t beat_in_line, uint32_t line, const std::string& where) {
    const uint32_t beats = (frame.wout + 3) / 4;
    if (line >= frame.hout) fatal(where + ": output beyond the frame's " + std::to_string(frame.hout) + " lines");
    const bool last_beat = beat_in_line + 1 == beats;
    const bool last_line = line + 1 == frame.hout;
    if (dut_->m_eol != last_beat || dut_->m_eof != (last_beat && last_line) ||
        dut_->m_sof != (beat_in_line == 0 && line == 0)) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: framing sof %u eol %u eof %u, expected %u %u %u", where.c_str(),
                    dut_->m_sof, dut_->m_eol, dut_->m_eof, beat_in_line == 0 && line == 0, last_beat,
                    last_beat && last_line);
      error(text);
    }
    for (int lane = 0; lane < kLanes; lane++) {
      const uint32_t x = 4 * beat_in_line + lane;
      const bool present = x < frame.wout;
      const bool mask = (dut_->m_mask >> lane) & 1;
      const bool sat = (dut_->m_sat >> lane) & 1;
      const bool pad = (dut_->m_pad >> lane) & 1;
      uint32_t codes[4];
      for (int o = 0; o < 4; o++) {
        const int bit = (4 * lane + o) * kCodeWidth;
        uint64_t word = dut_->m_int[bit / 32];
        if (bit / 32 + 1 < 7) word |= static_cast<uint64_t>(dut_->m_int[bit / 32 + 1]) << 32;
        codes[o] = static_cast<uint32_t>(word >> (bit % 32)) & ((1u << kCodeWidth) - 1);
      }
      if (mask != present) {
        error(where + " lane " + std::to_string(lane) + ": mask " + std::to_string(mask) + ", expected " +
              std::to_string(present));
        continue;
      }
      if (!present) continue;
      const DplPixel& expected = frame.pixels[static_cast<size_t>(line) * frame.wout + x];
      if (capture_ != nullptr) {
        OutputPixel& kept = (*capture_)[static_cast<size_t>(line) * frame.wout + x];
        std::copy(codes, codes + 4, kept.codes);
        kept.sat = sat;
        kept.pad = pad;
      }
      compared_++;
      bool same = sat == expected.sat && pad == expected.pad;
      for (int o = 0; o < 4; o++) same = same && static_cast<int32_t>(codes[o]) == expected.intensity[o];
      if (!same) {
        char text[240];
        std::snprintf(text, sizeof text,
                      "pixel (%u, %u): codes %u %u %u %u sat %u pad %u, expected %d %d %d %d sat %u pad %u", x, line,
                      codes[0], codes[1], codes[2], codes[3], sat, pad, expected.intensity[0], expected.intensity[1],
                      expected.intensity[2], expected.intensity[3], expected.sat, expected.pad);
        error(text);
      }
    }
  }

  void sample_output(const DplFrameOut& frame, uint32_t* beat_in_line, uint32_t* line, bool* frame_left) {
    if (!dut_->m_valid) return;
    last_progress_ = cycle_;
    if (*frame_left) fatal("output after the frame's last beat");
    compare_beat(frame, *beat_in_line, *line, "line " + std::to_string(*line) + " beat " + std::to_string(*beat_in_line));
    if (dut_->m_eol || *beat_in_line + 1 == (frame.wout + 3) / 4) {
      *beat_in_line = 0;
      (*line)++;
      if (*line == frame.hout) *frame_left = true;
    } else {
      (*beat_in_line)++;
    }
  }

  // A frame of its own scene, or of a given one whose outputs are kept
  void run_frame(const FrameSpec& spec, size_t index, const std::vector<uint32_t>* given_raw = nullptr,
                 const uint32_t* given_black = nullptr, std::vector<OutputPixel>* capture = nullptr) {
    uint32_t black[4];
    for (int o = 0; o < 4; o++)
      black[o] = given_black ? given_black[o] : static_cast<uint32_t>(random_.range(0, spec.black_max));
    const std::vector<uint32_t> raw = given_raw ? *given_raw : make_scene(spec);
    const DplFrameOut frame = reference(spec, raw, black);
    const std::vector<Lane> stream = condition(spec, raw, black);
    if (index > 0) std::printf("  frame %zu: %s\n", index + 1, spec.text().c_str());
    if (capture != nullptr) capture->assign(static_cast<size_t>(frame.wout) * frame.hout, OutputPixel());
    capture_ = capture;

    // Configure between frames, with a few idle cycles
    configure(spec);
    for (int i = 0; i < 2; i++) step_idle(spec);

    uint32_t out_beat = 0;
    uint32_t out_line = 0;
    bool frame_left = false;
    const uint32_t beats = spec.width / 4;
    last_progress_ = cycle_;
    for (uint32_t y = 0; y < spec.height; y++) {
      for (uint32_t b = 0; b < beats; b++) {
        while (random_.chance(spec.beat_gap)) {
          drive_space(spec);
          tick();
          sample_output(frame, &out_beat, &out_line, &frame_left);
        }
        uint64_t data = 0;
        uint32_t sat = 0;
        uint32_t pad = 0;
        for (int lane = 0; lane < kLanes; lane++) {
          const Lane& pixel = stream[static_cast<size_t>(y) * spec.width + 4 * b + lane];
          data |= static_cast<uint64_t>(pixel.value) << (12 * lane);
          sat |= static_cast<uint32_t>(pixel.sat) << lane;
          pad |= static_cast<uint32_t>(pixel.pad) << lane;
        }
        dut_->s_valid = 1;
        dut_->s_sof = y == 0 && b == 0;
        dut_->s_eol = b == beats - 1;
        dut_->s_eof = b == beats - 1 && y == spec.height - 1;
        dut_->s_data = data;
        dut_->s_sat = sat;
        dut_->s_pad = pad;
        drive_space(spec);
        tick();
        idle_inputs();
        last_progress_ = cycle_;
        sample_output(frame, &out_beat, &out_line, &frame_left);
      }
      const uint32_t gap = spec.line_gap ? static_cast<uint32_t>(random_.range(0, spec.line_gap)) : 0;
      for (uint32_t i = 0; i < gap; i++) {
        drive_space(spec);
        tick();
        sample_output(frame, &out_beat, &out_line, &frame_left);
      }
    }

    // Wait for the flush rows
    while (!frame_left) {
      drive_space(spec);
      tick();
      sample_output(frame, &out_beat, &out_line, &frame_left);
      if (cycle_ - last_progress_ > kWatchdogCycles)
        fatal("watchdog: no output for " + std::to_string(kWatchdogCycles) + " cycles at line " +
              std::to_string(out_line) + " of " + std::to_string(frame.hout));
    }

    // Nothing more may come out of the frame
    for (int i = 0; i < 24; i++) step_idle(spec);
    dut_->space_ok = 1;
    capture_ = nullptr;
  }

  void drive_space(const FrameSpec& spec) { dut_->space_ok = !random_.chance(spec.space_low); }

  void step_idle(const FrameSpec& spec) {
    drive_space(spec);
    tick();
    if (dut_->m_valid) error("output beat outside a frame");
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdpl_dms> dut_;
  Random random_;
  uint64_t seed_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t compared_ = 0;
  uint32_t errors_ = 0;
  std::string first_error_;
  std::vector<OutputPixel>* capture_ = nullptr;
};

struct Totals {
  int passed = 0;
  int failed = 0;
  void add(bool ok) { (ok ? passed : failed)++; }
};

// Layouts and ROI parities with edges, gratings and noise
void layout_cases(DmsBench& bench, Totals& totals) {
  const std::vector<uint32_t> layouts = all_layouts();
  const Scene scenes[] = {Scene::edges, Scene::grating_0, Scene::grating_90, Scene::grating_45, Scene::noise};
  const uint32_t ratios[] = {0, 16, 24, 255};
  for (size_t l = 0; l < layouts.size(); l++) {
    for (uint32_t parity = 0; parity < 4; parity++) {
      FrameSpec spec;
      spec.width = 64 + 4 * static_cast<uint32_t>(bench.random().range(0, 6));
      spec.height = 8 + static_cast<uint32_t>(bench.random().range(0, 5));
      spec.x0 = (parity & 1) + 2 * static_cast<uint32_t>(bench.random().range(0, 3));
      spec.y0 = ((parity >> 1) & 1) + 2 * static_cast<uint32_t>(bench.random().range(0, 1));
      spec.layout = layouts[l];
      spec.scene = scenes[(l * 4 + parity) % 5];
      spec.ratio = ratios[(l + parity) % 4];
      spec.saturate = parity == 3 ? 0.02 : 0.0;
      spec.beat_gap = 0.2;
      spec.line_gap = 6;
      spec.space_low = 0.3;
      char name[48];
      std::snprintf(name, sizeof name, "layout_%02zu_roi_%u%u", l, parity & 1, parity >> 1);
      totals.add(bench.run_case(name, {spec}));
    }
  }
}

void directed_cases(DmsBench& bench, Totals& totals) {
  // Real areas of one to three columns and rows
  for (uint32_t n = 1; n <= 3; n++) {
    FrameSpec spec;
    spec.width = 64;
    spec.height = 10;
    spec.x0 = 64 - n;
    spec.scene = Scene::noise;
    totals.add(bench.run_case("tiny_columns_" + std::to_string(n), {spec}));
    spec.x0 = 3;
    spec.y0 = 10 - n;
    spec.scene = Scene::edges;
    totals.add(bench.run_case("tiny_rows_" + std::to_string(n), {spec}));
    spec.x0 = 64 - n;
    spec.y0 = 10 - n;
    spec.scene = Scene::noise;
    spec.layout = 0xE4;
    totals.add(bench.run_case("tiny_area_" + std::to_string(n), {spec}));
  }

  // Odd beat count with a beat every cycle and no blanking, frames back to back
  {
    FrameSpec spec;
    spec.width = 68;
    spec.height = 12;
    spec.scene = Scene::grating_45;
    std::vector<FrameSpec> frames = {spec, spec, spec};
    frames[1].scene = Scene::noise;
    frames[1].x0 = 1;
    frames[1].y0 = 1;
    frames[2].scene = Scene::edges;
    frames[2].ratio = 255;
    totals.add(bench.run_case("width_68_no_blanking", frames));
  }

  // Every ratio on noise and edges
  for (uint32_t ratio : {0u, 16u, 24u, 255u}) {
    FrameSpec spec;
    spec.width = 96;
    spec.height = 12;
    spec.x0 = 1;
    spec.ratio = ratio;
    spec.scene = Scene::edges;
    spec.beat_gap = 0.1;
    std::vector<FrameSpec> frames = {spec, spec};
    frames[1].scene = Scene::noise;
    totals.add(bench.run_case("ratio_" + std::to_string(ratio), frames));
  }

  // Saturated pixels with black levels, so a flagged pixel need not be at full scale
  {
    FrameSpec spec;
    spec.width = 80;
    spec.height = 14;
    spec.x0 = 3;
    spec.y0 = 1;
    spec.scene = Scene::grating_0;
    spec.saturate = 0.05;
    spec.black_max = 300;
    spec.space_low = 0.5;
    std::vector<FrameSpec> frames = {spec, spec, spec};
    frames[1].scene = Scene::noise;
    frames[1].saturate = 0.01;
    frames[2].scene = Scene::edges;
    frames[2].saturate = 0.2;
    totals.add(bench.run_case("saturated", frames));
  }

  // Values at both ends of the range, so every estimate clamps somewhere
  for (uint32_t ratio : {0u, 24u, 255u}) {
    FrameSpec spec;
    spec.width = 64;
    spec.height = 12;
    spec.x0 = ratio & 1;
    spec.y0 = 1;
    spec.layout = 0x93;
    spec.ratio = ratio;
    spec.scene = Scene::extremes;
    totals.add(bench.run_case("extremes_" + std::to_string(ratio), {spec}));
  }

  // A line cut short by the geometry checker leaves zero pad pixels inside the real area
  {
    FrameSpec spec;
    spec.width = 64;
    spec.height = 10;
    spec.y0 = 1;
    spec.scene = Scene::grating_90;
    spec.short_line = 5;
    totals.add(bench.run_case("checker_pad", {spec}));
  }

  // Widest line and an odd-beat wide line
  {
    FrameSpec spec;
    spec.width = 5376;
    spec.height = 8;
    spec.x0 = 1;
    spec.scene = Scene::grating_45;
    std::vector<FrameSpec> frames = {spec, spec};
    frames[1].width = 5324;
    frames[1].x0 = 2;
    frames[1].y0 = 1;
    frames[1].scene = Scene::noise;
    totals.add(bench.run_case("wide_lines", frames));
  }

  // Bilinear and superpixel are unchanged, also after an edge frame
  {
    FrameSpec spec;
    spec.width = 68;
    spec.height = 9;
    spec.x0 = 1;
    spec.y0 = 1;
    spec.scene = Scene::noise;
    spec.saturate = 0.02;
    std::vector<FrameSpec> frames = {spec, spec, spec, spec};
    frames[0].demosaic = DPL_FORMAT_DMS_BILINEAR;
    frames[2].demosaic = DPL_FORMAT_DMS_SUPER;
    frames[3].demosaic = DPL_FORMAT_DMS_SUPER;
    frames[3].half = true;
    totals.add(bench.run_case("other_modes", frames));
  }
}

// Square scenes and their transposes in every mode, at odd and even ROI phases
void transpose_cases(DmsBench& bench, Totals& totals) {
  const std::vector<uint32_t> layouts = all_layouts();
  const uint32_t sizes[] = {64, 68, 100, 128};
  const Scene scenes[] = {Scene::noise, Scene::edges, Scene::grating_0, Scene::grating_45, Scene::close};
  const uint32_t tie_ratios[] = {0, 8};
  const uint32_t other_ratios[] = {16, 24, 255};
  int number = 0;
  for (uint32_t size : sizes) {
    for (uint32_t choice = 0; choice < DmsSymmetry::kRoiChoices; choice++) {
      for (int mode = 0; mode < 5; mode++, number++) {
        FrameSpec spec;
        spec.width = size;
        spec.height = size;
        const uint32_t draw_x = static_cast<uint32_t>(bench.random().range(0, 2));
        const uint32_t draw_y = static_cast<uint32_t>(bench.random().range(0, 2));
        DmsSymmetry::roi_origin(size, choice, draw_x, draw_y, &spec.x0, &spec.y0);
        spec.layout = layouts[bench.random().range(0, layouts.size() - 1)];
        spec.demosaic = mode == 0 ? DPL_FORMAT_DMS_BILINEAR : mode <= 2 ? DPL_FORMAT_DMS_EDGE : DPL_FORMAT_DMS_SUPER;
        spec.half = mode == 4;
        spec.scene = scenes[number % 5];
        spec.saturate = 0.01;
        spec.black_max = 64;
        spec.beat_gap = 0.1;
        spec.line_gap = 4;
        spec.space_low = 0.2;

        // Ties need a ratio below 1.0, and close codes make them common
        if (mode == 1) {
          spec.ratio = tie_ratios[number % 2];
          spec.scene = Scene::close;
        } else if (mode == 2) {
          spec.ratio = other_ratios[number % 3];
        }
        char name[48];
        std::snprintf(name, sizeof name, "transpose_%u_roi_%u_%u_%s", size, spec.x0, spec.y0,
                      mode == 0 ? "bilinear" : mode == 1 ? "edge_tie" : mode == 2 ? "edge" : mode == 3 ? "super" : "half");
        totals.add(bench.run_transpose_case(name, spec));
      }
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--seed") == 0 && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 10);
    else if (std::strcmp(argv[i], "--only") == 0 && i + 1 < argc) only = argv[++i];
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  DmsBench bench(context.get(), seed);
  Totals totals;
  if (only.empty() || only == "directed") directed_cases(bench, totals);
  if (only.empty() || only == "layouts") layout_cases(bench, totals);
  if (only.empty() || only == "transpose") transpose_cases(bench, totals);
  std::printf("%d passed, %d failed\n", totals.passed, totals.failed);
  return totals.failed == 0 && totals.passed > 0 ? 0 : 1;
}
