// Color-polarization demosaic interpolation, Stokes and output beats

#include <algorithm>

#include "cpd_model.h"

namespace {

// Map a coordinate outside 0 to n - 1 onto the same channel four positions further in
uint32_t border(int64_t u, uint32_t n) {
  if (u < 0) return static_cast<uint32_t>(u + 4);
  if (u > static_cast<int64_t>(n) - 1) return static_cast<uint32_t>(u - 4);
  return static_cast<uint32_t>(u);
}

uint32_t sample(const CpdFrame& frame, int64_t x, int64_t y) {
  uint32_t column = border(x, frame.width());
  uint32_t row = border(y, frame.height());
  return frame.value[static_cast<size_t>(row) * frame.width() + column];
}

uint8_t sample_flags(const CpdFrame& frame, int64_t x, int64_t y) {
  uint32_t column = border(x, frame.width());
  uint32_t row = border(y, frame.height());
  return frame.flags[static_cast<size_t>(row) * frame.width() + column];
}

// Map position of every channel, looked up once per frame
struct Positions {
  uint32_t x[16];
  uint32_t y[16];
  explicit Positions(const CpdSet& set) {
    for (uint32_t c = 0; c < 16; ++c) set.position(c, &x[c], &y[c]);
  }
};

CpdChannels bilinear(const CpdFrame& frame, const Positions& positions, uint32_t x, uint32_t y) {
  CpdChannels channels{};
  for (uint32_t c = 0; c < 16; ++c) {
    uint32_t cx = positions.x[c], cy = positions.y[c];
    int64_t dx = (x + 4 - cx) & 3;
    int64_t dy = (y + 4 - cy) & 3;
    int64_t xa = static_cast<int64_t>(x) - dx;
    int64_t ya = static_cast<int64_t>(y) - dy;

    // Sum the four lattice samples, skipping zero weights
    uint32_t sum = (4 - dx) * (4 - dy) * sample(frame, xa, ya);
    if (dx) sum += dx * (4 - dy) * sample(frame, xa + 4, ya);
    if (dy) sum += (4 - dx) * dy * sample(frame, xa, ya + 4);
    if (dx && dy) sum += dx * dy * sample(frame, xa + 4, ya + 4);
    channels[c] = static_cast<uint16_t>(sum);
  }
  return channels;
}

CpdChannels superpixel(const CpdFrame& frame, const Positions& positions, uint32_t x, uint32_t y) {
  CpdChannels channels{};
  for (uint32_t c = 0; c < 16; ++c)
    channels[c] = static_cast<uint16_t>(16 * sample(frame, 4 * x + positions.x[c], 4 * y + positions.y[c]));
  return channels;
}

}  // namespace

CpdChannels cpd_bilinear(const CpdFrame& frame, uint32_t x, uint32_t y) {
  return bilinear(frame, Positions(frame.set), x, y);
}

CpdChannels cpd_superpixel(const CpdFrame& frame, uint32_t x, uint32_t y) {
  return superpixel(frame, Positions(frame.set), x, y);
}

uint8_t cpd_output_flags(const CpdFrame& frame, uint32_t x, uint32_t y) {
  uint8_t flags = 0;
  if (frame.set.super()) {
    for (uint32_t j = 0; j < 4; ++j)
      for (uint32_t i = 0; i < 4; ++i) flags |= sample_flags(frame, 4 * x + i, 4 * y + j);
    return flags;
  }
  for (int64_t j = -3; j <= 3; ++j)
    for (int64_t i = -3; i <= 3; ++i)
      flags |= sample_flags(frame, static_cast<int64_t>(x) + i, static_cast<int64_t>(y) + j);
  return flags;
}

int32_t cpd_scale(uint32_t gain, int64_t total) {
  int64_t product = static_cast<int64_t>(gain) * total + (int64_t{1} << 17);

  // Floor division, so negative values round toward minus infinity
  int64_t quotient = product >= 0 ? product >> 18 : -((-product + (int64_t{1} << 18) - 1) >> 18);
  return static_cast<int32_t>(quotient);
}

