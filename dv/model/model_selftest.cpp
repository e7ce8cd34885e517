// Reference model self-test

#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/dpl_regs.h"
#include "dpl_model.h"
#include "dpl_model_cal.h"
#include "dpl_model_dpc.h"
#include "dpl_model_edge.h"

namespace {

int passed = 0;
int failed = 0;

void expect(bool condition, const std::string& what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

void expect_equal(long long observed, long long expected, const std::string& what) {
  expect(observed == expected,
         what + ": observed " + std::to_string(observed) + ", expected " + std::to_string(expected));
}

// Reset layout: 90, 45 over 135, 0
constexpr uint32_t kLayout = 0x36;

struct Setup {
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t bits = DPL_FORMAT_BITS_12;
  uint32_t layout = kLayout;
  uint32_t x0 = 0;
  uint32_t y0 = 0;
  uint32_t demosaic = DPL_FORMAT_DMS_BILINEAR;
  bool half = false;
  uint32_t black[4] = {0, 0, 0, 0};
  uint32_t floor = 0;

  DplRegs regs() const {
    DplRegs r = DplRegs::reset_values();
    r.set(DPL_GEOM_SIZE, width | (height << DPL_GEOM_HEIGHT_SHIFT));
    r.set(DPL_GEOM_ROI, x0 | (y0 << DPL_GEOM_Y0_SHIFT));
    r.set(DPL_FORMAT, bits | (layout << DPL_FORMAT_LAYOUT_SHIFT) | (demosaic << DPL_FORMAT_DMS_SHIFT) |
                          (half ? DPL_FORMAT_HALF : 0));
    r.set(DPL_BLACK_0_45, black[0] | (black[1] << DPL_BLACK_HI_SHIFT));
    r.set(DPL_BLACK_90_135, black[2] | (black[3] << DPL_BLACK_HI_SHIFT));
    r.set(DPL_POL_FLOOR, floor);
    return r;
  }

  uint32_t orientation(uint32_t sx, uint32_t sy) const {
    uint32_t position = 2 * (sy & 1) + (sx & 1);
    return (layout >> (2 * position)) & 3;
  }
};

// Sensor frame whose pixels depend only on their orientation
std::vector<uint16_t> scene(const Setup& setup, const uint32_t value[4]) {
  std::vector<uint16_t> raw(setup.width * setup.height);
  for (uint32_t y = 0; y < setup.height; y++)
    for (uint32_t x = 0; x < setup.width; x++) raw[y * setup.width + x] = value[setup.orientation(x, y)];
  return raw;
}

DplInBeat beat_of(const std::vector<uint16_t>& raw, uint32_t width, uint32_t y, uint32_t b, bool sof, bool eol) {
  DplInBeat beat;
  for (int lane = 0; lane < 4; lane++) beat.pix[lane] = raw[y * width + 4 * b + lane];
  beat.sof = sof;
  beat.eol = eol;
  return beat;
}

DplInBeat filler(bool sof = false, bool eol = false) {
  DplInBeat beat;
  beat.pix = {100, 100, 100, 100};
  beat.sof = sof;
  beat.eol = eol;
  return beat;
}

// Push lines [first, last) of a clean frame
void push_lines(DplModel& model, const std::vector<uint16_t>& raw, uint32_t width, uint32_t first,
                uint32_t last, bool with_sof) {
  for (uint32_t y = first; y < last; y++)
    for (uint32_t b = 0; b < width / 4; b++)
      model.push_beat(beat_of(raw, width, y, b, with_sof && y == first && b == 0, b == width / 4 - 1));
}

void push_filler_lines(DplModel& model, uint32_t lines, uint32_t beats) {
  for (uint32_t y = 0; y < lines; y++)
    for (uint32_t b = 0; b < beats; b++) model.push_beat(filler(false, b == beats - 1));
}

DplFrameOut run_frame(const Setup& setup, const std::vector<uint16_t>& raw) {
  DplModel model;
  model.set_next_config(setup.regs(), DplTables());
  model.set_enable(true);
  push_lines(model, raw, setup.width, 0, setup.height, true);
  DplFrameOut frame;
  bool got = model.pop_frame(frame);
  expect(got, "a clean frame is produced");
  expect_equal(model.err_bits(), 0, "no geometry error on a clean frame");
  return frame;
}

const DplPixel& at(const DplFrameOut& frame, uint32_t x, uint32_t y) {
  return frame.pixels[y * frame.wout + x];
}

bool pixel_is(const DplPixel& p, int32_t i0, int32_t i45, int32_t i90, int32_t i135) {
  return !p.pad && p.intensity[0] == i0 && p.intensity[1] == i45 && p.intensity[2] == i90 &&
         p.intensity[3] == i135;
}

bool plane_ok(uint32_t format, const DplPixel& pixel, uint32_t observed, const DplRegs& regs) {
  std::string why;
  bool ok = DplModel::check(format, pixel, observed, regs, DplTables(), &why);
  if (!ok && why.empty()) std::printf("  FAIL check() gave no reason\n");
  return ok;
}

DplPixel stokes(int32_t s0, int32_t s1, int32_t s2, int32_t floor = 0) {
  DplPixel p;
  p.s0 = s0;
  p.s1 = s1;
  p.s2 = s2;
  DplModel::describe(p, floor);
  return p;
}

// Malus scene: A = 2000, DoLP 0.5, at angles 0, 45, 90 and 135 degrees
void test_malus() {
  std::printf("uniform Malus scenes\n");
  struct Case {
    double angle;
    uint32_t intensity[4];
    int32_t s1, s2;
    uint32_t aolp16, aolp8;
  };
  const Case cases[] = {
      {0, {1500, 1000, 500, 1000}, 4000, 0, 0, 0},
      {45, {1000, 1500, 1000, 500}, 0, 4000, 16384, 64},
      {90, {500, 1000, 1500, 1000}, -4000, 0, 32768, 128},
      {135, {1000, 500, 1000, 1500}, 0, -4000, 49152, 192},
  };
  const uint32_t modes[][2] = {{DPL_FORMAT_DMS_BILINEAR, 0}, {DPL_FORMAT_DMS_EDGE, 0}, {DPL_FORMAT_DMS_SUPER, 0},
                               {DPL_FORMAT_DMS_SUPER, 1}};
  for (const Case& c : cases) {
    for (const auto& mode : modes) {
      for (uint32_t bits : {DPL_FORMAT_BITS_12, DPL_FORMAT_BITS_10}) {
        Setup setup;
        setup.bits = bits;
        setup.demosaic = mode[0];
        setup.half = mode[1] != 0;
        uint32_t raw_value[4];
        for (int k = 0; k < 4; k++) {
          setup.black[k] = bits == DPL_FORMAT_BITS_10 ? 10 + 7 * k : 0;
          raw_value[k] = bits == DPL_FORMAT_BITS_10 ? c.intensity[k] / 4 + setup.black[k] : c.intensity[k];
        }
        DplFrameOut frame = run_frame(setup, scene(setup, raw_value));
        std::string label = "Malus " + std::to_string(static_cast<int>(c.angle)) + " deg, mode " +
                            std::to_string(mode[0]) + (setup.half ? " half" : "") + ", bits field " +
                            std::to_string(bits);
        expect_equal(frame.wout, setup.half ? 32 : 64, label + " Wout");
        expect_equal(frame.hout, setup.half ? 4 : 8, label + " Hout");
        int wrong = 0;
        for (const DplPixel& p : frame.pixels) {
          bool ok = pixel_is(p, 4 * c.intensity[0], 4 * c.intensity[1], 4 * c.intensity[2], 4 * c.intensity[3]) &&
                    p.s0 == 8000 && p.s1 == c.s1 && p.s2 == c.s2 && !p.sat && !p.clamp && !p.floor &&
                    p.dolp == 0.5 && std::fabs(p.aolp_deg - c.angle) < 1e-9;
          wrong += ok ? 0 : 1;
        }
        expect_equal(wrong, 0, label + " pixels off the hand-computed values");

        const DplPixel& p = at(frame, 5, 3);
        expect_equal(DplModel::encode(DPL_FMT_DOLP16, p, frame.regs, frame.tables), 32768, label + " DoLP16");
        expect_equal(DplModel::encode(DPL_FMT_DOLP8, p, frame.regs, frame.tables), 128, label + " DoLP8");
        expect_equal(DplModel::encode(DPL_FMT_AOLP16, p, frame.regs, frame.tables), c.aolp16, label + " AoLP16");
        expect_equal(DplModel::encode(DPL_FMT_AOLP8, p, frame.regs, frame.tables), c.aolp8, label + " AoLP8");
        expect_equal(DplModel::encode(DPL_FMT_S0, p, frame.regs, frame.tables), 8000, label + " S0");
        expect_equal(DplModel::encode(DPL_FMT_S1, p, frame.regs, frame.tables), static_cast<uint16_t>(c.s1),
                     label + " S1");
        expect(plane_ok(DPL_FMT_AOLP16, p, c.aolp16, frame.regs), label + " check accepts its own AoLP16");
        expect(!plane_ok(DPL_FMT_AOLP16, p, (c.aolp16 + 100) & 0xFFFF, frame.regs),
               label + " check rejects AoLP16 off by 100 codes");
      }
    }
  }
}

void test_saturation() {
  std::printf("saturated pixels\n");
  Setup setup;
  uint32_t uniform[4] = {1000, 1000, 1000, 1000};
  std::vector<uint16_t> raw = scene(setup, uniform);

  // Pixel (10, 4) is 90 degrees and above full scale
  raw[4 * 64 + 10] = 5000;
  DplFrameOut frame = run_frame(setup, raw);
  const DplPixel& center = at(frame, 10, 4);
  expect(pixel_is(center, 4000, 4000, 16380, 4000) && center.sat, "saturated pixel clamps to 4095");
  const DplPixel& side = at(frame, 11, 4);
  expect(pixel_is(side, 4000, 4000, 2 * 4095 + 2 * 1000, 4000) && side.sat, "edge neighbor weight 2");
  const DplPixel& corner = at(frame, 11, 5);
  expect(pixel_is(corner, 4000, 4000, 4095 + 3 * 1000, 4000) && corner.sat, "corner neighbor weight 1");
  expect(at(frame, 9, 3).sat && !at(frame, 12, 4).sat && !at(frame, 10, 6).sat, "flag covers the 3x3 window only");

  // Superpixel block (10..11, 4..5) carries the flag, the next block does not
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  frame = run_frame(setup, raw);
  expect(at(frame, 11, 5).sat && at(frame, 10, 4).intensity[2] == 16380, "superpixel block saturated");
  expect(!at(frame, 12, 4).sat && !at(frame, 9, 4).sat, "superpixel neighbors not saturated");

  // RAW8: a lane of 0x0100 and exactly 255 are full scale, 254 is not
  setup = Setup();
  setup.bits = DPL_FORMAT_BITS_8;
  uint32_t level[4] = {50, 50, 50, 50};
  raw = scene(setup, level);
  raw[2 * 64 + 20] = 0x0100;
  raw[2 * 64 + 40] = 255;
  raw[2 * 64 + 50] = 254;
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  frame = run_frame(setup, raw);
  expect(at(frame, 20, 2).sat && at(frame, 20, 2).intensity[2] == 4 * (255 << 4), "RAW8 0x0100 at full scale");
  expect(at(frame, 40, 2).sat, "RAW8 255 is saturated");
  expect(!at(frame, 50, 2).sat && at(frame, 50, 2).intensity[2] == 4 * (254 << 4), "RAW8 254 is not saturated");

  // RAW10: the clamp comes before the black level
  setup = Setup();
  setup.bits = DPL_FORMAT_BITS_10;
  setup.black[2] = 100;
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  uint32_t dark[4] = {100, 100, 100, 100};
  raw = scene(setup, dark);
  raw[0] = 2000;
  frame = run_frame(setup, raw);
  expect(at(frame, 0, 0).sat && at(frame, 0, 0).intensity[2] == 4 * ((1023 - 100) << 2), "RAW10 clamp then black");
  expect(at(frame, 2, 0).intensity[2] == 0 && !at(frame, 2, 0).sat, "black level equal to the pixel gives zero");
}

void test_roi() {
  std::printf("region of interest and pad pixels\n");
  uint32_t intensity[4] = {1500, 1000, 500, 1000};
  for (uint32_t x0 : {1u, 2u}) {
    for (uint32_t y0 : {1u, 2u}) {
      for (uint32_t mode = 0; mode < 3; mode++) {
        Setup setup;
        setup.x0 = x0;
        setup.y0 = y0;
        setup.demosaic = mode == 0 ? DPL_FORMAT_DMS_BILINEAR : DPL_FORMAT_DMS_SUPER;
        setup.half = mode == 2;
        setup.black[0] = 11;
        setup.black[2] = 22;
        uint32_t raw_value[4] = {1500 + 11, 1000, 500 + 22, 1000};
        DplFrameOut frame = run_frame(setup, scene(setup, raw_value));
        std::string label = "ROI " + std::to_string(x0) + "," + std::to_string(y0) + " mode " + std::to_string(mode);

        // Real pixels need (2x, 2y) inside the real area at half resolution
        uint32_t step = setup.half ? 2 : 1;
        int wrong = 0;
        for (uint32_t y = 0; y < frame.hout; y++) {
          for (uint32_t x = 0; x < frame.wout; x++) {
            const DplPixel& p = at(frame, x, y);
            bool pad = step * x >= 64 - x0 || step * y >= 8 - y0;
            bool ok = pad ? p.pad && p.s0 == 0 && p.s1 == 0 && p.s2 == 0 && !p.sat
                          : pixel_is(p, 4 * intensity[0], 4 * intensity[1], 4 * intensity[2], 4 * intensity[3]);
            wrong += ok ? 0 : 1;
          }
        }
        expect_equal(wrong, 0, label + " pixels wrong");

        // ROI 1,1 at half resolution has no pad pixel, because 2x and 2y stay inside the real area
        if (setup.half && x0 == 1 && y0 == 1) {
          expect(!frame.pixels.back().pad, label + " last pixel is real");
          continue;
        }
        const DplPixel& pad = frame.pixels.back();
        expect(pad.pad, label + " last pixel is pad");
        expect_equal(DplModel::encode(DPL_FMT_AOLP16, pad, frame.regs, frame.tables), 0xFFFF, label + " pad AoLP16");
        expect_equal(DplModel::encode(DPL_FMT_AOLP8, pad, frame.regs, frame.tables), 0xFF, label + " pad AoLP8");
        expect_equal(DplModel::encode(DPL_FMT_DOLP16, pad, frame.regs, frame.tables), 0, label + " pad DoLP16");
        expect_equal(DplModel::encode(DPL_FMT_S0, pad, frame.regs, frame.tables), 0, label + " pad S0");
        expect(!plane_ok(DPL_FMT_AOLP8, pad, 0, frame.regs), label + " pad AoLP8 0 rejected");
        expect(plane_ok(DPL_FMT_AOLP8, pad, 0xFF, frame.regs), label + " pad AoLP8 0xFF accepted");
      }
    }
  }

  // Effective layout: output (0, 0) of ROI 1,1 is sensor (1, 1), which is 0 degrees
  Setup setup;
  setup.x0 = 1;
  setup.y0 = 1;
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  std::vector<uint16_t> raw(64 * 8, 0);
  raw[1 * 64 + 1] = 3000;
  DplFrameOut frame = run_frame(setup, raw);
  expect(pixel_is(at(frame, 0, 0), 12000, 0, 0, 0), "effective layout at an odd origin");

  // Odd H at half resolution: the last block row mirrors row H - 2
  setup = Setup();
  setup.height = 9;
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  setup.half = true;
  raw = scene(setup, intensity);
  for (uint32_t x = 0; x < 64; x++) raw[7 * 64 + x] = 7;
  frame = run_frame(setup, raw);
  expect_equal(frame.hout, 5, "Hout = ceil(9 / 2)");
  expect(pixel_is(at(frame, 3, 4), 28, 4000, 2000, 28), "odd H: row 9 mirrors to row 7");
  raw[7 * 64 + 0] = 7;
  raw[8 * 64 + 0] = 99;
  frame = run_frame(setup, raw);
  expect(at(frame, 0, 4).intensity[2] == 4 * 99 && at(frame, 0, 4).intensity[3] == 4 * 7,
         "odd H: block row 8 takes row 8 and the mirror of row 9");

  // Real area two columns wide mirrors u mod 2; one column wide has no pixel at odd offsets
  setup = Setup();
  setup.x0 = 62;
  raw = scene(setup, intensity);
  frame = run_frame(setup, raw);
  expect(pixel_is(at(frame, 1, 3), 6000, 4000, 2000, 4000) && at(frame, 2, 3).pad, "two real columns");
  setup.x0 = 63;
  frame = run_frame(setup, raw);

  // Column 63 holds 45 on even rows and 0 on odd rows; only the column itself counts
  expect(pixel_is(at(frame, 0, 2), 4 * 1500, 4 * 1000, 0, 0) && at(frame, 1, 2).pad,
         "one real column, even row");
  expect(pixel_is(at(frame, 0, 3), 4 * 1500, 4 * 1000, 0, 0), "one real column, odd row");
}

struct Geometry {
  DplModel model;
  Setup setup;
  std::vector<uint16_t> raw;

  Geometry() {
    uint32_t level[4] = {1000, 1000, 1000, 1000};
    raw = scene(setup, level);
    model.set_next_config(setup.regs(), DplTables());
    model.set_enable(true);
  }

  void line(uint32_t y, uint32_t beats, bool sof, bool eol_at_end) {
    for (uint32_t b = 0; b < beats; b++)
      model.push_beat(beat_of(raw, 64, y % 8, b % 16, sof && b == 0, eol_at_end && b == beats - 1));
  }

  int pad_count(const DplFrameOut& frame) {
    int count = 0;
    for (const DplPixel& p : frame.pixels) count += p.pad ? 1 : 0;
    return count;
  }
};

void test_geometry() {
  std::printf("geometry checker\n");
  DplFrameOut frame;

  {
    std::printf("  short line\n");
    Geometry g;
    g.line(0, 16, true, true);
    g.line(1, 16, false, true);
    g.line(2, 10, false, true);
    for (uint32_t y = 3; y < 8; y++) g.line(y, 16, false, true);
    expect(g.model.pop_frame(frame), "frame after a short line");
    expect_equal(g.model.err_bits(), DPL_ERR_SHORT_LINE, "SHORT_LINE bit");
    expect_equal(g.model.err_first(), 1 | (1 << 16), "ERR_FIRST code 1 of frame 1");
    expect_equal(g.pad_count(frame), 24, "24 pad pixels");
    expect(at(frame, 40, 2).pad && !at(frame, 39, 2).pad && !at(frame, 40, 3).pad, "pad after beat 10");
    expect(pixel_is(at(frame, 39, 2), 4000, 4000, 2000, 4000), "pad used as zero: (40, 2) is 90 degrees");
  }

  {
    std::printf("  long line and count per occurrence\n");
    Geometry g;
    g.line(0, 16, true, true);
    g.line(1, 18, false, true);
    g.line(2, 10, false, true);
    g.line(3, 10, false, true);
    for (uint32_t y = 4; y < 8; y++) g.line(y, 16, false, true);
    expect(g.model.pop_frame(frame), "frame after a long line");
    expect_equal(g.model.err_bits(), DPL_ERR_SHORT_LINE | DPL_ERR_LONG_LINE, "LONG_LINE and SHORT_LINE bits");
    expect_equal(g.model.err_first() & 0xF, 2, "ERR_FIRST keeps the first code");
    expect_equal(g.model.err_events(1), 2, "two short lines recorded twice");
    expect_equal(g.model.err_events(2), 1, "long line recorded once");
    expect(!at(frame, 63, 1).pad && at(frame, 40, 2).pad && !at(frame, 0, 4).pad, "long line dropped its excess");
    expect(!g.model.pop_frame(frame), "exactly one frame");
  }

  {
    std::printf("  missing end of line, then start of frame\n");
    Geometry g;
    g.line(0, 16, true, true);
    g.line(1, 16, false, true);
    g.line(2, 20, false, false);
    g.line(0, 16, true, true);
    expect(g.model.pop_frame(frame), "first frame completed by the start of frame");
    expect_equal(g.model.err_bits(), DPL_ERR_MISSING_EOL | DPL_ERR_EARLY_SOF, "codes 3 and 4");
    expect_equal(g.model.err_first(), 3 | (1 << 16), "code 3 taken before code 4, frame 1");
    expect_equal(g.pad_count(frame), 5 * 64, "lines 3 to 7 padded");
    expect(!at(frame, 63, 2).pad, "line 2 kept its first 64 pixels");
    for (uint32_t y = 1; y < 8; y++) g.line(y, 16, false, true);
    expect(g.model.pop_frame(frame) && frame.number == 2 && g.pad_count(frame) == 0, "second frame starts clean");
  }

  {
    std::printf("  missing end of line on the last line\n");
    Geometry g;
    g.line(0, 16, true, true);
    for (uint32_t y = 1; y < 7; y++) g.line(y, 16, false, true);
    g.line(7, 19, false, false);
    expect(g.model.pop_frame(frame), "frame complete at W pixels of line 8");
    g.line(0, 16, true, true);
    expect_equal(g.model.err_bits(), DPL_ERR_MISSING_EOL, "code 3 without code 4");
  }

  {
    std::printf("  long last line\n");
    Geometry g;
    g.line(0, 16, true, true);
    for (uint32_t y = 1; y < 7; y++) g.line(y, 16, false, true);
    g.line(7, 17, false, true);
    expect_equal(g.model.err_bits(), DPL_ERR_LONG_LINE, "code 2 and no EXTRA_LINES for its excess");
    g.line(0, 16, true, true);
    expect_equal(g.model.err_bits(), DPL_ERR_LONG_LINE, "next frame starts without an error");
  }

  {
    std::printf("  early start of frame in mid-line\n");
    Geometry g;
    g.line(0, 16, true, true);
    g.line(1, 16, false, true);
    g.line(2, 5, false, false);
    g.line(0, 16, true, true);
    expect(g.model.pop_frame(frame), "frame cut short");
    expect_equal(g.model.err_bits(), DPL_ERR_EARLY_SOF, "EARLY_SOF bit only");
    expect_equal(g.model.err_first(), 4 | (1 << 16), "ERR_FIRST names the frame cut short");
    expect_equal(g.pad_count(frame), 44 + 5 * 64, "open line and missing lines padded");
    expect_equal(g.model.frames_opened(), 2, "two frames opened");
  }

  {
    std::printf("  extra lines and no start of frame\n");
    Geometry g;
    for (uint32_t y = 0; y < 8; y++) g.line(y, 16, y == 0, true);
    g.line(0, 16, false, true);
    g.line(0, 16, false, true);
    expect_equal(g.model.err_bits(), DPL_ERR_EXTRA_LINES, "EXTRA_LINES on the first dropped beat");
    expect_equal(g.model.err_events(5), 1, "recorded once");
    expect_equal(g.model.err_first(), 5 | (1 << 16), "between frames the last frame started");
    push_filler_lines(g.model, 5, 16);
    expect_equal(g.model.err_events(6), 0, "seven dropped lines are not yet H");
    push_filler_lines(g.model, 1, 16);
    expect_equal(g.model.err_events(6), 1, "NO_SOF at the H-th dropped line");
    push_filler_lines(g.model, 20, 16);
    expect_equal(g.model.err_events(6), 1, "NO_SOF once per wait");
    expect_equal(g.model.err_events(5), 1, "EXTRA_LINES once per wait");
    for (uint32_t y = 0; y < 8; y++) g.line(y, 16, y == 0, true);
    push_filler_lines(g.model, 1, 3);
    expect_equal(g.model.err_events(5), 2, "EXTRA_LINES again after the next frame");
    expect(g.model.pop_frame(frame) && g.model.pop_frame(frame) && frame.number == 2, "two frames, numbered 1 and 2");
  }

  {
    std::printf("  clearing ERR re-arms ERR_FIRST\n");
    Geometry g;
    g.line(0, 16, true, true);
    g.line(1, 3, false, true);
    g.model.clear_err(DPL_ERR_SHORT_LINE);
    expect_equal(g.model.err_bits(), 0, "W1C clears the bit");
    g.model.note_dma_error(7);
    expect_equal(g.model.err_first(), 8 | (7 << 16), "DMA error becomes the first error");
    g.line(2, 3, false, true);
    expect_equal(g.model.err_first(), 8 | (7 << 16), "a later code does not replace it");
  }

  {
    std::printf("  waiting after enable and disabled input\n");
    DplModel model;
    Setup setup;
    model.set_next_config(setup.regs(), DplTables());
    push_filler_lines(model, 3, 16);
    model.push_beat(filler(true, false));
    push_filler_lines(model, 10, 16);
    expect(!model.pop_frame(frame) && model.frames_opened() == 0, "disabled input is dropped");
    model.set_enable(true);
    push_filler_lines(model, 20, 16);
    expect_equal(model.err_bits(), 0, "no error while waiting for the first start of frame");
    model.push_beat(filler(true, false));
    for (int b = 1; b < 16 * 8; b++) model.push_beat(filler(false, b % 16 == 15));
    expect(model.pop_frame(frame) && frame.number == 1, "first frame after enable is number 1");
    expect_equal(model.err_bits(), 0, "and it is clean");
  }

  {
    std::printf("  disable in mid-frame\n");
    Geometry g;
    g.line(0, 16, true, true);
    g.line(1, 16, false, true);
    g.line(2, 16, false, true);
    g.line(3, 4, false, false);
    g.model.set_enable(false);
    expect(g.model.pop_frame(frame), "frame completed at once");
    expect_equal(g.pad_count(frame), 48 + 4 * 64, "rest of the frame padded");
    g.line(4, 16, false, true);
    g.line(0, 16, true, true);
    expect(!g.model.pop_frame(frame) && g.model.err_bits() == 0, "later input dropped without errors");
    g.model.set_enable(true);
    g.line(5, 16, false, true);
    expect_equal(g.model.err_bits(), 0, "re-enabled front end waits for a start of frame");
    for (uint32_t y = 0; y < 8; y++) g.line(y, 16, y == 0, true);
    expect(g.model.pop_frame(frame) && frame.number == 2 && g.pad_count(frame) == 0, "next frame normal");
  }

  {
    std::printf("  configuration taken at the start of frame\n");
    Geometry g;
    g.line(0, 16, true, true);
    Setup other = g.setup;
    other.height = 10;
    other.demosaic = DPL_FORMAT_DMS_SUPER;
    g.model.set_next_config(other.regs(), DplTables());
    for (uint32_t y = 1; y < 8; y++) g.line(y, 16, false, true);
    expect(g.model.pop_frame(frame) && frame.hout == 8, "frame keeps the set it started with");
    for (uint32_t y = 0; y < 10; y++) g.line(y, 16, y == 0, true);
    expect(g.model.pop_frame(frame) && frame.hout == 10 && g.model.err_bits() == 0, "next frame takes the new set");
  }
}

void test_encoding() {
  std::printf("plane encoding and tolerance boundaries\n");
  DplRegs regs = DplRegs::reset_values();
  DplTables tables;

  // AoLP just below 180 degrees rounds to 65536, which wraps to 0
  DplPixel wrap = stokes(200000, 100000, -1);
  expect(wrap.aolp_deg > 179.9997 && wrap.aolp_deg < 179.9998, "AoLP of (1e5, -1) is 179.99971 deg");
  expect_equal(DplModel::encode(DPL_FMT_AOLP16, wrap, regs, tables), 0, "AoLP16 wraps to 0");
  expect_equal(DplModel::encode(DPL_FMT_AOLP8, wrap, regs, tables), 0, "AoLP8 wraps to 0");
  expect(plane_ok(DPL_FMT_AOLP16, wrap, 18, regs), "AoLP16 18 codes past the wrap is 0.0497 deg");
  expect(!plane_ok(DPL_FMT_AOLP16, wrap, 19, regs), "AoLP16 19 codes past the wrap is 0.0525 deg");
  expect(plane_ok(DPL_FMT_AOLP16, wrap, 65518, regs), "AoLP16 65518 is 0.0492 deg below");
  expect(!plane_ok(DPL_FMT_AOLP16, wrap, 65517, regs), "AoLP16 65517 is 0.0519 deg below");
  expect(plane_ok(DPL_FMT_AOLP8, wrap, 254, regs), "AoLP8 254 stands for 255, one code from 0");
  expect(!plane_ok(DPL_FMT_AOLP8, wrap, 2, regs), "AoLP8 2 is two codes from 0");

  // Raw code 65535 becomes 65534; raw AoLP8 code 255 becomes 254
  DplPixel top16 = stokes(40000, 20000, -2);
  expect_equal(DplModel::encode(DPL_FMT_AOLP16, top16, regs, tables), 65534, "AoLP16 65535 moves to 65534");
  DplPixel top8 = stokes(2000, 1000, -20);
  expect_equal(DplModel::encode(DPL_FMT_AOLP8, top8, regs, tables), 254, "AoLP8 255 moves to 254");
  expect(plane_ok(DPL_FMT_AOLP8, top8, 0, regs), "AoLP8 0 is one code from raw 255");
  expect(plane_ok(DPL_FMT_AOLP8, top8, 253, regs), "AoLP8 253 is one code from the encoded 254");
  expect(!plane_ok(DPL_FMT_AOLP8, top8, 255, regs), "AoLP8 0xFF is never a valid angle");
  expect(!plane_ok(DPL_FMT_AOLP16, top16, 65535, regs), "AoLP16 0xFFFF is never a valid angle");

  // DoLP clamp well above 1 is exact
  DplPixel over = stokes(1000, 1500, 0);
  expect(over.clamp && !DplModel::clamp_may_differ(over), "DoLP 1.5 clamps");
  expect_equal(DplModel::encode(DPL_FMT_DOLP16, over, regs, tables), 65535, "DoLP16 clamp code");
  expect_equal(DplModel::encode(DPL_FMT_DOLP8, over, regs, tables), 255, "DoLP8 clamp code");
  expect(!plane_ok(DPL_FMT_DOLP16, over, 65534, regs), "DoLP16 must clamp exactly");
  expect(!plane_ok(DPL_FMT_DOLP8, over, 254, regs), "DoLP8 must clamp exactly");
  DplPixel small_over = stokes(5, 10, 0);
  expect(!plane_ok(DPL_FMT_DOLP8, small_over, 100, regs), "clamp is exact below 16 codes of magnitude too");

  // Within 2^-11 of 1 the clamp may go either way
  DplPixel near = stokes(100000, 100010, 0);
  expect(near.clamp && DplModel::clamp_may_differ(near), "DoLP 1.0001 is in the uncertain band");
  expect(plane_ok(DPL_FMT_DOLP16, near, 65504, regs), "DoLP16 32 codes below 1");
  expect(!plane_ok(DPL_FMT_DOLP16, near, 65503, regs), "DoLP16 33 codes below 1");
  DplPixel almost = stokes(100000, 99999, 0);
  expect(!almost.clamp, "DoLP 0.99999 does not clamp");
  expect_equal(DplModel::encode(DPL_FMT_DOLP16, almost, regs, tables), 65535, "DoLP16 saturates at 65535");
  expect_equal(DplModel::encode(DPL_FMT_DOLP8, almost, regs, tables), 255, "DoLP8 saturates at 255");

  // DoLP 0.5 tolerance edges
  DplPixel half = stokes(8000, 4000, 0);
  expect(plane_ok(DPL_FMT_DOLP16, half, 32800, regs) && plane_ok(DPL_FMT_DOLP16, half, 32736, regs),
         "DoLP16 within 32 codes");
  expect(!plane_ok(DPL_FMT_DOLP16, half, 32801, regs) && !plane_ok(DPL_FMT_DOLP16, half, 32735, regs),
         "DoLP16 33 codes off");
  expect(plane_ok(DPL_FMT_DOLP8, half, 127, regs) && plane_ok(DPL_FMT_DOLP8, half, 129, regs), "DoLP8 one code");
  expect(!plane_ok(DPL_FMT_DOLP8, half, 126, regs) && !plane_ok(DPL_FMT_DOLP8, half, 130, regs), "DoLP8 two codes");
  expect(!plane_ok(DPL_FMT_DOLP8, half, 0x180, regs), "DoLP8 value wider than 8 bits");

  // Floor: at or below is invalid, and every s0 <= 0 is below a floor of 0
  DplPixel at_floor = stokes(100, 50, 0, 100);
  expect(at_floor.floor, "s0 equal to the floor is below it");
  expect_equal(DplModel::encode(DPL_FMT_AOLP16, at_floor, regs, tables), 0xFFFF, "floor AoLP16 invalid");
  expect_equal(DplModel::encode(DPL_FMT_DOLP8, at_floor, regs, tables), 0, "floor DoLP8 zero");
  expect_equal(DplModel::encode(DPL_FMT_S1, at_floor, regs, tables), 50, "floor keeps its Stokes values");
  expect(!plane_ok(DPL_FMT_DOLP16, at_floor, 1, regs), "floor DoLP is exactly zero");
  expect(!stokes(101, 50, 0, 100).floor, "s0 one above the floor is valid");
  expect(stokes(-4, 0, 0).floor && stokes(0, 0, 0).floor, "s0 <= 0 is below a floor of 0");

  // Below 16 codes of magnitude only the range and validity are checked
  DplPixel faint = stokes(1000, 10, 5);
  expect(plane_ok(DPL_FMT_DOLP16, faint, 0x1234, regs), "faint DoLP16 not bounded");
  expect(plane_ok(DPL_FMT_AOLP16, faint, 0x1234, regs), "faint AoLP16 any valid code");
  expect(!plane_ok(DPL_FMT_AOLP16, faint, 0xFFFF, regs), "faint AoLP16 never invalid");
  expect(!plane_ok(DPL_FMT_DOLP16, faint, 0x10000, regs), "faint DoLP16 in range");
  DplPixel edge16 = stokes(1000, 16, 0);
  expect(!plane_ok(DPL_FMT_DOLP16, edge16, 2000, regs), "magnitude of exactly 16 codes is bounded");

  // Stokes planes clamp exactly
  DplPixel big = stokes(70000, -40000, 40000);
  expect_equal(DplModel::encode(DPL_FMT_S0, big, regs, tables), 65535, "S0 clamps high");
  expect_equal(DplModel::encode(DPL_FMT_S1, big, regs, tables), 0x8000, "S1 clamps low");
  expect_equal(DplModel::encode(DPL_FMT_S2, big, regs, tables), 0x7FFF, "S2 clamps high");
  expect_equal(DplModel::encode(DPL_FMT_S0, stokes(-5, 0, 0), regs, tables), 0, "S0 clamps at 0");
  expect(!plane_ok(DPL_FMT_S0, big, 65534, regs), "Stokes planes are exact");

  // Formats that write nothing have nothing to check
  std::string why;
  expect(!DplModel::check(9, half, 0, regs, tables, &why) && !why.empty(), "a reserved format writes nothing");
  expect(!DplModel::check(DPL_FMT_OFF, half, 0, regs, tables, nullptr), "off writes nothing");
  expect(DplModel::bytes_per_pixel(DPL_FMT_RGB) == 4 && DplModel::bytes_per_pixel(9) == 0 &&
             DplModel::bytes_per_pixel(DPL_FMT_DOLP8) == 1 && DplModel::bytes_per_pixel(DPL_FMT_AOLP16) == 2,
         "bytes per pixel");

  // A reserved layout leaves plane values undefined but pad pixels exact
  DplRegs reserved = regs;
  reserved.set(DPL_FORMAT, (reserved.get(DPL_FORMAT) & ~DPL_FORMAT_LAYOUT_MASK) | (0x00u << DPL_FORMAT_LAYOUT_SHIFT));
  expect(!DplModel::layout_valid(reserved) && DplModel::layout_valid(regs), "layout permutation test");
  expect(plane_ok(DPL_FMT_DOLP16, half, 0x1234, reserved), "reserved layout: any value");
  DplPixel pad;
  pad.pad = true;
  expect(!plane_ok(DPL_FMT_AOLP16, pad, 0, reserved), "reserved layout: pad still exact");
}

// Tile statistics

bool tile_ok(const DplTileExpect& tile, const std::vector<uint32_t>& words, std::string* why = nullptr) {
  std::string text;
  bool ok = DplStats::check(tile, words.data(), &text);
  if (!ok && text.empty()) std::printf("  FAIL check() gave no reason\n");
  if (why) *why = text;
  return ok;
}

// Words that a tile would read if the unit matched the reference codes exactly
std::vector<uint32_t> words_of(uint64_t s0, uint64_t dolp, uint32_t count, const std::vector<uint32_t>& hist) {
  std::vector<uint32_t> words(kDplTileWords, 0);
  words[DPL_STS_S0_LO] = static_cast<uint32_t>(s0);
  words[DPL_STS_S0_HI] = static_cast<uint32_t>(s0 >> 32);
  words[DPL_STS_DOLP_LO] = static_cast<uint32_t>(dolp);
  words[DPL_STS_DOLP_HI] = static_cast<uint32_t>(dolp >> 32);
  words[DPL_STS_COUNT] = count;
  for (uint32_t b = 0; b < hist.size(); b++) words[DPL_STS_HIST(b)] = hist[b];
  return words;
}

void test_tile_grid() {
  std::printf("statistics tile grid\n");
  DplTileGrid narrow(64, 8);
  bool columns = true;
  for (uint32_t i = 0; i <= 16; i++) columns &= narrow.column[i] == i;
  expect(columns, "W = 64: one beat per tile column");
  const uint32_t rows_8[17] = {0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8};
  bool rows = true;
  for (uint32_t j = 0; j <= 16; j++) rows &= narrow.row[j] == rows_8[j];
  expect(rows, "H = 8: odd tile rows hold one line, even rows none");
  expect_equal(narrow.tile_of(5, 0), 16 + 1, "pixel (5, 0) is in tile 17");
  expect_equal(narrow.tile_of(63, 7), 255, "pixel (63, 7) is in tile 255");

  DplTileGrid odd(68, 9);
  expect(odd.column[15] == 15 && odd.column[16] == 17, "W = 68: the last tile column holds beats 15 and 16");
  expect_equal(odd.tile_of(67, 8), 255, "pixel (67, 8) is in tile 255");
  expect_equal(odd.tile_of(59, 4), 16 * 8 + 14, "pixel (59, 4) is in tile 142");

  DplTileGrid wide(100, 9);
  const uint32_t columns_25[17] = {0, 1, 3, 4, 6, 7, 9, 10, 12, 14, 15, 17, 18, 20, 21, 23, 25};
  const uint32_t rows_9[17] = {0, 0, 1, 1, 2, 2, 3, 3, 4, 5, 5, 6, 6, 7, 7, 8, 9};
  bool both = true;
  for (uint32_t i = 0; i <= 16; i++) both &= wide.column[i] == columns_25[i] && wide.row[i] == rows_9[i];
  expect(both, "W = 100, H = 9: tile bounds");

  DplTileGrid large(5324, 300);
  expect(large.column[1] == 83 && large.column[8] == 665 && large.column[15] == 1247 && large.column[16] == 1331,
         "W = 5,324: tile columns at beats 83, 665 and 1,247");
  expect(large.row[1] == 18 && large.row[15] == 281 && large.row[16] == 300, "H = 300: tile rows at lines 18 and 281");

  // Half resolution of 68 x 9 is 34 x 5 in 9 beats, the last with two pixels
  DplTileGrid half(34, 5);
  const uint32_t columns_9[17] = {0, 0, 1, 1, 2, 2, 3, 3, 4, 5, 5, 6, 6, 7, 7, 8, 9};
  const uint32_t rows_5[17] = {0, 0, 0, 0, 1, 1, 1, 2, 2, 2, 3, 3, 3, 4, 4, 4, 5};
  bool half_ok = true;
  for (uint32_t i = 0; i <= 16; i++) half_ok &= half.column[i] == columns_9[i] && half.row[i] == rows_5[i];
  expect(half_ok, "34 x 5: tile bounds");
  expect_equal(half.tile_of(33, 4), 255, "pixel (33, 4) is in tile 255");
}

void test_tile_sums() {
  std::printf("statistics sums on hand-computed tiles\n");

  // W = 64, H = 8 with s0 = 1000 + x + 100y, DoLP16 = 256x and AoLP16 in bin x mod 32
  const uint32_t wout = 64;
  const uint32_t hout = 8;
  std::vector<DplStsPixel> pixels(wout * hout);
  for (uint32_t y = 0; y < hout; y++)
    for (uint32_t x = 0; x < wout; x++) {
      DplStsPixel& p = pixels[y * wout + x];
      p.s0 = static_cast<int32_t>(1000 + x + 100 * y);
      p.dolp = 256 * x;
      p.aolp = 2048 * (x % 32) + 5;
    }
  std::vector<DplTileExpect> tiles = DplStats::expect_exact(wout, hout, 1000, pixels);

  // Tile 17 is line 0, x = 4 to 7
  std::vector<uint32_t> hist(32, 0);
  hist[4] = 4;
  hist[5] = 5;
  hist[6] = 6;
  hist[7] = 7;
  expect_equal(tiles[17].pixels, 4, "tile 17 holds one beat");
  expect(tile_ok(tiles[17], words_of(4022, 5632, 4, hist)), "tile 17 by hand");

  // Tile 16 is line 0, x = 0 to 3, all at or below the threshold
  std::vector<uint32_t> low(32, 0);
  low[1] = 1;
  low[2] = 2;
  low[3] = 3;
  expect(tile_ok(tiles[16], words_of(4006, 1536, 0, low)), "tile 16 by hand, nothing above 1,000");

  // Tile 255 is line 7, x = 60 to 63, bins 28 to 31
  std::vector<uint32_t> last(32, 0);
  for (uint32_t b = 28; b < 32; b++) last[b] = b + 32;
  expect(tile_ok(tiles[255], words_of(7046, 62976, 4, last)), "tile 255 by hand");

  // Even tile rows hold no line and read zero
  std::vector<uint32_t> zero(kDplTileWords, 0);
  bool empty = true;
  for (uint32_t j = 0; j < 16; j += 2)
    for (uint32_t i = 0; i < 16; i++) empty &= tiles[16 * j + i].pixels == 0 && tile_ok(tiles[16 * j + i], zero);
  expect(empty, "H = 8: even tile rows are empty");

  // A wrong field is named
  std::string why;
  std::vector<uint32_t> wrong = words_of(4022, 5632, 3, hist);
  expect(!tile_ok(tiles[17], wrong, &why) && why.find("COUNT") != std::string::npos, "wrong COUNT is reported");
  wrong = words_of(4022, 5632, 4, hist);
  wrong[DPL_STS_HIST(8)] = 1;
  expect(!tile_ok(tiles[17], wrong, &why) && why.find("HIST[8]") != std::string::npos, "stray bin is reported");
  wrong = words_of(4022, 5632, 4, hist);
  wrong[5] = 1;
  expect(!tile_ok(tiles[17], wrong, &why) && why.find("unused word 5") != std::string::npos,
         "unused word reads zero");
  wrong = words_of(4022, 5632, 4, hist);
  wrong[63] = 0x80000000u;
  expect(!tile_ok(tiles[17], wrong), "last word of a tile reads zero");

  // Sums carry into the high word
  DplTileExpect big;
  big.pixels = 70000;
  big.s0 = 70000ull * 65535;
  big.dolp_low = big.dolp_high = 70000ull * 65535;
  big.count_low = big.count_high = 70000;
  std::vector<uint32_t> big_words = words_of(big.s0, big.s0, 70000, {});
  expect(big_words[DPL_STS_S0_HI] == 1 && tile_ok(big, big_words), "S0_SUM above 2^32 uses the high word");
  big_words[DPL_STS_S0_HI] = 0;
  expect(!tile_ok(big, big_words), "S0_SUM without its high word fails");
  big_words = words_of(big.s0, big.s0, 70000, {});
  big_words[DPL_STS_DOLP_HI] = 0;
  expect(!tile_ok(big, big_words), "DOLP_SUM without its high word fails");

  // S0 clamps to the S0 plane range
  std::vector<DplStsPixel> bright(wout * hout);
  for (DplStsPixel& p : bright) p.s0 = 200000;
  bright[0].s0 = 1;
  tiles = DplStats::expect_exact(wout, hout, 0, bright);
  expect_equal(static_cast<long long>(tiles[16].s0), 1 + 3 * 65535, "s0 codes above 65,535 count as 65,535");
}

void test_tile_exclusions() {
  std::printf("statistics exclusions\n");
  const uint32_t wout = 64;
  const uint32_t hout = 8;
  std::vector<DplStsPixel> pixels(wout * hout);
  for (DplStsPixel& p : pixels) {
    p.s0 = 500;
    p.dolp = 1000;
    p.aolp = 100;
  }

  // Tile 17: a pad pixel, a floor pixel with its own s0, and a valid pixel with the invalid AoLP
  DplStsPixel& pad = pixels[4];
  pad.pad = true;
  pad.s0 = 0;
  pad.dolp = 0;
  pad.aolp = DPL_AOLP16_INVALID;
  DplStsPixel& below = pixels[5];
  below.floor = true;
  below.s0 = 37;
  below.dolp = 0;
  below.aolp = DPL_AOLP16_INVALID;
  DplStsPixel& unbinned = pixels[6];
  unbinned.dolp = 5000;
  unbinned.aolp = DPL_AOLP16_INVALID;

  std::vector<DplTileExpect> tiles = DplStats::expect_exact(wout, hout, 999, pixels);
  std::vector<uint32_t> hist(32, 0);
  hist[0] = 1000 >> 8;
  expect_equal(tiles[17].pixels, 2, "pad and floor pixels are not counted");
  expect(tile_ok(tiles[17], words_of(1000, 6000, 2, hist)), "invalid AoLP is summed but never binned");
  expect_equal(tiles[17].hist_high[31], 0, "bin 31 stays empty");

  // Pad columns from the crop are left out of a model frame
  Setup setup;
  setup.x0 = 2;
  uint32_t value[4] = {3000, 2000, 1000, 2000};
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  DplFrameOut frame = run_frame(setup, scene(setup, value));
  tiles = DplStats::expect(frame);
  expect_equal(tiles[16 + 15].pixels, 2, "x = 62 and 63 are pad");
  expect_equal(static_cast<long long>(tiles[16 + 15].s0), 2 * 16000, "pad pixels add no s0");

  // A floor at the s0 code of every pixel empties the whole grid
  setup.floor = 16000;
  frame = run_frame(setup, scene(setup, value));
  tiles = DplStats::expect(frame);
  std::vector<uint32_t> zero(kDplTileWords, 0);
  bool empty = true;
  for (const DplTileExpect& tile : tiles) empty &= tile.pixels == 0 && tile_ok(tile, zero);
  expect(empty, "pixels at the floor are left out");
  std::vector<uint32_t> nonzero = zero;
  nonzero[DPL_STS_S0_LO] = 16000;
  expect(!tile_ok(tiles[17], nonzero), "an empty tile must read zero");
}

void test_tile_half_and_empty() {
  std::printf("statistics at half resolution and with empty tiles\n");

  // 64 x 8 at half resolution is 32 x 4: B = 8 and Hout = 4
  Setup setup;
  setup.demosaic = DPL_FORMAT_DMS_SUPER;
  setup.half = true;
  uint32_t value[4] = {3000, 2000, 1000, 2000};
  DplFrameOut frame = run_frame(setup, scene(setup, value));
  expect(frame.wout == 32 && frame.hout == 4, "64 x 8 halves to 32 x 4");
  std::vector<DplTileExpect> tiles = DplStats::expect(frame);
  uint32_t filled = 0;
  uint32_t pixels = 0;
  bool placed = true;
  for (uint32_t t = 0; t < kDplTiles; t++) {
    if (tiles[t].pixels == 0) continue;
    filled++;
    pixels += tiles[t].pixels;
    uint32_t i = t % 16;
    uint32_t j = t / 16;
    placed &= i % 2 == 1 && j % 4 == 3 && tiles[t].pixels == 4;
  }
  expect_equal(filled, 32, "32 of 256 tiles hold pixels");
  expect_equal(pixels, 128, "every output pixel is in a tile");
  expect(placed, "filled tiles are odd columns of rows 3, 7, 11 and 15");

  // 68 x 9 at half resolution is 34 x 5; tile 255 holds x = 32 and 33 of line 4
  setup.width = 68;
  setup.height = 9;
  frame = run_frame(setup, scene(setup, value));
  expect(frame.wout == 34 && frame.hout == 5, "68 x 9 halves to 34 x 5");
  DplRegs regs = frame.regs;
  regs.set(DPL_STS_THRESH, 20000);
  frame.regs = regs;
  tiles = DplStats::expect(frame);
  const DplTileExpect& last = tiles[255];
  expect_equal(last.pixels, 2, "the two-lane last beat gives tile 255 two pixels");

  // s0 = 16,000, DoLP 0.5 (32,768) at AoLP 0: bins 31 and 0 are both allowed
  std::vector<uint32_t> hist(32, 0);
  hist[0] = 256;
  expect(tile_ok(last, words_of(32000, 65536, 2, hist)), "tile 255 by hand");
  hist[0] = 0;
  hist[31] = 256;
  expect(tile_ok(last, words_of(32000, 65536, 2, hist)), "AoLP 0 may fall into bin 31");
  hist[31] = 255;
  hist[0] = 0;
  expect(tile_ok(last, words_of(32000, 65536 - 64, 2, hist)), "DoLP 32 codes low on both pixels");
  expect(!tile_ok(last, words_of(32000, 65536 - 65, 2, hist)), "DoLP 33 codes low fails");
  hist[31] = 128;
  hist[0] = 0;
  expect(!tile_ok(last, words_of(32000, 65536, 2, hist)), "a lost weight fails");
  expect(!tile_ok(last, words_of(32001, 65536, 2, {0})), "S0_SUM is exact");
}

void test_tile_tolerance() {
  std::printf("statistics tolerance near edges\n");
  DplFrameOut frame;
  frame.wout = 64;
  frame.hout = 8;
  frame.regs = Setup().regs();
  frame.regs.set(DPL_STS_THRESH, 32768);
  frame.pixels.assign(64 * 8, DplPixel{});
  for (DplPixel& p : frame.pixels) p.pad = true;

  // Pixel of s0 code 65,536 (s0 plane 65,535) with a DoLP16 code and an angle
  const double bin_width_deg = 2048.0 / 65536.0 * 180.0;
  auto polar = [](uint32_t dolp_code, double aolp_deg) {
    const double magnitude = dolp_code;
    const double theta = 2.0 * aolp_deg * 3.14159265358979323846 / 180.0;
    DplPixel p;
    p.s0 = 65536;
    p.s1 = static_cast<int32_t>(std::lround(magnitude * std::cos(theta)));
    p.s2 = static_cast<int32_t>(std::lround(magnitude * std::sin(theta)));
    DplModel::describe(p, 0);
    return p;
  };

  // Tile 16 holds pixels (0..3, 0): near the threshold, near a weight step, near a bin edge, far from all
  DplPixel near_threshold = polar(32778, 4.5 * bin_width_deg);
  DplPixel near_step = polar(25600 + 20, 0.5 * bin_width_deg);
  DplPixel near_edge = polar(20000, 3.0 * bin_width_deg + 0.003);
  DplPixel far = polar(40000, 8.5 * bin_width_deg);
  frame.pixels[0] = near_threshold;
  frame.pixels[1] = near_step;
  frame.pixels[2] = near_edge;
  frame.pixels[3] = far;
  std::vector<DplTileExpect> tiles = DplStats::expect(frame);
  const DplTileExpect& tile = tiles[16];
  expect_equal(tile.pixels, 4, "four valid pixels");
  expect(tile.count_low == 1 && tile.count_high == 2, "DoLP16 within 32 codes of the threshold may count");

  auto code = [&](uint32_t format, const DplPixel& p) { return DplModel::encode(format, p, frame.regs, frame.tables); };
  expect(code(DPL_FMT_AOLP16, near_edge) >= 3 * 2048 && code(DPL_FMT_AOLP16, near_edge) < 3 * 2048 + 18,
         "near_edge lies just above the edge of bin 3");
  expect(code(DPL_FMT_DOLP16, near_threshold) == 32778 && code(DPL_FMT_DOLP16, near_step) == 25620,
         "DoLP16 codes of the scene");
  expect(code(DPL_FMT_AOLP16, far) >> 11 == 8 && code(DPL_FMT_AOLP16, near_threshold) >> 11 == 4,
         "AoLP16 bins of the scene");

  // Weights: 32,778 >> 8 is 128 or 127, 25,620 >> 8 is 100 or 99, the others are fixed
  const uint32_t edge_weight = 20000 >> 8;
  const uint32_t far_weight = 40000 >> 8;
  expect(tile.hist_low[2] == 0 && tile.hist_high[2] == edge_weight && tile.hist_low[3] == 0 &&
             tile.hist_high[3] == edge_weight,
         "AoLP16 within 18 codes of a bin edge may fall on either side");
  expect(tile.hist_low[4] == 127 && tile.hist_high[4] == 128 && tile.hist_low[0] == 99 && tile.hist_high[0] == 100,
         "DoLP16 within 32 codes of a multiple of 256 may weigh one less");
  expect(tile.hist_low[8] == far_weight && tile.hist_high[8] == far_weight, "a pixel far from every edge is exact");
  expect(tile.hist_total_low == 127 + 99 + edge_weight + far_weight &&
             tile.hist_total_high == 128 + 100 + edge_weight + far_weight,
         "the bins together hold every weight once");

  // An observation inside every range passes, one weight moved to a third bin fails
  std::vector<uint32_t> hist(32, 0);
  hist[4] = 127;
  hist[0] = 100;
  hist[2] = edge_weight;
  hist[8] = far_weight;
  uint64_t dolp = 32778 + 25620 + 20000 + 40000;
  expect(tile_ok(tile, words_of(4 * 65535, dolp + 100, 1, hist)), "observation within tolerance");
  hist[2] = 0;
  hist[5] = edge_weight;
  std::string why;
  expect(!tile_ok(tile, words_of(4 * 65535, dolp, 1, hist), &why) && why.find("HIST[5]") != std::string::npos,
         "a weight in the wrong bin fails");
}

void test_sts_control() {
  std::printf("statistics publish and release\n");
  DplStsControl control;
  std::string why;
  control.open(1);
  control.open(2);
  control.open(3);
  control.open(4);
  uint32_t number = 0;
  expect(!control.frame_done(&number, &why) && !why.empty(), "FRAME_DONE waits for the outcome");

  expect(control.step(false, true, 1) == DplStsControl::Outcome::published, "first frame publishes");
  expect(control.published() && control.published_frame() == 1, "bank of frame 1 is readable");
  expect(!control.frame_done(&number, &why), "FRAME_DONE also waits for packing");
  expect(control.done(&why), "frame 1 leaves packing");
  expect(control.frame_done(&number, &why) && number == 1, "FRAME_DONE of frame 1");

  expect(control.step(false, true, 2) == DplStsControl::Outcome::discarded, "unreleased bank discards frame 2");
  expect(control.published_frame() == 1 && control.overruns() == 1, "frame 1 stays readable");
  expect(control.step(true, true, 3) == DplStsControl::Outcome::published, "release and frame end together publish");
  expect(control.published_frame() == 3, "bank of frame 3 is readable");
  expect(control.step(true, false, 0) == DplStsControl::Outcome::none && !control.published(), "release alone");
  expect(control.step(false, true, 4) == DplStsControl::Outcome::published, "frame 4 publishes after a release");

  expect(control.done(&why) && control.done(&why) && control.done(&why), "frames 2 to 4 leave packing");
  bool ordered = true;
  for (uint32_t expected = 2; expected <= 4; expected++)
    ordered &= control.frame_done(&number, &why) && number == expected;
  expect(ordered, "FRAME_DONE in frame order, discarded frames included");
  expect(!control.frame_done(&number, &why) && !control.done(&why), "no frame left");

  control.reset();
  expect(!control.published() && control.step(false, true, 9) == DplStsControl::Outcome::published,
         "reset clears the published bank");
}

// Calibration grid

using Knot = std::array<int16_t, 12>;

Knot ideal_knot() {
  Knot knot{};
  const DplCal::Matrix ideal = DplCal::ideal();
  for (int c = 0; c < 12; c++) knot[c] = static_cast<int16_t>(ideal[c]);
  return knot;
}

// Linear knots: coefficient 0 varies along x, 6 along y, 9 along both, the rest are ideal
Knot linear_knot(int kx, int ky) {
  Knot knot = ideal_knot();
  knot[0] = static_cast<int16_t>(16384 + 400 * kx);
  knot[6] = static_cast<int16_t>(-16384 - 300 * ky);
  knot[9] = static_cast<int16_t>(16000 + 1000 * kx - 700 * ky);
  return knot;
}

void fill_bank(DplTables& tables, int bank, const Knot& knot) {
  for (Knot& k : tables.cal[bank]) k = knot;
}

uint32_t cal_field(uint32_t knots_x, uint32_t knots_y, uint32_t spacing, uint32_t bank, bool bypass) {
  return (knots_x << DPL_CAL_KNOTS_X_SHIFT) | (knots_y << DPL_CAL_KNOTS_Y_SHIFT) |
         (spacing << DPL_CAL_SPACING_SHIFT) | (bank ? DPL_CAL_BANK : 0) | (bypass ? DPL_CAL_BYPASS : 0);
}

DplFrameOut run_cal_frame(const Setup& setup, uint32_t cal, const DplTables& tables,
                          const std::vector<uint16_t>& raw) {
  DplRegs regs = setup.regs();
  regs.set(DPL_CAL, cal);
  DplModel model;
  model.set_next_config(regs, tables);
  model.set_enable(true);
  push_lines(model, raw, setup.width, 0, setup.height, true);
  DplFrameOut frame;
  expect(model.pop_frame(frame), "a calibrated frame is produced");
  return frame;
}

// Scrambled 12-bit scene, so every pixel has its own codes
std::vector<uint16_t> scrambled_scene(const Setup& setup) {
  std::vector<uint16_t> raw(setup.width * setup.height);
  for (uint32_t y = 0; y < setup.height; y++)
    for (uint32_t x = 0; x < setup.width; x++)
      raw[y * setup.width + x] = static_cast<uint16_t>(((x * 2654435761u) ^ (y * 40503u + 977u)) >> 9 & 0xFFF);
  return raw;
}

// Count pixels whose Stokes codes are not the ideal sums of their intensities
int ideal_mismatches(const DplFrameOut& frame) {
  int wrong = 0;
  for (const DplPixel& p : frame.pixels) {
    const std::array<int32_t, 4>& i = p.intensity;
    const bool ok = p.pad ? (p.s0 == 0 && p.s1 == 0 && p.s2 == 0)
                          : (p.s0 == i[0] + i[2] && p.s1 == i[0] - i[2] && p.s2 == i[1] - i[3]);
    wrong += ok ? 0 : 1;
  }
  return wrong;
}

void test_cal_range() {
  std::printf("calibration fields and reciprocal\n");
  DplRegs regs = DplRegs::reset_values();
  DplCalSetup reset = DplCalSetup::from_regs(regs);
  expect(reset.bypass && reset.bank == 0 && reset.knots_x == 2 && reset.knots_y == 2 && reset.spacing == 256,
         "reset CAL is bypass, bank 0, 2 x 2 knots, spacing 256");

  regs.set(DPL_CAL, cal_field(0, 63, 20, 1, false));
  DplCalSetup low = DplCalSetup::from_regs(regs);
  expect(!low.bypass && low.bank == 1 && low.knots_x == 2 && low.knots_y == 33 && low.spacing == 32,
         "fields below and above their range act as the range's ends");
  regs.set(DPL_CAL, cal_field(1, 34, 511, 0, false));
  DplCalSetup high = DplCalSetup::from_regs(regs);
  expect(high.knots_x == 2 && high.knots_y == 33 && high.spacing == 256, "spacing 511 acts as 256");

  // Reciprocal of the spacing, worked from its formula
  expect_equal(DplCal::reciprocal(32), 65536, "reciprocal of 32");
  expect_equal(DplCal::reciprocal(40), 52429, "reciprocal of 40");
  expect_equal(DplCal::reciprocal(256), 8192, "reciprocal of 256");
  expect_equal(DplCal::reciprocal(255), 8224, "reciprocal of 255");
}

void test_cal_ideal() {
  std::printf("calibration with ideal knots and bypass\n");
  const DplCal::Matrix ideal = DplCal::ideal();
  Knot garbage{};
  for (int c = 0; c < 12; c++) garbage[c] = static_cast<int16_t>(c % 2 ? -29000 + 911 * c : 31000 - 1307 * c);

  // Flat ideal grid in bank 0, garbage in bank 1
  DplTables tables;
  fill_bank(tables, 0, ideal_knot());
  fill_bank(tables, 1, garbage);

  for (uint32_t spacing : {32u, 77u, 256u}) {
    DplCalSetup setup;
    setup.bypass = false;
    setup.knots_x = spacing == 77 ? 3 : 33;
    setup.knots_y = spacing == 77 ? 2 : 33;
    setup.spacing = spacing;
    int wrong = 0;
    for (uint32_t sy = 0; sy < 600; sy += 7)
      for (uint32_t sx = 0; sx < 5376; sx += 13) wrong += DplCal::matrix(setup, tables, sx, sy) == ideal ? 0 : 1;
    expect_equal(wrong, 0, "flat ideal grid at spacing " + std::to_string(spacing) + " gives the ideal matrix");
  }

  const uint32_t modes[][2] = {{DPL_FORMAT_DMS_BILINEAR, 0}, {DPL_FORMAT_DMS_SUPER, 0}, {DPL_FORMAT_DMS_SUPER, 1}};
  for (const auto& mode : modes) {
    Setup setup;
    setup.width = 128;
    setup.height = 80;
    setup.x0 = 5;
    setup.y0 = 3;
    setup.demosaic = mode[0];
    setup.half = mode[1] != 0;
    const std::vector<uint16_t> raw = scrambled_scene(setup);
    const std::string label = std::string(setup.half ? "half" : "full") + " resolution, demosaic " +
                              std::to_string(mode[0]);

    // Grid ends inside the frame, so the last cells and the positions past them are used too
    DplFrameOut flat = run_cal_frame(setup, cal_field(3, 2, 33, 0, false), tables, raw);
    expect_equal(ideal_mismatches(flat), 0, label + ": flat ideal grid in bank 0 gives the ideal Stokes codes");

    DplFrameOut bypass = run_cal_frame(setup, cal_field(33, 33, 32, 1, true), tables, raw);
    expect_equal(ideal_mismatches(bypass), 0, label + ": bypass over a garbage bank gives the ideal Stokes codes");

    DplFrameOut wrong_bank = run_cal_frame(setup, cal_field(3, 2, 33, 1, false), tables, raw);
    expect(ideal_mismatches(wrong_bank) > 0, label + ": the garbage bank 1 is used when CAL selects it");
  }
}

void test_cal_linear() {
  std::printf("calibration with linear knots\n");

  // Linear grid of 4 x 3 knots at spacing 40 in bank 1; every other knot of both banks is garbage
  Knot garbage{};
  garbage.fill(12345);
  DplTables tables;
  fill_bank(tables, 0, garbage);
  fill_bank(tables, 1, garbage);
  for (int ky = 0; ky < 3; ky++)
    for (int kx = 0; kx < 4; kx++) tables.cal[1][33 * ky + kx] = linear_knot(kx, ky);
  const uint32_t cal = cal_field(4, 3, 40, 1, false);

  // Worked by hand from the grid steps with R = 52429 and intensity codes 6000, 4000, 2000, 4000
  struct Point {
    uint32_t x, y;
    uint32_t sx, sy;
    int32_t m0, m6, m9;
    int32_t s0, s1, s2;
    const char* what;
  };
  const Point full[] = {
      {36, 20, 39, 21, 16774, -16541, 16608, 8143, 3981, 55, "lane 0, last pixel before knot column 1"},
      {37, 20, 40, 21, 16784, -16541, 16633, 8146, 3981, 61, "lane 1, on knot column 1"},
      {38, 20, 41, 21, 16794, -16541, 16658, 8150, 3981, 67, "lane 2, one past knot column 1"},
      {100, 50, 103, 51, 17414, -16766, 17683, 8377, 3953, 317, "inside cell (2, 1)"},
      {130, 90, 133, 91, 17584, -16984, 17600, 8439, 3927, 297, "past the last knot column and row"},
      {2, 84, 5, 85, 16434, -16984, 14725, 8018, 3927, -405, "past the last knot row, negative s2"},
      {2, 2, 5, 3, 16434, -16406, 16073, 8018, 3997, -76, "where the rounding term of the row step counts"},
  };
  const Point half[] = {
      {18, 10, 39, 21, 16774, -16541, 16608, 8143, 3981, 55, "block at sensor (39, 21)"},
      {19, 10, 41, 21, 16794, -16541, 16658, 8150, 3981, 67, "block at sensor (41, 21)"},
      {60, 30, 123, 61, 17584, -16841, 17933, 8439, 3944, 378, "past the last knot column"},
      {50, 45, 103, 91, 17414, -16984, 17175, 8377, 3927, 193, "past the last knot row"},
  };

  Setup setup;
  setup.width = 160;
  setup.height = 96;
  setup.x0 = 3;
  setup.y0 = 1;
  const uint32_t value[4] = {1500, 1000, 500, 1000};
  const DplCal::Matrix ideal = DplCal::ideal();

  for (bool half_resolution : {false, true}) {
    setup.demosaic = half_resolution ? DPL_FORMAT_DMS_SUPER : DPL_FORMAT_DMS_BILINEAR;
    setup.half = half_resolution;
    DplRegs regs = setup.regs();
    regs.set(DPL_CAL, cal);
    DplFrameOut frame = run_cal_frame(setup, cal, tables, scene(setup, value));

    const std::vector<Point> points = half_resolution ? std::vector<Point>(std::begin(half), std::end(half))
                                                      : std::vector<Point>(std::begin(full), std::end(full));
    for (const Point& point : points) {
      const std::string label = std::string(half_resolution ? "half" : "full") + " (" + std::to_string(point.x) +
                                "," + std::to_string(point.y) + ") " + point.what;

      // Matrix at the sensor position
      const DplCal::Matrix m = DplCal::matrix(regs, tables, point.sx, point.sy);
      expect_equal(m[0], point.m0, label + " M[0]");
      expect_equal(m[6], point.m6, label + " M[6]");
      expect_equal(m[9], point.m9, label + " M[9]");
      int others = 0;
      for (int c = 0; c < 12; c++)
        if (c != 0 && c != 6 && c != 9 && m[c] != ideal[c]) others++;
      expect_equal(others, 0, label + " flat coefficients stay ideal");

      // Stokes codes of the output pixel
      const DplPixel& p = at(frame, point.x, point.y);
      expect(pixel_is(p, 6000, 4000, 2000, 4000), label + " intensity codes");
      expect_equal(p.s0, point.s0, label + " s0");
      expect_equal(p.s1, point.s1, label + " s1");
      expect_equal(p.s2, point.s2, label + " s2");
    }

    // Pad pixels stay zero under a grid
    const DplPixel& pad = at(frame, frame.wout - 1, frame.hout - 1);
    expect(pad.pad && pad.s0 == 0 && pad.s1 == 0 && pad.s2 == 0,
           std::string(half_resolution ? "half" : "full") + " pad pixel gives zero Stokes codes");
  }
}

// Edge window from a function of the offsets, with no saturated pixel
template <typename F>
DplEdgeWindow edge_window(F value_of) {
  DplEdgeWindow window;
  for (int j = -2; j <= 2; j++)
    for (int i = -2; i <= 2; i++) window.value[j + 2][i + 2] = value_of(i, j);
  return window;
}

bool codes_are(const std::array<int32_t, 4>& code, int32_t i0, int32_t i45, int32_t i90, int32_t i135) {
  return code[0] == i0 && code[1] == i45 && code[2] == i90 && code[3] == i135;
}

DplFrameOut run_edge_frame(Setup setup, const std::vector<uint16_t>& raw, uint32_t ratio = 0x18) {
  setup.demosaic = DPL_FORMAT_DMS_EDGE;
  DplRegs regs = setup.regs();
  regs.set(DPL_DMS_RATIO, ratio);
  DplModel model;
  model.set_next_config(regs, DplTables());
  model.set_enable(true);
  push_lines(model, raw, setup.width, 0, setup.height, true);
  DplFrameOut frame;
  expect(model.pop_frame(frame), "an edge-mode frame is produced");
  return frame;
}

// Reset layout: 90 at (even, even), 45 at (odd, even), 135 at (even, odd), 0 at (odd, odd)
void test_edge() {
  std::printf("edge demosaic\n");
  const DplEdgeOrientations order;  // own I0, h I45, v I90, d I135

  // Vertical edge between columns 19 and 20: pixel (19, 4) is 45 and goes vertical
  Setup setup;
  std::vector<uint16_t> raw(setup.width * setup.height);
  for (uint32_t y = 0; y < setup.height; y++)
    for (uint32_t x = 0; x < setup.width; x++) raw[y * setup.width + x] = x < 20 ? 1000 : 3000;
  raw[5 * 64 + 21] = 5000;
  DplFrameOut frame = run_edge_frame(setup, raw);
  expect(pixel_is(at(frame, 19, 4), 4000, 4000, 6000, 6000) && !at(frame, 19, 4).sat,
         "vertical edge: E_h 6000, E_v 4000, E_d 6000, saturated (2, 1) not used");

  // Horizontal edge between rows 3 and 4: pixel (10, 3) is 135 and goes horizontal
  for (uint32_t y = 0; y < setup.height; y++)
    for (uint32_t x = 0; x < setup.width; x++) raw[y * setup.width + x] = y < 4 ? 1000 : 3000;
  raw[5 * 64 + 12] = 5000;
  frame = run_edge_frame(setup, raw);
  expect(pixel_is(at(frame, 10, 3), 4000, 6000, 6000, 4000) && !at(frame, 10, 3).sat,
         "horizontal edge: E_v 6000, E_d 6000, saturated corner (2, 2) not used");

  // A saturated (2, 1) enters Q_v and the flag in the horizontal direction
  raw[4 * 64 + 12] = 5000;
  frame = run_edge_frame(setup, raw);
  expect(pixel_is(at(frame, 10, 3), 4000, 5453, 6000, 4000) && at(frame, 10, 3).sat,
         "horizontal edge with saturated (2, 1): E_d 6000 - 547");

  // Flat region: both gradients zero, so bilinear at any ratio
  const uint32_t level[4] = {700, 1100, 1900, 2300};
  raw = scene(setup, level);
  for (uint32_t ratio : {0u, 16u, 24u, 255u}) {
    frame = run_edge_frame(setup, raw, ratio);
    setup.demosaic = DPL_FORMAT_DMS_BILINEAR;
    const DplFrameOut reference = run_frame(setup, raw);
    int wrong = 0;
    for (size_t p = 0; p < frame.pixels.size(); p++) wrong += frame.pixels[p].intensity == reference.pixels[p].intensity ? 0 : 1;
    expect_equal(wrong, 0, "flat region at ratio " + std::to_string(ratio) + " equals bilinear");
    expect(pixel_is(at(frame, 7, 5), 2800, 4400, 7600, 9200), "flat region codes are four times the levels");
  }

  // Left border: columns 0 to 2 are 1000, 1300, 1100, so P(-1) = P(1) and P(-2) = P(2)
  const uint32_t columns[3] = {1000, 1300, 1100};
  for (uint32_t y = 0; y < setup.height; y++)
    for (uint32_t x = 0; x < setup.width; x++) raw[y * setup.width + x] = x < 3 ? columns[x] : 500;
  frame = run_edge_frame(setup, raw);
  expect(pixel_is(at(frame, 0, 2), 5000, 5000, 4000, 4000), "mirrored left border: vertical, E_h 5000");

  // One real column (x0 = 63): odd offsets are zero, even ones the pixel's own column
  setup = Setup();
  setup.x0 = 63;
  for (uint32_t y = 0; y < setup.height; y++)
    for (uint32_t x = 0; x < setup.width; x++) raw[y * setup.width + x] = y < 4 ? 1000 : 3000;
  frame = run_edge_frame(setup, raw);
  expect(pixel_is(at(frame, 0, 3), 4000, 6000, 0, 0), "one real column: horizontal, E_d clamps at 0");
  expect(at(frame, 1, 3).pad && pixel_is(at(frame, 0, 1), 4000, 4000, 0, 0),
         "one real column: a flat row falls back with zero odd neighbors");

  // Ratio test on the window: GH 10, GV 100
  DplEdgeWindow window = edge_window([](int i, int j) {
    if (j == 0) return i == 1 ? 10 : 0;
    if (i == 0) return j == -1 ? 100 : 0;
    return 0;
  });
  expect(DplEdge::demosaic(window, order, 255).direction == DplEdgeDirection::fallback, "R 255: 1600 <= 2550 falls back");
  expect(DplEdge::demosaic(window, order, 160).direction == DplEdgeDirection::fallback, "R 160: 1600 <= 1600 falls back");
  expect(DplEdge::demosaic(window, order, 159).direction == DplEdgeDirection::horizontal, "R 159: 1600 > 1590 goes horizontal");
  expect(DplEdge::demosaic(window, order, 0).direction == DplEdgeDirection::horizontal, "R 0 never falls back on a gradient");
  const DplEdgeWindow flat = edge_window([](int, int) { return 300; });
  expect(DplEdge::demosaic(flat, order, 0).direction == DplEdgeDirection::fallback, "R 0: two zero gradients fall back");
  expect(codes_are(DplEdge::demosaic(window, order, 255).code, 0, 20, 200, 0), "R 255 fall-back gives bilinear codes");
  DplEdgeResult result = DplEdge::demosaic(window, order, 0);
  expect(codes_are(result.code, 0, 20, 200, 100), "R 0: E_h 20, E_v 200, E_d 200 + floor(-199 / 2)");

  // Equal gradients below unity ratio go horizontal
  window = edge_window([](int i, int j) {
    if (j == 0) return i == 1 ? 10 : 0;
    if (i == 0) return j == -1 ? 10 : 0;
    return (i == 2 && j == -1) ? 2 : 0;
  });
  result = DplEdge::demosaic(window, order, 15);
  expect(result.direction == DplEdgeDirection::horizontal && codes_are(result.code, 0, 20, 20, 9),
         "R 15, GH = GV = 10: horizontal, E_d 20 + floor(-21 / 2)");

  // Diagonal rounding: floor((2D - Q_v + 1) / 2) with Q_v 200 and 201, D 3
  window = edge_window([](int i, int j) { return (i == 0 && j == -1) ? 100 : (i == 1 && j == -1) ? 3 : 0; });
  result = DplEdge::demosaic(window, order, 24);
  expect(result.direction == DplEdgeDirection::horizontal && codes_are(result.code, 0, 0, 200, 103),
         "E_d 200 + floor(-193 / 2) = 103");
  window.value[1][4] = 1;
  result = DplEdge::demosaic(window, order, 24);
  expect(codes_are(result.code, 0, 0, 200, 103), "E_d 200 + floor(-194 / 2): the half -97.5 rounds up");
  window.value[1][4] = 0;
  window.value[3][3] = 1;
  result = DplEdge::demosaic(window, order, 24);
  expect(codes_are(result.code, 0, 0, 200, 104), "E_d 200 + floor(-191 / 2) = 104");

  // Upper clamp: E_h = 2 * 8190 + 8190 = 24570
  window = edge_window([](int i, int j) { return (j == 0 && i != -2 && i != 2) || i == 0 ? 4095 : 0; });
  result = DplEdge::demosaic(window, order, 24);
  expect(result.direction == DplEdgeDirection::vertical && codes_are(result.code, 16380, 16383, 16380, 16380),
         "E_h clamps at 16383, and E_d takes E_h before the clamp");

  // Saturation sets: (2, 1) in horizontal only, (1, 2) in vertical only, (2, 0) always, (2, 2) never
  const DplEdgeWindow horizontal = edge_window([](int i, int j) { return (i == 0 && j == -1) ? 100 : 0; });
  const DplEdgeWindow vertical = edge_window([](int i, int j) { return (i == -1 && j == 0) ? 100 : 0; });
  struct SatCase {
    int i, j;
    bool fallback, horizontal, vertical;
  };
  const SatCase sat_cases[] = {{2, 1, false, true, false}, {1, 2, false, false, true}, {2, 0, true, true, true},
                               {0, -2, true, true, true},  {-2, -2, false, false, false}, {-1, 1, true, true, true},
                               {-2, -1, false, true, false}};
  for (const SatCase& c : sat_cases) {
    const std::string where = "(" + std::to_string(c.i) + ", " + std::to_string(c.j) + ")";
    DplEdgeWindow marked = flat;
    marked.sat[c.j + 2][c.i + 2] = true;
    expect_equal(DplEdge::demosaic(marked, order, 24).sat, c.fallback, "fall-back uses " + where);
    marked = horizontal;
    marked.sat[c.j + 2][c.i + 2] = true;
    expect_equal(DplEdge::demosaic(marked, order, 24).sat, c.horizontal, "horizontal uses " + where);
    marked = vertical;
    marked.sat[c.j + 2][c.i + 2] = true;
    expect_equal(DplEdge::demosaic(marked, order, 24).sat, c.vertical, "vertical uses " + where);
  }
}

uint32_t rgb_of(uint32_t red, uint32_t green, uint32_t blue) { return (red << 16) | (green << 8) | blue; }

// Tone banks: bank 0 gives 200 at index 250, bank 1 gives 50
void test_rgb() {
  std::printf("color map\n");
  DplTables tables;
  for (int i = 0; i < 256; i++) {
    tables.tone[0][i] = static_cast<uint8_t>(i);
    tables.tone[1][i] = static_cast<uint8_t>(255 - i);
  }
  tables.tone[0][250] = 200;
  tables.tone[1][250] = 50;
  auto map_regs = [](uint32_t gain, uint32_t shift, uint32_t bank) {
    DplRegs regs = DplRegs::reset_values();
    regs.set(DPL_MAP, gain | (shift << DPL_MAP_SHIFT_SHIFT) | (bank ? DPL_MAP_TONE_BANK : 0));
    return regs;
  };
  auto rgb = [&](const DplPixel& pixel, const DplRegs& regs) { return DplModel::encode(DPL_FMT_RGB, pixel, regs, tables); };
  auto accepts = [&](const DplPixel& pixel, uint32_t observed, const DplRegs& regs) {
    std::string why;
    const bool ok = DplModel::check(DPL_FMT_RGB, pixel, observed, regs, tables, &why);
    if (!ok && why.empty()) std::printf("  FAIL check() gave no reason\n");
    return ok;
  };

  // s0 1000 >> 2 = 250, DoLP 0.5, gain 2.0 saturates fully
  const DplRegs full = map_regs(32, 2, 0);
  const DplPixel red = stokes(1000, 500, 0);
  const DplPixel yellow_green = stokes(1000, 0, 500);
  const DplPixel green = stokes(1000, -250, 433);
  const DplPixel blue = stokes(1000, -250, -433);
  const DplPixel magenta = stokes(1000, 250, -433);
  expect_equal(DplModel::bytes_per_pixel(DPL_FMT_RGB), 4, "RGB is four bytes");
  expect_equal(rgb(red, full), rgb_of(200, 0, 0), "AoLP 0: red");
  expect_equal(rgb(yellow_green, full), rgb_of(100, 200, 0), "AoLP 45: hue 90, X = C / 2");
  expect_equal(rgb(green, full), rgb_of(0, 200, 0), "AoLP 60: green");
  expect_equal(rgb(blue, full), rgb_of(0, 0, 200), "AoLP 120: blue");
  expect_equal(rgb(magenta, full), rgb_of(200, 0, 200), "AoLP 150: magenta");

  // Saturation from the gain, clamped at 1
  expect_equal(rgb(red, map_regs(16, 2, 0)), rgb_of(200, 100, 100), "gain 1.0: S 0.5");
  expect_equal(rgb(red, map_regs(255, 2, 0)), rgb_of(200, 0, 0), "gain 15.94: S clamps at 1");
  expect_equal(rgb(red, map_regs(0, 2, 0)), rgb_of(200, 200, 200), "gain 0: S 0 gives gray");
  expect_equal(rgb(red, map_regs(8, 2, 0)), rgb_of(200, 150, 150), "gain 0.5: S 0.25");

  // Value from the tone table: shift, bank, clamp at 255 and non-positive s0
  expect_equal(rgb(red, map_regs(32, 2, 1)), rgb_of(50, 0, 0), "tone bank 1");
  expect_equal(rgb(red, map_regs(32, 0, 0)), rgb_of(255, 0, 0), "index clamps at 255");
  expect_equal(rgb(red, map_regs(32, 3, 0)), rgb_of(125, 0, 0), "shift 3: index 125");
  const DplPixel dark = stokes(3, 1, 0);
  expect_equal(rgb(dark, map_regs(32, 2, 0)), rgb_of(0, 0, 0), "V 0: black");

  // Flags: saturated, clamped, below floor, pad
  DplPixel flagged = red;
  flagged.sat = true;
  expect_equal(rgb(flagged, full), DPL_RGB_FLAG_SAT | rgb_of(200, 0, 0), "saturated flag");
  const DplPixel clamped = stokes(1000, 1200, 0);
  expect_equal(rgb(clamped, map_regs(8, 2, 0)), DPL_RGB_FLAG_CLAMP | rgb_of(200, 100, 100),
               "clamp flag, DoLP taken as 1");
  const DplPixel below = stokes(1000, 500, 0, 1000);
  expect_equal(rgb(below, full), DPL_RGB_FLAG_FLOOR | rgb_of(200, 200, 200), "below floor: gray of the value");
  const DplPixel negative = stokes(-40, 30, 0);
  expect_equal(rgb(negative, map_regs(32, 2, 1)), DPL_RGB_FLAG_FLOOR | rgb_of(255, 255, 255),
               "negative s0: index 0 of bank 1");
  DplPixel pad;
  pad.pad = true;
  expect_equal(rgb(pad, full), DPL_RGB_FLAG_PAD, "pad pixel is 0 with the pad flag");

  // Tolerance 2 + ceil(GAIN / 64): gain 32 allows 3, gain 65 allows 4, gain 0 allows 2
  expect(accepts(red, rgb_of(203, 3, 0), full), "gain 32: 3 codes accepted");
  expect(!accepts(red, rgb_of(196, 0, 0), full), "gain 32: 4 codes rejected");
  expect(accepts(red, rgb_of(200, 0, 4), map_regs(65, 2, 0)), "gain 65: 4 codes accepted");
  expect(!accepts(red, rgb_of(200, 0, 5), map_regs(65, 2, 0)), "gain 65: 5 codes rejected");
  expect(accepts(red, rgb_of(202, 198, 202), map_regs(0, 2, 0)), "gain 0: 2 codes accepted");
  expect(!accepts(red, rgb_of(200, 197, 200), map_regs(0, 2, 0)), "gain 0: 3 codes rejected");
  expect(accepts(red, rgb_of(194, 6, 6), map_regs(255, 2, 0)), "gain 255: 6 codes accepted");

  // Exact parts: flags, pad, gray below the floor, bits 31:28
  expect(!accepts(red, DPL_RGB_FLAG_SAT | rgb_of(200, 0, 0), full), "a wrong flag is rejected");
  expect(!accepts(pad, 0, full), "pad without its flag is rejected");
  expect(!accepts(pad, DPL_RGB_FLAG_PAD | 1u, full), "pad with a color is rejected");
  expect(!accepts(below, DPL_RGB_FLAG_FLOOR | rgb_of(201, 200, 200), full), "below-floor gray is exact");
  expect(!accepts(red, 0x10000000u | rgb_of(200, 0, 0), full), "bits 31:28 must be zero");
  DplPixel near_one = stokes(100000, 100020, 0);
  expect(DplModel::clamp_may_differ(near_one), "DoLP 1.0002 is inside the clamp band");
  expect(accepts(near_one, rgb(near_one, full) & ~DPL_RGB_FLAG_CLAMP, full) &&
             accepts(near_one, rgb(near_one, full) | DPL_RGB_FLAG_CLAMP, full),
         "clamp flag may differ inside the band");
}

// Defect correction, read back through full-resolution superpixel at 12 bits

uint32_t defect_entry(uint32_t x, uint32_t y) { return x | (y << DPL_DEFECT_Y_SHIFT); }

struct DefectCase {
  Setup setup;
  DplTables tables;
  std::vector<uint16_t> raw;
  uint32_t bank = 0;

  explicit DefectCase(uint32_t level = 1000) {
    setup.demosaic = DPL_FORMAT_DMS_SUPER;
    uint32_t uniform[4] = {level, level, level, level};
    raw = scene(setup, uniform);
  }

  void set(uint32_t x, uint32_t y, uint16_t code) { raw[y * setup.width + x] = code; }

  void list(const std::vector<uint32_t>& entries, uint32_t bank = 0) {
    for (size_t k = 0; k < entries.size(); k++) tables.defect[bank][k] = entries[k];
  }

  DplFrameOut run(uint32_t count, bool static_en, bool dynamic_en, uint32_t hot = 4095, uint32_t cold = 4095) {
    DplRegs regs = setup.regs();
    regs.set(DPL_DPC, (static_en ? DPL_DPC_STATIC_EN : 0) | (dynamic_en ? DPL_DPC_DYNAMIC_EN : 0) |
                          (bank ? DPL_DPC_BANK : 0) | (count << DPL_DPC_COUNT_SHIFT));
    regs.set(DPL_DPC_THRESH, (hot << DPL_DPC_HOT_SHIFT) | (cold << DPL_DPC_COLD_SHIFT));
    DplModel model;
    model.set_next_config(regs, tables);
    model.set_enable(true);
    push_lines(model, raw, setup.width, 0, setup.height, true);
    DplFrameOut frame;
    expect(model.pop_frame(frame), "defect frame produced");
    return frame;
  }

  // Corrected 12-bit value of output pixel (x, y)
  int32_t value(const DplFrameOut& frame, uint32_t x, uint32_t y) const {
    return at(frame, x, y).intensity[setup.orientation(x + setup.x0, y + setup.y0)] / 4;
  }
};

// Set the eight same-orientation neighbors of (x, y), row by row
void set_ring(DefectCase& c, uint32_t x, uint32_t y, const int32_t ring[8]) {
  int k = 0;
  for (int dy = -2; dy <= 2; dy += 2)
    for (int dx = -2; dx <= 2; dx += 2)
      if (dx != 0 || dy != 0) c.set(x + dx, y + dy, static_cast<uint16_t>(ring[k++]));
}

void test_defects() {
  std::printf("defect correction\n");
  DplFrameOut frame;

  std::printf("  median of eight\n");
  expect_equal(DplDpc::median({5, 1, 4, 2, 8, 7, 3, 6}), 4, "median of 1..8 rounds 4.5 down");
  expect_equal(DplDpc::median({9, 9, 9, 9, 0, 0, 0, 0}), 4, "median of four 0 and four 9");
  expect_equal(DplDpc::median({4095, 4095, 4095, 4095, 4095, 4095, 4095, 4094}), 4095, "median at full scale");
  {
    DefectCase c;
    const int32_t ring[8] = {100, 700, 300, 900, 200, 800, 401, 600};
    set_ring(c, 10, 4, ring);
    c.set(10, 4, 3000);
    c.list({defect_entry(10, 4)});
    frame = c.run(1, true, false);
    expect_equal(c.value(frame, 10, 4), 500, "listed pixel takes floor((401 + 600) / 2)");
    expect_equal(c.value(frame, 11, 4), 1000, "other orientation unchanged");
    expect(!at(frame, 10, 4).sat, "no saturated neighbor, no flag");
    frame = c.run(1, false, false);
    expect_equal(c.value(frame, 10, 4), 3000, "both enables off: listed pixel passes");
    frame = c.run(1, false, true);
    expect_equal(c.value(frame, 10, 4), 3000, "dynamic only: 3000 over a 900 maximum is not hot at 4095");
  }

  std::printf("  hot and cold thresholds\n");
  {
    const int32_t ring[8] = {990, 995, 1000, 1000, 1002, 1005, 1008, 1010};
    const struct {
      uint16_t code;
      int32_t expected;
      const char* what;
    } cases[] = {
        {1110, 1110, "hot: 100 over the maximum at HOT 100 stays"},
        {1111, 1001, "hot: 101 over the maximum is replaced"},
        {940, 940, "cold: 50 under the minimum at COLD 50 stays"},
        {939, 1001, "cold: 51 under the minimum is replaced"},
    };
    for (const auto& test : cases) {
      DefectCase c;
      set_ring(c, 20, 4, ring);
      c.set(20, 4, test.code);
      frame = c.run(0, false, true, 100, 50);
      expect_equal(c.value(frame, 20, 4), test.expected, test.what);
      frame = c.run(0, true, false, 100, 50);
      expect_equal(c.value(frame, 20, 4), test.code, std::string("static only: ") + test.what);
    }
    DefectCase c;
    c.set(20, 4, 4095);
    frame = c.run(0, false, true, 0, 0);
    expect(c.value(frame, 20, 4) == 4095 && at(frame, 20, 4).sat, "saturated pixel is never hot");
    c.set(20, 4, 0);
    frame = c.run(0, false, true);
    expect_equal(c.value(frame, 20, 4), 0, "reset thresholds: nothing is cold");
  }

  std::printf("  saturated pixels beside defects\n");
  {
    DefectCase c;
    const int32_t ring[8] = {1000, 1000, 1000, 1000, 5000, 1000, 1000, 1000};
    set_ring(c, 10, 4, ring);
    c.set(10, 4, 0);
    c.list({defect_entry(10, 4)});
    frame = c.run(1, true, false);
    expect(c.value(frame, 10, 4) == 1000 && at(frame, 10, 4).sat, "saturated neighbor enters the median and the flag");

    DefectCase d;
    d.set(11, 4, 4095);
    d.set(10, 5, 6000);
    d.set(10, 4, 4095);
    d.list({defect_entry(10, 4)});
    frame = d.run(1, true, true, 0, 0);
    expect_equal(d.value(frame, 10, 4), 1000, "saturated listed pixel is replaced");
    expect(d.value(frame, 11, 4) == 4095 && d.value(frame, 10, 5) == 4095, "unlisted saturated pixels stay");
    expect(at(frame, 10, 4).sat, "block keeps the flags of its other saturated pixels");

    DefectCase e;
    e.set(30, 4, 4095);
    e.set(31, 4, 4095);
    e.list({defect_entry(30, 4)});
    frame = e.run(1, true, false);
    expect(e.value(frame, 30, 4) == 1000 && e.value(frame, 31, 4) == 4095,
           "listed pixel beside a saturated one of another orientation");
    e.set(31, 4, 1000);
    frame = e.run(1, true, false);
    expect(!at(frame, 30, 4).sat, "replaced saturated pixel drops its own flag");
  }

  std::printf("  frame and ROI edges\n");
  {
    DefectCase c;
    c.set(2, 0, 100);
    c.set(0, 2, 200);
    c.set(2, 2, 300);
    c.set(0, 0, 3000);
    c.set(63, 7, 3000);
    c.set(61, 7, 3500);
    c.list({defect_entry(0, 0), defect_entry(63, 7)});
    frame = c.run(2, true, false);
    expect_equal(c.value(frame, 0, 0), 250, "corner (0, 0): mirrored neighbors 100, 200, 300 x 4");
    expect_equal(c.value(frame, 63, 7), 1000, "corner (63, 7): mirrored neighbors");

    DefectCase r;
    r.setup.x0 = 1;
    r.setup.y0 = 1;
    r.set(61, 5, 100);
    r.set(63, 5, 200);
    r.set(61, 7, 300);
    r.set(63, 7, 3000);
    r.set(1, 1, 0);
    r.list({defect_entry(1, 1), defect_entry(63, 7)});
    frame = r.run(2, true, false);
    expect_equal(r.value(frame, 62, 6), 150, "last real pixel of the ROI: 100 x 4, 200 x 2, 300 x 2");
    expect_equal(r.value(frame, 0, 0), 1000, "first real pixel of the ROI");
    expect(at(frame, 63, 6).pad && at(frame, 0, 7).pad, "crop pads stay pad");

    DefectCase n;
    n.setup.x0 = 62;
    n.set(62, 2, 100);
    n.set(62, 6, 300);
    n.set(62, 4, 4000);
    frame = n.run(0, false, true, 0, 0);
    expect_equal(n.value(frame, 0, 4), 4000, "two real columns: the pixel is its own neighbor, never hot");
    n.list({defect_entry(62, 4)});
    frame = n.run(1, true, false);
    expect_equal(n.value(frame, 0, 4), 300, "two real columns: listed pixel takes a median with itself");
  }

  std::printf("  adjacent defects\n");
  {
    DefectCase c;
    for (uint32_t x : {8u, 10u, 12u}) c.set(x, 2, 3000);
    c.set(8, 4, 3000);
    c.set(10, 4, 3000);
    c.list({defect_entry(8, 2), defect_entry(10, 2), defect_entry(12, 2), defect_entry(8, 4), defect_entry(10, 4)});
    frame = c.run(5, true, false);
    expect_equal(c.value(frame, 10, 4), 2000, "neighbors keep their uncorrected 3000");
    expect_equal(c.value(frame, 10, 2), 2000, "(10, 2) also sees four uncorrected neighbors");
    expect_equal(c.value(frame, 12, 2), 1000, "(12, 2) sees two");

    DefectCase d;
    for (uint32_t x = 8; x < 12; x++) d.set(x, 4, static_cast<uint16_t>(3000 + x));
    d.list({defect_entry(8, 4), defect_entry(9, 4), defect_entry(10, 4), defect_entry(11, 4), defect_entry(12, 4)});
    d.set(12, 4, 3012);
    frame = d.run(5, true, false);
    bool all = true;
    for (uint32_t x = 8; x <= 12; x++) all = all && d.value(frame, x, 4) == 1000;
    expect(all, "four defects in one beat and one in the next are all replaced");
  }

  std::printf("  list walk\n");
  {
    DefectCase c;
    for (uint32_t x = 8; x < 12; x++) c.set(x, 4, 3000);
    c.list({defect_entry(8, 4), defect_entry(8, 4), defect_entry(9, 4), defect_entry(10, 4), defect_entry(11, 4)});
    frame = c.run(5, true, false);
    expect(c.value(frame, 8, 4) == 1000 && c.value(frame, 10, 4) == 1000, "equal entries both taken in one beat");
    expect_equal(c.value(frame, 11, 4), 3000, "fifth entry of a beat is taken behind the walk");

    DefectCase u;
    u.set(20, 5, 3000);
    u.set(20, 2, 3000);
    u.set(40, 6, 3000);
    u.list({defect_entry(20, 5), defect_entry(20, 2), defect_entry(40, 6)});
    frame = u.run(3, true, false);
    expect_equal(u.value(frame, 20, 5), 1000, "unsorted: the first entry is marked");
    expect_equal(u.value(frame, 20, 2), 3000, "unsorted: an entry held back past its beat is lost");
    expect_equal(u.value(frame, 40, 6), 1000, "unsorted: later entries resume");

    DefectCase o;
    o.set(20, 2, 3000);
    o.set(30, 2, 3000);
    o.list({defect_entry(20, 2), defect_entry(30, 2), defect_entry(40, 6)});
    o.list({defect_entry(20, 2)});
    frame = o.run(0, true, false);
    expect_equal(o.value(frame, 20, 2), 3000, "COUNT 0 takes no entry");
    o.bank = 1;
    frame = o.run(2, true, false);
    expect_equal(o.value(frame, 20, 2), 3000, "BANK 1 holds no list");
    o.bank = 0;
    frame = o.run(2, true, false);
    expect(o.value(frame, 20, 2) == 1000 && o.value(frame, 30, 2) == 1000,
           "COUNT beyond the new list uses the entry left from the earlier one");
    o.tables.defect[0][1] = defect_entry(10, 1);
    frame = o.run(2, true, false);
    expect_equal(o.value(frame, 30, 2), 3000, "a stale entry behind the walk marks nothing");

    std::vector<uint32_t> list(4096);
    for (uint32_t k = 0; k < 4096; k++) list[k] = defect_entry(k % 64, k / 64);
    const std::vector<uint8_t> full = DplDpc::walk(list, 4096, 64, 80);
    const std::vector<uint8_t> beyond = DplDpc::walk(list, 5000, 64, 80);
    const std::vector<uint8_t> short_list = DplDpc::walk(list, 4095, 64, 80);
    expect(full[63 * 64 + 63] == 1 && full[64 * 64] == 0, "4,096 sorted entries all marked");
    expect(full == beyond, "COUNT above 4,096 acts as 4,096");
    expect(short_list[63 * 64 + 63] == 0 && short_list[63 * 64 + 62] == 1, "COUNT 4,095 leaves the last entry");
    expect_equal(DplDpcSetup::from_regs([] {
                   DplRegs r = DplRegs::reset_values();
                   r.set(DPL_DPC, DPL_DPC_COUNT_MASK);
                   return r;
                 }()).count, 4096, "COUNT 8,191 is limited to 4,096");

    std::vector<uint32_t> ahead = {defect_entry(5, 0), defect_entry(6, 0), defect_entry(7, 0), defect_entry(8, 0),
                                   defect_entry(1, 1), defect_entry(70, 1), defect_entry(2, 2)};
    const std::vector<uint8_t> walked = DplDpc::walk(ahead, 7, 64, 8);
    expect(walked[5] == 1 && walked[8] == 1 && walked[1 * 64 + 1] == 1, "rows from 0 are walked at their own beats");
    expect(walked[2 * 64 + 2] == 1, "an entry past the width is taken behind the walk at the next row");
  }

  std::printf("  list under an ROI\n");
  {
    // Fill the dropped rows with entries, then defects in the first beats of row y0
    DefectCase c;
    c.setup.x0 = 1;
    c.setup.y0 = 2;
    std::vector<uint32_t> entries;
    for (uint32_t x = 0; x < 64; x += 2) entries.push_back(defect_entry(x, 1));
    for (uint32_t x = 0; x < 6; x++) {
      entries.push_back(defect_entry(x, 2));
      c.set(x, 2, 3000);
    }
    entries.push_back(defect_entry(9, 6));
    c.set(9, 6, 3000);
    c.list(entries);
    frame = c.run(static_cast<uint32_t>(entries.size()), true, false);
    bool all = true;
    for (uint32_t x = 0; x < 5; x++) all = all && c.value(frame, x, 0) == 1000;
    expect(all, "defects in the first beats of row y0 marked after a full dropped row");
    expect_equal(c.value(frame, 8, 4), 1000, "later entries keep their beat");

    // Sixteen equal entries on the last beat of dropped row 0 hold the walk back into row y0
    DefectCase d;
    d.setup.y0 = 1;
    std::vector<uint32_t> crowded(16, defect_entry(60, 0));
    crowded.push_back(defect_entry(1, 1));
    crowded.push_back(defect_entry(20, 1));
    d.set(1, 1, 3000);
    d.set(20, 1, 3000);
    d.list(crowded);
    frame = d.run(static_cast<uint32_t>(crowded.size()), true, false);
    expect_equal(d.value(frame, 1, 0), 3000, "an entry held back past its beat is taken behind the walk");
    expect_equal(d.value(frame, 20, 0), 1000, "the walk catches up at a later beat");
  }

  std::printf("  padded pixels\n");
  {
    DefectCase c;
    c.set(6, 2, 3000);
    c.set(10, 2, 3000);
    c.set(20, 2, 3000);
    c.set(6, 6, 3000);
    c.set(14, 6, 3000);
    c.list({defect_entry(6, 2), defect_entry(10, 2), defect_entry(20, 2), defect_entry(40, 4), defect_entry(6, 6),
            defect_entry(14, 6)});
    DplRegs regs = c.setup.regs();
    regs.set(DPL_DPC, DPL_DPC_STATIC_EN | DPL_DPC_DYNAMIC_EN | (6u << DPL_DPC_COUNT_SHIFT));
    regs.set(DPL_DPC_THRESH, 0);
    DplModel model;
    model.set_next_config(regs, c.tables);
    model.set_enable(true);
    push_lines(model, c.raw, 64, 0, 4, true);
    for (uint32_t b = 0; b < 3; b++) model.push_beat(beat_of(c.raw, 64, 4, b, false, b == 2));
    push_lines(model, c.raw, 64, 5, 8, false);
    expect(model.pop_frame(frame), "frame with a short line");
    expect(at(frame, 12, 4).pad && at(frame, 40, 4).pad, "line 4 padded from pixel 12");
    expect_equal(c.value(frame, 6, 2), 1000, "real neighbors only: replaced");
    expect_equal(c.value(frame, 10, 2), 3000, "a padded neighbor blocks the correction");
    expect_equal(c.value(frame, 20, 2), 3000, "padded neighbor blocks a listed pixel too");
    expect_equal(c.value(frame, 6, 6), 1000, "listed pixel below real pixels of the short line");
    expect_equal(c.value(frame, 14, 6), 3000, "listed pixel below padded pixels is not corrected");
  }
}

}  // namespace

void test_table_banks() {
  std::printf("table writes and banks\n");
  DplModel model;

  // Before the first frame every write goes to bank 1
  expect_equal(model.table_bank(DPL_CAL_WIN), 1, "grid bank before any frame");
  expect_equal(model.table_bank(DPL_DEFECT_ENTRY(7)), 1, "defect bank before any frame");
  expect_equal(model.table_bank(DPL_TONE_ENTRY(5)), 1, "tone bank before any frame");
  model.write_table(DPL_TONE_ENTRY(5), 0x1A7);
  model.write_table(DPL_DEFECT_ENTRY(7), 0x12345);
  expect_equal(model.tables().tone[1][5], 0xA7, "tone entry keeps bits 7:0");
  expect_equal(model.tables().tone[0][5], 0, "tone bank 0 untouched");
  expect_equal(model.tables().defect[1][7], 0x12345, "defect entry in bank 1");

  // A frame that selects grid bank 1, defect bank 0 and tone bank 1 steers writes to the others
  Setup setup;
  DplRegs regs = setup.regs();
  regs.set(DPL_CAL, regs.get(DPL_CAL) | DPL_CAL_BANK);
  regs.set(DPL_MAP, regs.get(DPL_MAP) | DPL_MAP_TONE_BANK);
  model.set_next_regs(regs);
  model.set_enable(true);
  model.push_beat(filler(true));
  expect_equal(model.table_bank(DPL_CAL_WORD(2, 1, 5)), 0, "grid bank while the frame uses bank 1");
  expect_equal(model.table_bank(DPL_DEFECT_WIN), 1, "defect bank while the frame uses bank 0");
  expect_equal(model.table_bank(DPL_TONE_WIN), 0, "tone bank while the frame uses bank 1");

  // Words 0 to 4 are staged and word 5 stores the knot
  for (uint32_t w = 0; w < DPL_CAL_WORDS - 1; w++) model.write_table(DPL_CAL_WORD(2, 1, w), (2 * w + 1) << 16 | (2 * w));
  expect_equal(model.tables().cal[0][35][0] | model.tables().cal[0][35][9], 0, "staged words store nothing");
  model.write_table(DPL_CAL_WORD(2, 1, 5), 0xC000u << 16 | 10);
  expect_equal(model.tables().cal[0][35][9], 9, "coefficient 9 stored with word 5");
  expect_equal(model.tables().cal[0][35][10], 10, "coefficient 10 of word 5");
  expect_equal(model.tables().cal[0][35][11], -16384, "coefficient 11 is signed");
  expect_equal(model.tables().cal[1][35][11], 0, "grid bank 1 untouched");

  // The next frame carries the tables as they stood at its start of frame
  const uint32_t beats = setup.width / 4;
  auto finish_frame = [&]() {
    for (uint32_t b = 1; b < beats; b++) model.push_beat(filler(false, b == beats - 1));
    push_filler_lines(model, setup.height - 1, beats);
  };
  finish_frame();
  model.push_beat(filler(true));
  finish_frame();
  DplFrameOut frame;
  expect(model.pop_frame(frame) && model.pop_frame(frame), "two frames produced");
  expect_equal(frame.tables.cal[0][35][10], 10, "second frame sees the stored knot");
  expect_equal(model.err_bits(), 0, "no geometry error");

  // A dropped write stores nothing and records TABLE_BUSY with the frame accepted last
  const uint32_t bank = model.table_bank(DPL_TONE_ENTRY(9));
  const uint8_t before = model.tables().tone[bank][9];
  model.reject_table_write();
  expect_equal(model.tables().tone[bank][9], before, "a dropped tone write leaves the bank");
  expect_equal(model.err_bits(), DPL_ERR_TABLE_BUSY, "ERR.TABLE_BUSY set");
  expect_equal(model.err_first(), 9 | (2 << 16), "ERR_FIRST code 9 of frame 2");
  model.clear_err(DPL_ERR_TABLE_BUSY);
  expect_equal(model.err_bits(), 0, "W1C clears TABLE_BUSY");

  // A pending commit of grid bank 0 steers writes to bank 1 before its frame is accepted
  DplRegs swapped = regs;
  swapped.set(DPL_CAL, regs.get(DPL_CAL) & ~DPL_CAL_BANK);
  model.set_next_regs(swapped);
  expect(model.pending(), "a commit is pending");
  expect_equal(model.table_bank(DPL_CAL_WIN), 1, "grid bank while the commit of bank 0 is pending");
  expect_equal(model.table_bank(DPL_TONE_WIN), 0, "tone bank follows the pending set too");
  for (uint32_t w = 0; w < DPL_CAL_WORDS - 1; w++) model.write_table(DPL_CAL_WORD(2, 1, w), 0);
  model.write_table(DPL_CAL_WORD(2, 1, 5), 77);
  model.push_beat(filler(true));
  expect(!model.pending(), "the start of frame takes the commit");
  expect_equal(model.table_bank(DPL_CAL_WIN), 1, "grid bank unchanged by the start of frame");
  model.write_table(DPL_CAL_WORD(2, 1, 5), 78);
  finish_frame();
  expect(model.pop_frame(frame), "third frame produced");
  expect_equal(frame.tables.cal[1][35][10], 77, "the frame's copy holds the write before its start");
  expect_equal(frame.tables.cal[0][35][10], 10, "the bank that the frame uses is untouched");
  expect_equal(model.tables().cal[1][35][10], 78, "the write after the start of frame goes to the same bank");
}

int main() {
  test_table_banks();
  test_malus();
  test_saturation();
  test_roi();
  test_geometry();
  test_encoding();
  test_edge();
  test_rgb();
  test_defects();
  test_tile_grid();
  test_tile_sums();
  test_tile_exclusions();
  test_tile_half_and_empty();
  test_tile_tolerance();
  test_sts_control();
  test_cal_range();
  test_cal_ideal();
  test_cal_linear();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
