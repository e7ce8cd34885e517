// Color-polarization demosaic model self-test

#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "cpd_model.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

void check_equal(int64_t got, int64_t expected, const std::string& what) {
  check(got == expected, what + ": got " + std::to_string(got) + ", expected " + std::to_string(expected));
}

void section(const char* name) { std::printf("cpd_model_selftest: %s\n", name); }

uint32_t geom(uint32_t width, uint32_t height) {
  return (width << DPL_CPD_GEOM_WIDTH_SHIFT) | (height << DPL_CPD_GEOM_HEIGHT_SHIFT);
}

CpdSet make_set(uint32_t width, uint32_t height, bool super = false, uint32_t bits = DPL_CPD_FORMAT_BITS_12) {
  CpdSet set;
  set.geom = geom(width, height);
  set.format = (bits << DPL_CPD_FORMAT_BITS_SHIFT) | (super ? DPL_CPD_FORMAT_MODE : 0);
  return set;
}

// Build a map from a 4x4 table of codes, indexed [y][x]
void set_map(CpdSet* set, const uint32_t table[4][4]) {
  set->map0 = 0;
  set->map1 = 0;
  for (uint32_t y = 0; y < 4; ++y)
    for (uint32_t x = 0; x < 4; ++x) {
      uint32_t& reg = DPL_CPD_MAP_REG(x, y) == DPL_CPD_MAP0 ? set->map0 : set->map1;
      reg |= table[y][x] << DPL_CPD_MAP_SHIFT(x, y);
    }
}

using Raster = std::vector<uint16_t>;

Raster make_raster(const CpdSet& set, const std::function<uint32_t(uint32_t, uint32_t)>& value) {
  Raster raster(static_cast<size_t>(set.width()) * set.height());
  for (uint32_t y = 0; y < set.height(); ++y)
    for (uint32_t x = 0; x < set.width(); ++x) raster[y * set.width() + x] = static_cast<uint16_t>(value(x, y));
  return raster;
}

uint64_t pack(const Raster& raster, uint32_t width, uint32_t y, uint32_t b) {
  uint64_t data = 0;
  for (uint32_t lane = 0; lane < 4; ++lane)
    data |= static_cast<uint64_t>(raster[y * width + 4 * b + lane]) << (16 * lane);
  return data;
}

uint64_t uniform_beat(uint16_t value) {
  uint64_t data = value;
  return data | data << 16 | data << 32 | data << 48;
}

// Send one line of a raster: count beats, the first carrying tuser if asked, tlast on the last if asked
void send_line(CpdFrontEnd* front_end, const Raster& raster, uint32_t width, uint32_t y, uint32_t count,
               bool sof, bool eol) {
  for (uint32_t b = 0; b < count; ++b) {
    uint64_t data = 4 * b < width ? pack(raster, width, y, b) : uniform_beat(3000);
    front_end->beat(data, sof && b == 0, eol && b + 1 == count);
  }
}

void send_frame(CpdFrontEnd* front_end, const Raster& raster, uint32_t width, uint32_t height) {
  for (uint32_t y = 0; y < height; ++y) send_line(front_end, raster, width, y, width / 4, y == 0, true);
}

CpdFrame run_frame(const CpdSet& set, const Raster& raster) {
  CpdFrontEnd front_end;
  front_end.set_shadow(set);
  front_end.commit();
  front_end.set_enable(true);
  send_frame(&front_end, raster, set.width(), set.height());
  CpdFrame frame;
  bool got = front_end.pop_frame(&frame);
  check(got && front_end.err_bits() == 0, "clean frame completes without errors");
  return frame;
}

CpdImage run_image(const CpdSet& set, const Raster& raster) {
  return cpd_interpolate_and_stokes(run_frame(set, raster));
}

std::vector<uint32_t> drain_errors(CpdFrontEnd* front_end) {
  std::vector<uint32_t> codes;
  CpdError error;
  while (front_end->pop_error(&error)) codes.push_back(error.code);
  return codes;
}

std::string codes_text(const std::vector<uint32_t>& codes) {
  std::string text = "[";
  for (size_t n = 0; n < codes.size(); ++n) text += (n ? "," : "") + std::to_string(codes[n]);
  return text + "]";
}

void check_codes(CpdFrontEnd* front_end, const std::vector<uint32_t>& expected, const std::string& what) {
  std::vector<uint32_t> codes = drain_errors(front_end);
  check(codes == expected, what + ": errors " + codes_text(codes) + ", expected " + codes_text(expected));
}

// Compare every pixel of an image against expected components and flags
void check_image(const CpdImage& image, const std::function<std::array<int32_t, 9>(uint32_t, uint32_t)>& comp,
                 const std::function<uint8_t(uint32_t, uint32_t)>& flags, const std::string& what) {
  uint32_t mismatches = 0;
  std::string first;
  for (uint32_t y = 0; y < image.height; ++y)
    for (uint32_t x = 0; x < image.width; ++x) {
      const CpdPixel& pixel = image.pixels[y * image.width + x];
      std::array<int32_t, 9> expected = comp(x, y);
      uint8_t expected_flags = flags(x, y);
      for (uint32_t k = 0; k < 9; ++k) {
        int32_t got = k % 3 ? static_cast<int16_t>(pixel.comp[k]) : pixel.comp[k];
        if (got != expected[k] && !mismatches++)
          first = "pixel (" + std::to_string(x) + "," + std::to_string(y) + ") component " + std::to_string(k) +
                  " got " + std::to_string(got) + " expected " + std::to_string(expected[k]);
      }
      uint8_t got_flags = (pixel.sat ? kCpdFlagSat : 0) | (pixel.black ? kCpdFlagBlack : 0);
      if (got_flags != expected_flags && !mismatches++)
        first = "pixel (" + std::to_string(x) + "," + std::to_string(y) + ") flags " + std::to_string(got_flags) +
                " expected " + std::to_string(expected_flags);
    }
  check(mismatches == 0, what + (mismatches ? ": " + std::to_string(mismatches) + " mismatches, first " + first : ""));
}