std::array<uint16_t, 9> cpd_stokes(const CpdChannels& channels, const CpdSet& set) {
  std::array<uint16_t, 9> comp{};
  for (uint32_t color = 0; color < 3; ++color) {
    // Per-angle values in thirty-seconds of a code, green averaged over Gr and Gb
    int64_t angle[4];
    for (uint32_t a = 0; a < 4; ++a) {
      if (color == 0) angle[a] = 2 * channels[DPL_CPD_CODE(DPL_CPD_QUAD_R, a)];
      else if (color == 1) angle[a] = channels[DPL_CPD_CODE(DPL_CPD_QUAD_GR, a)] + channels[DPL_CPD_CODE(DPL_CPD_QUAD_GB, a)];
      else angle[a] = 2 * channels[DPL_CPD_CODE(DPL_CPD_QUAD_B, a)];
    }

    // Ideal analysis, white balance and rounding
    int64_t total0 = angle[DPL_CPD_ANGLE_0] + angle[DPL_CPD_ANGLE_90];
    int64_t total1 = angle[DPL_CPD_ANGLE_0] - angle[DPL_CPD_ANGLE_90];
    int64_t total2 = angle[DPL_CPD_ANGLE_45] - angle[DPL_CPD_ANGLE_135];
    uint32_t gain = set.gain(color);
    comp[3 * color + 0] = static_cast<uint16_t>(cpd_scale(gain, total0));
    comp[3 * color + 1] = static_cast<uint16_t>(cpd_scale(gain, total1));
    comp[3 * color + 2] = static_cast<uint16_t>(cpd_scale(gain, total2));
  }
  return comp;
}

CpdImage cpd_interpolate_and_stokes(const CpdFrame& frame) {
  CpdImage image;
  image.number = frame.number;
  image.set = frame.set;
  image.width = frame.set.out_width();
  image.height = frame.set.out_height();
  image.values_defined = frame.set.map_valid();
  image.pixels.resize(static_cast<size_t>(image.width) * image.height);

  // Bilinear flags as two passes of a 7-tap OR, since rows and columns map independently
  std::vector<uint8_t> row_flags;
  bool super = frame.set.super();
  Positions positions(frame.set);
  if (!super) {
    uint32_t width = frame.width(), height = frame.height();
    row_flags.assign(static_cast<size_t>(width) * height, 0);
    for (uint32_t y = 0; y < height; ++y)
      for (uint32_t x = 0; x < width; ++x) {
        uint8_t flags = 0;
        for (int64_t i = -3; i <= 3; ++i) flags |= sample_flags(frame, static_cast<int64_t>(x) + i, y);
        row_flags[static_cast<size_t>(y) * width + x] = flags;
      }
  }

  for (uint32_t y = 0; y < image.height; ++y) {
    for (uint32_t x = 0; x < image.width; ++x) {
      CpdPixel& pixel = image.pixels[static_cast<size_t>(y) * image.width + x];
      CpdChannels channels = super ? superpixel(frame, positions, x, y) : bilinear(frame, positions, x, y);
      pixel.comp = cpd_stokes(channels, frame.set);

      // Gather the flags
      uint8_t flags = 0;
      if (super) {
        flags = cpd_output_flags(frame, x, y);
      } else {
        for (int64_t j = -3; j <= 3; ++j) {
          uint32_t row = border(static_cast<int64_t>(y) + j, frame.height());
          flags |= row_flags[static_cast<size_t>(row) * frame.width() + x];
        }
      }
      pixel.sat = (flags & kCpdFlagSat) != 0;
      pixel.black = (flags & kCpdFlagBlack) != 0;
    }
  }
  return image;
}

std::vector<CpdBeat> cpd_beats(const CpdImage& image) {
  std::vector<CpdBeat> beats;
  uint32_t per_line = (image.width + 3) / 4;
  beats.reserve(static_cast<size_t>(per_line) * image.height);

  for (uint32_t y = 0; y < image.height; ++y) {
    for (uint32_t b = 0; b < per_line; ++b) {
      CpdBeat beat;
      beat.line = y;
      beat.first = 4 * b;
      beat.pixels = std::min<uint32_t>(4, image.width - 4 * b);
      beat.last = b + 1 == per_line;
      if (y == 0 && b == 0) beat.user |= DPL_CPD_TUSER_SOF;

      // Pack the carried pixels from position 0 upward
      for (uint32_t i = 0; i < beat.pixels; ++i) {
        const CpdPixel& pixel = image.pixels[static_cast<size_t>(y) * image.width + 4 * b + i];
        for (uint32_t k = 0; k < DPL_CPD_COMPONENTS; ++k) beat.data[DPL_CPD_COMPONENTS * i + k] = pixel.comp[k];
        if (pixel.sat) beat.user |= DPL_CPD_TUSER_SAT(i);
        if (pixel.black) beat.user |= DPL_CPD_TUSER_BLACK(i);
      }
      beats.push_back(beat);
    }
  }
  return beats;
}
