// HDR harness options

#include "hdr_options.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "dpl_hdr_regs.h"

namespace {

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

bool to_u64(const std::string& text, uint64_t& value) {
  char* end = nullptr;
  value = std::strtoull(text.c_str(), &end, 0);
  return !text.empty() && *end == '\0';
}

bool to_uint(const std::string& text, uint32_t& value) {
  uint64_t parsed = 0;
  if (!to_u64(text, parsed) || parsed > 0xFFFFFFFFull) return false;
  value = static_cast<uint32_t>(parsed);
  return true;
}

bool to_int(const std::string& text, int& value) {
  uint32_t parsed = 0;
  if (!to_uint(text, parsed) || parsed > 0x7FFFFFFF) return false;
  value = static_cast<int>(parsed);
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
  } kFaults[] = {{"short", CpdFault::short_line}, {"long", CpdFault::long_line},    {"noeol", CpdFault::no_eol},
                 {"early", CpdFault::early_sof},  {"extra", CpdFault::extra_lines}, {"nosof", CpdFault::no_sof}};
  for (const auto& entry : kFaults)
    if (text == entry.name) {
      fault = entry.fault;
      return true;
    }
  return false;
}

// FRAME:BURST, FRAME:last, optionally :decerr
bool parse_shot(const std::string& text, HdrErrorShot& shot) {
  std::vector<std::string> parts = split(text, ':');
  if (parts.size() < 2 || parts.size() > 3 || !to_int(parts[0], shot.frame)) return false;
  if (parts[1] == "last") shot.burst = -1;
  else if (!to_int(parts[1], shot.burst)) return false;
  if (parts.size() == 3) {
    if (parts[2] == "decerr") shot.resp = 3;
    else if (parts[2] == "slverr") shot.resp = 2;
    else return false;
  }
  return true;
}

// The sweep that an option names, or none
HdrEvent sweep_named(const std::string& name) {
  const HdrEvent kSweeps[] = {HdrEvent::commit_sweep,     HdrEvent::err_sweep,       HdrEvent::second_commit_sweep,
                              HdrEvent::shadow_sweep,     HdrEvent::disable_sweep,   HdrEvent::enable_sweep,
                              HdrEvent::tag_commit_sweep, HdrEvent::read_write_sweep};
  for (HdrEvent sweep : kSweeps)
    if (name == std::string("--") + hdr_event_name(sweep)) return sweep;
  return HdrEvent::none;
}

uint32_t full_scale(uint32_t bits_code) { return bits_code == 0 ? 255 : bits_code == 1 ? 1023 : 4095; }

uint32_t clamped_width(uint32_t width) {
  width &= ~3u;
  return width < 64 ? 64 : width > 5376 ? 5376 : width;
}

uint32_t clamped_height(uint32_t height) { return height < 8 ? 8 : height > 8192 ? 8192 : height; }