uint8_t no_flags(uint32_t, uint32_t) { return 0; }

// Reset map of the specification, as a table of quadrant and angle
const uint32_t kResetMap[4][4] = {
    {DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_90), DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_45),
     DPL_CPD_CODE(DPL_CPD_QUAD_GR, DPL_CPD_ANGLE_90), DPL_CPD_CODE(DPL_CPD_QUAD_GR, DPL_CPD_ANGLE_45)},
    {DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_135), DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_0),
     DPL_CPD_CODE(DPL_CPD_QUAD_GR, DPL_CPD_ANGLE_135), DPL_CPD_CODE(DPL_CPD_QUAD_GR, DPL_CPD_ANGLE_0)},
    {DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_90), DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_45),
     DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_90), DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_45)},
    {DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_135), DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_0),
     DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_135), DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_0)},
};

// Polarized scene: input code of each channel c = 4q + a, angles 0, 45, 90, 135
const uint32_t kScene[16] = {
    1000, 800, 400, 600,    // R
    2000, 1500, 1000, 1500, // Gr
    2100, 1400, 1100, 1600, // Gb
    300, 350, 310, 260,     // B
};

// Its Stokes codes at unit gain: 4 (I0 + I90) for R and B, 2 (Gr + Gb) sums for G
const std::array<int32_t, 9> kSceneStokes = {5600, 2400, 800, 12400, 4000, -400, 2440, -40, 360};

void test_set() {
  section("register set helpers");
  CpdSet set;
  for (uint32_t y = 0; y < 4; ++y)
    for (uint32_t x = 0; x < 4; ++x)
      check_equal(set.code(x + 4, y + 8), kResetMap[y][x], "reset map code at (" + std::to_string(x) + "," +
                                                               std::to_string(y) + ")");
  check(set.map_valid(), "reset map is a permutation");
  check_equal(set.width(), 64, "reset width");
  check_equal(set.height(), 8, "reset height");
  check_equal(set.bits(), 12, "reset bits");
  check(!set.super(), "reset mode is bilinear");

  // Clamp the geometry
  const uint32_t widths[][2] = {{66, 64}, {63, 64}, {0, 64}, {101, 100}, {5328, 5328}, {5377, 5376}, {8191, 5376}};
  for (const auto& pair : widths) {
    set.geom = geom(pair[0], 100);
    check_equal(set.width(), pair[1], "width field " + std::to_string(pair[0]));
  }
  const uint32_t heights[][2] = {{0, 8}, {7, 8}, {9, 9}, {4608, 4608}, {8193, 8192}, {16383, 8192}};
  for (const auto& pair : heights) {
    set.geom = geom(64, pair[0]);
    check_equal(set.height(), pair[1], "height field " + std::to_string(pair[0]));
  }

  // Decode the format
  const uint32_t bits[4] = {8, 10, 12, 12};
  for (uint32_t code = 0; code < 4; ++code) {
    set.format = code | DPL_CPD_FORMAT_MODE;
    check_equal(set.bits(), bits[code], "bits of code " + std::to_string(code));
    check_equal(set.full_scale(), (1u << bits[code]) - 1, "full scale of code " + std::to_string(code));
    check(set.super(), "superpixel mode bit");
  }

  // Extract the fields of black level and gain
  set.black0 = 0xFABCF123u;
  set.black1 = 0x0456E789u;
  check_equal(set.black(DPL_CPD_QUAD_R), 0x123, "black R");
  check_equal(set.black(DPL_CPD_QUAD_GR), 0xABC, "black Gr");
  check_equal(set.black(DPL_CPD_QUAD_GB), 0x789, "black Gb");
  check_equal(set.black(DPL_CPD_QUAD_B), 0x456, "black B");
  set.wb0 = 0x12345678u;
  set.wb1 = 0xFFFF9ABCu;
  check_equal(set.gain(0), 0x5678, "gain R");
  check_equal(set.gain(1), 0x1234, "gain G");
  check_equal(set.gain(2), 0x9ABC, "gain B");

  // Reject a map with a repeated code
  set = CpdSet();
  set.map0 = (set.map0 & ~0xFu) | 0x1u;
  check(!set.map_valid(), "map with a repeated code is not a permutation");
}

void test_uniform() {
  section("uniform frames");
  struct Case {
    uint32_t bits;
    uint32_t raw;
    uint32_t black0, black1;
    int32_t s0[3];
    const char* name;
  };
  const Case cases[] = {
      {DPL_CPD_FORMAT_BITS_12, 1000, 0, 0, {8000, 8000, 8000}, "12-bit 1000"},
      {DPL_CPD_FORMAT_BITS_10, 1000, 0, 0, {32000, 32000, 32000}, "10-bit 1000"},
      {DPL_CPD_FORMAT_BITS_8, 100, 0, 0, {12800, 12800, 12800}, "8-bit 100"},
      {DPL_CPD_FORMAT_BITS_12, 1000, 0x00C80064, 0x0032012C, {7200, 6000, 7600}, "12-bit 1000, black 100/200/300/50"},
      {DPL_CPD_FORMAT_BITS_8, 100, 0x0000000A, 0x0000000A, {11520, 12160, 12800}, "8-bit 100, black 10/0/10/0"},
  };
  for (const Case& c : cases) {
    for (bool super : {false, true}) {
      CpdSet set = make_set(64, 10, super, c.bits);
      set.black0 = c.black0;
      set.black1 = c.black1;
      CpdImage image = run_image(set, make_raster(set, [&](uint32_t, uint32_t) { return c.raw; }));
      check_equal(image.width, super ? 16 : 64, std::string("output width, ") + c.name);
      check_equal(image.height, super ? 3 : 10, std::string("output height, ") + c.name);
      check_image(
          image, [&](uint32_t, uint32_t) { return std::array<int32_t, 9>{c.s0[0], 0, 0, c.s0[1], 0, 0, c.s0[2], 0, 0}; },
          no_flags, std::string(super ? "superpixel " : "bilinear ") + c.name);
    }
  }

  // Polarized scene at unit gain, then with R at 0.5 and B at 1.5
  for (bool super : {false, true}) {
    CpdSet set = make_set(64, 10, super);
    Raster raster = make_raster(set, [&](uint32_t x, uint32_t y) { return kScene[set.code(x, y)]; });
    check_image(run_image(set, raster), [](uint32_t, uint32_t) { return kSceneStokes; }, no_flags,
                super ? "superpixel polarized scene" : "bilinear polarized scene");
    set.wb0 = 0x80004000u;
    set.wb1 = 0x0000C000u;
    check_image(
        run_image(set, raster),
        [](uint32_t, uint32_t) { return std::array<int32_t, 9>{2800, 1200, 400, 12400, 4000, -400, 3660, -60, 540}; },
        no_flags, super ? "superpixel polarized scene with gains" : "bilinear polarized scene with gains");
  }
}

