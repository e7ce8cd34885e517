// Reference model frame dump

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "../../sw/dpl_regs.h"
#include "dpl_model.h"
#include "dpl_model_cal.h"

namespace {

struct Description {
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t bits = 12;
  uint32_t layout[4] = {2, 1, 3, 0};
  uint32_t x0 = 0;
  uint32_t y0 = 0;
  uint32_t black[4] = {0, 0, 0, 0};
  uint32_t demosaic = DPL_FORMAT_DMS_BILINEAR;
  bool half = false;
  uint32_t floor = 0;
  std::string pixel_file;
  bool binary = false;
  bool has_cal = false;
  uint32_t cal = 0;
  std::string knot_file;
  bool matrices = false;
};

[[noreturn]] void fail(const std::string& message) {
  std::cerr << "model_dump: " << message << "\n";
  std::exit(2);
}

std::string directory_of(const std::string& path) {
  size_t slash = path.find_last_of('/');
  return slash == std::string::npos ? std::string() : path.substr(0, slash + 1);
}

Description read_description(const std::string& path) {
  std::ifstream in(path);
  if (!in) fail("cannot open " + path);
  Description d;
  std::string line;
  while (std::getline(in, line)) {
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key)) continue;
    bool ok = true;
    if (key == "width") ok = static_cast<bool>(fields >> d.width);
    else if (key == "height") ok = static_cast<bool>(fields >> d.height);
    else if (key == "bits") ok = static_cast<bool>(fields >> d.bits);
    else if (key == "layout") ok = static_cast<bool>(fields >> d.layout[0] >> d.layout[1] >> d.layout[2] >> d.layout[3]);
    else if (key == "roi") ok = static_cast<bool>(fields >> d.x0 >> d.y0);
    else if (key == "black") ok = static_cast<bool>(fields >> d.black[0] >> d.black[1] >> d.black[2] >> d.black[3]);
    else if (key == "floor") ok = static_cast<bool>(fields >> d.floor);
    else if (key == "half") {
      int value = 0;
      ok = static_cast<bool>(fields >> value);
      d.half = value != 0;
    } else if (key == "demosaic") {
      std::string mode;
      ok = static_cast<bool>(fields >> mode);
      if (mode == "bilinear") d.demosaic = DPL_FORMAT_DMS_BILINEAR;
      else if (mode == "edge") d.demosaic = DPL_FORMAT_DMS_EDGE;
      else if (mode == "super") d.demosaic = DPL_FORMAT_DMS_SUPER;
      else ok = false;
    } else if (key == "cal") {
      uint32_t knots_x = 0, knots_y = 0, spacing = 0, bank = 0, bypass = 0;
      ok = static_cast<bool>(fields >> knots_x >> knots_y >> spacing >> bank >> bypass) && knots_x < 64 &&
           knots_y < 64 && spacing < 512 && bank < 2 && bypass < 2;
      d.has_cal = true;
      d.cal = (knots_x << DPL_CAL_KNOTS_X_SHIFT) | (knots_y << DPL_CAL_KNOTS_Y_SHIFT) |
              (spacing << DPL_CAL_SPACING_SHIFT) | (bank ? DPL_CAL_BANK : 0) | (bypass ? DPL_CAL_BYPASS : 0);
    } else if (key == "knots") {
      ok = static_cast<bool>(fields >> d.knot_file);
      if (!d.knot_file.empty() && d.knot_file[0] != '/') d.knot_file = directory_of(path) + d.knot_file;
    } else if (key == "matrices") {
      int value = 0;
      ok = static_cast<bool>(fields >> value);
      d.matrices = value != 0;
    } else if (key == "pixels") {
      std::string kind;
      ok = static_cast<bool>(fields >> d.pixel_file >> kind) && (kind == "text" || kind == "binary");
      d.binary = kind == "binary";
      if (!d.pixel_file.empty() && d.pixel_file[0] != '/') d.pixel_file = directory_of(path) + d.pixel_file;
    } else {
      fail("unknown key '" + key + "' in " + path);
    }
    if (!ok) fail("bad value for '" + key + "' in " + path);
  }
  if (d.pixel_file.empty()) fail("no pixels line in " + path);
  if (d.width < 4 || d.width % 4 != 0 || d.height == 0) fail("width must be a multiple of 4 and height positive");
  if (d.bits != 8 && d.bits != 10 && d.bits != 12) fail("bits must be 8, 10 or 12");
  return d;
}

std::vector<uint16_t> read_pixels(const Description& d) {
  size_t count = static_cast<size_t>(d.width) * d.height;
  std::vector<uint16_t> pixels(count);
  if (d.binary) {
    std::ifstream in(d.pixel_file, std::ios::binary);
    if (!in) fail("cannot open " + d.pixel_file);
    std::vector<unsigned char> bytes(count * 2);
    in.read(reinterpret_cast<char*>(bytes.data()), static_cast<std::streamsize>(bytes.size()));
    if (static_cast<size_t>(in.gcount()) != bytes.size()) fail("short binary pixel file " + d.pixel_file);
    for (size_t i = 0; i < count; i++) pixels[i] = static_cast<uint16_t>(bytes[2 * i] | (bytes[2 * i + 1] << 8));
  } else {
    std::ifstream in(d.pixel_file);
    if (!in) fail("cannot open " + d.pixel_file);
    for (size_t i = 0; i < count; i++) {
      unsigned value = 0;
      if (!(in >> value) || value > 0xFFFF) fail("pixel file " + d.pixel_file + " ends early or holds a value above 65535");
      pixels[i] = static_cast<uint16_t>(value);
    }
  }
  return pixels;
}

