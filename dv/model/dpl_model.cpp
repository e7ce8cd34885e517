// Dipolog-ISP reference model

#include "dpl_model.h"
#include "dpl_model_cal.h"
#include "dpl_model_dpc.h"
#include "dpl_model_edge.h"
#include "dpl_model_rgb.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>

#include "../../sw/dpl_regs.h"

namespace {

constexpr uint32_t kCalKnots = 33 * 33;
constexpr uint32_t kDefects = 4096;
constexpr double kPi = 3.14159265358979323846;
constexpr double kClampMargin = 1.0 / 2048.0;
constexpr double kDolp16Tolerance = 32.0;
constexpr double kAolp16ToleranceDeg = 0.05;
constexpr int64_t kAccuracyMagnitudeSquared = 16 * 16;

enum class Front { disabled, waiting, in_frame, after_frame };

// Fields of the active set that the pixel path uses
struct FrameConfig {
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t x0 = 0;
  uint32_t y0 = 0;
  uint32_t bits = 12;
  uint32_t layout[2][2] = {{2, 1}, {3, 0}};
  uint32_t demosaic = DPL_FORMAT_DMS_BILINEAR;
  bool half = false;
  uint32_t black[4] = {0, 0, 0, 0};
  int32_t floor_code = 0;

  void load(const DplRegs& regs) {
    uint32_t size = regs.get(DPL_GEOM_SIZE);
    width = (size & DPL_GEOM_WIDTH_MASK) >> DPL_GEOM_WIDTH_SHIFT;
    height = (size & DPL_GEOM_HEIGHT_MASK) >> DPL_GEOM_HEIGHT_SHIFT;
    uint32_t roi = regs.get(DPL_GEOM_ROI);
    x0 = (roi & DPL_GEOM_X0_MASK) >> DPL_GEOM_X0_SHIFT;
    y0 = (roi & DPL_GEOM_Y0_MASK) >> DPL_GEOM_Y0_SHIFT;

    // Clamp the geometry into the specified range
    width = std::min<uint32_t>(std::max<uint32_t>(width & ~3u, 64), 5376);
    height = std::min<uint32_t>(std::max<uint32_t>(height, 8), 8192);
    x0 = std::min<uint32_t>(x0, width - 1);
    y0 = std::min<uint32_t>(y0, height - 1);

    uint32_t format = regs.get(DPL_FORMAT);
    switch ((format & DPL_FORMAT_BITS_MASK) >> DPL_FORMAT_BITS_SHIFT) {
      case DPL_FORMAT_BITS_8: bits = 8; break;
      case DPL_FORMAT_BITS_10: bits = 10; break;
      default: bits = 12; break;
    }
    uint32_t field = (format & DPL_FORMAT_LAYOUT_MASK) >> DPL_FORMAT_LAYOUT_SHIFT;
    layout[0][0] = field & 3;
    layout[0][1] = (field >> 2) & 3;
    layout[1][0] = (field >> 4) & 3;
    layout[1][1] = (field >> 6) & 3;
    demosaic = (format & DPL_FORMAT_DMS_MASK) >> DPL_FORMAT_DMS_SHIFT;
    half = demosaic == DPL_FORMAT_DMS_SUPER && (format & DPL_FORMAT_HALF) != 0;

    uint32_t black_low = regs.get(DPL_BLACK_0_45);
    uint32_t black_high = regs.get(DPL_BLACK_90_135);
    black[DPL_ORI_0] = (black_low >> DPL_BLACK_LO_SHIFT) & DPL_BLACK_MASK;
    black[DPL_ORI_45] = (black_low >> DPL_BLACK_HI_SHIFT) & DPL_BLACK_MASK;
    black[DPL_ORI_90] = (black_high >> DPL_BLACK_LO_SHIFT) & DPL_BLACK_MASK;
    black[DPL_ORI_135] = (black_high >> DPL_BLACK_HI_SHIFT) & DPL_BLACK_MASK;

    // The floor field is taken as unsigned and compared with the signed s0 code
    floor_code = static_cast<int32_t>(regs.get(DPL_POL_FLOOR) & DPL_POL_FLOOR_MASK);
  }

  uint32_t beats_per_line() const { return std::max<uint32_t>(1, width / 4); }
};

int32_t mirror(int32_t u, int32_t n) {
  if (u >= 0 && u < n) return u;
  if (n >= 3) return u < 0 ? -u : 2 * (n - 1) - u;
  if (n == 2) return ((u % 2) + 2) % 2;
  // A one-pixel real area has no pixel at odd offsets
  return (u % 2 == 0) ? 0 : -1;
}

uint32_t round_half_up(double value) {
  return static_cast<uint32_t>(std::floor(value + 0.5));
}

double circular_distance(double a, double b, double period) {
  double d = std::fmod(std::fabs(a - b), period);
  return std::min(d, period - d);
}

uint32_t circular_code_distance(uint32_t a, uint32_t b, uint32_t period) {
  uint32_t d = (a > b ? a - b : b - a) % period;
  return std::min(d, period - d);
}

// Unreplaced AoLP code, before the all-ones code moves down by one
uint32_t aolp_raw_code(double aolp_deg, uint32_t codes) {
  return round_half_up(aolp_deg / 180.0 * codes) % codes;
}

void set_why(std::string* why, const std::string& text) {
  if (why) *why = text;
}

}  // namespace

