// Color-polarization harness options

#include "cpd_options.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "cpd_model.h"
#include "dpl_cpd_regs.h"
#include "tb_random.h"

namespace {

const char* const kOrders[] = {"rggb", "grbg", "gbrg", "bggr"};

// Quadrant at block position (bx, by) of each Bayer order
const uint32_t kOrderQuadrants[4][4] = {
    {DPL_CPD_QUAD_R, DPL_CPD_QUAD_GR, DPL_CPD_QUAD_GB, DPL_CPD_QUAD_B},
    {DPL_CPD_QUAD_GR, DPL_CPD_QUAD_R, DPL_CPD_QUAD_B, DPL_CPD_QUAD_GB},
    {DPL_CPD_QUAD_GB, DPL_CPD_QUAD_B, DPL_CPD_QUAD_R, DPL_CPD_QUAD_GR},
    {DPL_CPD_QUAD_B, DPL_CPD_QUAD_GB, DPL_CPD_QUAD_GR, DPL_CPD_QUAD_R},
};

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

bool to_uint(const std::string& text, uint32_t& value) {
  char* end = nullptr;
  unsigned long long parsed = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0' || parsed > 0xFFFFFFFFull) return false;
  value = static_cast<uint32_t>(parsed);
  return true;
}

bool to_double(const std::string& text, double& value) {
  char* end = nullptr;
  value = std::strtod(text.c_str(), &end);
  return !text.empty() && *end == '\0';
}

bool to_list(const std::string& text, uint32_t* values, size_t count) {
  std::vector<std::string> parts = split(text, ',');
  if (parts.size() != count) return false;
  for (size_t k = 0; k < count; ++k)
    if (!to_uint(parts[k], values[k])) return false;
  return true;
}

bool parse_fault(const std::string& text, CpdFault& fault) {
  static const struct {
    const char* name;
    CpdFault fault;
  } kFaults[] = {{"short", CpdFault::short_line}, {"long", CpdFault::long_line}, {"noeol", CpdFault::no_eol},
                 {"early", CpdFault::early_sof},  {"extra", CpdFault::extra_lines}, {"nosof", CpdFault::no_sof}};
  for (const auto& entry : kFaults)
    if (text == entry.name) {
      fault = entry.fault;
      return true;
    }
  return false;
}

const struct {
  const char* name;
  CpdMeet meet;
} kMeets[] = {{"commit", CpdMeet::commit}, {"shadow", CpdMeet::shadow}, {"enable", CpdMeet::enable},
              {"clear", CpdMeet::clear},   {"err", CpdMeet::err},       {"access", CpdMeet::access},
              {"slice", CpdMeet::slice}};

// Name the first combination that the harness can't check, or return an empty string
std::string contradiction(const CpdOptions& options) {
  const int events = (options.fault != CpdFault::none && !options.early_commit) + options.commit_last_line +
                     options.early_commit + options.disable_mid + options.enable_mid +
                     (options.reset != CpdReset::none);
  if (events > 1) return "give at most one mid-run event (fault, commit, disable, enable or reset)";
  if (options.meet != CpdMeet::none) {
    if (events > 0 && !(options.meet == CpdMeet::err && options.fault == CpdFault::extra_lines && events == 1))
      return "--meet runs alone, except --meet err, which takes --fault extra";
    if (options.meet == CpdMeet::err && options.fault != CpdFault::extra_lines)
      return "--meet err needs --fault extra";
    if (options.meet != CpdMeet::access && options.frames < 8)
      return "--meet sweeps its request over the frames; give --frames 8 or more";
    if (options.expect_latency || options.expect_accept >= 0.0) return "--meet measures no target";
    if (options.vblank != 0 || options.pace < 1.0)
      return "--meet places its requests against the source's own pace; give --vblank 0 and no --pace";
  }
  if (options.early_commit && options.fault != CpdFault::none && options.fault != CpdFault::early_sof)
    return "--early-commit makes its own early start of frame";
  if (options.fault != CpdFault::none && options.frames < options.fault_frame + 2)
    return "a fault needs a clean frame after it; raise --frames";
  if (options.early_commit && options.fault_line == 0)
    return "--early-commit writes its commit on the line before the early start of frame; give --fault-line 1 or more";
  if ((options.commit_last_line || options.early_commit) && options.frames < 2)
    return "a commit between frames needs --frames 2 or more";
  if ((options.disable_mid || options.enable_mid || options.reset != CpdReset::none) && options.frames < 2)
    return "a mid-frame disable, enable or reset needs --frames 2 or more";
  if (options.expect_latency && (options.out_ready < 1.0 || options.out_stall > 0 || events > 0 ||
                                 options.fault != CpdFault::none))
    return "latency is specified with the output always ready and no mid-run event";
  if (options.expect_accept >= 0.0 && (events > 0 || options.fault != CpdFault::none))
    return "acceptance is measured on clean frames only";
  CpdSet set;
  set.geom = options.width | options.height << DPL_CPD_GEOM_HEIGHT_SHIFT;
  if (options.fault_line >= 0 && static_cast<uint32_t>(options.fault_line) >= set.height())
    return "--fault-line is past the frame";
  const uint32_t beats = set.width() / 4;
  if (options.fault == CpdFault::early_sof && options.fault_beats == 0 && options.fault_line == 0)
    return "an early start of frame on line 0 with no beat before it leaves nothing to cut";
  if (options.fault_beats >= 0) {
    const uint32_t count = static_cast<uint32_t>(options.fault_beats);
    if ((options.fault == CpdFault::short_line && (count == 0 || count >= beats)) ||
        (options.fault == CpdFault::early_sof && count >= beats) ||
        (options.fault == CpdFault::long_line && count <= beats) ||
        (options.fault == CpdFault::no_eol && count < beats))
      return "--fault-beats " + std::to_string(count) + " does not make a " + cpd_fault_name(options.fault) +
             " line of " + std::to_string(beats) + " beats";
  }
  return "";
}

}  // namespace