// Name the first combination that the harness can't check, or return an empty string
std::string contradiction(const HdrOptions& options) {
  const uint32_t width = clamped_width(options.width);
  const uint32_t height = clamped_height(options.height);
  const uint32_t beats = width / 4;
  const bool fault = options.fault != CpdFault::none;
  const bool event = options.event != HdrEvent::none || options.reset != HdrReset::none;
  if (options.event != HdrEvent::none && options.reset != HdrReset::none)
    return "give at most one mid-run event (commit, disable, enable, output toggle or reset)";
  if (fault && event && options.event != HdrEvent::early_commit)
    return "a geometry fault and a mid-run event in one run are not checked together";
  if (options.event == HdrEvent::early_commit && fault && options.fault != CpdFault::early_sof)
    return "--early-commit makes its own early start of frame";
  if (fault && options.frames < options.fault_frame + 2) return "a fault needs a clean frame after it; raise --frames";
  if (event && options.frames < options.event_frame + 2)
    return "a mid-run event needs a frame after it; raise --frames or lower --event-frame";
  if (options.out_off_frames != 1 && options.event != HdrEvent::out_toggle)
    return "--out-off-frames sets the length of an output toggle; give --out-toggle";
  if (options.event == HdrEvent::out_toggle && options.frames < options.event_frame + options.out_off_frames + 1)
    return "--out-off-frames needs every frame with the output off in the run; raise --frames";
  if (options.event == HdrEvent::early_commit && options.fault_line == 0)
    return "--early-commit writes its commit before the early start of frame; give --fault-line 1 or more";
  if (options.fault_line >= 0 && static_cast<uint32_t>(options.fault_line) >= height)
    return "--fault-line is past the frame";
  if (options.fault == CpdFault::early_sof && options.fault_beats == 0 && options.fault_line == 0)
    return "an early start of frame on line 0 with no beat before it leaves nothing to cut";
  if (options.fault_beats >= 0) {
    const uint32_t count = static_cast<uint32_t>(options.fault_beats);
    if ((options.fault == CpdFault::short_line && (count == 0 || count >= beats)) ||
        (options.fault == CpdFault::early_sof && count >= beats) ||
        (options.fault == CpdFault::long_line && count <= beats) ||
        (options.fault == CpdFault::no_eol && count < beats))
      return "--fault-beats " + std::to_string(count) + " does not make a " + hdr_fault_name(options.fault) +
             " line of " + std::to_string(beats) + " beats";
  }
  const uint32_t count = options.expo_count == 0 ? 1 : options.expo_count > 4 ? 4 : options.expo_count;
  if (options.bad_tag_frame >= 0 && count == 4) return "--bad-tag needs --expo-count 1 to 3, so that a tag can be bad";
  if ((options.bad_tag_frame >= 0 || options.lose_frame >= 0) && options.counted)
    return "a bad tag or a lost frame is a case of tagged mode; give --tagged";
  if (options.read_error.frame >= 0 && options.read_error.frame == 0)
    return "frame 0 is a restart frame and reads nothing; aim --read-error at frame 1 or later";
  if (options.expect_latency && (options.out_ready < 1.0 || options.out_stall > 0 || options.mem_accept < 1.0 ||
                                 !options.stall_channel.empty() || event || fault))
    return "latency is specified with the output and memory always ready and no mid-run event";
  if (options.expect_accept >= 0.0 &&
      (event || fault || options.out_ready < 1.0 || options.out_stall > 0 || options.read_error.frame >= 0 ||
       options.write_error.frame >= 0))
    return "acceptance is specified on clean frames with the output always ready";
  if (options.expect_accept >= 0.0 && (options.vblank < 500 || static_cast<uint32_t>(options.vblank) < 4 * beats))
    return "acceptance is specified with vertical blanking of at least four lines and 500 cycles";
  if (options.sweep_event() && (options.vblank != 0 || options.pace < 1.0 || options.frames < 3))
    return "the sweep times each start of frame from the source, so it needs --vblank 0, --pace 1 and --frames 3 or more";
  if (options.event == HdrEvent::err_sweep && (options.counted || count == 4 || options.bad_tag_frame >= 0 ||
                                               options.lose_frame >= 0))
    return "--err-sweep gives every frame a bad tag; give --tagged, --expo-count 1 to 3 and no other tag option";
  if (options.event == HdrEvent::tag_commit_sweep &&
      (options.counted || (count != 2 && count != 3) || options.bad_tag_frame >= 0 || options.lose_frame >= 0))
    return "--tag-commit-sweep moves the count between 2 and 3 under tag 2; give --tagged, --expo-count 2 or 3 and no "
           "other tag option";
  if (options.event == HdrEvent::shadow_sweep && !options.out_enable)
    return "--shadow-sweep places a write of OUT, which only the output shows; leave the output on";
  if (!options.stall_channel.empty() && options.stall_channel != "ar" && options.stall_channel != "r" &&
      options.stall_channel != "aw" && options.stall_channel != "w" && options.stall_channel != "b")
    return "--mem-stall takes ar, r, aw, w or b";
  if (options.event == HdrEvent::commit && options.commit_kind != "gain" && options.commit_kind != "geom" &&
      options.commit_kind != "layout" && options.commit_kind != "restart" && options.commit_kind != "expo" &&
      options.commit_kind != "sync" && options.commit_kind != "phase")
    return "--commit takes gain, geom, layout, restart, expo, sync or phase";
  if (options.scene != "static" && options.scene != "moving" && options.scene != "random" && options.scene != "flat" &&
      options.scene != "ramp")
    return "--scene takes static, moving, random, flat or ramp";
  if (options.weights != "ramp" && options.weights != "flat" && options.weights != "random" &&
      options.weights != "zero" && options.weights != "max")
    return "--weights takes ramp, flat, random, zero or max";
  if (options.noise_table != "auto" && options.noise_table != "zero" && options.noise_table != "random" &&
      options.noise_table != "max")
    return "--noise-table takes auto, zero, random or max";
  const uint64_t row_bytes = 32ull * ((width + 7) / 8);
  if (options.stride != 0 && (options.stride % 32 != 0 || options.stride < row_bytes || options.stride > 0xFFE0))
    return "--stride must be a multiple of 32 bytes, at least one row and at most 65,504";
  if (options.stride == 0 && row_bytes + 96 > 0xFFE0) return "the default stride does not fit STATE_STRIDE";
  if (options.pitch != 0 && options.pitch % 32 != 0) return "--pitch must be a multiple of 32 bytes";
  if (options.base % 32 != 0 || options.base >> 40) return "--base must be a 40-bit multiple of 32 bytes";
  const uint64_t stride = options.stride ? options.stride : row_bytes + 96;
  if (options.pitch != 0 && options.pitch < stride * height)
    return "--pitch would overlap the buffers, which firmware must keep apart";
  return "";
}

}  // namespace