DplRegs DplRegs::reset_values() {
  DplRegs regs;
  regs.set(DPL_ID, DPL_ID_VALUE);
  regs.set(DPL_STATUS, DPL_STATUS_IDLE);
  regs.set(DPL_GEOM_SIZE, 0x00080040u);
  regs.set(DPL_FORMAT, 0x00000362u);
  regs.set(DPL_CAL, 0x81000202u);
  regs.set(DPL_DMS_RATIO, 0x18u);
  regs.set(DPL_DPC_THRESH, 0x0FFF0FFFu);
  regs.set(DPL_MAP, 0x00000710u);
  regs.set(DPL_BURST_AGE, 64u);
  return regs;
}

DplTables::DplTables() {
  for (int bank = 0; bank < 2; bank++) {
    defect[bank].assign(kDefects, 0);
    cal[bank].assign(kCalKnots, std::array<int16_t, 12>{});
  }
}

struct DplModel::State {
  bool enabled = false;
  Front front = Front::disabled;
  DplRegs next_regs = DplRegs::reset_values();
  DplTables tables;
  std::array<uint32_t, DPL_CAL_WORDS - 1> staged{};

  // Pending commit and the set of the newest accepted frame, which steer table writes
  bool pending = false;
  bool accepted = false;
  DplRegs newest_regs;

  // Open frame
  DplRegs frame_regs;
  DplTables frame_tables;
  FrameConfig config;
  uint32_t frame_number = 0;
  uint32_t opened = 0;
  std::vector<uint16_t> raw;
  std::vector<uint8_t> real;
  uint32_t line = 0;
  uint32_t beat = 0;
  bool dropping_to_eol = false;

  // Wait after a frame
  bool extra_recorded = false;
  bool no_sof_recorded = false;
  uint32_t dropped_lines = 0;

  uint32_t err = 0;
  uint32_t first = 0;
  std::array<uint32_t, 10> events{};

  std::deque<DplFrameOut> done;

  // Scratch for the pixel path, reused from frame to frame
  std::vector<int32_t> value;
  std::vector<uint8_t> saturated;
  std::vector<uint8_t> checker_pad;
  std::vector<int32_t> column_map;
  std::vector<int32_t> row_map;

  void record(uint32_t code, uint32_t frame);
  void open_frame();
  void finish_frame();
  void store_beat(const DplInBeat& beat);
  void end_line();
  void compute(DplFrameOut& out);
};

void DplModel::State::record(uint32_t code, uint32_t frame) {
  if (err == 0) first = (code & DPL_ERR_FIRST_CODE_MASK) | ((frame & 0xFFFFu) << DPL_ERR_FIRST_FRAME_SHIFT);
  err |= 1u << code;
  events[code]++;
}

void DplModel::State::open_frame() {
  frame_regs = next_regs;
  frame_tables = tables;
  pending = false;
  accepted = true;
  newest_regs = frame_regs;
  config.load(frame_regs);
  frame_number = (frame_number + 1) & 0xFFFFu;
  opened++;

  // Start with every pixel padded; accepted pixels become real
  size_t count = static_cast<size_t>(config.beats_per_line()) * 4 * config.height;
  raw.assign(count, 0);
  real.assign(count, 0);
  line = 0;
  beat = 0;
  dropping_to_eol = false;
  front = Front::in_frame;
}

void DplModel::State::finish_frame() {
  done.emplace_back();
  compute(done.back());
  front = Front::after_frame;
  extra_recorded = false;
  no_sof_recorded = false;
  dropped_lines = 0;
}

void DplModel::State::end_line() {
  line++;
  beat = 0;
  if (line == config.height) finish_frame();
}

void DplModel::State::store_beat(const DplInBeat& in) {
  uint32_t beats = config.beats_per_line();
  size_t base = (static_cast<size_t>(line) * beats + beat) * 4;
  for (int lane = 0; lane < 4; lane++) {
    raw[base + lane] = in.pix[lane];
    real[base + lane] = 1;
  }

  // Close the line at W pixels, or early on a short line
  if (beat == beats - 1) {
    if (!in.eol) dropping_to_eol = true;
    end_line();
  } else if (in.eol) {
    record(1, frame_number);
    end_line();
  } else {
    beat++;
  }
}

DplModel::DplModel() : state_(new State) {}

DplModel::~DplModel() { delete state_; }

void DplModel::reset() {
  delete state_;
  state_ = new State;
}

