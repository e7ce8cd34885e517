// Color-polarization demosaic model dump

#include <cerrno>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <map>
#include <string>
#include <vector>

#include "cpd_model.h"

namespace {

[[noreturn]] void fail(const std::string& message) {
  std::cerr << "cpd_model_dump: " << message << "\n";
  std::exit(2);
}

uint32_t parse_number(const std::string& option, const std::string& text) {
  errno = 0;
  char* end = nullptr;
  unsigned long long value = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0' || errno != 0 || value > 0xFFFFFFFFull)
    fail("bad value '" + text + "' for " + option);
  return static_cast<uint32_t>(value);
}

void put_int32(std::vector<uint8_t>* out, int32_t value) {
  uint32_t word = static_cast<uint32_t>(value);
  for (int n = 0; n < 4; ++n) out->push_back(static_cast<uint8_t>(word >> (8 * n)));
}

}  // namespace

int main(int argc, char** argv) {
  // Read the options
  std::map<std::string, std::string> options;
  const char* names[] = {"--width", "--height", "--geom-reg", "--format", "--map0", "--map1", "--black0",
                         "--black1", "--wb0", "--wb1", "--raw", "--out"};
  for (int n = 1; n < argc; n += 2) {
    std::string option = argv[n];
    bool known = false;
    for (const char* name : names) known |= option == name;
    if (!known) fail("unknown option " + option);
    if (n + 1 >= argc) fail("missing value for " + option);
    options[option] = argv[n + 1];
  }
  for (const char* name : names)
    if (!options.count(name)) fail(std::string("missing option ") + name);

  uint32_t width = parse_number("--width", options["--width"]);
  uint32_t height = parse_number("--height", options["--height"]);
  CpdSet set;
  set.geom = parse_number("--geom-reg", options["--geom-reg"]);
  set.format = parse_number("--format", options["--format"]);
  set.map0 = parse_number("--map0", options["--map0"]);
  set.map1 = parse_number("--map1", options["--map1"]);
  set.black0 = parse_number("--black0", options["--black0"]);
  set.black1 = parse_number("--black1", options["--black1"]);
  set.wb0 = parse_number("--wb0", options["--wb0"]);
  set.wb1 = parse_number("--wb1", options["--wb1"]);
  if (set.width() != width || set.height() != height) {
    char message[128];
    std::snprintf(message, sizeof message, "GEOM 0x%08X gives %ux%u, not %ux%u", set.geom, set.width(),
                  set.height(), width, height);
    fail(message);
  }

  // Load the raw frame
  std::ifstream raw_file(options["--raw"], std::ios::binary);
  if (!raw_file) fail("cannot open " + options["--raw"]);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(raw_file)), std::istreambuf_iterator<char>());
  size_t pixels = static_cast<size_t>(width) * height;
  if (bytes.size() != 2 * pixels)
    fail(options["--raw"] + " holds " + std::to_string(bytes.size()) + " bytes, expected " +
         std::to_string(2 * pixels));

  // Stream the frame through the front end
  CpdFrontEnd front_end;
  front_end.set_shadow(set);
  front_end.commit();
  front_end.set_enable(true);
  uint32_t per_line = width / 4;
  for (uint32_t y = 0; y < height; ++y) {
    for (uint32_t b = 0; b < per_line; ++b) {
      uint64_t data = 0;
      for (uint32_t lane = 0; lane < 4; ++lane) {
        size_t index = 2 * (static_cast<size_t>(y) * width + 4 * b + lane);
        uint64_t pixel = bytes[index] | (static_cast<uint64_t>(bytes[index + 1]) << 8);
        data |= pixel << (16 * lane);
      }
      front_end.beat(data, y == 0 && b == 0, b + 1 == per_line);
    }
  }
  CpdFrame frame;
  if (!front_end.pop_frame(&frame)) fail("the front end completed no frame");
  if (front_end.err_bits() != 0) fail("the front end recorded geometry errors");

  // Interpolate and write the records
  CpdImage image = cpd_interpolate_and_stokes(frame);
  std::vector<uint8_t> out;
  out.reserve(image.pixels.size() * 44);
  uint32_t saturated = 0, clamped = 0;
  for (const CpdPixel& pixel : image.pixels) {
    for (uint32_t k = 0; k < DPL_CPD_COMPONENTS; ++k) {
      bool is_signed = k % 3 != 0;
      int32_t value = is_signed ? static_cast<int16_t>(pixel.comp[k]) : pixel.comp[k];
      put_int32(&out, value);
    }
    put_int32(&out, pixel.sat);
    put_int32(&out, pixel.black);
    saturated += pixel.sat;
    clamped += pixel.black;
  }
  std::ofstream out_file(options["--out"], std::ios::binary);
  if (!out_file) fail("cannot open " + options["--out"]);
  out_file.write(reinterpret_cast<const char*>(out.data()), static_cast<std::streamsize>(out.size()));
  if (!out_file) fail("cannot write " + options["--out"]);

  std::printf("cpd_model_dump: %ux%u %u-bit %s frame, map %s, %ux%u pixels (%u saturated, %u black-clamped) "
              "written to %s\n",
              width, height, set.bits(), set.super() ? "superpixel" : "bilinear",
              image.values_defined ? "valid" : "not a permutation", image.width, image.height, saturated,
              clamped, options["--out"].c_str());
  return 0;
}
