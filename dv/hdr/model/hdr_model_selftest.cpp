// HDR merge and temporal denoiser model self-test

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "hdr_model.h"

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

void section(const char* name) { std::printf("hdr_model_selftest: %s\n", name); }

uint32_t geom(uint32_t width, uint32_t height) {
  return (width << DPL_HDR_GEOM_WIDTH_SHIFT) | (height << DPL_HDR_GEOM_HEIGHT_SHIFT);
}

uint32_t expo(uint32_t count, bool counted, uint32_t c_max, uint32_t first = 0, bool sync = false,
              bool restart = false) {
  return (count << DPL_HDR_EXPO_COUNT_SHIFT) | (counted ? DPL_HDR_EXPO_SOURCE_COUNT : 0) |
         (first << DPL_HDR_EXPO_FIRST_SHIFT) | (sync ? DPL_HDR_EXPO_SYNC : 0) |
         (restart ? DPL_HDR_EXPO_RESTART : 0) | (c_max << DPL_HDR_EXPO_C_MAX_SHIFT);
}

uint32_t word(uint32_t value, uint32_t confidence, bool bound) {
  HdrState state;
  state.value = value;
  state.confidence = confidence;
  state.bound = bound;
  return state.pack();
}

HdrSet make_set(uint32_t width, uint32_t height) {
  HdrSet set;
  set.geom = geom(width, height);
  set.state_stride = 0x4000;
  set.state_pitch = 0x1000000;
  return set;
}

// Frame of W x H real pixels, all p, for hdr_merge
HdrFrame make_frame(const HdrSet& set, uint32_t p) {
  HdrFrame frame;
  frame.set = set;
  size_t size = static_cast<size_t>(set.width()) * set.height();
  frame.raw.assign(size, static_cast<uint16_t>(p));
  frame.real.assign(size, 1);
  return frame;
}

uint64_t uniform_value(uint32_t value) {
  uint64_t data = value & 0xFFFFu;
  return data | data << 16 | data << 32 | data << 48;
}

using Raster = std::function<uint32_t(uint32_t, uint32_t)>;

uint64_t pack(const Raster& raster, uint32_t y, uint32_t b) {
  uint64_t data = 0;
  for (uint32_t lane = 0; lane < 4; ++lane)
    data |= static_cast<uint64_t>(raster(4 * b + lane, y) & 0xFFFFu) << (16 * lane);
  return data;
}

// Send one line: count beats, a start of frame on the first if asked, tlast on the last if asked
void send_line(HdrModel* model, const Raster& raster, uint32_t y, uint32_t count, bool sof, bool eol,
               uint32_t tag = 0) {
  for (uint32_t b = 0; b < count; ++b) model->beat(pack(raster, y, b), sof && b == 0, eol && b + 1 == count, tag);
}

void send_frame(HdrModel* model, const Raster& raster, uint32_t width, uint32_t height, uint32_t tag = 0) {
  for (uint32_t y = 0; y < height; ++y) send_line(model, raster, y, width / 4, y == 0, true, tag);
}

Raster flat(uint32_t value) {
  return [value](uint32_t, uint32_t) { return value; };
}

std::vector<uint32_t> drain_errors(HdrModel* model, std::vector<uint32_t>* frames = nullptr) {
  std::vector<uint32_t> codes;
  HdrError error;
  while (model->pop_error(&error)) {
    codes.push_back(error.code);
    if (frames) frames->push_back(error.frame);
  }
  return codes;
}

std::string list_text(const std::vector<uint32_t>& values) {
  std::string text = "[";
  for (size_t n = 0; n < values.size(); ++n) text += (n ? "," : "") + std::to_string(values[n]);
  return text + "]";
}

void check_codes(HdrModel* model, const std::vector<uint32_t>& expected, const std::string& what,
                 const std::vector<uint32_t>& frames_expected = {}) {
  std::vector<uint32_t> frames;
  std::vector<uint32_t> codes = drain_errors(model, &frames);
  check(codes == expected, what + ": errors " + list_text(codes) + ", expected " + list_text(expected));
  if (!frames_expected.empty())
    check(frames == frames_expected,
          what + ": frames " + list_text(frames) + ", expected " + list_text(frames_expected));
}

std::vector<HdrResult> drain_results(HdrModel* model) {
  std::vector<HdrResult> results;
  HdrResult result;
  while (model->pop_result(&result)) results.push_back(std::move(result));
  return results;
}

HdrModel started_model(const HdrSet& set, bool track = false) {
  HdrModel model(track);
  model.set_shadow(set);
  model.commit();
  model.set_enable(true);
  return model;
}

// Answer every write burst of the frames in flight, and every read in order, as OKAY
void answer_all(HdrModel* model) {
  uint64_t address = 0;
  while (model->next_read(&address)) model->read_beat(address, false);
  while (model->writes_owed() > 0) model->write_response(false);
}