void DplModel::set_enable(bool enable) {
  State& s = *state_;
  if (enable == s.enabled) return;
  s.enabled = enable;
  if (enable) {
    s.front = Front::waiting;
    return;
  }

  // Complete the open frame with pad pixels and drop the rest of the input
  if (s.front == Front::in_frame) s.finish_frame();
  s.front = Front::disabled;
  s.dropping_to_eol = false;
}

void DplModel::set_next_config(const DplRegs& regs, const DplTables& tables) {
  set_next_regs(regs);
  state_->tables = tables;
}

void DplModel::set_next_regs(const DplRegs& regs) {
  state_->next_regs = regs;
  state_->pending = true;
}

bool DplModel::pending() const { return state_->pending; }

const DplTables& DplModel::tables() const { return state_->tables; }

uint32_t DplModel::table_bank(uint32_t address) const {
  // Follow the pending selection, else the newest frame's
  const State& s = *state_;
  if (!s.pending && !s.accepted) return 1;
  const DplRegs& regs = s.pending ? s.next_regs : s.newest_regs;
  uint32_t used = 0;
  if (address >= DPL_CAL_WIN) used = (regs.get(DPL_CAL) & DPL_CAL_BANK) ? 1 : 0;
  else if (address >= DPL_DEFECT_WIN) used = (regs.get(DPL_DPC) & DPL_DPC_BANK) ? 1 : 0;
  else used = (regs.get(DPL_MAP) & DPL_MAP_TONE_BANK) ? 1 : 0;
  return used ^ 1;
}

void DplModel::write_table(uint32_t address, uint32_t data) {
  State& s = *state_;
  const uint32_t bank = table_bank(address);

  // Stage knot words 0 to 4 and store the whole knot on word 5
  if (address >= DPL_CAL_WIN && address < DPL_CAL_WIN + 32 * kCalKnots) {
    const uint32_t offset = address - DPL_CAL_WIN;
    const uint32_t word = (offset % 32) / 4;
    if (word < DPL_CAL_WORDS - 1) {
      s.staged[word] = data;
    } else if (word == DPL_CAL_WORDS - 1) {
      std::array<int16_t, 12>& knot = s.tables.cal[bank][offset / 32];
      for (uint32_t w = 0; w < DPL_CAL_WORDS; ++w) {
        const uint32_t value = w < DPL_CAL_WORDS - 1 ? s.staged[w] : data;
        knot[2 * w] = static_cast<int16_t>(value & 0xFFFF);
        knot[2 * w + 1] = static_cast<int16_t>(value >> 16);
      }
    }
  } else if (address >= DPL_DEFECT_WIN && address < DPL_DEFECT_WIN + 4 * kDefects) {
    s.tables.defect[bank][(address - DPL_DEFECT_WIN) / 4] = data;
  } else if (address >= DPL_TONE_WIN && address < DPL_TONE_WIN + 4 * 256) {
    s.tables.tone[bank][(address - DPL_TONE_WIN) / 4] = static_cast<uint8_t>(data);
  }
}

void DplModel::push_beat(const DplInBeat& beat) {
  State& s = *state_;
  switch (s.front) {
    case Front::disabled:
      return;

    case Front::waiting:
      if (!beat.sof) return;
      s.open_frame();
      s.store_beat(beat);
      return;

    case Front::in_frame:
      if (beat.sof) {
        if (s.dropping_to_eol) s.record(3, s.frame_number);
        s.record(4, s.frame_number);
        s.finish_frame();
        s.open_frame();
        s.store_beat(beat);
        return;
      }
      if (s.dropping_to_eol) {
        if (beat.eol) {
          s.record(2, s.frame_number);
          s.dropping_to_eol = false;
        }
        return;
      }
      s.store_beat(beat);
      return;

    case Front::after_frame:
      if (beat.sof) {
        if (s.dropping_to_eol) s.record(3, s.frame_number);
        s.open_frame();
        s.store_beat(beat);
        return;
      }

      // Finish a long last line before counting extra lines
      if (s.dropping_to_eol) {
        if (beat.eol) {
          s.record(2, s.frame_number);
          s.dropping_to_eol = false;
        }
        return;
      }
      if (!s.extra_recorded) {
        s.record(5, s.frame_number);
        s.extra_recorded = true;
      }
      if (beat.eol) {
        s.dropped_lines++;
        if (s.dropped_lines >= s.config.height && !s.no_sof_recorded) {
          s.record(6, s.frame_number);
          s.no_sof_recorded = true;
        }
      }
      return;
  }
}

bool DplModel::pop_frame(DplFrameOut& frame) {
  if (state_->done.empty()) return false;
  frame = std::move(state_->done.front());
  state_->done.pop_front();
  return true;
}

uint32_t DplModel::err_bits() const { return state_->err; }

uint32_t DplModel::err_first() const { return state_->first; }

void DplModel::clear_err(uint32_t bits) { state_->err &= ~bits; }

void DplModel::note_dma_error(uint32_t frame_number) { state_->record(8, frame_number); }