void test_impulse() {
  section("single bright pixel");
  const uint32_t x0 = 21, y0 = 7;
  CpdSet set = make_set(64, 16);
  Raster raster = make_raster(set, [&](uint32_t x, uint32_t y) { return x == x0 && y == y0 ? 4095 : 0; });
  CpdFrame frame = run_frame(set, raster);
  const uint32_t channel = DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_0);
  check_equal(set.code(x0, y0), channel, "impulse sits on Gb 0 degrees");

  // Spread with the bilinear weights (4 - |dx|)(4 - |dy|)
  uint32_t mismatches = 0;
  for (uint32_t y = 0; y < 16; ++y)
    for (uint32_t x = 0; x < 64; ++x) {
      int32_t dx = std::abs(static_cast<int32_t>(x) - static_cast<int32_t>(x0));
      int32_t dy = std::abs(static_cast<int32_t>(y) - static_cast<int32_t>(y0));
      uint32_t weight = dx <= 3 && dy <= 3 ? (4 - dx) * (4 - dy) : 0;
      CpdChannels channels = cpd_bilinear(frame, x, y);
      for (uint32_t c = 0; c < 16; ++c) mismatches += channels[c] != (c == channel ? weight * 4095 : 0);
    }
  check_equal(mismatches, 0, "channel values around the impulse");

  // Components and flags at hand-picked pixels
  CpdImage image = cpd_interpolate_and_stokes(frame);
  auto pixel = [&](uint32_t x, uint32_t y) { return image.pixels[y * 64 + x]; };
  check_equal(pixel(21, 7).comp[3], 8190, "G s0 at the impulse, floor((65520 + 4) / 8)");
  check_equal(pixel(21, 7).comp[4], 8190, "G s1 at the impulse");
  check_equal(pixel(21, 7).comp[5], 0, "G s2 at the impulse");
  check_equal(pixel(21, 7).comp[0] | pixel(21, 7).comp[6], 0, "R and B s0 at the impulse");
  check_equal(pixel(22, 7).comp[3], 6143, "G s0 one right, floor((49140 + 4) / 8)");
  check_equal(pixel(24, 10).comp[3], 512, "G s0 at the diagonal reach, floor((4095 + 4) / 8)");
  check_equal(pixel(18, 4).comp[4], 512, "G s1 at the opposite diagonal reach");
  check_equal(pixel(25, 7).comp[3], 0, "G s0 beyond the reach");
  check_image(
      image,
      [&](uint32_t x, uint32_t y) {
        int32_t dx = std::abs(static_cast<int32_t>(x) - static_cast<int32_t>(x0));
        int32_t dy = std::abs(static_cast<int32_t>(y) - static_cast<int32_t>(y0));
        int32_t weight = dx <= 3 && dy <= 3 ? (4 - dx) * (4 - dy) : 0;
        int32_t code = (weight * 4095 + 4) / 8;
        return std::array<int32_t, 9>{0, 0, 0, code, code, 0, 0, 0, 0};
      },
      [&](uint32_t x, uint32_t y) {
        bool near = std::abs(static_cast<int32_t>(x) - static_cast<int32_t>(x0)) <= 3 &&
                    std::abs(static_cast<int32_t>(y) - static_cast<int32_t>(y0)) <= 3;
        return static_cast<uint8_t>(near ? kCpdFlagSat : 0);
      },
      "impulse image with its saturated window");

  // Match the per-pixel flag function against the image
  mismatches = 0;
  for (uint32_t y = 0; y < 16; ++y)
    for (uint32_t x = 0; x < 64; ++x)
      mismatches += cpd_output_flags(frame, x, y) != ((pixel(x, y).sat ? kCpdFlagSat : 0) | (pixel(x, y).black ? kCpdFlagBlack : 0));
  check_equal(mismatches, 0, "per-pixel flags agree with the image");
}

