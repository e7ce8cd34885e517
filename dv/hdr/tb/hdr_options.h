// HDR harness options

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "cpd_options.h"

enum class HdrReset { none, mid, flush };

// Mid-run events, at most one a run
enum class HdrEvent {
  none,
  early_commit,         // a pending commit meets an early start of frame
  commit,               // a commit between frames, of the kind in commit_kind
  commit_sweep,         // COMMIT written over a window of cycles around each start of frame
  err_sweep,            // ERR and IRQ_STATUS cleared in turn over a window of cycles around each bad tag
  second_commit_sweep,  // a second COMMIT over a window around each start of frame that takes the first
  shadow_sweep,         // OUT written over a window around each start of frame that takes a commit
  disable_sweep,        // ENABLE cleared over a window around each start of frame
  enable_sweep,         // ENABLE set over a window around each start of frame at the head of the slice
  tag_commit_sweep,     // a COMMIT of a new count over a window around each start of frame whose tag it judges
  read_write_sweep,     // a register write over a window around a read of the same register
  disable_mid,          // ENABLE cleared in the middle of a frame
  enable_mid,           // ENABLE set while a frame is on the bus
  out_toggle,           // OUT_ENABLE flipped in the middle of a frame
  reset_mid,            // reset with reads and writes outstanding
  reset_flush           // reset while the last frame leaves the block
};

// Error response aimed at one burst of a frame; burst -1 aims at the frame's last row (reads) or
// last burst (writes)
struct HdrErrorShot {
  int frame = -1;
  int burst = 0;
  uint32_t resp = 2;
};

struct HdrOptions {
  // Scene and input format
  std::string scene = "static";
  double noise = 0.0;
  uint32_t value = 0;
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t bits_code = 2;
  uint32_t phase_x = 0;
  uint32_t phase_y = 0;
  uint32_t black[4] = {0, 0, 0, 0};
  int clip = -1;  // -1: 1/32 below full scale

  // Exposures and merge
  uint32_t expo_count = 1;
  bool counted = true;
  uint32_t expo_first = 0;
  bool sync = false;
  uint32_t cmax = 16;
  uint32_t gain[4] = {0x100, 0x800, 0x2000, 0x4000};
  std::string weights = "ramp";
  std::string noise_table = "auto";
  int lose_frame = -1;
  int bad_tag_frame = -1;

  // Output and state layout
  uint32_t out_shift = 4;
  bool out_wide = false;
  bool out_enable = true;
  uint32_t ring = 2;
  uint64_t base = 0x1000000000ull;
  uint32_t pitch = 0;   // 0: rows x stride, rounded up to 4 KB, plus an odd 32-byte step
  uint32_t stride = 0;  // 0: the row's words rounded up to 32 bytes, plus 96 bytes
  uint32_t frames = 3;
  uint64_t seed = 1;

  // Input pacing: -1 draws each gap at random
  int hblank = -1;
  int vblank = -1;
  uint32_t hblank_max = 12;
  double pace = 1.0;

  // Output pacing
  double out_ready = 1.0;
  uint32_t out_stall = 0;

  // Memory
  double mem_accept = 1.0;
  uint32_t latency_min = 1;
  uint32_t latency_max = 40;
  std::string stall_channel;
  uint32_t stall_cycles = 0;
  HdrErrorShot read_error;
  HdrErrorShot write_error;

  // Geometry fault in one frame
  CpdFault fault = CpdFault::none;
  int fault_line = -1;
  int fault_beats = -1;
  uint32_t fault_frame = 1;

  // Mid-run event
  HdrEvent event = HdrEvent::none;
  std::string commit_kind = "gain";
  uint32_t event_frame = 1;
  uint32_t out_off_frames = 1;
  uint32_t early_count = 0;
  uint32_t early_height = 0;
  uint32_t sweep = 12;
  HdrReset reset = HdrReset::none;
  uint32_t reset_cycles = 0;

  // Targets and limits
  double expect_accept = -1.0;
  bool expect_latency = false;
  uint64_t watchdog = 200000;
  uint64_t max_cycles = 0;

  std::string refusal;
  std::vector<std::string> notes;

  // Sweeps timed from the start of frame that the source releases
  bool sweep_event() const {
    return event == HdrEvent::commit_sweep || event == HdrEvent::err_sweep || event == HdrEvent::second_commit_sweep ||
           event == HdrEvent::shadow_sweep || event == HdrEvent::disable_sweep || event == HdrEvent::enable_sweep ||
           event == HdrEvent::tag_commit_sweep;
  }
};

// Parse the command line; false on a malformed option. A well-formed combination that the
// harness can't check returns true with refusal set.
bool hdr_parse_options(int argc, char** argv, HdrOptions& options);

const char* hdr_fault_name(CpdFault fault);
const char* hdr_event_name(HdrEvent event);

// CpdSource takes its pacing and fault from these fields
CpdOptions hdr_source_options(const HdrOptions& options);
