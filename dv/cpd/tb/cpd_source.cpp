// Color-polarization video source

#include "cpd_source.h"

#include <utility>

CpdSource::CpdSource(const CpdOptions& options, Pixels pixels)
    : options_(options), pixels_(std::move(pixels)), random_(options.seed * 6364136223846793005ull + 17),
      width_(64), height_(8), frames_(options.frames) {}

void CpdSource::build_frame(uint32_t index) {
  const uint32_t width = width_;
  const uint32_t height = height_;
  const uint32_t beats = width / 4;
  std::vector<uint16_t> raw = pixels_(index, width, height);
  const bool faulty = options_.fault != CpdFault::none &&
                      (index == options_.fault_frame || options_.meet == CpdMeet::err);
  const CpdFault fault = faulty ? options_.fault : CpdFault::none;
  const uint32_t lines = fault == CpdFault::extra_lines ? height + 2 : height;

  // Bend the middle line of the faulty frame, or the last one for a missing tlast
  uint32_t fault_row = fault == CpdFault::no_eol ? height - 1 : height / 2;
  if (options_.fault_line >= 0) fault_row = static_cast<uint32_t>(options_.fault_line) % height;

  for (uint32_t y = 0; y < lines; ++y) {
    uint32_t count = beats;
    bool eol = true;
    bool ends_frame = false;
    if (y == fault_row) {
      const bool given = options_.fault_beats >= 0;
      const uint32_t chosen = static_cast<uint32_t>(options_.fault_beats);
      switch (fault) {
        case CpdFault::short_line: count = given ? chosen : beats - 3; break;
        case CpdFault::long_line: count = given ? chosen : beats + 3; break;
        case CpdFault::no_eol:
          count = given ? chosen : beats + 2;
          eol = false;
          ends_frame = true;
          break;
        case CpdFault::early_sof:
          count = given ? chosen : beats / 2;
          eol = false;
          ends_frame = true;
          break;
        default: break;
      }
    }

    for (uint32_t b = 0; b < count; ++b) {
      CpdInBeat beat;
      const uint32_t row = y % height;
      for (uint32_t lane = 0; lane < 4; ++lane) {
        const uint32_t x = (4 * b + lane) % width;
        beat.data |= static_cast<uint64_t>(raw[static_cast<size_t>(row) * width + x]) << (16 * lane);
      }
      beat.sof = y == 0 && b == 0 && fault != CpdFault::no_sof;
      beat.eol = eol && b + 1 == count;
      beat.frame = index;
      beat.line = y;
      beat.beat = b;
      beat.height = height;

      // Blank between lines and between frames
      if (b == 0 && y == 0 && index > 0)
        beat.gap = options_.vblank >= 0 ? static_cast<uint32_t>(options_.vblank)
                                        : static_cast<uint32_t>(random_.range(0, beats + 16));
      else if (b == 0 && y > 0)
        beat.gap = options_.hblank >= 0 ? static_cast<uint32_t>(options_.hblank)
                                        : static_cast<uint32_t>(random_.range(0, options_.hblank_max));
      queue_.push_back(beat);
    }
    if (ends_frame) break;
  }
  if (!queue_.empty()) queue_.back().last_of_frame = true;
}

void CpdSource::cut_frame() {
  while (!queue_.empty() && queue_.front().frame == current_.frame) queue_.pop_front();
}

void CpdSource::force_beat() {
  if (presenting_) return;
  current_ = CpdInBeat();
  current_.data = random_.next();
  current_.frame = ~0u;
  current_.line = ~0u;
  current_.filler = true;
  presenting_ = true;
}

void CpdSource::step(bool accepted) {
  // Hold the beat until it is taken
  if (presenting_ && !accepted) return;
  presenting_ = false;

  if (idle_ > 0) {
    --idle_;
    return;
  }
  if (hold_) return;
  const bool frame_start = queue_.empty() || (queue_.front().line == 0 && queue_.front().beat == 0);
  if (frame_start && hold_sof_) return;
  if (queue_.empty()) {
    if (next_frame_ >= frames_) return;
    build_frame(next_frame_++);
    if (queue_.empty()) return;
  }
  if (hold_line_ >= 0 && queue_.front().line == static_cast<uint32_t>(hold_line_) && queue_.front().beat == 0) return;
  if (queue_.front().gap > 0) {
    idle_ = queue_.front().gap - 1;
    queue_.front().gap = 0;
    return;
  }
  if (!random_.chance(options_.pace)) return;
  current_ = queue_.front();
  queue_.pop_front();
  presenting_ = true;
}