void DplModel::reject_table_write() { state_->record(9, state_->frame_number); }

uint32_t DplModel::err_events(uint32_t code) const {
  return code < state_->events.size() ? state_->events[code] : 0;
}

uint32_t DplModel::frames_opened() const { return state_->opened; }

// Pixel path of one frame
void DplModel::State::compute(DplFrameOut& out) {
  const FrameConfig& c = config;
  const int32_t width = static_cast<int32_t>(c.beats_per_line() * 4);
  const int32_t height = static_cast<int32_t>(c.height);
  const int32_t real_width = std::max<int32_t>(0, width - static_cast<int32_t>(c.x0));
  const int32_t real_height = std::max<int32_t>(0, height - static_cast<int32_t>(c.y0));

  out.number = frame_number;
  out.width = width;
  out.height = height;
  out.wout = c.half ? width / 2 : width;
  out.hout = c.half ? (height + 1) / 2 : height;
  out.regs = frame_regs;
  out.tables = std::move(frame_tables);
  out.pixels.assign(static_cast<size_t>(out.wout) * out.hout, DplPixel{});

  // Effective layout in output coordinates
  uint32_t effective[2][2];
  for (int py = 0; py < 2; py++)
    for (int px = 0; px < 2; px++)
      effective[py][px] = c.layout[py ^ (c.y0 & 1)][px ^ (c.x0 & 1)];

  // Condition the real area: clamp, black level, shift to 12 bits
  const int32_t full_scale = (1 << c.bits) - 1;
  const int shift = 12 - static_cast<int>(c.bits);
  size_t real_count = static_cast<size_t>(real_width) * real_height;
  value.assign(real_count, 0);
  saturated.assign(real_count, 0);
  checker_pad.assign(real_count, 0);
  for (int32_t y = 0; y < real_height; y++) {
    const size_t sensor_row = static_cast<size_t>(y + c.y0) * width + c.x0;
    for (int32_t x = 0; x < real_width; x++) {
      size_t index = static_cast<size_t>(y) * real_width + x;
      if (!real[sensor_row + x]) {
        checker_pad[index] = 1;
        continue;
      }
      int32_t p = raw[sensor_row + x];
      if (p >= full_scale) {
        p = full_scale;
        saturated[index] = 1;
      }
      p -= static_cast<int32_t>(c.black[effective[y & 1][x & 1]]);
      value[index] = std::max(0, p) << shift;
    }
  }

  // Mirror real coordinates from -2 to n + 1
  column_map.resize(real_width + 4);
  row_map.resize(real_height + 4);
  for (int32_t u = -2; u < real_width + 2; u++) column_map[u + 2] = mirror(u, real_width);
  for (int32_t u = -2; u < real_height + 2; u++) row_map[u + 2] = mirror(u, real_height);

  // Correct defects before the demosaic
  DplDpcArea area;
  area.real_width = real_width;
  area.real_height = real_height;
  area.value = value.data();
  area.saturated = saturated.data();
  area.pad = checker_pad.data();
  area.column_map = column_map.data();
  area.row_map = row_map.data();
  DplDpc::correct(DplDpcSetup::from_regs(out.regs), out.tables, width, height, c.x0, c.y0, area);

  // Demosaic and form Stokes codes with the frame's calibration
  const bool superpixel = c.demosaic == DPL_FORMAT_DMS_SUPER;
  const bool edge = c.demosaic == DPL_FORMAT_DMS_EDGE;
  const uint32_t edge_ratio = out.regs.get(DPL_DMS_RATIO) & DPL_DMS_RATIO_MASK;
  const DplCalSetup calibration = DplCalSetup::from_regs(out.regs);
  for (uint32_t y = 0; y < out.hout; y++) {
    for (uint32_t x = 0; x < out.wout; x++) {
      int32_t cx = static_cast<int32_t>(c.half ? 2 * x : x);
      int32_t cy = static_cast<int32_t>(c.half ? 2 * y : y);
      DplPixel& pixel = out.pixels[static_cast<size_t>(y) * out.wout + x];
      if (cx >= real_width || cy >= real_height ||
          checker_pad[static_cast<size_t>(cy) * real_width + cx]) {
        pixel.pad = true;
        continue;
      }

      std::array<int32_t, 4> code{};
      bool sat = false;
      if (superpixel) {
        int32_t block_x = cx & ~1;
        int32_t block_y = cy & ~1;
        for (int32_t j = 0; j < 2; j++) {
          int32_t r = row_map[block_y + j + 2];
          for (int32_t i = 0; i < 2; i++) {
            int32_t col = column_map[block_x + i + 2];
            if (r < 0 || col < 0) continue;
            size_t index = static_cast<size_t>(r) * real_width + col;
            code[effective[r & 1][col & 1]] = 4 * value[index];
            sat |= saturated[index] != 0;
          }
        }
      } else if (edge) {
        const DplEdgeResult result = DplEdge::demosaic(
            DplEdge::gather(value.data(), saturated.data(), real_width, column_map.data(), row_map.data(), cx, cy),
            DplEdge::orientations(effective, cx, cy), edge_ratio);
        code = result.code;
        sat = result.sat;
      } else {
        // The reserved code acts as bilinear
        for (int32_t dy = -1; dy <= 1; dy++) {
          int32_t r = row_map[cy + dy + 2];
          int32_t row_weight = dy == 0 ? 2 : 1;
          for (int32_t dx = -1; dx <= 1; dx++) {
            int32_t col = column_map[cx + dx + 2];
            if (r < 0 || col < 0) continue;
            size_t index = static_cast<size_t>(r) * real_width + col;
            code[effective[r & 1][col & 1]] += row_weight * (dx == 0 ? 2 : 1) * value[index];
            sat |= saturated[index] != 0;
          }
        }
      }

      // Calibrate at the pixel's sensor position
      pixel.intensity = code;
      pixel.sat = sat;
      const std::array<int32_t, 3> stokes = DplCal::stokes(
          DplCal::matrix(calibration, out.tables, static_cast<uint32_t>(cx) + c.x0, static_cast<uint32_t>(cy) + c.y0),
          code);
      pixel.s0 = stokes[0];
      pixel.s1 = stokes[1];
      pixel.s2 = stokes[2];
      describe(pixel, c.floor_code);
    }
  }
}