void test_registers() {
  section("register set decoding");
  HdrSet set;
  check_equal(set.width(), 64, "reset width");
  check_equal(set.height(), 8, "reset height");
  check_equal(set.bits(), 12, "reset bits");
  check_equal(set.count(), 1, "reset exposure count");
  check(set.counted(), "reset is counted mode");
  check_equal(set.c_max(), 16, "reset C_MAX");
  check_equal(set.ring(), 2, "reset ring");
  check_equal(set.gain_of(3), 256, "reset gain");
  check_equal(set.weight_of(3, 15), 1, "reset weight");
  check_equal(set.clip(), 4095, "reset clip level");
  check_equal(set.out_max(), 4095, "reset output range");

  // Clamp the geometry
  set.geom = geom(5377, 9000);
  check_equal(set.width(), 5376, "width 5377 clamps");
  check_equal(set.height(), 8192, "height 9000 clamps");
  set.geom = geom(66, 0);
  check_equal(set.width(), 64, "width 66 rounds down");
  check_equal(set.height(), 8, "height 0 clamps");
  set.geom = geom(10, 9);
  check_equal(set.width(), 64, "width 10 clamps");

  // Write with strobes and reserved bits
  set = HdrSet();
  set.write(DPL_HDR_GEOM, 0xFFFFFFFFu, 0x1);
  check_equal(set.geom, 0x000800FF, "GEOM byte 0 written alone");
  set.write(DPL_HDR_FORMAT, 0xFFFFFFFFu);
  uint32_t value = 0;
  check(set.read(DPL_HDR_FORMAT, &value) && value == 0x33, "FORMAT keeps its fields only");
  check(!set.write(DPL_HDR_CTRL, 1), "CTRL is not in the shadow set");
  set.write(DPL_HDR_EXPO, expo(0, true, 0));
  check_equal(set.count(), 1, "COUNT 0 acts as 1");
  check_equal(set.c_max(), 1, "C_MAX 0 acts as 1");
  set.write(DPL_HDR_EXPO, expo(6, true, 63));
  check_equal(set.count(), 4, "COUNT 6 acts as 4");
  set.write(DPL_HDR_OUT, 14 | DPL_HDR_OUT_WIDE);
  check_equal(set.out_shift(), 12, "SHIFT 14 acts as 12");
  check_equal(set.out_max(), 65535, "wide output range");
  set.write(DPL_HDR_FORMAT, DPL_HDR_FORMAT_BITS_8);
  check_equal(set.bits(), 8, "8-bit format");
  check_equal(set.full_scale(), 255, "8-bit full scale");
  check_equal(set.shift(), 4, "8-bit shift");
  set.write(DPL_HDR_FORMAT, 3);
  check_equal(set.bits(), 12, "reserved bits code acts as 12");

  // Look up black levels, weights and noise by their fields
  set.black0 = 0x01230456;
  set.black1 = 0x0ABC0789;
  check_equal(set.black(0, 0), 0x456, "black phase (0, 0)");
  check_equal(set.black(1, 0), 0x123, "black phase (1, 0)");
  check_equal(set.black(0, 1), 0x789, "black phase (0, 1)");
  check_equal(set.black(1, 1), 0xABC, "black phase (1, 1)");
  set.weight[5] = 0x000000A0;
  check_equal(set.weight_of(2, 9), 10, "w_2[9] from WEIGHT5 bits 7:4");
  set.noise[2] = 0x0ABC0123;
  check_equal(set.noise_of(5), 0xABC, "N[5] from NOISE2 bits 27:16");
  check_equal(set.noise_of(4), 0x123, "N[4] from NOISE2 bits 11:0");

  // Form addresses modulo 2^40
  set.state_base_hi = 0x12;
  set.state_base_lo = 0x34567820;
  set.state_pitch = 0x100000;
  set.state_stride = 0x2000;
  check_equal(static_cast<int64_t>(set.address(2, 3, 5)), 0x1234567820LL + 0x200000 + 0x6000 + 160,
              "address of buffer 2 row 3 word 5");
  set.state_base_hi = 0xFF;
  set.state_base_lo = 0xFFFFFFE0u;
  set.state_pitch = 0;
  check_equal(static_cast<int64_t>(set.address(0, 0, 1)), 0, "address wraps at 2^40");

  // Judge restarts by the fields only
  HdrSet before;
  HdrSet after = before;
  after.gain[1] = 0x200;
  check(!after.forces_restart(before), "a gain change keeps the state");
  after.geom = geom(65, 8);
  check(after.forces_restart(before), "a WIDTH field change restarts, even with the same clamped width");
  after = before;
  after.state_ring = 0;
  check(after.forces_restart(before), "a ring field change from 2 to 0 restarts");
  after = before;
  after.expo |= DPL_HDR_EXPO_RESTART;
  check(after.forces_restart(before), "EXPO.RESTART restarts");
}