void test_border() {
  section("border rule, 64 x 10");
  CpdSet set = make_set(64, 10);
  auto ramp = [](uint32_t x, uint32_t y) { return x + 64 * y; };
  CpdFrame frame = run_frame(set, make_raster(set, ramp));

  // Values worked by hand from the border rule on P(x, y) = x + 64y
  struct Case {
    uint32_t x, y, channel;
    uint32_t expected;
    const char* name;
  };
  const Case cases[] = {
      {0, 0, DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_0), 3120, "top-left corner, 16 P(3,3)"},
      {1, 1, DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_90), 1040, "interior near the corner"},
      {10, 1, DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_0), 3232, "top edge, 12 P(9,3) + 4 P(13,3)"},
      {1, 5, DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_45), 5168, "left edge, 4 P(3,2) + 12 P(3,6)"},
      {62, 4, DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_0), 5072, "right edge, 4 P(61,1) + 12 P(61,5)"},
      {30, 9, DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_135), 7648, "bottom edge, 16 P(30,7)"},
      {30, 8, DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_90), 6624, "bottom edge, 16 P(30,6)"},
      {30, 9, DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_90), 6624, "bottom row, P(30,6) from both sides"},
      {30, 6, DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_135), 6624, "interior above the bottom, P(30,3) + 3 P(30,7)"},
      {63, 9, DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_90), 9152, "bottom-right corner, 16 P(60,8)"},
  };
  for (const Case& c : cases) check_equal(cpd_bilinear(frame, c.x, c.y)[c.channel], c.expected, c.name);

  // Superpixel rows past H come from four rows up
  CpdSet super_set = make_set(64, 10, true);
  CpdFrame super_frame = run_frame(super_set, make_raster(super_set, ramp));
  CpdChannels block = cpd_superpixel(super_frame, 7, 2);
  check_equal(block[DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_135)], 7648, "superpixel (7,2) B 135, 16 P(30,7)");
  check_equal(block[DPL_CPD_CODE(DPL_CPD_QUAD_GB, DPL_CPD_ANGLE_0)], 7632, "superpixel (7,2) Gb 0, 16 P(29,7)");
  check_equal(block[DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_90)], 8640, "superpixel (7,2) R 90, 16 P(28,8)");
  check_equal(block[DPL_CPD_CODE(DPL_CPD_QUAD_B, DPL_CPD_ANGLE_45)], 6640, "superpixel (7,2) B 45, 16 P(31,6)");
  check_equal(block[DPL_CPD_CODE(DPL_CPD_QUAD_R, DPL_CPD_ANGLE_0)], 9680, "superpixel (7,2) R 0, 16 P(29,9)");

  // Flags at the corners: saturated at (0,0), black-clamped at (63,6), which superpixel row 10 repeats
  for (bool super : {false, true}) {
    CpdSet flag_set = make_set(64, 10, super);
    flag_set.black1 = 100u << DPL_CPD_BLACK_HI_SHIFT;
    Raster raster = make_raster(flag_set, [](uint32_t x, uint32_t y) {
      if (x == 0 && y == 0) return 4095u;
      return x == 63 && y == 6 ? 0u : 500u;
    });
    check_equal(flag_set.code(63, 6) >> 2, DPL_CPD_QUAD_B, "(63,6) is a B pixel");
    CpdImage image = run_image(flag_set, raster);
    auto flags = [&](uint32_t x, uint32_t y) -> uint8_t {
      uint8_t value = 0;
      if (super) {
        if (x == 0 && y == 0) value |= kCpdFlagSat;
        if (x == 15 && y >= 1) value |= kCpdFlagBlack;
      } else {
        if (x <= 3 && y <= 3) value |= kCpdFlagSat;
        if (x >= 60 && y >= 3) value |= kCpdFlagBlack;
      }
      return value;
    };
    uint32_t mismatches = 0;
    for (uint32_t y = 0; y < image.height; ++y)
      for (uint32_t x = 0; x < image.width; ++x) {
        const CpdPixel& pixel = image.pixels[y * image.width + x];
        mismatches += ((pixel.sat ? kCpdFlagSat : 0) | (pixel.black ? kCpdFlagBlack : 0)) != flags(x, y);
      }
    check_equal(mismatches, 0, super ? "superpixel corner flags" : "bilinear corner flags");
  }
}

void test_beats() {
  section("output beats");

  // Superpixel on W = 68: 17 pixels a line, the last beat carries one
  CpdSet set = make_set(68, 10, true);
  Raster raster = make_raster(set, [&](uint32_t x, uint32_t y) { return x == 65 && y == 1 ? 4095 : kScene[set.code(x, y)]; });
  CpdImage image = run_image(set, raster);
  check_equal(image.width, 17, "superpixel Wout for W = 68");
  check_equal(image.height, 3, "superpixel Hout for H = 10");
  std::vector<CpdBeat> beats = cpd_beats(image);
  check_equal(beats.size(), 15, "superpixel beats in the frame");
  for (size_t n = 0; n < beats.size(); ++n) {
    const CpdBeat& beat = beats[n];
    uint32_t position = n % 5;
    bool last = position == 4;
    std::string where = "beat " + std::to_string(n);
    check_equal(beat.pixels, last ? 1 : 4, where + " pixel count");
    check_equal(beat.last, last, where + " tlast");
    check_equal(beat.user & DPL_CPD_TUSER_SOF, n == 0, where + " tuser[0]");
    check_equal(beat.first, 4 * position, where + " first column");
    check(beat.keep(0) && beat.keep(17) && beat.keep(18) == !last && beat.keep(71) == !last, where + " tkeep");
    std::array<int32_t, 9> expected = kSceneStokes;
    if (n == 4) {
      expected[0] = 17980;
      expected[1] = 14780;
    }
    for (uint32_t k = 0; k < 9; ++k) {
      int32_t got = k % 3 ? static_cast<int16_t>(beat.data[k]) : beat.data[k];
      if (got != expected[k]) check_equal(got, expected[k], where + " component " + std::to_string(k));
    }
    bool upper_zero = true;
    for (uint32_t w = 9 * beat.pixels; w < 36; ++w) upper_zero &= beat.data[w] == 0;
    check(upper_zero, where + " positions it does not carry are zero");
    uint32_t flags = n == 4 ? DPL_CPD_TUSER_SAT(0) : 0;
    check_equal(beat.user & ~DPL_CPD_TUSER_SOF, flags, where + " tuser flags");
  }

  // Bilinear: W/4 beats a line, every tkeep bit set, components in order
  CpdSet bilinear = make_set(64, 8);
  Raster ramp = make_raster(bilinear, [](uint32_t x, uint32_t y) { return 16 * x + 100 * y + (x == 40 && y == 2 ? 4095 : 0); });
  CpdImage bilinear_image = run_image(bilinear, ramp);
  std::vector<CpdBeat> bilinear_beats = cpd_beats(bilinear_image);
  check_equal(bilinear_beats.size(), 128, "bilinear beats in the frame");
  uint32_t mismatches = 0;
  for (size_t n = 0; n < bilinear_beats.size(); ++n) {
    const CpdBeat& beat = bilinear_beats[n];
    uint32_t y = static_cast<uint32_t>(n / 16), b = static_cast<uint32_t>(n % 16);
    mismatches += beat.pixels != 4 || beat.last != (b == 15) || (beat.user & 1u) != (n == 0) || !beat.keep(71);
    for (uint32_t i = 0; i < 4; ++i) {
      const CpdPixel& pixel = bilinear_image.pixels[y * 64 + 4 * b + i];
      for (uint32_t k = 0; k < 9; ++k) mismatches += beat.data[9 * i + k] != pixel.comp[k];
      mismatches += ((beat.user & DPL_CPD_TUSER_SAT(i)) != 0) != pixel.sat;
      mismatches += ((beat.user & DPL_CPD_TUSER_BLACK(i)) != 0) != pixel.black;
    }
  }
  check_equal(mismatches, 0, "bilinear beat layout");
  check_equal(bilinear_beats[10].user, DPL_CPD_TUSER_SAT(0) | DPL_CPD_TUSER_SAT(1) | DPL_CPD_TUSER_SAT(2) | DPL_CPD_TUSER_SAT(3),
              "bilinear beat (line 0, 10) saturated from the pixel at (40,2)");
  check_equal(bilinear_beats[11].user, 0, "bilinear beat (line 0, 11) beyond the reach");
  check_equal(bilinear_beats[9].user, DPL_CPD_TUSER_SAT(1) | DPL_CPD_TUSER_SAT(2) | DPL_CPD_TUSER_SAT(3),
              "bilinear beat (line 0, 9) saturated from column 37 up");
  check_equal(bilinear_beats[16 * 6 + 10].user, 0, "bilinear beat (line 6, 10) beyond the reach");
}

