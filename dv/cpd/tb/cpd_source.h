// Color-polarization video source

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "cpd_options.h"
#include "tb_random.h"

struct CpdInBeat {
  uint64_t data = 0;
  bool sof = false;
  bool eol = false;
  uint32_t frame = 0;  // source frame index
  uint32_t line = 0;
  uint32_t beat = 0;
  uint32_t height = 0;  // lines of the source frame
  uint32_t gap = 0;     // idle cycles before the beat
  bool last_of_frame = false;
  bool filler = false;  // shown only to have a beat on the bus
};

class CpdSource {
 public:
  using Pixels = std::function<std::vector<uint16_t>(uint32_t frame, uint32_t width, uint32_t height)>;

  CpdSource(const CpdOptions& options, Pixels pixels);

  // Outputs for the coming clock edge
  bool tvalid() const { return presenting_; }
  const CpdInBeat& beat() const { return current_; }

  // Decide the outputs of the next cycle from the handshake at this edge
  void step(bool accepted);

  // Hold every beat, or only the next start of frame, after the beat on the bus is taken
  void set_hold(bool hold) { hold_ = hold; }
  void set_hold_sof(bool hold) { hold_sof_ = hold; }

  // Hold before the first beat of the given line of any frame, or -1 for none
  void set_hold_line(int line) { hold_line_ = line; }
  bool holding_line() const {
    return hold_line_ >= 0 && !presenting_ && idle_ == 0 && !queue_.empty() &&
           queue_.front().line == static_cast<uint32_t>(hold_line_) && queue_.front().beat == 0;
  }
  bool held() const { return hold_; }
  bool presenting() const { return presenting_; }

  // Geometry of the frames built from now on
  void set_geometry(uint32_t width, uint32_t height) {
    width_ = width;
    height_ = height;
  }

  // Drop the rest of the frame on the bus, keeping the beat shown
  void cut_frame();

  // Show a beat outside any frame now, unless one is shown
  void force_beat();

  // Append frames beyond those asked for
  void add_frames(uint32_t count) { frames_ += count; }

  bool done() const { return !presenting_ && queue_.empty() && next_frame_ >= frames_; }
  uint32_t frames_built() const { return next_frame_; }
  uint32_t next_beat_frame() const { return queue_.empty() ? next_frame_ : queue_.front().frame; }
  bool frames_left() const { return !queue_.empty() || next_frame_ < frames_; }

  // Held before a frame's first beat with nothing on the bus
  bool waiting_at_start() const {
    return hold_sof_ && !presenting_ && frames_left() &&
           (queue_.empty() || (queue_.front().line == 0 && queue_.front().beat == 0));
  }

 private:
  void build_frame(uint32_t index);

  CpdOptions options_;
  Pixels pixels_;
  Random random_;
  std::deque<CpdInBeat> queue_;
  CpdInBeat current_;
  uint32_t width_;
  uint32_t height_;
  bool presenting_ = false;
  bool hold_ = false;
  bool hold_sof_ = false;
  int hold_line_ = -1;
  uint32_t idle_ = 0;
  uint32_t next_frame_ = 0;
  uint32_t frames_ = 0;
};