void test_arithmetic() {
  section("reciprocal table, conditioning, update and output");
  check_equal(hdr_reciprocal(1), 65536, "R[1]");
  check_equal(hdr_reciprocal(2), 32768, "R[2]");
  check_equal(hdr_reciprocal(3), 21845, "R[3]");
  check_equal(hdr_reciprocal(5), 13107, "R[5]");
  check_equal(hdr_reciprocal(7), 9362, "R[7]");
  check_equal(hdr_reciprocal(17), 3855, "R[17]");
  check_equal(hdr_reciprocal(78), 840, "R[78]");
  uint32_t largest_q = 0;
  for (uint32_t c = 1; c <= 63; ++c)
    for (uint32_t w = 0; w <= 15; ++w) largest_q = std::max(largest_q, w * hdr_reciprocal(c + w));
  check_equal(largest_q, 61440, "largest q stays below 65,536");

  // Condition samples at each input width
  HdrSet set;
  bool clipped = false;
  uint32_t level = 0;
  check_equal(hdr_sample(1000, set, 0, 0, 0, &clipped, &level), 16000, "12-bit 1000 at unit gain");
  check_equal(level, 3, "level of 12-bit 1000");
  check(!clipped, "12-bit 1000 not clipped");
  set.format = DPL_HDR_FORMAT_BITS_8;
  set.black0 = 5;
  set.gain[1] = 0x0800;
  check_equal(hdr_sample(300, set, 1, 0, 0, &clipped, &level), 512000, "8-bit 300 clamps to 255, black 5, gain 8");
  check_equal(level, 15, "level of 8-bit full scale");
  check(!clipped, "8-bit full scale under a clip level above F is not clipped");
  check_equal(hdr_sample(0xFFFF, set, 1, 1, 0, &clipped, &level), 255 * 16 * 128,
              "8-bit 0xFFFF, phase (1, 0) has black 0");
  set.format = DPL_HDR_FORMAT_BITS_10;
  set.black0 = 120;
  check_equal(hdr_sample(100, set, 0, 0, 0, &clipped, &level), 0, "10-bit 100 under black 120");
  check_equal(level, 1, "level of 10-bit 100");
  set = HdrSet();
  set.clip_level = 4000;
  hdr_sample(4000, set, 0, 0, 0, &clipped, &level);
  check(clipped, "4000 clipped at CLIP_LEVEL 4000");
  hdr_sample(3999, set, 0, 0, 0, &clipped, &level);
  check(!clipped, "3999 not clipped at CLIP_LEVEL 4000");
  set.clip_level = 0;
  hdr_sample(0, set, 0, 0, 0, &clipped, &level);
  check(clipped, "CLIP_LEVEL 0 clips a zero sample");
  set.clip_level = 4095;
  hdr_sample(0xFFFF, set, 0, 0, 0, &clipped, &level);
  check(clipped, "12-bit 0xFFFF clamps to 4095 and clips at 4095");
  set.gain[0] = 0x0101;
  check_equal(hdr_sample(1, set, 0, 0, 0, &clipped, &level), 16, "gain 0x0101 on 1 rounds to 16");
  set.gain[0] = 3;
  check_equal(hdr_sample(3, set, 0, 0, 0, &clipped, &level), 1, "(9 + 8) / 16 rounds down to 1");
  check_equal(hdr_sample(2, set, 0, 0, 0, &clipped, &level), 0, "(6 + 8) / 16 rounds down to 0");
  set.gain[0] = 0xFFFF;
  check_equal(hdr_sample(4095, set, 0, 0, 0, &clipped, &level), 16772864, "largest y fits 24 bits");

  // Threshold
  set.noise[0] = 100;
  set.gain[2] = 0x0800;
  check_equal(hdr_threshold(0, set, 2), 12800, "t of N 100 at gain 8");

  // Update, rounding toward minus infinity
  check_equal(hdr_delta(3, 0, 1, 1), 2, "C 1 w 1: diff 3 gives 2");
  check_equal(hdr_delta(0, 3, 1, 1), -1, "C 1 w 1: diff -3 gives -1");
  check_equal(hdr_delta(0, 1, 1, 1), 0, "C 1 w 1: diff -1 gives 0");
  check_equal(hdr_delta(1, 0, 1, 1), 1, "C 1 w 1: diff 1 gives 1");
  check_equal(hdr_delta(1600, 0, 16, 1), 94, "C 16 w 1: diff 1600 gives 94");
  check_equal(hdr_delta(0, 1600, 16, 1), -94, "C 16 w 1: diff -1600 gives -94");
  check_equal(hdr_delta(16000000, 0, 63, 15), 3076172, "C 63 w 15: diff 16,000,000");
  check_equal(hdr_delta(5000, 100, 7, 0), 0, "weight 0 leaves the estimate");

  // Output codes
  set = HdrSet();
  HdrState state;
  state.value = 16000;
  state.confidence = 3;
  check_equal(hdr_output(state, set), 1000, "V 16000 at shift 0");
  state.value = 0x12345;
  set.out = 4;
  check_equal(hdr_output(state, set), 291, "V 0x12345 at shift 4");
  state.value = 16772864;
  set.out = 0 | DPL_HDR_OUT_WIDE;
  check_equal(hdr_output(state, set), 65535, "wide output clamps at 65,535");
  set.out = 12 | DPL_HDR_OUT_WIDE;
  check_equal(hdr_output(state, set), 256, "shift 12");
  set.out = 15 | DPL_HDR_OUT_WIDE;
  check_equal(hdr_output(state, set), 256, "shift 15 acts as 12");
  set.out = 0;
  check_equal(hdr_output(state, set), 4095, "12-bit output clamps at 4,095");
  state.value = 100;
  state.confidence = 0;
  state.bound = true;
  check_equal(hdr_output(state, set), 4095, "lower bound gives M");
  set.out = DPL_HDR_OUT_WIDE;
  check_equal(hdr_output(state, set), 65535, "lower bound gives wide M");
  state.bound = false;
  check_equal(hdr_output(state, set), 6, "no estimate gives its value");
}

// One merge case: old state, input code, expected new state, merge row
struct MergeCase {
  const char* name;
  uint32_t old;
  uint32_t raw;
  bool real;
  uint32_t expected;
  uint8_t row;
  uint16_t pixel;
};

void test_merge_rows() {
  section("every row of the merge table");

  // Each case fills one 2x2 block of a 64x8 frame. Gain 1, CLIP_LEVEL 4000, weight 3, C_MAX 10 and
  // N = 50, so t = 800 a pixel and 3,200 for a block whose four pixels hold estimates.
  HdrSet set = make_set(64, 8);
  set.clip_level = 4000;
  set.expo = expo(1, true, 10);
  set.weight[0] = set.weight[1] = 0x33333333;
  for (uint32_t n = 0; n < 8; ++n) set.noise[n] = 50 | 50 << 16;
  const uint32_t bound = 4050 * 16;
  const MergeCase cases[] = {
      {"not clipped, C 0", word(1234, 0, false), 1000, true, word(16000, 3, false), kHdrFresh, 1000},
      {"not clipped, C 0, B 1", word(90000, 0, true), 1000, true, word(16000, 3, false), kHdrFresh, 1000},
      {"not clipped, C > 0, moved", word(14000, 5, false), 1000, true, word(16000, 3, false), kHdrFreshMoved, 1000},
      {"not clipped, C > 0, not moved", word(15900, 5, false), 1000, true, word(15938, 8, false), kHdrAverage, 996},
      {"not clipped, C + w past C_MAX", word(16050, 9, false), 1000, true, word(16038, 10, false), kHdrAverage, 1002},
      {"clipped, C 0, B 0", word(7, 0, false), 4050, true, word(bound, 0, true), kHdrBoundFirst, 4095},
      {"clipped, C 0, B 1, higher bound kept", word(70000, 0, true), 4050, true, word(70000, 0, true), kHdrBoundMax,
       4095},
      {"clipped, C 0, B 1, raised", word(60000, 0, true), 4050, true, word(bound, 0, true), kHdrBoundMax, 4095},
      {"clipped, C > 0, moved", word(50000, 5, false), 4050, true, word(bound, 0, true), kHdrBoundMoved, 4095},
      {"clipped, C > 0, not moved", word(bound + 100, 5, true), 4050, true, word(bound + 100, 5, false), kHdrHold,
       4056},
      {"pad keeps the state", word(12345, 7, true) | 0x80000000u, 1000, false, word(12345, 7, true), kHdrKeep, 772},
      {"pad keeps a lower bound", word(500, 0, true), 0, false, word(500, 0, true), kHdrKeep, 4095},
  };
  const size_t count = sizeof cases / sizeof cases[0];

  HdrFrame frame = make_frame(set, 1000);
  std::vector<uint32_t> old_state(frame.raw.size(), word(16000, 5, false));
  for (size_t n = 0; n < count; ++n) {
    for (uint32_t k = 0; k < 4; ++k) {
      size_t index = (k >> 1) * 64 + 2 * n + (k & 1);
      old_state[index] = cases[n].old;
      frame.raw[index] = static_cast<uint16_t>(cases[n].raw);
      frame.real[index] = cases[n].real;
    }
  }
  HdrResult result;
  hdr_merge(frame, old_state, &result);
  for (size_t n = 0; n < count; ++n) {
    size_t index = 2 * n;
    std::string name = cases[n].name;
    check_equal(result.state[index], cases[n].expected, name + ": state word");
    check_equal(result.merge_row[index], cases[n].row, name + ": merge row");
    check_equal(result.pixels[index], cases[n].pixel, name + ": output code");
  }
  check_equal(result.state[2 * count], word(16000, 8, false), "unchanged neighbour averages to itself");

  // Pass the state of a bad-tag frame through
  frame.bad_tag = true;
  hdr_merge(frame, old_state, &result);
  bool kept = true;
  for (size_t n = 0; n < old_state.size(); ++n) kept &= result.state[n] == (old_state[n] & 0x7FFFFFFFu);
  check(kept, "a pass frame keeps every state word, bit 31 written 0");

  // Weight 0 on a fresh sample gives no estimate with the sample's value
  frame = make_frame(set, 1000);
  set.weight[0] = set.weight[1] = 0;
  frame.set = set;
  std::vector<uint32_t> empty(frame.raw.size(), 0);
  hdr_merge(frame, empty, &result);
  check_equal(result.state[0], word(16000, 0, false), "weight 0 on no estimate");
  check_equal(result.pixels[0], 1000, "no estimate still gives its value");
}