void cpd_build_map(uint32_t order, const uint32_t angles[4], uint32_t phase_x, uint32_t phase_y, uint32_t* map0,
                   uint32_t* map1) {
  uint64_t map = 0;
  for (uint32_t y = 0; y < 4; ++y)
    for (uint32_t x = 0; x < 4; ++x) {
      const uint32_t sx = (x + phase_x) % 4;
      const uint32_t sy = (y + phase_y) % 4;
      const uint32_t quadrant = kOrderQuadrants[order][2 * (sy / 2) + sx / 2];
      const uint32_t angle = angles[2 * (sy % 2) + sx % 2] / 45;
      map |= static_cast<uint64_t>(DPL_CPD_CODE(quadrant, angle)) << (4 * (4 * y + x));
    }
  *map0 = static_cast<uint32_t>(map);
  *map1 = static_cast<uint32_t>(map >> 32);
}

const char* cpd_meet_name(CpdMeet meet) {
  for (const auto& entry : kMeets)
    if (entry.meet == meet) return entry.name;
  return "none";
}

const char* cpd_fault_name(CpdFault fault) {
  switch (fault) {
    case CpdFault::short_line: return "short";
    case CpdFault::long_line: return "long";
    case CpdFault::no_eol: return "noeol";
    case CpdFault::early_sof: return "early";
    case CpdFault::extra_lines: return "extra";
    case CpdFault::no_sof: return "nosof";
    default: return "none";
  }
}

