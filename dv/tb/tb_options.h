// Harness options

#pragma once

#include <cstdint>
#include <string>
#include <vector>

enum class Fault { none, short_line, long_line, no_eol, early_sof, extra_lines, no_sof };

struct Options {
  std::string scene = "malus";
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t bits = 12;
  int mosaic[4] = {90, 45, 135, 0};
  uint32_t dms = 0;
  bool half = false;
  std::vector<uint32_t> planes = {1, 4, 6};
  bool no_planes = false;
  bool stats = false;
  uint32_t cal_knots_x = 0;
  uint32_t cal_knots_y = 0;
  uint32_t cal_spacing = 0;
  double mem_accept = 0.7;
  uint32_t resp_min = 1;
  uint32_t resp_max = 40;
  uint64_t seed = 1;
  uint32_t roi_x = 0;
  uint32_t roi_y = 0;
  uint32_t roi_reg_x = 0;
  uint32_t roi_reg_y = 0;
  bool roi_change = false;
  uint32_t roi_change_x = 0;
  uint32_t roi_change_y = 0;
  double noise = 0.0;
  uint32_t defects = 0;
  std::string defect_list = "random";
  uint32_t defect_count = 0;
  bool dpc_static = true;
  bool dpc_dynamic = true;
  uint32_t dpc_hot = 256;
  uint32_t dpc_cold = 256;
  uint32_t over = 0;
  uint32_t frames = 1;
  uint32_t black[4] = {0, 0, 0, 0};
  uint32_t floor = 0;
  int hblank = -1;
  int vblank = -1;
  double pace = 1.0;
  Fault fault = Fault::none;
  bool err_resp = false;
  uint32_t err_frame = 0;
  uint32_t err_burst = 0;
  bool disable_mid = false;
  bool commit_last_line = false;
  bool write_no_commit = false;
  // Request placed against a start of frame (commit, bank, enable, clear, status, table or access), against a
  // frame leaving (tone-leave, cal-leave, defect-leave or status-leave), or a W1C write placed against the event
  // that sets its bit (geom, dma, done or overrun)
  std::string meet;
  uint32_t reset_cycles = 0;
  bool reset_mid = false;
  int reset_drain = -1;
  uint32_t reset_sweep = 0;
  double expect_accept = -1.0;
  double expect_latency_lines = -1.0;
  uint64_t watchdog = 200000;
  uint32_t burst_age = 64;
  uint32_t tone = 0;
  uint32_t map_gain = 24;
  uint32_t map_shift = 7;
  int dms_ratio = -1;
  int fault_line = -1;
  uint32_t fault_beats = 0;
  bool fault_last = false;  // the fault goes in the last frame, and no input follows it
  std::string reload_table;
  bool busy_write = false;
  bool load_pending = false;

  // Set when the command line asks for something the harness can't check
  std::string refusal;
  std::vector<std::string> notes;
};

// Parse the command line; returns false and prints the reason on a bad option.
// A valid but contradictory combination returns true with options.refusal set.
bool parse_options(int argc, char** argv, Options& options);

// Lowest number of bursts that one frame issues, over every enabled plane
uint32_t min_bursts(const Options& options);

const char* fault_name(Fault fault);
const char* format_name(uint32_t format);
