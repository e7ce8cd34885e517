// AXI4-Stream video source

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <utility>
#include <vector>

#include "tb_options.h"
#include "tb_random.h"
#include "tb_scene.h"

struct VideoBeat {
  uint64_t data = 0;
  bool sof = false;
  bool eol = false;
  uint32_t frame = 0;
  uint32_t line = 0;
  uint32_t gap = 0;
};

class VideoSource {
 public:
  VideoSource(const Options& options, const Scene& scene);

  // Outputs for the coming clock edge
  bool tvalid() const { return presenting_; }
  const VideoBeat& beat() const { return current_; }

  // Decide the outputs for the next cycle from the handshake seen at this edge
  void step(bool accepted);

  // Stop before the next beat, after the one on the bus is taken
  void set_hold(bool hold) { hold_ = hold; }
  bool presenting() const { return presenting_; }
  bool held() const { return hold_; }

  bool done() const { return presenting_ == false && queue_.empty() && next_frame_ >= frames_; }
  uint32_t frame_index() const { return current_.frame; }
  uint32_t line_index() const { return current_.line; }

  // Present no frame from this index on, until the stop is moved
  void stop_before(uint32_t frame) { stop_frame_ = frame; }
  bool stopped() const { return !presenting_ && queue_.empty() && next_frame_ >= stop_frame_; }

  // Append frames beyond those asked for
  void add_frames(uint32_t count) { frames_ += count; }
  uint32_t frames_unstarted() const { return frames_ - next_frame_; }

  // Bend one later frame, given by its index, instead of the one the options name
  void set_fault(Fault fault, uint32_t frame, int line) {
    fault_ = fault;
    fault_frame_ = frame;
    fault_line_ = line;
  }

  // Present no beat that matches, until the match is cleared
  void hold_before(std::function<bool(const VideoBeat&)> match) { hold_before_ = std::move(match); }
  bool held_before() const { return held_before_; }

 private:
  void build_frame(uint32_t index);

  Options options_;
  const Scene& scene_;
  Random random_;
  std::deque<VideoBeat> queue_;
  VideoBeat current_;
  bool presenting_ = false;
  bool hold_ = false;
  uint32_t idle_ = 0;
  uint32_t next_frame_ = 0;
  uint32_t frames_ = 0;
  uint32_t stop_frame_ = UINT32_MAX;
  Fault fault_ = Fault::none;
  uint32_t fault_frame_ = 0;
  int fault_line_ = -1;
  std::function<bool(const VideoBeat&)> hold_before_;
  bool held_before_ = false;
};