void test_rounding() {
  section("gain and rounding");
  struct Case {
    uint32_t gain;
    int64_t total;
    int32_t expected;
  };
  const Case cases[] = {
      {0x8000, 4, 1},          {0x8000, 3, 0},          {0x8000, -4, 0},         {0x8000, -5, -1},
      {0x8000, 12, 2},         {0x8000, -12, -1},       {0x8000, 20, 3},         {0x8000, 262080, 32760},
      {0xFFFF, 262080, 65519}, {0xFFFF, 131040, 32760}, {0xFFFF, -131040, -32760}, {0xFFFF, 1, 0},
      {0xFFFF, 2, 0},          {0xFFFF, 3, 1},          {0xFFFF, -2, 0},         {0xFFFF, -3, -1},
      {0, 262080, 0},          {0, -131040, 0},         {0x4000, 44800, 2800},
  };
  for (const Case& c : cases) {
    char name[80];
    std::snprintf(name, sizeof name, "gain 0x%04X, T = %lld", c.gain, static_cast<long long>(c.total));
    check_equal(cpd_scale(c.gain, c.total), c.expected, name);
  }

  // Full scale through the whole model at the largest gain
  CpdSet set = make_set(64, 8);
  set.wb0 = 0xFFFFFFFFu;
  set.wb1 = 0x0000FFFFu;
  auto saturated = [](uint32_t, uint32_t) { return static_cast<uint8_t>(kCpdFlagSat); };
  check_image(run_image(set, make_raster(set, [](uint32_t, uint32_t) { return 4095; })),
              [](uint32_t, uint32_t) { return std::array<int32_t, 9>{65519, 0, 0, 65519, 0, 0, 65519, 0, 0}; }, saturated,
              "full-scale frame at gain 0xFFFF");
  Raster polarized = make_raster(set, [&](uint32_t x, uint32_t y) {
    uint32_t angle = set.code(x, y) & 3;
    return angle == DPL_CPD_ANGLE_0 || angle == DPL_CPD_ANGLE_135 ? 0xFFFFu : 0u;
  });
  check_image(run_image(set, polarized),
              [](uint32_t, uint32_t) {
                return std::array<int32_t, 9>{32760, 32760, -32760, 32760, 32760, -32760, 32760, 32760, -32760};
              },
              [](uint32_t, uint32_t) { return static_cast<uint8_t>(kCpdFlagSat); }, "extreme s1 and s2 at gain 0xFFFF");
}

// Enabled front end with a committed set
CpdFrontEnd enabled_front_end(const CpdSet& set) {
  CpdFrontEnd front_end;
  front_end.set_shadow(set);
  front_end.commit();
  front_end.set_enable(true);
  return front_end;
}

bool row_matches(const CpdFrame& frame, const Raster& raster, uint32_t y, uint32_t from, uint32_t to) {
  for (uint32_t x = from; x < to; ++x)
    if (frame.value[y * frame.width() + x] != raster[y * frame.width() + x]) return false;
  return true;
}

bool row_padded(const CpdFrame& frame, uint32_t y, uint32_t from, uint32_t to) {
  for (uint32_t x = from; x < to; ++x)
    if (frame.value[y * frame.width() + x] != 0 || frame.flags[y * frame.width() + x] != 0) return false;
  return true;
}