void DplModel::describe(DplPixel& pixel, int32_t floor_code) {
  pixel.dolp = 0.0;
  pixel.aolp_deg = 0.0;
  pixel.clamp = false;
  pixel.floor = false;
  if (pixel.pad) return;
  if (pixel.s0 <= floor_code) {
    pixel.floor = true;
    return;
  }

  double s1 = pixel.s1;
  double s2 = pixel.s2;
  pixel.dolp = std::sqrt(s1 * s1 + s2 * s2) / pixel.s0;
  pixel.clamp = pixel.dolp > 1.0;
  double theta = (pixel.s1 == 0 && pixel.s2 == 0) ? 0.0 : std::atan2(s2, s1) * 180.0 / kPi;
  pixel.aolp_deg = theta >= 0.0 ? theta / 2.0 : theta / 2.0 + 180.0;
  if (pixel.aolp_deg >= 180.0) pixel.aolp_deg = 0.0;
}

bool DplModel::clamp_may_differ(const DplPixel& pixel) {
  return !pixel.pad && !pixel.floor && std::fabs(pixel.dolp - 1.0) < kClampMargin;
}

bool DplModel::layout_valid(const DplRegs& regs) {
  uint32_t field = (regs.get(DPL_FORMAT) & DPL_FORMAT_LAYOUT_MASK) >> DPL_FORMAT_LAYOUT_SHIFT;
  uint32_t seen = 0;
  for (int i = 0; i < 4; i++) seen |= 1u << ((field >> (2 * i)) & 3);
  return seen == 0xF;
}

uint32_t DplModel::bytes_per_pixel(uint32_t format) {
  switch (format) {
    case DPL_FMT_S0:
    case DPL_FMT_S1:
    case DPL_FMT_S2:
    case DPL_FMT_DOLP16:
    case DPL_FMT_AOLP16:
      return 2;
    case DPL_FMT_DOLP8:
    case DPL_FMT_AOLP8:
      return 1;
    case DPL_FMT_RGB:
      return 4;
    default:
      // Off and reserved codes
      return 0;
  }
}

uint32_t DplModel::encode(uint32_t format, const DplPixel& pixel, const DplRegs& regs,
                          const DplTables& tables) {
  const bool invalid = pixel.pad || pixel.floor;
  switch (format) {
    case DPL_FMT_RGB:
      return DplRgb::encode(pixel, regs, tables);
    case DPL_FMT_S0:
      return pixel.pad ? 0 : static_cast<uint32_t>(std::clamp(pixel.s0, 0, 65535));
    case DPL_FMT_S1:
      return pixel.pad ? 0 : static_cast<uint16_t>(std::clamp(pixel.s1, -32768, 32767));
    case DPL_FMT_S2:
      return pixel.pad ? 0 : static_cast<uint16_t>(std::clamp(pixel.s2, -32768, 32767));
    case DPL_FMT_DOLP8:
      if (invalid) return 0;
      return pixel.clamp ? 255 : std::min<uint32_t>(255, round_half_up(pixel.dolp * 256.0));
    case DPL_FMT_DOLP16:
      if (invalid) return 0;
      return pixel.clamp ? 65535 : std::min<uint32_t>(65535, round_half_up(pixel.dolp * 65536.0));
    case DPL_FMT_AOLP8: {
      if (invalid) return DPL_AOLP8_INVALID;
      uint32_t code = aolp_raw_code(pixel.aolp_deg, 256);
      return code == DPL_AOLP8_INVALID ? code - 1 : code;
    }
    case DPL_FMT_AOLP16: {
      if (invalid) return DPL_AOLP16_INVALID;
      uint32_t code = aolp_raw_code(pixel.aolp_deg, 65536);
      return code == DPL_AOLP16_INVALID ? code - 1 : code;
    }
    default:
      return 0;
  }
}

