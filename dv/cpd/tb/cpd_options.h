// Color-polarization harness options

#pragma once

#include <cstdint>
#include <string>
#include <vector>

enum class CpdFault { none, short_line, long_line, no_eol, early_sof, extra_lines, no_sof };
enum class CpdReset { none, mid, flush };

// Requests placed in one cycle with a frame event, swept over the frames
enum class CpdMeet { none, commit, shadow, enable, clear, err, access, slice };

struct CpdOptions {
  std::string scene = "random";
  double noise = 0.0;
  uint32_t value = 0;
  uint32_t saturate = 0;
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t bits_code = 2;
  uint32_t mode = 0;
  uint32_t map0 = 0x47035612u;
  uint32_t map1 = 0xCF8BDE9Au;
  std::string map_name = "rggb";
  uint32_t black[4] = {0, 0, 0, 0};
  uint32_t gain[3] = {0x8000, 0x8000, 0x8000};
  uint32_t frames = 1;
  uint64_t seed = 1;

  // Input pacing: -1 draws each gap at random
  int hblank = -1;
  int vblank = -1;
  uint32_t hblank_max = 12;
  double pace = 1.0;

  // Output pacing
  double out_ready = 1.0;
  uint32_t out_stall = 0;

  // Geometry fault in one frame
  CpdFault fault = CpdFault::none;
  int fault_line = -1;
  int fault_beats = -1;
  uint32_t fault_frame = 0;

  // Mid-run events
  bool commit_last_line = false;
  bool early_commit = false;
  uint32_t early_height = 0;
  bool disable_mid = false;
  bool enable_mid = false;
  CpdReset reset = CpdReset::none;
  uint32_t reset_cycles = 0;
  CpdMeet meet = CpdMeet::none;

  // Targets and limits
  double expect_accept = -1.0;
  bool accept_from_output = false;
  bool expect_latency = false;
  uint64_t watchdog = 100000;
  uint64_t max_cycles = 0;

  std::string refusal;
  std::vector<std::string> notes;
};

// Parse the command line; false on a malformed option. A well-formed combination that the
// harness can't check returns true with refusal set.
bool cpd_parse_options(int argc, char** argv, CpdOptions& options);

// Channel map of a Bayer order, a polarizer layout (angles in degrees at block positions
// (0,0), (1,0), (0,1), (1,1)) and a readout phase
void cpd_build_map(uint32_t order, const uint32_t angles[4], uint32_t phase_x, uint32_t phase_y, uint32_t* map0,
                   uint32_t* map1);

const char* cpd_fault_name(CpdFault fault);
const char* cpd_meet_name(CpdMeet meet);