DplRegs make_regs(const Description& d) {
  DplRegs regs = DplRegs::reset_values();
  regs.set(DPL_GEOM_SIZE, (d.width << DPL_GEOM_WIDTH_SHIFT) | (d.height << DPL_GEOM_HEIGHT_SHIFT));
  regs.set(DPL_GEOM_ROI, (d.x0 << DPL_GEOM_X0_SHIFT) | (d.y0 << DPL_GEOM_Y0_SHIFT));
  uint32_t bits = d.bits == 8 ? DPL_FORMAT_BITS_8 : d.bits == 10 ? DPL_FORMAT_BITS_10 : DPL_FORMAT_BITS_12;
  uint32_t layout = d.layout[0] | (d.layout[1] << 2) | (d.layout[2] << 4) | (d.layout[3] << 6);
  regs.set(DPL_FORMAT, (bits << DPL_FORMAT_BITS_SHIFT) | (layout << DPL_FORMAT_LAYOUT_SHIFT) |
                           (d.demosaic << DPL_FORMAT_DMS_SHIFT) | (d.half ? DPL_FORMAT_HALF : 0));
  regs.set(DPL_BLACK_0_45, (d.black[0] << DPL_BLACK_LO_SHIFT) | (d.black[1] << DPL_BLACK_HI_SHIFT));
  regs.set(DPL_BLACK_90_135, (d.black[2] << DPL_BLACK_LO_SHIFT) | (d.black[3] << DPL_BLACK_HI_SHIFT));
  regs.set(DPL_POL_FLOOR, d.floor & DPL_POL_FLOOR_MASK);
  if (d.has_cal) regs.set(DPL_CAL, d.cal);
  return regs;
}

// Knot file lines: bank kx ky and twelve coefficients
DplTables read_knots(const Description& d) {
  DplTables tables;
  if (d.knot_file.empty()) return tables;
  std::ifstream in(d.knot_file);
  if (!in) fail("cannot open " + d.knot_file);
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    int bank = 0, kx = 0, ky = 0;
    if (!(fields >> bank)) continue;
    std::array<int16_t, 12> knot{};
    bool ok = static_cast<bool>(fields >> kx >> ky) && bank >= 0 && bank < 2 && kx >= 0 && kx < 33 && ky >= 0 && ky < 33;
    for (int c = 0; ok && c < 12; c++) {
      int value = 0;
      ok = static_cast<bool>(fields >> value) && value >= -32768 && value <= 32767;
      knot[c] = static_cast<int16_t>(value);
    }
    if (!ok) fail("bad knot line '" + line + "' in " + d.knot_file);
    tables.cal[bank][33 * ky + kx] = knot;
  }
  return tables;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::cerr << "usage: model_dump DESCRIPTION OUTPUT\n";
    return 2;
  }
  Description d = read_description(argv[1]);
  std::vector<uint16_t> pixels = read_pixels(d);

  // Stream the frame through the model
  DplModel model;
  model.set_next_config(make_regs(d), read_knots(d));
  model.set_enable(true);
  uint32_t beats = d.width / 4;
  for (uint32_t y = 0; y < d.height; y++) {
    for (uint32_t b = 0; b < beats; b++) {
      DplInBeat beat;
      for (int lane = 0; lane < 4; lane++) beat.pix[lane] = pixels[static_cast<size_t>(y) * d.width + 4 * b + lane];
      beat.sof = y == 0 && b == 0;
      beat.eol = b == beats - 1;
      model.push_beat(beat);
    }
  }

  DplFrameOut frame;
  if (!model.pop_frame(frame)) fail("the model produced no frame");
  if (model.err_bits() != 0) fail("the model recorded a geometry error on a clean frame");

  // Write one line per output pixel
  std::FILE* out = std::fopen(argv[2], "w");
  if (!out) fail(std::string("cannot write ") + argv[2]);
  std::fprintf(out, "# wout %u hout %u\n# x y pad sat i0 i45 i90 i135 s0 s1 s2%s\n", frame.wout, frame.hout,
               d.matrices ? " m0 .. m11" : "");
  const uint32_t step = frame.wout == frame.width ? 1 : 2;
  for (uint32_t y = 0; y < frame.hout; y++) {
    for (uint32_t x = 0; x < frame.wout; x++) {
      const DplPixel& p = frame.pixels[static_cast<size_t>(y) * frame.wout + x];
      std::fprintf(out, "%u %u %d %d %d %d %d %d %d %d %d", x, y, p.pad, p.sat, p.intensity[0], p.intensity[1],
                   p.intensity[2], p.intensity[3], p.s0, p.s1, p.s2);

      // Matrix at the pixel's sensor position, pad pixels included
      if (d.matrices) {
        const DplCal::Matrix m = DplCal::matrix(frame.regs, frame.tables, step * x + d.x0, step * y + d.y0);
        for (int32_t coefficient : m) std::fprintf(out, " %d", coefficient);
      }
      std::fputc('\n', out);
    }
  }
  std::fclose(out);
  return 0;
}