// Pixels whose block moved, as a set of (x, y), for one hot pixel
std::vector<uint32_t> moved_pixels(const HdrResult& result, uint32_t width) {
  std::vector<uint32_t> out;
  for (size_t n = 0; n < result.moved.size(); ++n)
    if (result.moved[n]) out.push_back(static_cast<uint32_t>((n % width) * 100 + n / width));
  return out;
}

void test_block_grid() {
  section("block decisions on every grid phase, half blocks and pads");

  // Every pixel holds V 16000, C 1. N = 0, so a single sample of 1001 moves its block.
  for (uint32_t phase = 0; phase < 4; ++phase) {
    uint32_t px = phase & 1, py = phase >> 1;
    HdrSet set = make_set(64, 9);
    set.format = DPL_HDR_FORMAT_BITS_12 | (px ? DPL_HDR_FORMAT_PHASE_X : 0) | (py ? DPL_HDR_FORMAT_PHASE_Y : 0);
    struct Hot {
      uint32_t x, y;
      std::vector<uint32_t> expected;  // x * 100 + y, in index order
    };

    // The block of (x, y) spans columns 2 floor((x - px) / 2) + px and the next, and rows alike
    auto block = [&](uint32_t x, uint32_t y) {
      std::vector<uint32_t> members;
      int bx = 2 * ((static_cast<int>(x) - static_cast<int>(px) + 2) / 2 - 1) + static_cast<int>(px);
      int by = 2 * ((static_cast<int>(y) - static_cast<int>(py) + 2) / 2 - 1) + static_cast<int>(py);
      for (int j = by; j <= by + 1; ++j)
        for (int i = bx; i <= bx + 1; ++i)
          if (i >= 0 && i < 64 && j >= 0 && j < 9) members.push_back(static_cast<uint32_t>(j * 64 + i));
      std::sort(members.begin(), members.end());
      std::vector<uint32_t> keys;
      for (uint32_t m : members) keys.push_back((m % 64) * 100 + m / 64);
      return keys;
    };
    const uint32_t hot[][2] = {{0, 0}, {63, 0}, {5, 4}, {0, 8}, {63, 8}, {62, 7}};
    for (const auto& spot : hot) {
      HdrFrame frame = make_frame(set, 1000);
      frame.raw[spot[1] * 64 + spot[0]] = 1001;
      std::vector<uint32_t> old_state(frame.raw.size(), word(16000, 1, false));
      HdrResult result;
      hdr_merge(frame, old_state, &result);
      std::vector<uint32_t> got = moved_pixels(result, 64);
      std::vector<uint32_t> expected = block(spot[0], spot[1]);
      char name[96];
      std::snprintf(name, sizeof name, "phase (%u, %u), sample at (%u, %u)", px, py, spot[0], spot[1]);
      check(got == expected, std::string(name) + ": moved " + list_text(got) + ", expected " + list_text(expected));
    }
  }

  // Hand-worked half blocks: px = 1 makes columns 0 and 63 single, H 9 with py = 0 makes row 8 single
  {
    HdrSet set = make_set(64, 9);
    set.format = DPL_HDR_FORMAT_BITS_12 | DPL_HDR_FORMAT_PHASE_X;
    HdrFrame frame = make_frame(set, 1000);
    frame.raw[8 * 64 + 63] = 1001;
    std::vector<uint32_t> old_state(frame.raw.size(), word(16000, 1, false));
    HdrResult result;
    hdr_merge(frame, old_state, &result);
    check(moved_pixels(result, 64) == std::vector<uint32_t>{6308}, "px 1, H 9: (63, 8) is a block of its own");
    set.format = DPL_HDR_FORMAT_BITS_12 | DPL_HDR_FORMAT_PHASE_Y;
    frame = make_frame(set, 1000);
    frame.raw[8 * 64 + 63] = 1001;
    hdr_merge(frame, old_state, &result);
    check(moved_pixels(result, 64) == (std::vector<uint32_t>{6207, 6307, 6208, 6308}),
          "py 1, H 9: rows 7 and 8 form the last block");
  }

  // A block moves when the sum of d is greater than the sum of t, not when equal
  HdrSet set = make_set(64, 8);
  for (uint32_t n = 0; n < 8; ++n) set.noise[n] = 1 | 1 << 16;
  HdrFrame frame = make_frame(set, 1000);
  std::vector<uint32_t> old_state(frame.raw.size(), word(16000, 1, false));
  // Clip every sample at 900, so d = max(0, y - V)
  frame.set.clip_level = 900;
  frame.raw[0] = 1004;   // d 64 against t 4 x 16 in block (0, 0)
  frame.raw[2] = 1005;   // d 80 in block (2, 0)
  frame.raw[4] = 1005;   // d 80 in block (4, 0), whose other three pixels have C 0 and add no t
  old_state[5] = old_state[64 + 4] = old_state[64 + 5] = word(16000, 0, false);
  frame.raw[6] = 900;    // y below V
  HdrResult result;
  hdr_merge(frame, old_state, &result);
  check(!result.moved[0], "sum d equal to sum t does not move");
  check(result.moved[2], "sum d above sum t moves");
  check(result.moved[4], "C 0 pixels add no t");
  check(result.moved[5] && result.moved[64 + 4], "the whole block moves together");
  check(!result.moved[6], "a clipped sample below V does not move its block");

  // Pad pixels take no part: a far-off state under a pad does not move its block
  frame = make_frame(set, 1000);
  old_state.assign(frame.raw.size(), word(16000, 1, false));
  for (uint32_t lane = 0; lane < 4; ++lane) {
    frame.real[8 + lane] = 0;
    old_state[8 + lane] = word(99999, 5, false);
  }
  hdr_merge(frame, old_state, &result);
  check(!result.moved[8] && !result.moved[64 + 8], "pads take no part in the decision");
  check_equal(result.state[8], word(99999, 5, false), "pad keeps its state beside real samples");
  check_equal(result.state[64 + 8], word(16000, 2, false), "real pixel under a pad averages");
}

