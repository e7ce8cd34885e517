// Harness options

#include <algorithm>
#include "tb_options.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sstream>

#include "dpl_regs.h"

namespace {

const char* const kFormatNames[] = {"off", "s0", "s1", "s2", "dolp8", "dolp16", "aolp8", "aolp16", "rgb"};

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

bool to_uint(const std::string& text, uint32_t& value) {
  char* end = nullptr;
  unsigned long parsed = std::strtoul(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') return false;
  value = static_cast<uint32_t>(parsed);
  return true;
}

bool to_double(const std::string& text, double& value) {
  char* end = nullptr;
  value = std::strtod(text.c_str(), &end);
  return !text.empty() && *end == '\0';
}

bool parse_pair(const std::string& text, uint32_t& first, uint32_t& second) {
  std::vector<std::string> parts = split(text, text.find(':') != std::string::npos ? ':' : ',');
  return parts.size() == 2 && to_uint(parts[0], first) && to_uint(parts[1], second);
}

uint32_t plane_bytes(uint32_t format) {
  if (format == DPL_FMT_DOLP8 || format == DPL_FMT_AOLP8) return 1;
  return format == DPL_FMT_RGB ? 4 : 2;
}

// Name the first contradiction of the command line, or return an empty string
std::string contradiction(const Options& options, const std::vector<std::string>& given) {
  auto has = [&](const char* name) { return std::find(given.begin(), given.end(), name) != given.end(); };
  const int events = (options.fault != Fault::none) + options.reset_mid + options.disable_mid +
                     options.commit_last_line + options.write_no_commit;
  if (!options.reload_table.empty()) {
    if (events > 0) return "--reload-after-commit makes its own commits; give it without another mid-run event";
    if (options.frames < 3) return "--reload-after-commit needs --frames 3 or more";
    if (options.roi_y >= options.height || options.roi_y * (options.width / 4) < 256)
      return "--reload-after-commit needs y0 * W / 4 of at least 256 cycles and a real row, so that the write "
             "meets the older frame in the pipeline";
    if (options.reload_table == "cal" && options.cal_knots_x == 0) return "--reload-after-commit cal needs --cal";
    if (options.reload_table == "defect" && (options.defects < 2 || options.dpc_dynamic))
      return "--reload-after-commit defect needs --defects 2 or more and --dpc static";
    if (options.reload_table == "tone" &&
        std::find(options.planes.begin(), options.planes.end(), DPL_FMT_RGB) == options.planes.end())
      return "--reload-after-commit tone needs an rgb plane";
    if (options.busy_write && options.reload_table == "defect")
      return "--busy-write leaves one entry of the third list unwritten, which would unsort a defect list";
  }
  if (options.busy_write && options.reload_table.empty()) return "--busy-write needs --reload-after-commit";
  if (!options.meet.empty()) {
    static const char* const kKinds[] = {"commit", "bank", "enable", "clear", "status", "table", "access",
                                         "tone-leave", "cal-leave", "defect-leave", "status-leave",
                                         "geom",   "dma",  "done",   "overrun"};
    const bool rgb = std::find(options.planes.begin(), options.planes.end(), DPL_FMT_RGB) != options.planes.end();
    if (std::find(std::begin(kKinds), std::end(kKinds), options.meet) == std::end(kKinds))
      return "--meet takes commit, bank, enable, clear, status, table, access, tone-leave, cal-leave, defect-leave, "
             "status-leave, geom, dma, done or overrun";
    if (events > 0 || !options.reload_table.empty() || options.reset_sweep > 0) return "--meet runs alone";
    if (options.meet != "access" && options.frames < 8)
      return "--meet sweeps its request over the frames; give --frames 8 or more";
    if (options.vblank != 0) return "--meet places its request against the frame start; give --vblank 0";
    if (options.meet == "commit" && (rgb || options.cal_knots_x > 0 || options.dms == DPL_FORMAT_DMS_SUPER))
      return "--meet commit changes the plane formats and the grid bank; give no rgb plane, no --cal and no super";
    if ((options.meet == "bank" || options.meet == "table") && !rgb)
      return "--meet bank and --meet table use the tone table; give an rgb plane";
    if (options.expect_accept >= 0.0 || options.expect_latency_lines >= 0.0) return "--meet measures no target";
    if (options.meet == "tone-leave" && !rgb) return "--meet tone-leave writes the tone table; give an rgb plane";
    if (options.meet == "cal-leave" && options.cal_knots_x == 0) return "--meet cal-leave writes the grid; give --cal";
    if (options.meet == "defect-leave" && (options.defects == 0 || options.dpc_dynamic))
      return "--meet defect-leave lists a defect that only the list corrects; give --defects and --dpc static";
    if (options.meet == "defect-leave" && options.scene != "gratings" && options.scene != "random")
      return "--meet defect-leave leaves a defect uncorrected, which the check against the true Stokes values "
             "can't follow; give --scene gratings or random";
    if (options.meet == "status-leave" && (rgb || options.cal_knots_x > 0 || options.defects > 0))
      return "--meet status-leave moves every table's bank; give no rgb plane, no --cal and no --defects";
    if ((options.meet == "dma" || options.meet == "done") && options.planes.empty())
      return "--meet dma and --meet done place their write against a write response; give a plane";
    if (options.meet == "overrun" && options.stats)
      return "--meet overrun needs a bank that stays published; give no --stats, which releases every bank";
  }
  if (options.load_pending && options.reload_table.empty()) return "--load-pending needs --reload-after-commit";
  if (options.load_pending && options.busy_write) return "--load-pending writes no busy bank; give it without --busy-write";
  if (options.reset_sweep > 0 && options.reset_drain >= 0) return "--reset-sweep and --reset-drain both place the reset";
  if (options.reset_sweep > 0 && options.frames < 2)
    return "--reset-sweep measures the drain on a clean first frame, so it needs --frames 2 or more";
  if (options.reset_mid && events > 1)
    return "--reset-mid discards the bookkeeping of the other mid-run event; give it alone";
  if (options.err_resp && options.reset_mid) return "--err-resp is forgotten by the memory model at --reset-mid";
  if (options.err_resp && options.planes.empty()) return "--err-resp needs a plane to answer";
  if (options.err_resp && options.err_frame > 3)
    return "--err-resp aims at frames 1 to 3 only, because the memory model finds the frame by its ring slot";
  if (options.err_resp && options.err_frame > options.frames)
    return "--err-resp aims at frame " + std::to_string(options.err_frame) + " of " +
           std::to_string(options.frames) + "; raise --frames";
  if (options.err_resp && options.err_burst >= min_bursts(options))
    return "--err-resp burst " + std::to_string(options.err_burst) + " may not exist in a frame of at least " +
           std::to_string(min_bursts(options)) + " bursts";
  if (options.roi_change && !options.commit_last_line) return "--roi-change takes effect only with --commit-last-line";
  if (options.commit_last_line && options.frames < 2) return "--commit-last-line needs --frames 2 or more";
  if ((has("--fault-line") || has("--fault-beats")) && options.fault == Fault::none)
    return "--fault-line and --fault-beats need --fault";
  if (options.fault_beats > 0 && (options.fault == Fault::extra_lines || options.fault == Fault::no_sof))
    return "--fault-beats does not apply to --fault extra or nosof";
  if (options.fault_beats > 0 && options.fault == Fault::short_line && options.fault_beats >= options.width / 4)
    return "--fault short needs --fault-beats below W/4";
  if (options.fault_beats > 0 && options.fault == Fault::long_line && options.fault_beats <= options.width / 4)
    return "--fault long needs --fault-beats above W/4";
  if (options.fault_beats > 0 && options.fault == Fault::no_eol && options.fault_beats < options.width / 4)
    return "--fault noeol needs --fault-beats of W/4 or more";
  if (options.fault_last && options.fault != Fault::short_line && options.fault != Fault::long_line &&
      options.fault != Fault::no_eol)
    return "--fault-last needs --fault short, long or noeol, which bend one line";
  if (options.fault_last && options.fault == Fault::no_eol &&
      options.fault_line != static_cast<int>(options.height) - 1)
    return "--fault-last with --fault noeol needs --fault-line on the last line, because the source ends the frame "
           "there and nothing would complete it";

  // Refuse a mid-frame event that waits for a line after the one where the source ends a faulty frame
  const bool cut = options.fault == Fault::no_eol || options.fault == Fault::early_sof;
  const uint32_t cut_frame = options.fault_last ? options.frames - 1 : 0;
  const uint32_t cut_line = options.fault_line >= 0 ? static_cast<uint32_t>(options.fault_line) : options.height / 2;
  const std::string cut_text =
      std::string("which --fault ") + fault_name(options.fault) + " ends at line " + std::to_string(cut_line);
  const std::string middle = std::to_string(options.height / 2);
  if (cut && cut_frame == 0 && cut_line < options.height / 2) {
    if (options.disable_mid)
      return "--disable-mid clears CTRL.ENABLE in line " + middle + " or later of frame 0, " + cut_text +
             "; give --fault-line " + middle + " or later";
    if (options.write_no_commit)
      return "--write-no-commit writes the shadow registers in line " + middle + " of frame 0, " + cut_text +
             "; give --fault-line " + middle + " or later";
  }
  if (cut && options.commit_last_line && options.frames == 2 && cut_frame == 0 && cut_line + 1 < options.height)
    return "--commit-last-line commits in the last line of frame 0 when 2 frames run, " + cut_text +
           "; give --frames 3 or more, or --fault-line " + std::to_string(options.height - 1);
  if (options.defects == 0 && (has("--defect-list") || has("--defect-count") || has("--dpc") || has("--dpc-thresh")))
    return "--defect-list, --defect-count, --dpc and --dpc-thresh are programmed only with --defects";
  if (options.expect_latency_lines >= 0.0 &&
      (options.mem_accept < 1.0 || options.fault != Fault::none || options.reset_mid || options.disable_mid ||
       options.err_resp || options.planes.empty()))
    return "--expect-latency-lines needs --mem-accept 1, a plane and no fault, reset, disable or error response";
  if (options.expect_accept >= 0.0 && options.reset_mid) return "--expect-accept can't hold across --reset-mid";
  return "";
}

}  // namespace

const char* format_name(uint32_t format) { return format <= 8 ? kFormatNames[format] : "reserved"; }

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::short_line: return "short";
    case Fault::long_line: return "long";
    case Fault::no_eol: return "noeol";
    case Fault::early_sof: return "early";
    case Fault::extra_lines: return "extra";
    case Fault::no_sof: return "nosof";
    default: return "none";
  }
}