bool DplModel::check(uint32_t format, const DplPixel& pixel, uint32_t observed,
                     const DplRegs& regs, const DplTables& tables, std::string* why) {
  char text[160];
  if (bytes_per_pixel(format) == 0) {
    std::snprintf(text, sizeof text, "format %u writes no plane, so there is nothing to check", format);
    set_why(why, text);
    return false;
  }
  if (format == DPL_FMT_RGB) return DplRgb::check(pixel, observed, regs, tables, why);
  const uint32_t expected = encode(format, pixel, regs, tables);
  const bool is_dolp = format == DPL_FMT_DOLP8 || format == DPL_FMT_DOLP16;
  const bool is_aolp = format == DPL_FMT_AOLP8 || format == DPL_FMT_AOLP16;
  const bool wide = format == DPL_FMT_DOLP16 || format == DPL_FMT_AOLP16;
  const uint32_t top_code = wide ? 65535 : 255;

  // Stokes planes, pad pixels and pixels below the floor are exact
  if ((!is_dolp && !is_aolp) || pixel.pad || pixel.floor) {
    if (observed == expected) return true;
    std::snprintf(text, sizeof text, "expected 0x%X exactly (%s), observed 0x%X", expected,
                  pixel.pad ? "pad" : pixel.floor ? "below floor" : "Stokes plane", observed);
    set_why(why, text);
    return false;
  }
  if (observed > top_code) {
    std::snprintf(text, sizeof text, "observed 0x%X does not fit the format", observed);
    set_why(why, text);
    return false;
  }

  // Reserved layouts keep geometry and flags but leave plane values undefined
  if (!layout_valid(regs)) return true;

  const bool accurate = static_cast<int64_t>(pixel.s1) * pixel.s1 +
                            static_cast<int64_t>(pixel.s2) * pixel.s2 >=
                        kAccuracyMagnitudeSquared;

  if (is_dolp) {
    // A clamp outside the 2^-11 band around 1 is exact at any magnitude
    if (pixel.dolp > 1.0 + kClampMargin) {
      if (observed == top_code) return true;
      std::snprintf(text, sizeof text, "DoLP %.6f must clamp to 0x%X, observed 0x%X", pixel.dolp,
                    top_code, observed);
      set_why(why, text);
      return false;
    }

    // Without the accuracy condition any in-range code is allowed
    if (!accurate) return true;

    if (format == DPL_FMT_DOLP16) {
      double reference = std::min(pixel.dolp, 1.0) * 65536.0;
      if (std::fabs(observed - reference) <= kDolp16Tolerance) return true;
      std::snprintf(text, sizeof text, "DoLP16 0x%X is %.1f codes from %.2f (limit 32)", observed,
                    std::fabs(observed - reference), reference);
    } else {
      uint32_t distance = observed > expected ? observed - expected : expected - observed;
      if (distance <= 1) return true;
      std::snprintf(text, sizeof text, "DoLP8 %u is %u codes from %u (limit 1)", observed, distance,
                    expected);
    }
    set_why(why, text);
    return false;
  }

  // AoLP of a valid pixel never carries the invalid code
  if (observed == top_code) {
    std::snprintf(text, sizeof text, "invalid AoLP code on a valid pixel (AoLP %.4f deg)",
                  pixel.aolp_deg);
    set_why(why, text);
    return false;
  }

  // Without the accuracy condition any valid code is allowed
  if (!accurate) return true;

  if (format == DPL_FMT_AOLP16) {
    // The code below the invalid one also stands for the invalid code's angle
    double step = 180.0 / 65536.0;
    double angle = observed * step;
    double slack = observed == DPL_AOLP16_INVALID - 1 ? step : 0.0;
    double distance = circular_distance(angle, pixel.aolp_deg, 180.0);
    if (distance <= kAolp16ToleranceDeg + slack) return true;
    std::snprintf(text, sizeof text, "AoLP16 0x%X (%.4f deg) is %.4f deg from %.4f (limit 0.05)",
                  observed, angle, distance, pixel.aolp_deg);
  } else {
    // Accept one code from the encoded reference, or from the raw code before 255 moves to 254
    uint32_t raw = aolp_raw_code(pixel.aolp_deg, 256);
    uint32_t distance = std::min(circular_code_distance(observed, raw, 256),
                                 circular_code_distance(observed, expected, 256));
    if (observed == DPL_AOLP8_INVALID - 1)
      distance = std::min(distance, circular_code_distance(DPL_AOLP8_INVALID, raw, 256));
    if (distance <= 1) return true;
    std::snprintf(text, sizeof text, "AoLP8 %u is %u codes from %u (limit 1, circular)", observed,
                  distance, expected);
  }
  set_why(why, text);
  return false;
}