bool cpd_parse_options(int argc, char** argv, CpdOptions& options) {
  std::string map = "rggb";
  uint32_t angles[4] = {90, 45, 135, 0};
  uint32_t phase[2] = {0, 0};
  bool fault_frame_given = false;

  for (int k = 1; k < argc; ++k) {
    std::string name = argv[k];
    if (name.rfind("+", 0) == 0) continue;
    std::string value;
    const size_t equals = name.find('=');
    if (equals != std::string::npos) {
      value = name.substr(equals + 1);
      name = name.substr(0, equals);
    }

    // Flags
    if (name == "--commit-last-line") { options.commit_last_line = true; continue; }
    if (name == "--early-commit") { options.early_commit = true; continue; }
    if (name == "--disable-mid") { options.disable_mid = true; continue; }
    if (name == "--enable-mid") { options.enable_mid = true; continue; }
    if (name == "--reset-mid") { options.reset = CpdReset::mid; continue; }
    if (name == "--reset-flush") { options.reset = CpdReset::flush; continue; }
    if (name == "--expect-latency") { options.expect_latency = true; continue; }
    if (name == "--accept-from-output") { options.accept_from_output = true; continue; }

    if (equals == std::string::npos) {
      if (k + 1 >= argc) {
        std::printf("dpl_cpd_tb: option %s needs a value\n", name.c_str());
        return false;
      }
      value = argv[++k];
    }

    bool good = true;
    if (name == "--scene") options.scene = value;
    else if (name == "--noise") good = to_double(value, options.noise) && options.noise >= 0.0;
    else if (name == "--saturate") good = to_uint(value, options.saturate);
    else if (name == "--value") good = to_uint(value, options.value) && options.value <= 0xFFFF;
    else if (name == "--w") good = to_uint(value, options.width) && options.width <= 0x1FFF;
    else if (name == "--h") good = to_uint(value, options.height) && options.height <= 0x3FFF;
    else if (name == "--bits") {
      if (value == "8") options.bits_code = DPL_CPD_FORMAT_BITS_8;
      else if (value == "10") options.bits_code = DPL_CPD_FORMAT_BITS_10;
      else if (value == "12") options.bits_code = DPL_CPD_FORMAT_BITS_12;
      else if (value == "reserved") options.bits_code = 3;
      else good = false;
    } else if (name == "--mode") {
      if (value == "bilinear") options.mode = 0;
      else if (value == "super" || value == "superpixel") options.mode = 1;
      else good = false;
    } else if (name == "--map") map = value;
    else if (name == "--layout") {
      good = to_list(value, angles, 4);
      uint32_t seen = 0;
      for (uint32_t angle : angles) {
        good = good && angle % 45 == 0 && angle < 180;
        if (good) seen |= 1u << (angle / 45);
      }
      good = good && seen == 0xF;
    } else if (name == "--phase") good = to_list(value, phase, 2) && phase[0] < 4 && phase[1] < 4;
    else if (name == "--black") {
      good = to_list(value, options.black, 4);
      for (uint32_t level : options.black) good = good && level <= DPL_CPD_BLACK_MASK;
    } else if (name == "--gain") {
      good = to_list(value, options.gain, 3);
      for (uint32_t gain : options.gain) good = good && gain <= DPL_CPD_WB_MASK;
    } else if (name == "--frames") good = to_uint(value, options.frames) && options.frames >= 1;
    else if (name == "--seed") {
      uint32_t seed = 0;
      good = to_uint(value, seed);
      options.seed = seed;
    } else if (name == "--hblank") {
      uint32_t blank = 0;
      if (value == "rand") options.hblank = -1;
      else if ((good = to_uint(value, blank))) options.hblank = static_cast<int>(blank);
    } else if (name == "--hblank-max") good = to_uint(value, options.hblank_max);
    else if (name == "--vblank") {
      uint32_t blank = 0;
      if (value == "rand") options.vblank = -1;
      else if ((good = to_uint(value, blank))) options.vblank = static_cast<int>(blank);
    } else if (name == "--pace") good = to_double(value, options.pace) && options.pace > 0.0 && options.pace <= 1.0;
    else if (name == "--out-ready") good = to_double(value, options.out_ready) && options.out_ready > 0.0 &&
                                           options.out_ready <= 1.0;
    else if (name == "--out-stall") good = to_uint(value, options.out_stall);
    else if (name == "--fault") good = parse_fault(value, options.fault);
    else if (name == "--fault-line") {
      uint32_t line = 0;
      good = to_uint(value, line);
      options.fault_line = static_cast<int>(line);
    } else if (name == "--fault-beats") {
      uint32_t beats = 0;
      good = to_uint(value, beats) && beats < 0x10000;
      options.fault_beats = static_cast<int>(beats);
    } else if (name == "--fault-frame") {
      good = to_uint(value, options.fault_frame);
      fault_frame_given = true;
    } else if (name == "--early-height") good = to_uint(value, options.early_height) && options.early_height <= 0x3FFF;
    else if (name == "--reset-cycles") good = to_uint(value, options.reset_cycles) && options.reset_cycles >= 1;
    else if (name == "--meet") {
      const auto found = std::find_if(std::begin(kMeets), std::end(kMeets),
                                      [&](const auto& entry) { return value == entry.name; });
      good = found != std::end(kMeets);
      if (good) options.meet = found->meet;
    } else if (name == "--expect-accept") good = to_double(value, options.expect_accept);
    else if (name == "--watchdog") {
      uint32_t cycles = 0;
      good = to_uint(value, cycles) && cycles > 0;
      options.watchdog = cycles;
    } else if (name == "--max-cycles") {
      uint32_t cycles = 0;
      good = to_uint(value, cycles);
      options.max_cycles = cycles;
    } else {
      std::printf("dpl_cpd_tb: unknown option %s\n", name.c_str());
      return false;
    }
    if (!good) {
      std::printf("dpl_cpd_tb: bad value '%s' for %s\n", value.c_str(), name.c_str());
      return false;
    }
  }

  // Build the channel map
  options.map_name = map;
  const auto order = std::find_if(std::begin(kOrders), std::end(kOrders), [&](const char* name) { return map == name; });
  if (order != std::end(kOrders)) {
    cpd_build_map(static_cast<uint32_t>(order - std::begin(kOrders)), angles, phase[0], phase[1], &options.map0,
                  &options.map1);
  } else if (map == "random" || map == "repeat") {
    // Shuffle the sixteen codes, or repeat one of them for a map that is not a permutation
    Random random(options.seed * 7919 + 3);
    uint32_t codes[16];
    for (uint32_t c = 0; c < 16; ++c) codes[c] = c;
    for (uint32_t c = 15; c > 0; --c) std::swap(codes[c], codes[random.range(0, c)]);
    if (map == "repeat") codes[random.range(0, 15)] = codes[random.range(0, 15)] ^ 1;
    uint64_t value = 0;
    for (uint32_t c = 0; c < 16; ++c) value |= static_cast<uint64_t>(codes[c]) << (4 * c);
    options.map0 = static_cast<uint32_t>(value);
    options.map1 = static_cast<uint32_t>(value >> 32);
  } else {
    std::vector<std::string> words = split(map, ':');
    if (words.size() != 2 || !to_uint(words[0], options.map0) || !to_uint(words[1], options.map1)) {
      std::printf("dpl_cpd_tb: --map takes rggb, grbg, gbrg, bggr, random, repeat or MAP0:MAP1\n");
      return false;
    }
  }

  // Aim faults at the middle line, a missing tlast at the last line, a missing start at frame 1
  if (!fault_frame_given && options.fault == CpdFault::no_sof) options.fault_frame = 1;
  if (options.early_commit && options.fault == CpdFault::none) options.fault = CpdFault::early_sof;
  options.refusal = contradiction(options);
  return true;
}