void test_geometry() {
  section("geometry checker");
  CpdSet set = make_set(64, 8);
  Raster raster = make_raster(set, [](uint32_t x, uint32_t y) { return 100 + x + 3 * y; });
  CpdFrame frame;

  // Clean frame
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    send_frame(&front_end, raster, 64, 8);
    check(front_end.pop_frame(&frame) && frame.value == raster && frame.number == 0 && frame.took_commit,
          "clean frame is the raster, number 0, with the committed set");
    check_codes(&front_end, {}, "clean frame");
    check_equal(front_end.frame_count(), 1, "FRAME_COUNT after one frame");
    check(!front_end.frame_open() && !front_end.pending(), "no frame open and no commit pending");
  }

  // SHORT_LINE
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&front_end, raster, 64, y, y == 2 ? 9 : 16, y == 0, true);
    check_codes(&front_end, {kCpdShortLine}, "short line 2");
    check(front_end.pop_frame(&frame), "short line: frame completes");
    check(row_matches(frame, raster, 2, 0, 36) && row_padded(frame, 2, 36, 64), "short line: rest of line 2 padded");
    check(row_matches(frame, raster, 3, 0, 64) && row_matches(frame, raster, 7, 0, 64), "short line: later lines intact");
    check_equal(front_end.err_bits(), DPL_CPD_ERR_SHORT_LINE, "short line: ERR");
    check_equal(front_end.err_first(), kCpdShortLine, "short line: ERR_FIRST");
  }

  // LONG_LINE in the middle and on the last line
  for (uint32_t long_line : {3u, 7u}) {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&front_end, raster, 64, y, y == long_line ? 18 : 16, y == 0, true);
    std::string where = "long line " + std::to_string(long_line);
    check_codes(&front_end, {kCpdLongLine}, where);
    check(front_end.pop_frame(&frame) && frame.value == raster, where + ": frame intact, extra beats dropped");
    send_frame(&front_end, raster, 64, 8);
    check(front_end.pop_frame(&frame) && frame.number == 1 && frame.value == raster, where + ": next frame clean");
    check_codes(&front_end, {}, where + ": next frame");
  }

  // MISSING_EOL in the middle, then the start of frame also records EARLY_SOF
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 4; ++y) send_line(&front_end, raster, 64, y, y == 3 ? 17 : 16, y == 0, y != 3);
    send_frame(&front_end, raster, 64, 8);
    std::vector<CpdError> errors;
    CpdError error;
    while (front_end.pop_error(&error)) errors.push_back(error);
    check(errors.size() == 2 && errors[0].code == kCpdMissingEol && errors[1].code == kCpdEarlySof &&
              errors[0].frame == 0 && errors[1].frame == 0 && errors[0].beat == 65,
          "missing end of line 3: codes 3 then 4 for frame 0 on beat 65");
    check(front_end.pop_frame(&frame) && frame.cut_by_sof, "missing end of line: frame 0 cut");
    check(row_matches(frame, raster, 3, 0, 64) && row_padded(frame, 4, 0, 64) && row_padded(frame, 7, 0, 64),
          "missing end of line: line 3 kept at W, lines 4 to 7 padded");
    check(front_end.pop_frame(&frame) && frame.number == 1 && frame.value == raster,
          "missing end of line: frame 1 starts with the start-of-frame beat");
    check_equal(front_end.err_first(), kCpdMissingEol, "missing end of line: ERR_FIRST");
    check_equal(front_end.err_bits(), DPL_CPD_ERR_MISSING_EOL | DPL_CPD_ERR_EARLY_SOF, "missing end of line: ERR");
  }

  // MISSING_EOL on the last line records code 3 alone
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&front_end, raster, 64, y, y == 7 ? 19 : 16, y == 0, y != 7);
    check(front_end.pop_frame(&frame) && !frame.cut_by_sof && frame.value == raster,
          "missing end of last line: frame complete at W pixels");
    send_frame(&front_end, raster, 64, 8);
    check_codes(&front_end, {kCpdMissingEol}, "missing end of last line");
    check(front_end.pop_frame(&frame) && frame.number == 1 && frame.value == raster,
          "missing end of last line: next frame clean");
  }

  // EARLY_SOF in the middle of a line and at a line start
  for (uint32_t beats : {7u, 0u}) {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 5; ++y) send_line(&front_end, raster, 64, y, 16, y == 0, true);
    send_line(&front_end, raster, 64, 5, beats, false, false);
    send_frame(&front_end, raster, 64, 8);
    std::string where = "early start of frame after " + std::to_string(beats) + " beats of line 5";
    check_codes(&front_end, {kCpdEarlySof}, where);
    check(front_end.pop_frame(&frame) && frame.cut_by_sof && row_matches(frame, raster, 5, 0, 4 * beats) &&
              row_padded(frame, 5, 4 * beats, 64) && row_padded(frame, 6, 0, 64) && row_padded(frame, 7, 0, 64) &&
              row_matches(frame, raster, 4, 0, 64),
          where + ": open line and missing lines padded");
    check(front_end.pop_frame(&frame) && frame.number == 1 && frame.value == raster, where + ": new frame clean");
  }

  // EXTRA_LINES on the first dropped beat, NO_SOF on the H-th dropped tlast, once per wait
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    send_frame(&front_end, raster, 64, 8);
    for (uint32_t y = 0; y < 20; ++y) send_line(&front_end, raster, 64, y % 8, 16, false, true);
    std::vector<CpdError> errors;
    CpdError error;
    while (front_end.pop_error(&error)) errors.push_back(error);
    check(errors.size() == 2 && errors[0].code == kCpdExtraLines && errors[0].beat == 128 &&
              errors[1].code == kCpdNoSof && errors[1].beat == 128 + 8 * 16 - 1 && errors[1].frame == 0,
          "extra lines: code 5 on beat 128, code 6 on beat 255, once each");
    send_frame(&front_end, raster, 64, 8);
    check(front_end.pop_frame(&frame) && front_end.pop_frame(&frame) && frame.number == 1 && frame.value == raster,
          "extra lines: next start of frame opens frame 1");
    send_line(&front_end, raster, 64, 0, 3, false, true);
    check_codes(&front_end, {kCpdExtraLines}, "extra lines after frame 1: a new wait records code 5 again");
    check_equal(front_end.err_first(), kCpdExtraLines, "extra lines: ERR_FIRST keeps the first code");
  }

  // Clear ERR and record again: ERR_FIRST takes the first code since ERR was all zero
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&front_end, raster, 64, y, y == 1 ? 4 : 16, y == 0, true);
    for (uint32_t y = 0; y < 8; ++y) send_line(&front_end, raster, 64, y, y == 1 ? 20 : 16, y == 0, true);
    check_equal(front_end.err_bits(), DPL_CPD_ERR_SHORT_LINE | DPL_CPD_ERR_LONG_LINE, "two errors: ERR");
    check_equal(front_end.err_first(), kCpdShortLine, "two errors: ERR_FIRST frame 0 code 1");
    front_end.clear_err(DPL_CPD_ERR_SHORT_LINE);
    check_equal(front_end.err_first(), kCpdShortLine, "partial clear keeps ERR_FIRST");
    send_line(&front_end, raster, 64, 0, 1, false, false);
    check_equal(front_end.err_first(), kCpdShortLine, "new error while ERR is not zero keeps ERR_FIRST");
    front_end.clear_err(DPL_CPD_ERR_ALL);
    check_equal(front_end.err_bits(), 0, "full clear");
    for (uint32_t y = 0; y < 8; ++y) send_line(&front_end, raster, 64, y, y == 6 ? 10 : 16, y == 0, true);
    check_equal(front_end.err_first(), kCpdShortLine | (2u << DPL_CPD_ERR_FIRST_FRAME_SHIFT),
                "after a full clear ERR_FIRST takes frame 2 code 1");
    check_equal(front_end.error_count(kCpdShortLine), 2, "short line count");
  }
}

