// HDR merge reference

#pragma once

#include <algorithm>
#include <cstdint>

namespace update_ref {

constexpr int kLevels = 16;
constexpr int kExposures = 4;
constexpr int kRecipMax = 78;
constexpr uint32_t kValueMax = (1u << 24) - 1;

// Rows of the merge table, in the order of the specification
enum Row {
  kKeep,
  kCleanFirst,
  kCleanMoved,
  kCleanStatic,
  kClipFirst,
  kClipBound,
  kClipMoved,
  kClipStatic,
  kRows
};

inline const char* row_name(int row) {
  static const char* const names[kRows] = {
      "pad or pass",         "not clipped, C = 0",       "not clipped, moved", "not clipped, static",
      "clipped, no estimate", "clipped, lower bound", "clipped, moved",     "clipped, static"};
  return names[row];
}

struct Settings {
  int expo = 0;
  bool pass = false;
  int cmax = 1;
  int weight[kExposures][kLevels] = {};
  int shift = 0;
  bool wide = false;
};

struct Sample {
  uint32_t y = 0;
  uint32_t v = 0;
  int c = 0;
  bool b = false;
  bool clip = false;
  int level = 0;
  bool moved = false;
};

struct Result {
  uint32_t v = 0;
  int c = 0;
  bool b = false;
  uint16_t pixel = 0;
  int row = kKeep;

  uint32_t word() const { return v | (static_cast<uint32_t>(c) << 24) | (static_cast<uint32_t>(b) << 30); }
};

// Floor of a / b for b > 0, toward minus infinity
inline int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && (a < 0)) q -= 1;
  return q;
}

inline int64_t recip(int n) { return (65536 + n / 2) / n; }

inline uint16_t output_code(uint32_t v, int c, bool b, const Settings& s) {
  const int64_t full = s.wide ? 65535 : 4095;
  if (c == 0 && b) return static_cast<uint16_t>(full);
  const int shift = std::min(s.shift, 12);
  const int64_t code = floor_div(static_cast<int64_t>(v) + (int64_t{1} << (shift + 3)), int64_t{1} << (shift + 4));
  return static_cast<uint16_t>(std::min(code, full));
}

inline Result merge(const Sample& in, bool pad, const Settings& s) {
  Result out;
  const int cmax = s.cmax == 0 ? 1 : s.cmax;
  const int w = s.weight[s.expo][in.level];
  const bool estimate = in.c > 0;

  if (pad || s.pass) {
    out = {in.v, in.c, in.b, 0, kKeep};
  } else if (!in.clip && !estimate) {
    out = {in.y, std::min(w, cmax), false, 0, kCleanFirst};
  } else if (!in.clip && in.moved) {
    out = {in.y, std::min(w, cmax), false, 0, kCleanMoved};
  } else if (!in.clip) {
    const int64_t q = w * recip(in.c + w);
    const int64_t diff = static_cast<int64_t>(in.y) - static_cast<int64_t>(in.v);
    const int64_t delta = floor_div(diff * q + 32768, 65536);
    out = {static_cast<uint32_t>(static_cast<int64_t>(in.v) + delta), std::min(in.c + w, cmax), false, 0,
           kCleanStatic};
  } else if (!estimate && !in.b) {
    out = {in.y, 0, true, 0, kClipFirst};
  } else if (!estimate) {
    out = {std::max(in.v, in.y), 0, true, 0, kClipBound};
  } else if (in.moved) {
    out = {in.y, 0, true, 0, kClipMoved};
  } else {
    out = {in.v, in.c, false, 0, kClipStatic};
  }

  out.pixel = output_code(out.v, out.c, out.b, s);
  return out;
}

}  // namespace update_ref