void test_front_end() {
  section("geometry checker");
  HdrSet set = make_set(64, 8);
  const uint32_t beats = 16;

  // A clean frame
  {
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8);
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 1 && model.err_bits() == 0, "clean frame, one result and no errors");
    check(results.size() == 1 && results[0].restart && results[0].pixels[0] == 1000, "first frame restarts");
    check_equal(model.frame_count(), 1, "FRAME_COUNT");
  }

  // Short line: the rest of line 2 is padded and keeps the restart state
  {
    HdrModel model = started_model(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&model, flat(1000), y, y == 2 ? 10 : beats, y == 0, true);
    check_codes(&model, {kHdrShortLine}, "short line", {0});
    std::vector<HdrResult> results = drain_results(&model);
    bool ok = results.size() == 1;
    if (ok) {
      ok = results[0].pixels[2 * 64 + 39] == 1000 && results[0].pixels[2 * 64 + 40] == 0 &&
           results[0].merge_row[2 * 64 + 63] == kHdrKeep && results[0].pixels[3 * 64] == 1000;
    }
    check(ok, "short line pads beats 10 to 15 of line 2");
  }

  // Long line
  {
    HdrModel model = started_model(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&model, flat(1000), y, y == 3 ? 18 : beats, y == 0, true);
    check_codes(&model, {kHdrLongLine}, "long line");
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 1 && results[0].pixels[7 * 64 + 63] == 1000, "long line drops its excess");
  }

  // Missing tlast and a start of frame in line 4: codes 3 and 4 with frame 0
  {
    HdrModel model = started_model(set);
    for (uint32_t y = 0; y < 4; ++y) send_line(&model, flat(1000), y, beats, y == 0, true);
    send_line(&model, flat(1000), 4, beats + 2, false, false);
    send_frame(&model, flat(1000), 64, 8);
    check_codes(&model, {kHdrMissingEol, kHdrEarlySof}, "missing tlast before an early start", {0, 0});
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 2 && results[0].cut_by_sof && results[0].pixels[4 * 64 + 63] == 1000 &&
              results[0].pixels[5 * 64] == 0,
          "line 4 ends at W pixels and lines 5 to 7 are padded");
  }

  // Early start of frame in the middle of a line
  {
    HdrModel model = started_model(set);
    for (uint32_t y = 0; y < 2; ++y) send_line(&model, flat(1000), y, beats, y == 0, true);
    send_line(&model, flat(1000), 2, 5, false, false);
    send_frame(&model, flat(1000), 64, 8);
    check_codes(&model, {kHdrEarlySof}, "early start of frame", {0});
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 2 && results[0].pixels[2 * 64 + 19] == 1000 && results[0].pixels[2 * 64 + 20] == 0,
          "early start pads from the open beat on");
    check(results.size() == 2 && results[1].number == 1 && !results[1].restart, "the new frame reads the padded one");
  }

  // The same with sof_seen() first: codes at that call, new frame at the beat
  {
    HdrModel model = started_model(set);
    send_line(&model, flat(1000), 0, beats, true, true);
    send_line(&model, flat(1000), 1, 3, false, false);
    model.sof_seen();
    check_codes(&model, {kHdrEarlySof}, "sof_seen records the early start", {0});
    check_equal(model.frames_started(), 1, "sof_seen starts no frame");
    HdrSet changed = set;
    changed.gain[0] = 0x200;
    model.set_shadow(changed);
    model.commit();
    send_frame(&model, flat(1000), 64, 8);
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 2 && results[1].took_commit && results[1].set.gain_of(0) == 0x200,
          "a commit after sof_seen is taken by the new frame");
  }

  // Extra lines, then H dropped lines give NO_SOF once
  {
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8);
    for (uint32_t y = 0; y < 20; ++y) send_line(&model, flat(1000), 0, beats, false, true);
    check_codes(&model, {kHdrExtraLines, kHdrNoSof}, "extra lines and a missing start of frame", {0, 0});
    send_frame(&model, flat(1000), 64, 8);
    send_line(&model, flat(1000), 0, 1, false, false);
    check_codes(&model, {kHdrExtraLines}, "extra lines once per wait", {1});
  }

  // A long last line records code 2, or code 3 alone if a start of frame ends it
  {
    HdrModel model = started_model(set);
    for (uint32_t y = 0; y < 8; ++y) send_line(&model, flat(1000), y, y == 7 ? 20 : beats, y == 0, true);
    check_codes(&model, {kHdrLongLine}, "long last line");
    for (uint32_t y = 0; y < 8; ++y) send_line(&model, flat(1000), y, y == 7 ? 20 : beats, y == 0, y != 7);
    send_frame(&model, flat(1000), 64, 8);
    check_codes(&model, {kHdrMissingEol}, "long last line ended by a start of frame", {1});
    check_equal(static_cast<int64_t>(drain_results(&model).size()), 3, "three frames");
  }

  // ERR_FIRST keeps the first code until ERR is all zero again
  {
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8);
    send_line(&model, flat(1000), 0, 3, true, true);
    check_equal(model.err_first(), kHdrShortLine | (1u << 16), "ERR_FIRST code 1 of frame 1");
    for (uint32_t y = 1; y < 8; ++y) send_line(&model, flat(1000), y, y == 4 ? 17 : beats, false, true);
    check_equal(model.err_bits(), 0x6, "ERR holds codes 1 and 2");
    model.clear_err(0x2);
    check_equal(model.err_first(), kHdrShortLine | (1u << 16), "ERR_FIRST stays while ERR is not zero");
    model.clear_err(0x4);
    send_line(&model, flat(1000), 0, 1, false, false);
    check_equal(model.err_first(), kHdrExtraLines | (1u << 16), "ERR_FIRST takes the next code after a clear");
  }

  // Disabled: every beat dropped without errors; armed: beats before a start dropped
  {
    HdrModel model;
    model.set_shadow(set);
    model.commit();
    send_frame(&model, flat(1000), 64, 8);
    model.set_enable(true);
    send_line(&model, flat(1000), 0, 3, false, true);
    check(model.err_bits() == 0 && model.frames_started() == 0, "beats before enable and before a start are dropped");
    send_frame(&model, flat(1000), 64, 4);
    model.set_enable(false);
    check_equal(static_cast<int64_t>(drain_results(&model).size()), 1, "disable completes the open frame");
    check(model.err_bits() == 0, "disable records no error");
  }
}

