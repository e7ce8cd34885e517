// AXI4-Stream video source

#include "tb_video.h"

VideoSource::VideoSource(const Options& options, const Scene& scene)
    : options_(options), scene_(scene), random_(options.seed * 6364136223846793005ull + 11),
      frames_(options.frames), fault_(options.fault),
      fault_frame_(options.fault_last ? options.frames - 1 : options.fault == Fault::no_sof ? 1 : 0),
      fault_line_(options.fault_line) {}

void VideoSource::build_frame(uint32_t index) {
  std::vector<uint16_t> raw;
  scene_.frame(index, raw);
  const uint32_t width = options_.width;
  const uint32_t height = options_.height;
  const uint32_t beats = width / 4;
  const bool faulty = fault_ != Fault::none && index == fault_frame_;
  const uint32_t lines = faulty && fault_ == Fault::extra_lines ? height + 2 : height;
  const uint32_t fault_row = fault_line_ >= 0 ? static_cast<uint32_t>(fault_line_) : height / 2;

  for (uint32_t y = 0; y < lines; ++y) {
    uint32_t count = beats;
    bool eol = true;
    bool last = false;

    // Bend the chosen line of the faulty frame, the middle one unless set
    if (faulty && y == fault_row) {
      switch (fault_) {
        case Fault::short_line: count = beats - 3; break;
        case Fault::long_line: count = beats + 3; break;
        case Fault::no_eol: count = beats + 2; eol = false; last = true; break;
        case Fault::early_sof: count = beats / 2; eol = false; last = true; break;
        default: break;
      }
      if (options_.fault_beats > 0 && fault_ != Fault::extra_lines && fault_ != Fault::no_sof)
        count = options_.fault_beats;
    }

    for (uint32_t b = 0; b < count; ++b) {
      VideoBeat beat;
      uint32_t row = y % height;
      for (uint32_t lane = 0; lane < 4; ++lane) {
        uint32_t x = (4 * b + lane) % width;
        beat.data |= static_cast<uint64_t>(raw[row * width + x]) << (16 * lane);
      }
      beat.sof = y == 0 && b == 0 && !(faulty && fault_ == Fault::no_sof);
      beat.eol = eol && b + 1 == count;
      beat.frame = index;
      beat.line = y;

      // Blank between lines and frames
      if (b == 0 && y == 0 && index > 0)
        beat.gap = options_.vblank >= 0 ? options_.vblank : static_cast<uint32_t>(random_.range(0, beats + 16));
      else if (b == 0 && y > 0)
        beat.gap = options_.hblank >= 0 ? options_.hblank : static_cast<uint32_t>(random_.range(0, 12));
      queue_.push_back(beat);
    }
    if (last) break;
  }
}

void VideoSource::step(bool accepted) {
  // Hold the beat until it is taken
  if (presenting_ && !accepted) return;
  presenting_ = false;

  if (idle_ > 0) {
    --idle_;
    return;
  }
  if (hold_) return;
  if (queue_.empty()) {
    if (next_frame_ >= frames_ || next_frame_ >= stop_frame_) return;
    build_frame(next_frame_++);
  }
  if (queue_.front().gap > 0) {
    idle_ = queue_.front().gap - 1;
    queue_.front().gap = 0;
    return;
  }
  held_before_ = hold_before_ && hold_before_(queue_.front());
  if (held_before_) return;
  if (!random_.chance(options_.pace)) return;
  current_ = queue_.front();
  queue_.pop_front();
  presenting_ = true;
}