const char* hdr_fault_name(CpdFault fault) {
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

const char* hdr_event_name(HdrEvent event) {
  switch (event) {
    case HdrEvent::early_commit: return "early-commit";
    case HdrEvent::commit: return "commit";
    case HdrEvent::commit_sweep: return "commit-sweep";
    case HdrEvent::err_sweep: return "err-sweep";
    case HdrEvent::second_commit_sweep: return "second-commit-sweep";
    case HdrEvent::shadow_sweep: return "shadow-sweep";
    case HdrEvent::disable_sweep: return "disable-sweep";
    case HdrEvent::enable_sweep: return "enable-sweep";
    case HdrEvent::tag_commit_sweep: return "tag-commit-sweep";
    case HdrEvent::read_write_sweep: return "read-write-sweep";
    case HdrEvent::disable_mid: return "disable-mid";
    case HdrEvent::enable_mid: return "enable-mid";
    case HdrEvent::out_toggle: return "out-toggle";
    default: return "none";
  }
}

CpdOptions hdr_source_options(const HdrOptions& options) {
  CpdOptions source;
  source.frames = options.frames;
  source.seed = options.seed;
  source.hblank = options.hblank;
  source.vblank = options.vblank;
  source.hblank_max = options.hblank_max;
  source.pace = options.pace;
  source.fault = options.fault;
  source.fault_line = options.fault_line;
  source.fault_beats = options.fault_beats;
  source.fault_frame = options.fault_frame;
  return source;
}

bool hdr_parse_options(int argc, char** argv, HdrOptions& options) {
  bool fault_frame_given = false;
  bool clip_given = false;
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
    if (name == "--tagged") { options.counted = false; continue; }
    if (name == "--counted") { options.counted = true; continue; }
    if (name == "--sync") { options.sync = true; continue; }
    if (name == "--wide") { options.out_wide = true; continue; }
    if (name == "--out-off") { options.out_enable = false; continue; }
    if (name == "--early-commit") { options.event = HdrEvent::early_commit; continue; }
    if (name == "--disable-mid") { options.event = HdrEvent::disable_mid; continue; }
    if (name == "--enable-mid") { options.event = HdrEvent::enable_mid; continue; }
    if (name == "--out-toggle") { options.event = HdrEvent::out_toggle; continue; }
    if (name == "--reset-mid") { options.reset = HdrReset::mid; continue; }
    if (name == "--reset-flush") { options.reset = HdrReset::flush; continue; }
    if (name == "--expect-latency") { options.expect_latency = true; continue; }

    if (equals == std::string::npos) {
      if (k + 1 >= argc) {
        std::printf("dpl_hdr_tb: option %s needs a value\n", name.c_str());
        return false;
      }
      value = argv[++k];
    }

    bool good = true;
    uint32_t number = 0;
    if (name == "--scene") options.scene = value;
    else if (name == "--noise") good = to_double(value, options.noise) && options.noise >= 0.0;
    else if (name == "--value") good = to_uint(value, options.value) && options.value <= 0xFFFF;
    else if (name == "--w") good = to_uint(value, options.width) && options.width <= DPL_HDR_GEOM_WIDTH_MASK;
    else if (name == "--h") good = to_uint(value, options.height) && options.height <= 0x3FFF;
    else if (name == "--bits") {
      if (value == "8") options.bits_code = DPL_HDR_FORMAT_BITS_8;
      else if (value == "10") options.bits_code = DPL_HDR_FORMAT_BITS_10;
      else if (value == "12") options.bits_code = DPL_HDR_FORMAT_BITS_12;
      else if (value == "reserved") options.bits_code = 3;
      else good = false;
    } else if (name == "--phase") {
      uint32_t phase[2] = {0, 0};
      good = to_list(value, phase, 2) && phase[0] < 2 && phase[1] < 2;
      options.phase_x = phase[0];
      options.phase_y = phase[1];
    } else if (name == "--black") {
      good = to_list(value, options.black, 4);
      for (uint32_t level : options.black) good = good && level <= DPL_HDR_BLACK_MASK;
    } else if (name == "--clip") {
      good = to_int(value, options.clip) && options.clip <= static_cast<int>(DPL_HDR_CLIP_LEVEL_MASK);
      clip_given = true;
    } else if (name == "--expo-count") good = to_uint(value, options.expo_count) && options.expo_count <= 7;
    else if (name == "--first") good = to_uint(value, options.expo_first) && options.expo_first <= 3;
    else if (name == "--cmax") good = to_uint(value, options.cmax) && options.cmax <= 63;
    else if (name == "--gain") {
      good = to_list(value, options.gain, 4);
      for (uint32_t gain : options.gain) good = good && gain <= DPL_HDR_GAIN_MASK;
    } else if (name == "--weights") options.weights = value;
    else if (name == "--noise-table") options.noise_table = value;
    else if (name == "--lose-frame") good = to_int(value, options.lose_frame);
    else if (name == "--bad-tag") good = to_int(value, options.bad_tag_frame);
    else if (name == "--out-shift") good = to_uint(value, options.out_shift) && options.out_shift <= 15;
    else if (name == "--ring") good = to_uint(value, options.ring) && options.ring <= 3;
    else if (name == "--base") good = to_u64(value, options.base);
    else if (name == "--pitch") good = to_uint(value, options.pitch);
    else if (name == "--stride") good = to_uint(value, options.stride);
    else if (name == "--frames") good = to_uint(value, options.frames) && options.frames >= 1;
    else if (name == "--seed") {
      good = to_uint(value, number);
      options.seed = number;
    } else if (name == "--hblank") {
      if (value == "rand") options.hblank = -1;
      else good = to_int(value, options.hblank);
    } else if (name == "--hblank-max") good = to_uint(value, options.hblank_max);
    else if (name == "--vblank") {
      if (value == "rand") options.vblank = -1;
      else good = to_int(value, options.vblank);
    } else if (name == "--pace") good = to_double(value, options.pace) && options.pace > 0.0 && options.pace <= 1.0;
    else if (name == "--out-ready")
      good = to_double(value, options.out_ready) && options.out_ready > 0.0 && options.out_ready <= 1.0;
    else if (name == "--out-stall") good = to_uint(value, options.out_stall);
    else if (name == "--mem-accept")
      good = to_double(value, options.mem_accept) && options.mem_accept > 0.0 && options.mem_accept <= 1.0;
    else if (name == "--mem-latency") {
      std::vector<std::string> parts = split(value, ':');
      if (parts.size() == 1) {
        good = to_uint(parts[0], options.latency_min);
        options.latency_max = options.latency_min;
      } else {
        good = parts.size() == 2 && to_uint(parts[0], options.latency_min) && to_uint(parts[1], options.latency_max);
      }
      good = good && options.latency_min >= 1 && options.latency_min <= options.latency_max;
    } else if (name == "--mem-stall") {
      std::vector<std::string> parts = split(value, ':');
      good = parts.size() == 2 && to_uint(parts[1], options.stall_cycles) && options.stall_cycles > 0;
      if (good) options.stall_channel = parts[0];
    } else if (name == "--read-error") good = parse_shot(value, options.read_error);
    else if (name == "--write-error") good = parse_shot(value, options.write_error);
    else if (name == "--fault") good = parse_fault(value, options.fault);
    else if (name == "--fault-line") good = to_int(value, options.fault_line);
    else if (name == "--fault-beats") good = to_int(value, options.fault_beats) && options.fault_beats < 0x10000;
    else if (name == "--fault-frame") {
      good = to_uint(value, options.fault_frame);
      fault_frame_given = true;
    } else if (name == "--commit") {
      options.event = HdrEvent::commit;
      options.commit_kind = value;
    } else if (sweep_named(name) != HdrEvent::none) {
      options.event = sweep_named(name);
      good = to_uint(value, options.sweep) && options.sweep >= 1;
    } else if (name == "--event-frame") good = to_uint(value, options.event_frame);
    else if (name == "--out-off-frames")
      good = to_uint(value, options.out_off_frames) && options.out_off_frames >= 1 && options.out_off_frames <= 15;
    else if (name == "--early-count") good = to_uint(value, options.early_count) && options.early_count <= 7;
    else if (name == "--early-height") good = to_uint(value, options.early_height) && options.early_height <= 0x3FFF;
    else if (name == "--reset-cycles") good = to_uint(value, options.reset_cycles) && options.reset_cycles >= 1;
    else if (name == "--expect-accept") good = to_double(value, options.expect_accept);
    else if (name == "--watchdog") {
      good = to_uint(value, number) && number > 0;
      options.watchdog = number;
    } else if (name == "--max-cycles") {
      good = to_uint(value, number);
      options.max_cycles = number;
    } else {
      std::printf("dpl_hdr_tb: unknown option %s\n", name.c_str());
      return false;
    }
    if (!good) {
      std::printf("dpl_hdr_tb: bad value '%s' for %s\n", value.c_str(), name.c_str());
      return false;
    }
  }

  // Clip a little below full scale unless told, and aim a missing start at frame 1
  if (!clip_given) options.clip = static_cast<int>(full_scale(options.bits_code) - full_scale(options.bits_code) / 32);
  if (!fault_frame_given && options.fault == CpdFault::no_sof) options.fault_frame = 1;
  if (options.event == HdrEvent::early_commit && options.fault == CpdFault::none) {
    options.fault = CpdFault::early_sof;
    options.fault_frame = options.event_frame;
  }
  options.refusal = contradiction(options);
  return true;
}