uint32_t min_bursts(const Options& options) {
  // A burst holds at most 512 bytes of one line
  const bool half = options.half && options.dms == DPL_FORMAT_DMS_SUPER;
  const uint32_t wout = half ? options.width / 2 : options.width;
  const uint32_t hout = half ? options.height / 2 : options.height;
  uint32_t per_line = 0;
  for (uint32_t format : options.planes) per_line += (wout * plane_bytes(format) + 511) / 512;
  return per_line * hout;
}

bool parse_options(int argc, char** argv, Options& options) {
  std::vector<std::string> given;
  for (int i = 1; i < argc; ++i) {
    std::string name = argv[i];

    // Pass simulator plusargs through
    if (!name.empty() && name[0] == '+') continue;
    given.push_back(name);

    // Flags without a value
    if (name == "--half") { options.half = true; continue; }
    if (name == "--disable-mid") { options.disable_mid = true; continue; }
    if (name == "--commit-last-line") { options.commit_last_line = true; continue; }
    if (name == "--write-no-commit") { options.write_no_commit = true; continue; }
    if (name == "--reset-mid") { options.reset_mid = true; continue; }
    if (name == "--no-planes") { options.no_planes = true; continue; }
    if (name == "--stats") { options.stats = true; continue; }
    if (name == "--busy-write") { options.busy_write = true; continue; }
    if (name == "--load-pending") { options.load_pending = true; continue; }
    if (name == "--fault-last") { options.fault_last = true; continue; }

    if (i + 1 >= argc) {
      std::fprintf(stderr, "dpl_tb: option %s needs a value\n", name.c_str());
      return false;
    }
    std::string value = argv[++i];
    bool ok = true;

    if (name == "--meet") {
      options.meet = value;
    } else if (name == "--scene") {
      options.scene = value;
      ok = value == "malus" || value == "edges" || value == "uniform" || value == "gratings" ||
           value == "random";
    } else if (name == "--w") {
      ok = to_uint(value, options.width);
    } else if (name == "--h") {
      ok = to_uint(value, options.height);
    } else if (name == "--bits") {
      ok = to_uint(value, options.bits) && (options.bits == 8 || options.bits == 10 || options.bits == 12);
    } else if (name == "--mosaic") {
      std::vector<std::string> parts = split(value, ',');
      ok = parts.size() == 4;
      int seen = 0;
      for (size_t k = 0; ok && k < 4; ++k) {
        uint32_t degrees = 0;
        ok = to_uint(parts[k], degrees) && (degrees == 0 || degrees == 45 || degrees == 90 || degrees == 135);
        options.mosaic[k] = static_cast<int>(degrees);
        seen |= 1 << (degrees / 45);
      }
      ok = ok && seen == 0xF;
    } else if (name == "--dms") {
      if (value == "bilinear") options.dms = DPL_FORMAT_DMS_BILINEAR;
      else if (value == "edge") options.dms = DPL_FORMAT_DMS_EDGE;
      else if (value == "super") options.dms = DPL_FORMAT_DMS_SUPER;
      else ok = false;
    } else if (name == "--planes") {
      options.planes.clear();
      for (const std::string& part : split(value, ',')) {
        uint32_t format = 0;
        for (uint32_t code = 1; code <= 8; ++code)
          if (part == kFormatNames[code]) format = code;
        ok = ok && format != 0;
        options.planes.push_back(format);
      }
      ok = ok && !options.planes.empty() && options.planes.size() <= DPL_PLANES;
    } else if (name == "--mem-accept") {
      ok = to_double(value, options.mem_accept) && options.mem_accept > 0.0 && options.mem_accept <= 1.0;
    } else if (name == "--resp-lat") {
      ok = parse_pair(value, options.resp_min, options.resp_max) && options.resp_min >= 1 &&
           options.resp_min <= options.resp_max;
    } else if (name == "--seed") {
      uint32_t seed = 0;
      ok = to_uint(value, seed);
      options.seed = seed;
    } else if (name == "--roi") {
      ok = parse_pair(value, options.roi_x, options.roi_y);
    } else if (name == "--roi-change") {
      options.roi_change = true;
      ok = parse_pair(value, options.roi_change_x, options.roi_change_y);
    } else if (name == "--noise") {
      ok = to_double(value, options.noise) && options.noise >= 0.0;
    } else if (name == "--defects") {
      ok = to_uint(value, options.defects) && options.defects <= 4096;
    } else if (name == "--defect-list") {
      options.defect_list = value;
      ok = value == "random" || value == "unsorted" || value == "cluster" || value == "beat" || value == "edges" ||
           value == "rowstart" || value == "kept";
    } else if (name == "--defect-count") {
      ok = to_uint(value, options.defect_count) && options.defect_count <= 8191;
    } else if (name == "--dpc") {
      options.dpc_static = value == "static" || value == "both";
      options.dpc_dynamic = value == "dynamic" || value == "both";
      ok = options.dpc_static || options.dpc_dynamic;
    } else if (name == "--dpc-thresh") {
      ok = parse_pair(value, options.dpc_hot, options.dpc_cold) && options.dpc_hot <= 4095 &&
           options.dpc_cold <= 4095;
    } else if (name == "--over") {
      ok = to_uint(value, options.over);
    } else if (name == "--frames") {
      ok = to_uint(value, options.frames) && options.frames >= 1;
    } else if (name == "--black") {
      std::vector<std::string> parts = split(value, ',');
      ok = parts.size() == 1 || parts.size() == 4;
      for (size_t k = 0; ok && k < 4; ++k)
        ok = to_uint(parts[parts.size() == 1 ? 0 : k], options.black[k]) && options.black[k] <= 0xFFF;
    } else if (name == "--floor") {
      ok = to_uint(value, options.floor);
    } else if (name == "--hblank") {
      uint32_t cycles = 0;
      ok = to_uint(value, cycles);
      options.hblank = static_cast<int>(cycles);
    } else if (name == "--vblank") {
      uint32_t cycles = 0;
      ok = to_uint(value, cycles);
      options.vblank = static_cast<int>(cycles);
    } else if (name == "--pace") {
      ok = to_double(value, options.pace) && options.pace > 0.0 && options.pace <= 1.0;
    } else if (name == "--fault") {
      if (value == "short") options.fault = Fault::short_line;
      else if (value == "long") options.fault = Fault::long_line;
      else if (value == "noeol") options.fault = Fault::no_eol;
      else if (value == "early") options.fault = Fault::early_sof;
      else if (value == "extra") options.fault = Fault::extra_lines;
      else if (value == "nosof") options.fault = Fault::no_sof;
      else ok = false;
    } else if (name == "--err-resp") {
      options.err_resp = true;
      ok = parse_pair(value, options.err_frame, options.err_burst) && options.err_frame >= 1;
    } else if (name == "--cal") {
      std::vector<std::string> parts = split(value, ',');
      ok = parts.size() == 3 && to_uint(parts[0], options.cal_knots_x) && to_uint(parts[1], options.cal_knots_y) &&
           to_uint(parts[2], options.cal_spacing) && options.cal_knots_x >= 2 && options.cal_knots_x <= 33 &&
           options.cal_knots_y >= 2 && options.cal_knots_y <= 33 && options.cal_spacing >= 32 &&
           options.cal_spacing <= 256;
    } else if (name == "--reset-cycles") {
      ok = to_uint(value, options.reset_cycles) && options.reset_cycles >= 1;
    } else if (name == "--reset-drain") {
      uint32_t cycles = 0;
      ok = to_uint(value, cycles);
      options.reset_drain = static_cast<int>(cycles);
      options.reset_mid = true;
    } else if (name == "--reset-sweep") {
      ok = to_uint(value, options.reset_sweep) && options.reset_sweep >= 1;
      options.reset_mid = true;
    } else if (name == "--tone") {
      if (value == "ramp") options.tone = 0;
      else if (value == "falling") options.tone = 1;
      else if (value == "random") options.tone = 2;
      else ok = false;
    } else if (name == "--gain") {
      ok = to_uint(value, options.map_gain) && options.map_gain <= 255;
    } else if (name == "--fault-line") {
      uint32_t line = 0;
      ok = to_uint(value, line);
      options.fault_line = static_cast<int>(line);
    } else if (name == "--fault-beats") {
      ok = to_uint(value, options.fault_beats) && options.fault_beats >= 1;
    } else if (name == "--dms-ratio") {
      uint32_t ratio = 0;
      ok = to_uint(value, ratio) && ratio <= 255;
      options.dms_ratio = static_cast<int>(ratio);
    } else if (name == "--map-shift") {
      ok = to_uint(value, options.map_shift) && options.map_shift <= 15;
    } else if (name == "--expect-accept") {
      ok = to_double(value, options.expect_accept);
    } else if (name == "--expect-latency-lines") {
      ok = to_double(value, options.expect_latency_lines);
    } else if (name == "--watchdog") {
      uint32_t cycles = 0;
      ok = to_uint(value, cycles) && cycles > 0;
      options.watchdog = cycles;
    } else if (name == "--reload-after-commit") {
      options.reload_table = value;
      ok = value == "cal" || value == "tone" || value == "defect";
    } else if (name == "--burst-age") {
      ok = to_uint(value, options.burst_age) && options.burst_age <= 255;
    } else {
      std::fprintf(stderr, "dpl_tb: unknown option %s\n", name.c_str());
      return false;
    }

    if (!ok) {
      std::fprintf(stderr, "dpl_tb: bad value '%s' for %s\n", value.c_str(), name.c_str());
      return false;
    }
  }

  // Check geometry against the specification's range
  if (options.width < 64 || options.width > 5376 || options.width % 4 != 0 || options.height < 8 ||
      options.height > 8192) {
    std::fprintf(stderr, "dpl_tb: frame %ux%u is outside the specification's range\n", options.width,
                 options.height);
    return false;
  }
  // An origin outside the frame is written as given and clamped by the block
  options.roi_reg_x = options.roi_x;
  options.roi_reg_y = options.roi_y;
  options.roi_x = std::min(options.roi_x, options.width - 1);
  options.roi_y = std::min(options.roi_y, options.height - 1);
  if (options.fault_line >= static_cast<int>(options.height)) {
    std::fprintf(stderr, "dpl_tb: fault line %d is outside the frame\n", options.fault_line);
    return false;
  }
  if (options.no_planes) options.planes.clear();

  // Mid-run events need a frame after them
  const uint32_t asked = options.frames;
  if ((options.reset_mid || options.disable_mid || options.write_no_commit) && options.frames < 2) options.frames = 2;
  if (options.fault == Fault::no_sof && options.frames < 3) options.frames = 3;
  if (options.fault != Fault::none && !options.fault_last && options.frames < 2) options.frames = 2;
  if (options.frames != asked)
    options.notes.push_back("runs " + std::to_string(options.frames) + " frames, because the event needs a frame after it");
  options.refusal = contradiction(options, given);

  // Note options that have nothing to act on
  auto has = [&](const char* name) { return std::find(given.begin(), given.end(), name) != given.end(); };
  const bool rgb = std::find(options.planes.begin(), options.planes.end(), DPL_FMT_RGB) != options.planes.end();
  if (!rgb && (has("--tone") || has("--gain") || has("--map-shift")))
    options.notes.push_back("--tone, --gain and --map-shift act only on an rgb plane");
  if (has("--dms-ratio") && options.dms != DPL_FORMAT_DMS_EDGE) options.notes.push_back("--dms-ratio acts only in edge mode");
  if (options.half && options.dms != DPL_FORMAT_DMS_SUPER)
    options.notes.push_back("FORMAT.HALF is written, but it acts only in superpixel mode");
  if (options.planes.empty() && (has("--mem-accept") || has("--resp-lat") || has("--burst-age")))
    options.notes.push_back("--mem-accept, --resp-lat and --burst-age have no plane to act on");
  return true;
}
