// HDR merge and temporal denoiser model dump

#include <algorithm>
#include <cerrno>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "hdr_model.h"

namespace {

[[noreturn]] void fail(const std::string& message) {
  std::cerr << "hdr_model_dump: " << message << "\n";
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

std::vector<uint8_t> load(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) fail("cannot open " + path);
  return std::vector<uint8_t>((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
}

uint32_t get_u16(const std::vector<uint8_t>& bytes, size_t index) {
  return bytes[2 * index] | (static_cast<uint32_t>(bytes[2 * index + 1]) << 8);
}

void put_int32(std::vector<uint8_t>* out, uint32_t word) {
  for (int n = 0; n < 4; ++n) out->push_back(static_cast<uint8_t>(word >> (8 * n)));
}

}  // namespace

int main(int argc, char** argv) {
  // Read the options
  std::map<std::string, std::string> options;
  const char* names[] = {"--registers", "--frames", "--raw", "--tags", "--lines", "--out"};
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

  // Program the shadow set from "offset value" pairs
  HdrSet set;
  std::istringstream pairs(options["--registers"]);
  std::string offset_text, value_text;
  while (pairs >> offset_text >> value_text) {
    uint32_t offset = parse_number("--registers", offset_text);
    if (!set.write(offset, parse_number("--registers", value_text)))
      fail("offset " + offset_text + " is not in the set");
  }
  const uint32_t frames = parse_number("--frames", options["--frames"]);
  const uint32_t width = set.width(), height = set.height();
  const size_t pixels = static_cast<size_t>(width) * height;

  // Load the raw frames, the tags and the beats sent of each line
  std::vector<uint8_t> raw = load(options["--raw"]);
  if (raw.size() != 2 * pixels * frames)
    fail(options["--raw"] + " holds " + std::to_string(raw.size()) + " bytes, expected " +
         std::to_string(2 * pixels * frames));
  std::vector<uint8_t> lines = load(options["--lines"]);
  if (lines.size() != static_cast<size_t>(frames) * height)
    fail(options["--lines"] + " holds " + std::to_string(lines.size()) + " bytes, expected " +
         std::to_string(static_cast<size_t>(frames) * height));
  std::vector<uint32_t> tags;
  std::istringstream tag_list(options["--tags"]);
  std::string tag_text;
  while (std::getline(tag_list, tag_text, ',')) tags.push_back(parse_number("--tags", tag_text) & 3);
  if (tags.size() != frames) fail("--tags needs one tag a frame");

  // Stream the frames; a line sent short is padded by the geometry checker
  HdrModel model(false);
  model.set_shadow(set);
  model.commit();
  model.set_enable(true);
  uint32_t short_lines = 0;
  for (uint32_t f = 0; f < frames; ++f) {
    for (uint32_t y = 0; y < height; ++y) {
      uint32_t count = std::min<uint32_t>(lines[static_cast<size_t>(f) * height + y], width / 4);
      if (count == 0) fail("a line needs at least one beat");
      short_lines += count < width / 4;
      for (uint32_t b = 0; b < count; ++b) {
        uint64_t data = 0;
        for (uint32_t lane = 0; lane < 4; ++lane) {
          size_t index = static_cast<size_t>(f) * pixels + static_cast<size_t>(y) * width + 4 * b + lane;
          data |= static_cast<uint64_t>(get_u16(raw, index)) << (16 * lane);
        }
        model.beat(data, y == 0 && b == 0, b + 1 == count, tags[f]);
      }
    }
  }

  // Write state, output code, decision and merge row of every pixel of every frame
  std::vector<uint8_t> out;
  uint32_t results = 0, moved = 0, passes = 0;
  HdrResult result;
  while (model.pop_result(&result)) {
    for (size_t n = 0; n < pixels; ++n) put_int32(&out, result.state[n]);
    for (size_t n = 0; n < pixels; ++n) put_int32(&out, result.pixels[n]);
    for (size_t n = 0; n < pixels; ++n) put_int32(&out, result.moved[n]);
    for (size_t n = 0; n < pixels; ++n) put_int32(&out, result.merge_row[n]);
    put_int32(&out, result.exposure);
    for (uint8_t flag : result.moved) moved += flag;
    passes += result.pass;
    ++results;
  }
  if (results != frames) fail("the model formed " + std::to_string(results) + " frames of " + std::to_string(frames));
  if (model.err_bits() & DPL_HDR_ERR_GEOM_ALL & ~DPL_HDR_ERR_SHORT_LINE) fail("unexpected geometry errors");
  std::ofstream out_file(options["--out"], std::ios::binary);
  if (!out_file) fail("cannot open " + options["--out"]);
  out_file.write(reinterpret_cast<const char*>(out.data()), static_cast<std::streamsize>(out.size()));
  if (!out_file) fail("cannot write " + options["--out"]);

  std::printf("hdr_model_dump: %u frames of %ux%u, %u short lines, %u pass frames, %u moved pixels, written to %s\n",
              frames, width, height, short_lines, passes, moved, options["--out"].c_str());
  return 0;
}