void test_enable_and_commit() {
  section("enable, disable and commit");
  CpdSet set = make_set(64, 8);
  Raster raster = make_raster(set, [](uint32_t x, uint32_t y) { return 200 + x + 5 * y; });
  CpdFrame frame;

  // Disabled: every beat dropped, nothing counted
  {
    CpdFrontEnd front_end;
    front_end.set_shadow(set);
    front_end.commit();
    send_frame(&front_end, raster, 64, 8);
    send_line(&front_end, raster, 64, 0, 3, false, true);
    check(front_end.frames_ready() == 0 && front_end.errors_ready() == 0 && front_end.frame_count() == 0 &&
              front_end.pending(),
          "disabled: no frame, no error, commit still pending");

    // Enable in mid-frame: beats before the start of frame go without error
    front_end.set_enable(true);
    for (uint32_t y = 3; y < 8; ++y) send_line(&front_end, raster, 64, y, 16, false, true);
    send_line(&front_end, raster, 64, 0, 5, false, true);
    check(front_end.frames_ready() == 0 && front_end.errors_ready() == 0, "armed: beats before start of frame dropped");
    send_frame(&front_end, raster, 64, 8);
    check(front_end.pop_frame(&frame) && frame.number == 0 && frame.value == raster && frame.took_commit,
          "armed: first frame after enable");
  }

  // Disable in mid-frame pads the open frame
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    for (uint32_t y = 0; y < 3; ++y) send_line(&front_end, raster, 64, y, 16, y == 0, true);
    send_line(&front_end, raster, 64, 3, 5, false, false);
    front_end.set_enable(true);
    check(front_end.frame_open() && front_end.frames_ready() == 0, "writing ENABLE again leaves the frame open");
    front_end.set_enable(false);
    check(front_end.pop_frame(&frame) && frame.cut_by_disable && row_matches(frame, raster, 2, 0, 64) &&
              row_matches(frame, raster, 3, 0, 20) && row_padded(frame, 3, 20, 64) && row_padded(frame, 7, 0, 64),
          "disable: open frame completed with pad pixels");
    for (uint32_t y = 3; y < 8; ++y) send_line(&front_end, raster, 64, y, 16, false, true);
    send_frame(&front_end, raster, 64, 8);
    check(front_end.frames_ready() == 0 && front_end.errors_ready() == 0 && !front_end.frame_open(),
          "disable: the rest of the input dropped without error");

    // Re-enable waits for the next start of frame
    front_end.set_enable(true);
    send_line(&front_end, raster, 64, 4, 16, false, true);
    send_frame(&front_end, raster, 64, 8);
    check(front_end.pop_frame(&frame) && frame.number == 1 && frame.value == raster && front_end.errors_ready() == 0,
          "re-enable: next frame is number 1");
  }

  // Disable in the cycle of the start-of-frame beat
  {
    CpdFrontEnd front_end = enabled_front_end(set);
    front_end.beat(pack(raster, 64, 0, 0), true, false);
    front_end.set_enable(false);
    check(front_end.pop_frame(&frame) && row_matches(frame, raster, 0, 0, 4) && row_padded(frame, 0, 4, 64) &&
              row_padded(frame, 7, 0, 64) && front_end.frame_count() == 1,
          "disable with the start of frame: opened with its pixels, then padded");
  }

  // Enable in the cycle of the start-of-frame beat acts from the next beat
  {
    CpdFrontEnd front_end;
    front_end.beat(pack(raster, 64, 0, 0), true, false);
    front_end.set_enable(true);
    for (uint32_t b = 1; b < 16; ++b) front_end.beat(pack(raster, 64, 0, b), false, b == 15);
    check(front_end.frame_count() == 0 && !front_end.frame_open() && front_end.errors_ready() == 0,
          "enable with the start of frame: that frame is not taken");
  }

  // Commit before, with and after the start-of-frame beat
  {
    CpdSet tall = make_set(64, 12);
    Raster tall_raster = make_raster(tall, [](uint32_t x, uint32_t y) { return 7 * x + y; });
    CpdFrontEnd front_end = enabled_front_end(set);
    send_frame(&front_end, raster, 64, 8);
    front_end.set_shadow(tall);
    send_frame(&front_end, raster, 64, 8);
    check(front_end.pop_frame(&frame) && front_end.pop_frame(&frame) && frame.set == set && !frame.took_commit,
          "shadow write without commit: frame keeps its set");

    front_end.beat(pack(raster, 64, 0, 0), true, false);
    front_end.commit();
    for (uint32_t b = 1; b < 16; ++b) front_end.beat(pack(raster, 64, 0, b), false, b == 15);
    for (uint32_t y = 1; y < 8; ++y) send_line(&front_end, raster, 64, y, 16, false, true);
    check(front_end.pop_frame(&frame) && frame.set == set && front_end.pending(),
          "commit with the start of frame: frame keeps its set, commit stays pending");
    send_frame(&front_end, tall_raster, 64, 12);
    check(front_end.pop_frame(&frame) && frame.set == tall && frame.took_commit && frame.value == tall_raster &&
              !front_end.pending() && front_end.commits_taken() == 2,
          "next frame takes the committed set");
    check_codes(&front_end, {}, "commit sequence");

    // Early start of frame with a commit pending pads the cut frame with its own set
    send_line(&front_end, tall_raster, 64, 0, 16, true, true);
    front_end.set_shadow(set);
    front_end.commit();
    for (uint32_t y = 1; y < 5; ++y) send_line(&front_end, tall_raster, 64, y, 16, false, true);
    send_frame(&front_end, raster, 64, 8);
    check_codes(&front_end, {kCpdEarlySof}, "early start of frame with a commit pending");
    check(front_end.pop_frame(&frame) && frame.set == tall && frame.value.size() == 64 * 12 &&
              row_padded(frame, 11, 0, 64) && row_matches(frame, tall_raster, 4, 0, 64),
          "cut frame padded to 64 x 12 with its own set");
    check(front_end.pop_frame(&frame) && frame.set == set && frame.took_commit && frame.value == raster,
          "new frame takes the committed set");
  }
}