void test_exposures() {
  section("exposure index, tags and sync");
  HdrSet set = make_set(64, 8);

  // Counted, n = 3: 0, 1, 2, 0, 1 after reset shows 3
  {
    set.expo = expo(3, true, 16);
    HdrModel model = started_model(set);
    check_equal(model.status_expo(), 3, "STATUS.EXPO after reset");
    std::vector<uint32_t> got;
    for (int n = 0; n < 5; ++n) {
      send_frame(&model, flat(1000), 64, 8);
      got.push_back(model.status_expo());
    }
    check(got == (std::vector<uint32_t>{0, 1, 2, 0, 1}), "counted n 3: " + list_text(got));

    // Sync on a commit with FIRST 2, then FIRST 3 past n becomes 0
    set.expo = expo(3, true, 16, 2, true);
    model.set_shadow(set);
    model.commit();
    send_frame(&model, flat(1000), 64, 8);
    check_equal(model.status_expo(), 2, "sync to FIRST 2");
    send_frame(&model, flat(1000), 64, 8);
    check_equal(model.status_expo(), 0, "index 3 past n 3 becomes 0");
    set.expo = expo(3, true, 16, 3, true);
    model.set_shadow(set);
    model.commit();
    send_frame(&model, flat(1000), 64, 8);
    check_equal(model.status_expo(), 0, "FIRST 3 past n 3 becomes 0");
    set.expo = expo(3, true, 16, 1, false);
    model.set_shadow(set);
    model.commit();
    send_frame(&model, flat(1000), 64, 8);
    check_equal(model.status_expo(), 1, "a commit without SYNC keeps counting");
    check(model.err_bits() == 0, "counted frames never have a bad tag");
  }

  // Tagged, n = 2: tags 0 and 1 pass, tag 3 is a bad tag with the frame's number
  {
    set.expo = expo(2, false, 16);
    set.gain[1] = 0x0800;
    for (uint32_t n = 0; n < 8; ++n) set.noise[n] = 0x0FFF0FFF;
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8, 0);
    send_frame(&model, flat(100), 64, 8, 1);
    send_frame(&model, flat(3000), 64, 8, 3);
    check_equal(model.status_expo(), 3, "STATUS.EXPO shows a bad tag");
    check_codes(&model, {kHdrBadTag}, "bad tag", {2});
    check_equal(model.err_bits(), DPL_HDR_ERR_BAD_TAG, "ERR bit 9");
    std::vector<HdrResult> results = drain_results(&model);
    bool ok = results.size() == 3;
    if (ok) {
      ok = results[1].exposure == 1 && !results[1].pass && results[2].pass && results[2].state == results[1].state &&
           results[2].write_buffer == 0 && results[2].read_buffer == 1;
    }
    check(ok, "a bad tag passes the state through and still moves along the ring");
    if (results.size() == 3) {
      // Exposure 1 at gain 8 gives y 12,800 against V 16,000 with C 1 and w 1, so V moves by -1,600
      check_equal(results[1].state[0], word(14400, 2, false), "tagged exposure 1 merge");
    }

    // Sync in tagged mode changes nothing, and a bad tag is judged against the committed count
    set.expo = expo(1, false, 16, 1, true);
    model.set_shadow(set);
    model.commit();
    send_frame(&model, flat(1000), 64, 8, 1);
    check_codes(&model, {kHdrBadTag}, "tag 1 against the committed count 1", {3});
    send_frame(&model, flat(1000), 64, 8, 0);
    check_equal(model.status_expo(), 0, "tag 0");
  }

  // A bad tag in a restart frame writes no estimate
  {
    set.expo = expo(1, false, 16);
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8, 2);
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 1 && results[0].restart && results[0].pass && results[0].state[0] == 0 &&
              results[0].pixels[0] == 0,
          "bad tag in a restart frame writes V 0, C 0, B 0");
  }
}

