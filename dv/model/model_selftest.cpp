// Reference model self-test

#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/dpl_regs.h"
#include "dpl_model.h"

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
  expect(!DplModel::check(DPL_FMT_RGB, half, 0, regs, tables, &why) && !why.empty(), "RGB acts as off");
  expect(!DplModel::check(DPL_FMT_OFF, half, 0, regs, tables, nullptr), "off writes nothing");
  expect(DplModel::bytes_per_pixel(DPL_FMT_RGB) == 0 && DplModel::bytes_per_pixel(9) == 0 &&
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

}  // namespace

int main() {
  test_malus();
  test_saturation();
  test_roi();
  test_geometry();
  test_encoding();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