// Tile statistics

namespace {

constexpr uint32_t kStsDolpSlack = 32;
constexpr uint32_t kStsAolpSlack = 18;
constexpr uint32_t kBinShift = 11;
constexpr uint32_t kWeightShift = 8;

// Add a field to the mismatch text, keeping the first six so a broken tile stays readable
void note(std::string* why, int* notes, const char* name, unsigned long long observed,
          unsigned long long low, unsigned long long high) {
  if (++*notes > 6 || !why) return;
  char text[160];
  if (low == high)
    std::snprintf(text, sizeof text, "%s %llu, expected %llu", name, observed, low);
  else
    std::snprintf(text, sizeof text, "%s %llu, expected %llu to %llu", name, observed, low, high);
  if (!why->empty()) *why += "; ";
  *why += text;
}

}  // namespace

DplTileGrid::DplTileGrid(uint32_t wout, uint32_t hout) {
  const uint32_t beats = (wout + 3) / 4;
  for (uint32_t i = 0; i <= 16; i++) {
    column[i] = i * beats / 16;
    row[i] = i * hout / 16;
  }
  column_of_beat_.assign(beats, 0);
  row_of_line_.assign(hout, 0);
  for (uint32_t i = 0; i < 16; i++) {
    for (uint32_t b = column[i]; b < column[i + 1]; b++) column_of_beat_[b] = static_cast<uint8_t>(i);
    for (uint32_t y = row[i]; y < row[i + 1]; y++) row_of_line_[y] = static_cast<uint8_t>(i);
  }
}

uint32_t DplTileGrid::tile_of(uint32_t x, uint32_t y) const {
  return 16u * row_of_line_[y] + column_of_beat_[x / 4];
}

DplStsAccumulator::DplStsAccumulator(uint32_t wout, uint32_t hout, uint32_t threshold,
                                     uint32_t dolp_slack, uint32_t aolp_slack)
    : grid_(wout, hout),
      threshold_(threshold),
      dolp_slack_(dolp_slack),
      aolp_slack_(aolp_slack),
      tiles_(kDplTiles) {}

void DplStsAccumulator::mark_undefined() {
  for (DplTileExpect& tile : tiles_)
    if (tile.pixels != 0) tile.undefined = true;
}

void DplStsAccumulator::add(uint32_t x, uint32_t y, const DplStsPixel& pixel) {
  if (pixel.pad || pixel.floor) return;
  DplTileExpect& tile = tiles_[grid_.tile_of(x, y)];
  tile.pixels++;
  tile.s0 += static_cast<uint64_t>(std::clamp(pixel.s0, 0, 65535));

  // DoLP16 range and the weight and count it allows
  const uint32_t dolp = std::min<uint32_t>(pixel.dolp, 65535);
  const uint32_t dolp_low = dolp > dolp_slack_ ? dolp - dolp_slack_ : 0;
  const uint32_t dolp_high = std::min<uint32_t>(65535, dolp + dolp_slack_);
  tile.dolp_low += dolp_low;
  tile.dolp_high += dolp_high;
  tile.count_low += dolp_low > threshold_ ? 1 : 0;
  tile.count_high += dolp_high > threshold_ ? 1 : 0;

  // The invalid AoLP code has no bin
  if (pixel.aolp >= DPL_AOLP16_INVALID) return;
  const uint32_t weight_low = dolp_low >> kWeightShift;
  const uint32_t weight_high = dolp_high >> kWeightShift;
  tile.hist_total_low += weight_low;
  tile.hist_total_high += weight_high;

  // AoLP wraps at 180 degrees, so the slack crosses from the last bin to the first
  const uint32_t first_bin = ((pixel.aolp + 65536 - aolp_slack_) & 0xFFFF) >> kBinShift;
  const uint32_t last_bin = ((pixel.aolp + aolp_slack_) & 0xFFFF) >> kBinShift;
  if (first_bin == last_bin) {
    tile.hist_low[first_bin] += weight_low;
    tile.hist_high[first_bin] += weight_high;
  } else {
    tile.hist_high[first_bin] += weight_high;
    tile.hist_high[last_bin] += weight_high;
  }
}

std::vector<DplTileExpect> DplStats::expect(const DplFrameOut& frame) {
  const DplRegs& regs = frame.regs;
  const uint32_t threshold = regs.get(DPL_STS_THRESH) & DPL_STS_THRESH_MASK;
  DplStsAccumulator accumulator(frame.wout, frame.hout, threshold, kStsDolpSlack, kStsAolpSlack);
  for (uint32_t y = 0; y < frame.hout; y++) {
    for (uint32_t x = 0; x < frame.wout; x++) {
      const DplPixel& pixel = frame.pixels[static_cast<size_t>(y) * frame.wout + x];
      DplStsPixel codes;
      codes.pad = pixel.pad;
      codes.floor = pixel.floor;
      codes.s0 = pixel.s0;
      codes.dolp = DplModel::encode(DPL_FMT_DOLP16, pixel, regs, frame.tables);
      codes.aolp = DplModel::encode(DPL_FMT_AOLP16, pixel, regs, frame.tables);
      accumulator.add(x, y, codes);
    }
  }
  if (!DplModel::layout_valid(regs)) accumulator.mark_undefined();
  return accumulator.tiles();
}