void test_restarts_and_ring() {
  section("restart causes, ring and buffers");
  HdrSet set = make_set(64, 8);
  set.state_ring = 3;

  // Ring of three
  HdrModel model = started_model(set);
  std::vector<uint32_t> written, read;
  for (int n = 0; n < 5; ++n) send_frame(&model, flat(1000), 64, 8);
  for (const HdrResult& result : drain_results(&model)) {
    written.push_back(result.write_buffer);
    read.push_back(result.restart ? 9 : result.read_buffer);
  }
  check(written == (std::vector<uint32_t>{0, 1, 2, 0, 1}), "ring of three writes " + list_text(written));
  check(read == (std::vector<uint32_t>{9, 0, 1, 2, 0}), "each frame reads the buffer before it " + list_text(read));

  // A commit without a layout change keeps the state, a stride change restarts
  HdrSet changed = set;
  changed.gain[0] = 0x180;
  model.set_shadow(changed);
  model.commit();
  send_frame(&model, flat(1000), 64, 8);
  changed.state_stride = 0x8000;
  model.set_shadow(changed);
  model.commit();
  send_frame(&model, flat(1000), 64, 8);
  changed.expo |= DPL_HDR_EXPO_RESTART;
  model.set_shadow(changed);
  model.commit();
  send_frame(&model, flat(1000), 64, 8);
  send_frame(&model, flat(1000), 64, 8);
  std::vector<HdrResult> results = drain_results(&model);
  bool ok = results.size() == 4;
  if (ok) {
    ok = !results[0].restart && results[0].write_buffer == 2 && results[1].restart &&
         results[1].restart_causes == kHdrRestartLayout && results[1].write_buffer == 0 && results[2].restart &&
         results[2].restart_causes == kHdrRestartCommit && !results[3].restart && results[3].write_buffer == 1;
  }
  check(ok, "gain commit keeps, stride commit and EXPO.RESTART restart, the next frame continues");

  // Disable and enable between frames restarts
  model.set_enable(false);
  model.set_enable(true);
  send_frame(&model, flat(1000), 64, 8);
  results = drain_results(&model);
  check(results.size() == 1 && results[0].restart && (results[0].restart_causes & kHdrRestartDisable),
        "disable restarts");

  // A frame that a disable completes also leads to a restart
  send_line(&model, flat(1000), 0, 16, true, true);
  model.set_enable(false);
  model.set_enable(true);
  send_frame(&model, flat(1000), 64, 8);
  results = drain_results(&model);
  check(results.size() == 2 && results[0].cut_by_disable && !results[0].restart && results[1].restart,
        "a frame cut by disable is followed by a restart");

  // Reset keeps the memory and restarts
  model.reset();
  check(model.memory().size() > 0, "reset keeps the state memory");
  model.set_shadow(set);
  model.commit();
  model.set_enable(true);
  send_frame(&model, flat(1000), 64, 8);
  results = drain_results(&model);
  check(results.size() == 1 && results[0].restart && (results[0].restart_causes & kHdrRestartReset),
        "first frame after reset");
}

void test_memory() {
  section("bursts, strobes and tracked responses");

  // 4 KB boundaries, row ends and 16-word bursts
  HdrSet set = make_set(200, 8);
  set.state_base_lo = 0x1000 - 0x100;
  set.state_stride = 0x400;
  std::vector<HdrBurst> bursts = hdr_bursts(set, 0);
  check(bursts.size() >= 3 && bursts[0].words == 8 && bursts[1].words == 16 && bursts[2].words == 1 &&
            bursts[1].address == 0x1000,
        "row 0 of 25 words from 8 words below 4 KB: 8, 16, 1");
  check(bursts.size() >= 4 && bursts[3].address == 0x1000 - 0x100 + 0x400 && bursts[3].words == 16 &&
            bursts[3].row == 1,
        "row 1 starts at the stride");
  uint32_t total = 0;
  for (const HdrBurst& burst : bursts) {
    total += burst.words;
    check(burst.words >= 1 && burst.words <= 16 && (burst.address & 4095) / 32 + burst.words <= 128,
          "burst within 16 words and one 4 KB page");
  }
  check_equal(total, 25 * 8, "every word once");

  // Odd beat count: W 68 gives 9 words, the last one half
  set = make_set(68, 8);
  HdrModel untracked = started_model(set);
  Raster ramp = [](uint32_t x, uint32_t y) { return 100 + x + 10 * y; };
  send_frame(&untracked, ramp, 68, 8);
  std::vector<HdrResult> results = drain_results(&untracked);
  if (results.size() == 1) {
    std::vector<HdrBusWord> words = hdr_state_words(results[0]);
    check_equal(static_cast<int64_t>(words.size()), 72, "9 words a row");
    check_equal(words[8].strobe, 0x0000FFFF, "last word of a row has the low half strobe");
    check_equal(words[8].data[3], word((100 + 67) * 16, 1, false), "pixel 67 in the last word");
    check_equal(words[8].data[4], 0, "upper half of the last word is zero");
    check_equal(words[9].address, 0x4000, "row 1 at the stride");
    std::vector<HdrOutBeat> beats = hdr_output_beats(results[0]);
    check(beats.size() == 136 && beats[0].sof && !beats[1].sof && beats[16].eol && !beats[15].eol,
          "17 output beats a line, start of frame first, tlast last");
    check_equal(static_cast<int64_t>(beats[17].data & 0xFFFF), 110, "line 1 beat 0 pixel 0");
  } else {
    check(false, "W 68 frame");
  }

  // Tracked: frame 0 restarts, frame 1 reads in order; an error beat gives no estimate
  set = make_set(64, 8);
  HdrModel model = started_model(set, true);
  send_frame(&model, flat(1000), 64, 8);
  check_equal(static_cast<int64_t>(model.results_ready()), 1, "a restart frame is ready at its end");
  uint64_t address = 0;
  check(!model.next_read(&address), "nothing to read before frame 1");
  check(!model.read_beat(0, false), "a read beat with none outstanding is refused");
  HdrModel fresh = started_model(set, true);
  send_frame(&fresh, flat(1000), 64, 8);
  send_line(&fresh, flat(1100), 0, 16, true, true);
  check(!fresh.next_read(&address), "no read before the writes of frame 0 are answered");
  for (int n = 0; n < 8; ++n) check(fresh.write_response(false), "write response of frame 0");
  check(fresh.next_read(&address) && address == set.address(0, 0, 0), "frame 1 reads what frame 0 wrote");
  std::vector<HdrBurst> reads, writes;
  check(fresh.bursts(1, &reads, &writes) && reads.size() == 8 && writes.size() == 8 &&
            writes[0].address == set.address(1, 0, 0),
        "frame 1 reads buffer 0 and writes buffer 1");
  int taken = 0;
  while (fresh.next_read(&address)) {
    bool error = taken == 9;
    check(fresh.read_beat(address, error), "read beat in order");
    ++taken;
  }
  check_equal(taken, 64, "64 read beats");
  for (uint32_t y = 1; y < 8; ++y) send_line(&fresh, flat(1100), y, 16, false, true);
  drain_results(&fresh);
  check_codes(&fresh, {kHdrReadResp}, "read error", {1});
  for (int n = 0; n < 8; ++n) fresh.write_response(n == 7);
  check_codes(&fresh, {kHdrWriteResp}, "write error", {1});
  send_frame(&fresh, flat(1200), 64, 8);
  std::vector<HdrResult> later = drain_results(&fresh);
  check(later.size() == 1 && later[0].restart && later[0].restart_causes == kHdrRestartWriteError,
        "a write error makes the next frame a restart");
  check(fresh.problem().empty(), "no call refused: " + fresh.problem());
}