void test_maps() {
  section("channel map permutations");
  uint32_t shifted[4][4], swapped[4][4], rotated[4][4], random[4][4];

  // Readout phase (1, 2) and Bayer order GRBG on the reset map
  for (uint32_t y = 0; y < 4; ++y)
    for (uint32_t x = 0; x < 4; ++x) {
      shifted[y][x] = kResetMap[(y + 2) & 3][(x + 1) & 3];
      uint32_t code = kResetMap[y][x];
      uint32_t quadrant = code >> 2;
      const uint32_t bayer[4] = {DPL_CPD_QUAD_GR, DPL_CPD_QUAD_R, DPL_CPD_QUAD_B, DPL_CPD_QUAD_GB};
      swapped[y][x] = DPL_CPD_CODE(bayer[quadrant], code & 3);
      rotated[y][x] = DPL_CPD_CODE(quadrant, ((code & 3) + 1) & 3);
    }

  // Shuffle all sixteen codes with a fixed generator
  uint32_t codes[16];
  for (uint32_t n = 0; n < 16; ++n) codes[n] = n;
  uint32_t state = 12345;
  for (uint32_t n = 15; n > 0; --n) {
    state = state * 1103515245u + 12345u;
    uint32_t pick = (state >> 16) % (n + 1);
    std::swap(codes[n], codes[pick]);
  }
  for (uint32_t n = 0; n < 16; ++n) random[n >> 2][n & 3] = codes[n];

  struct Case {
    const uint32_t (*table)[4];
    const char* name;
  };
  const Case cases[] = {{kResetMap, "reset"}, {shifted, "phase (1,2)"}, {swapped, "GRBG"},
                        {rotated, "angles rotated"}, {random, "shuffled"}};
  for (const Case& c : cases) {
    CpdSet set = make_set(64, 10);
    set_map(&set, c.table);
    set.black0 = 0x00200010u;
    set.black1 = 0x00400030u;
    check(set.map_valid(), std::string(c.name) + " map is a permutation");
    Raster raster = make_raster(set, [&](uint32_t x, uint32_t y) {
      uint32_t code = set.code(x, y);
      return kScene[code] + set.black(code >> 2);
    });

    // Every channel is constant, so every pixel sees 16 times its scene value
    CpdFrame frame = run_frame(set, raster);
    uint32_t mismatches = 0;
    for (uint32_t y = 0; y < 10; ++y)
      for (uint32_t x = 0; x < 64; ++x) {
        CpdChannels channels = cpd_bilinear(frame, x, y);
        for (uint32_t code = 0; code < 16; ++code) mismatches += channels[code] != 16 * kScene[code];
      }
    check_equal(mismatches, 0, std::string(c.name) + " map: channel values");
    check_image(cpd_interpolate_and_stokes(frame), [](uint32_t, uint32_t) { return kSceneStokes; }, no_flags,
                std::string(c.name) + " map: bilinear Stokes");
    set.format |= DPL_CPD_FORMAT_MODE;
    check_image(run_image(set, raster), [](uint32_t, uint32_t) { return kSceneStokes; }, no_flags,
                std::string(c.name) + " map: superpixel Stokes");
  }

  // A map that is not a permutation keeps geometry and flags
  CpdSet set = make_set(64, 8);
  set.map0 = 0x11111111u;
  Raster raster = make_raster(set, [](uint32_t x, uint32_t y) { return x == 30 && y == 4 ? 4095 : 10; });
  CpdImage image = run_image(set, raster);
  check(!image.values_defined && image.width == 64 && image.height == 8 && cpd_beats(image).size() == 128,
        "repeated-code map: values undefined, geometry kept");
  uint32_t mismatches = 0;
  for (uint32_t y = 0; y < 8; ++y)
    for (uint32_t x = 0; x < 64; ++x) {
      bool near = std::abs(static_cast<int32_t>(x) - 30) <= 3 && std::abs(static_cast<int32_t>(y) - 4) <= 3;
      mismatches += image.pixels[y * 64 + x].sat != near;
    }
  check_equal(mismatches, 0, "repeated-code map: saturated window");
}

}  // namespace

int main() {
  test_set();
  test_uniform();
  test_impulse();
  test_border();
  test_beats();
  test_rounding();
  test_geometry();
  test_enable_and_commit();
  test_maps();
  std::printf("cpd_model_selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