std::vector<DplTileExpect> DplStats::expect_exact(uint32_t wout, uint32_t hout, uint32_t threshold,
                                                  const std::vector<DplStsPixel>& pixels) {
  DplStsAccumulator accumulator(wout, hout, threshold, 0, 0);
  for (uint32_t y = 0; y < hout; y++)
    for (uint32_t x = 0; x < wout; x++) accumulator.add(x, y, pixels[static_cast<size_t>(y) * wout + x]);
  return accumulator.tiles();
}

bool DplStats::check(const DplTileExpect& expected, const uint32_t* observed, std::string* why) {
  if (why) why->clear();
  int notes = 0;

  // Words without a field read 0 in every tile
  for (uint32_t w = 0; w < kDplTileWords; w++) {
    const bool field = w <= DPL_STS_COUNT || (w >= DPL_STS_HIST(0) && w < DPL_STS_HIST(kDplBins));
    if (!field && observed[w] != 0) {
      const std::string name = "unused word " + std::to_string(w);
      note(why, &notes, name.c_str(), observed[w], 0, 0);
    }
  }
  if (expected.undefined) return notes == 0;

  const uint64_t s0 = (static_cast<uint64_t>(observed[DPL_STS_S0_HI]) << 32) | observed[DPL_STS_S0_LO];
  if (s0 != expected.s0) note(why, &notes, "S0_SUM", s0, expected.s0, expected.s0);

  const uint64_t dolp =
      (static_cast<uint64_t>(observed[DPL_STS_DOLP_HI]) << 32) | observed[DPL_STS_DOLP_LO];
  if (dolp < expected.dolp_low || dolp > expected.dolp_high)
    note(why, &notes, "DOLP_SUM", dolp, expected.dolp_low, expected.dolp_high);

  const uint32_t count = observed[DPL_STS_COUNT];
  if (count < expected.count_low || count > expected.count_high)
    note(why, &notes, "COUNT", count, expected.count_low, expected.count_high);

  uint64_t total = 0;
  for (uint32_t b = 0; b < kDplBins; b++) {
    const uint32_t bin = observed[DPL_STS_HIST(b)];
    total += bin;
    if (bin < expected.hist_low[b] || bin > expected.hist_high[b]) {
      const std::string name = "HIST[" + std::to_string(b) + "]";
      note(why, &notes, name.c_str(), bin, expected.hist_low[b], expected.hist_high[b]);
    }
  }
  if (total < expected.hist_total_low || total > expected.hist_total_high)
    note(why, &notes, "HIST total", total, expected.hist_total_low, expected.hist_total_high);

  if (notes > 6 && why) *why += "; and " + std::to_string(notes - 6) + " more";
  if (notes > 0 && why) *why += " (" + std::to_string(expected.pixels) + " valid pixels)";
  return notes == 0;
}

void DplStsControl::reset() {
  published_ = false;
  published_frame_ = 0;
  overruns_ = 0;
  frames_.clear();
}

DplStsControl::Outcome DplStsControl::step(bool release, bool frame_end, uint32_t frame_number) {
  if (release) published_ = false;
  if (!frame_end) return Outcome::none;

  // The oldest frame without an outcome takes this one
  for (Frame& frame : frames_) {
    if (frame.decided) continue;
    frame.decided = true;
    break;
  }
  if (published_) {
    overruns_++;
    return Outcome::discarded;
  }
  published_ = true;
  published_frame_ = frame_number & 0xFFFFu;
  return Outcome::published;
}

void DplStsControl::open(uint32_t frame_number) {
  Frame frame;
  frame.number = frame_number & 0xFFFFu;
  frames_.push_back(frame);
}

bool DplStsControl::done(std::string* why) {
  for (Frame& frame : frames_) {
    if (frame.done) continue;
    frame.done = true;
    return true;
  }
  set_why(why, "a frame finished packing, but no frame is open");
  return false;
}

bool DplStsControl::frame_done(uint32_t* frame_number, std::string* why) {
  if (frames_.empty()) {
    set_why(why, "FRAME_DONE with no frame open");
    return false;
  }
  const Frame frame = frames_.front();
  if (frame_number) *frame_number = frame.number;
  char text[160];
  if (!frame.decided || !frame.done) {
    std::snprintf(text, sizeof text, "FRAME_DONE of frame %u before its %s", frame.number,
                  !frame.decided ? "statistics were published or discarded" : "packing finished");
    set_why(why, text);
    return false;
  }
  frames_.erase(frames_.begin());
  return true;
}