void test_tracked_read_errors() {
  section("read error words and wrong addresses");
  HdrSet set = make_set(64, 8);
  for (uint32_t n = 0; n < 8; ++n) set.noise[n] = 0x0FFF0FFF;
  HdrModel model = started_model(set, true);
  send_frame(&model, flat(1000), 64, 8);
  drain_results(&model);
  answer_all(&model);
  send_line(&model, flat(1100), 0, 16, true, true);
  uint64_t address = 0;
  int taken = 0;
  while (model.next_read(&address)) {
    model.read_beat(address, taken == 9);
    ++taken;
  }
  for (uint32_t y = 1; y < 8; ++y) send_line(&model, flat(1100), y, 16, false, true);
  std::vector<HdrResult> results = drain_results(&model);
  bool ok = results.size() == 1;
  if (ok) {
    // Beat 9 is row 1, word 1: pixels 8 to 15 of row 1 start from no estimate
    const HdrResult& result = results[0];
    ok = result.old_state[64 + 8] == 0 && result.old_state[64 + 15] == 0 && result.old_state[64 + 16] != 0 &&
         result.state[64 + 8] == word(17600, 1, false) && result.merge_row[64 + 8] == kHdrFresh &&
         result.state[64 + 16] == word(16800, 2, false) && result.read_errors.size() == 1 &&
         result.read_errors[0] == set.address(0, 1, 1);
  }
  check(ok, "an error word starts its eight pixels from no estimate");

  // A wrong address is refused but taken, so the next beats line up
  answer_all(&model);
  send_line(&model, flat(1100), 0, 16, true, true);
  model.next_read(&address);
  check(!model.read_beat(address + 32, false), "a wrong read address is refused");
  check(!model.problem().empty(), "problem() says why");
  check(model.next_read(&address) && address == set.address(1, 0, 1), "the next expected word follows");
}

void test_requests_that_meet() {
  section("requests that meet");
  HdrSet set = make_set(64, 8);
  HdrSet changed = set;
  changed.gain[0] = 0x200;

  // COMMIT in the cycle of the start of frame stays pending for the next frame
  {
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8);
    model.beat(uniform_value(1000), true, false);
    model.set_shadow(changed);
    model.commit();
    for (uint32_t b = 1; b < 16; ++b) model.beat(uniform_value(1000), false, b == 15);
    for (uint32_t y = 1; y < 8; ++y) send_line(&model, flat(1000), y, 16, false, true);
    check(model.pending(), "the commit is still pending");
    send_frame(&model, flat(1000), 64, 8);
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 3 && !results[1].took_commit && results[1].set.gain_of(0) == 0x100 &&
              results[2].took_commit && results[2].set.gain_of(0) == 0x200,
          "the frame after takes the set");
  }

  // CTRL.ENABLE cleared with the start of frame: one real beat, then pads
  {
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8);
    model.beat(uniform_value(1100), true, false);
    model.set_enable(false);
    std::vector<HdrResult> results = drain_results(&model);
    check(results.size() == 2 && results[1].merge_row[3] == kHdrFreshMoved && results[1].merge_row[4] == kHdrKeep &&
              results[1].cut_by_disable,
          "the start-of-frame beat is taken and the rest is padded");
  }

  // W1C of ERR with an error in the same cycle keeps the bit, and ERR_FIRST takes the new error
  {
    HdrModel model = started_model(set);
    send_frame(&model, flat(1000), 64, 8);
    send_line(&model, flat(1000), 0, 1, false, false);
    model.clear_err(DPL_HDR_ERR_ALL);
    send_frame(&model, flat(1000), 64, 8);
    model.clear_err(DPL_HDR_ERR_ALL);
    send_line(&model, flat(1000), 0, 2, false, false);
    check_equal(model.err_bits(), DPL_HDR_ERR_EXTRA_LINES, "the bit set in the cycle of the clear stays");
    check_equal(model.err_first(), kHdrExtraLines | (1u << 16), "ERR_FIRST records the new error");
  }

  // A read error on the last row gives no restart; a write error on the last burst does
  {
    HdrModel model = started_model(set, true);
    send_frame(&model, flat(1000), 64, 8);
    answer_all(&model);
    send_line(&model, flat(1000), 0, 16, true, true);
    uint64_t address = 0;
    int taken = 0;
    while (model.next_read(&address)) model.read_beat(address, ++taken == 64);
    for (uint32_t y = 1; y < 8; ++y) send_line(&model, flat(1000), y, 16, false, true);
    answer_all(&model);
    send_line(&model, flat(1000), 0, 16, true, true);
    std::vector<HdrResult> results = drain_results(&model);
    std::vector<HdrBurst> reads, writes;
    check(results.size() == 2 && results[1].read_errors.size() == 1 &&
              results[1].state[7 * 64 + 63] == word(16000, 1, false) && model.bursts(2, &reads, &writes) &&
              !reads.empty(),
          "a read error on the last row leaves the next frame reading");
    check(model.problem().empty(), "no call refused: " + model.problem());
  }
}

}  // namespace

int main() {
  test_registers();
  test_arithmetic();
  test_merge_rows();
  test_block_grid();
  test_front_end();
  test_exposures();
  test_restarts_and_ring();
  test_memory();
  test_tracked_read_errors();
  test_requests_that_meet();
  std::printf("hdr_model_selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
