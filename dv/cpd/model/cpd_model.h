// Color-polarization demosaic reference model

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

#include "../../../sw/dpl_cpd_regs.h"

// Shadow register values, which default to their reset values
struct CpdSet {
  uint32_t geom = DPL_CPD_GEOM_RESET;
  uint32_t format = DPL_CPD_FORMAT_RESET;
  uint32_t map0 = DPL_CPD_MAP0_RESET;
  uint32_t map1 = DPL_CPD_MAP1_RESET;
  uint32_t black0 = 0;
  uint32_t black1 = 0;
  uint32_t wb0 = DPL_CPD_WB0_RESET;
  uint32_t wb1 = DPL_CPD_WB1_RESET;

  // Frame size as a frame takes it: W rounded down to a multiple of 4, both clamped
  uint32_t width() const;
  uint32_t height() const;

  // Input bits (8, 10 or 12, with the reserved code acting as 12) and full-scale code
  uint32_t bits() const;
  uint32_t full_scale() const;
  bool super() const;

  // Output size: W x H in bilinear mode, W/4 x ceil(H/4) in superpixel mode
  uint32_t out_width() const;
  uint32_t out_height() const;

  // Channel code 4q + a of pixel (x, y), any non-negative coordinates
  uint32_t code(uint32_t x, uint32_t y) const;

  // Black level of quadrant q (0 R, 1 Gr, 2 Gb, 3 B) in input codes
  uint32_t black(uint32_t quadrant) const;

  // White-balance gain of color k (0 R, 1 G, 2 B), unsigned Q1.15
  uint32_t gain(uint32_t color) const;

  // True when the map holds each of the sixteen codes once
  bool map_valid() const;

  // Position (cx, cy) of channel c in the map: its first occurrence in raster order of the
  // 4x4 period, or (0, 0) when the code is absent (component values are then undefined)
  void position(uint32_t channel, uint32_t* cx, uint32_t* cy) const;

  bool operator==(const CpdSet& other) const;
  bool operator!=(const CpdSet& other) const { return !(*this == other); }
};

// Flag bits of a conditioned pixel and of an output pixel
constexpr uint8_t kCpdFlagSat = 1;
constexpr uint8_t kCpdFlagBlack = 2;

// Geometry error codes
enum CpdErrorCode : uint32_t {
  kCpdShortLine = 1,
  kCpdLongLine = 2,
  kCpdMissingEol = 3,
  kCpdEarlySof = 4,
  kCpdExtraLines = 5,
  kCpdNoSof = 6,
};

// One recorded geometry error and the index of the handled beat that recorded it
struct CpdError {
  uint32_t code = 0;
  uint32_t frame = 0;  // frame number modulo 2^16, as ERR_FIRST reports it
  uint64_t beat = 0;
};

// A frame as the front end completes it, exactly W x H conditioned pixels
struct CpdFrame {
  uint32_t number = 0;  // frame number modulo 2^16
  CpdSet set;
  bool took_commit = false;  // this frame raised COMMIT_TAKEN
  bool cut_by_sof = false;   // padded to H lines because of an early start of frame
  bool cut_by_disable = false;
  std::vector<uint16_t> value;  // 12-bit P(x, y) at index y * W + x
  std::vector<uint8_t> flags;   // kCpdFlagSat | kCpdFlagBlack
  uint32_t width() const { return set.width(); }
  uint32_t height() const { return set.height(); }
};

// Conditioning of one real input pixel: clamp, black level of its quadrant, shift to 12 bits
void cpd_condition(uint32_t raw, uint32_t x, uint32_t y, const CpdSet& set, uint16_t* value,
                   uint8_t* flags);

// Geometry checker and conditioning. Feed it every beat that the front end handles, in order and
// whatever the enable state, because the model itself drops what the block drops.
//
// Calls for one clock cycle are made in this order, which gives the outcomes of "Requests that
// meet": clear_err() for a W1C write to ERR, then beat() for the beat handled in that cycle, then
// set_shadow(), commit() and set_enable() for register writes of that cycle. A register write
// therefore acts from the beats handled in the next cycle on.
//
// A frame takes the set as follows. commit() marks the shadow set pending. When beat() handles a
// start of frame while enabled and a commit is pending, the new frame takes the shadow set as it
// stood before that beat() call, the commit is no longer pending and the frame has took_commit
// set. Otherwise the frame keeps the set of the previous frame (the reset values before the
// first commit). A commit made after the start-of-frame beat stays pending for the next frame.
// An early start of frame pads the cut-short frame with its own set before the new frame takes
// the committed set.
//
// set_enable(false) with a frame open completes that frame at once: the rest of the open line
// and every missing line are pad pixels (value 0, no flags). The frame is then ready in
// pop_frame(). set_enable(true) on a disabled checker arms it, and beats are then dropped without
// any error until the next start of frame. Writing ENABLE as 1 again while enabled changes
// nothing. While disabled every beat is dropped without any error.
//
// A frame that ends normally leaves the checker waiting for a start of frame. Beats dropped while
// waiting record EXTRA_LINES on the first of them and NO_SOF on the tlast that completes the H-th
// dropped line of the wait (H of the last frame). When the W/4-th beat of a line has no tlast the
// following beats are dropped as part of that line until a tlast (LONG_LINE) or a start of frame
// (MISSING_EOL, plus EARLY_SOF if the frame is not complete), and no EXTRA_LINES is recorded for
// them. Codes recorded at a start of frame carry the number of the frame that was open, or of the
// last frame started, before that beat.
class CpdFrontEnd {
 public:
  CpdFrontEnd() = default;

  // Reset state, as aresetn gives it
  void reset();

  // Register writes
  void set_enable(bool enable);
  void set_shadow(const CpdSet& set);
  void commit();

  // Handle one beat: pixel i in bits 16i + 15 : 16i
  void beat(uint64_t data, bool sof, bool eol);

  // Completed frames and recorded errors, oldest first
  bool pop_frame(CpdFrame* frame);
  bool pop_error(CpdError* error);
  size_t frames_ready() const { return frames_.size(); }
  size_t errors_ready() const { return errors_.size(); }

  // ERR and ERR_FIRST as the registers read, and a W1C write to ERR
  uint32_t err_bits() const { return err_bits_; }
  uint32_t err_first() const { return err_first_; }
  void clear_err(uint32_t bits);

  // Register-visible state
  bool enabled() const { return enable_; }
  bool pending() const { return pending_; }
  bool frame_open() const {
    return state_ == State::kOpen || (state_ == State::kOverrun && line_ < active_.height());
  }
  uint32_t frame_count() const { return frames_started_ & 0xFFFFu; }  // FRAME_COUNT
  uint64_t frames_started() const { return frames_started_; }
  uint64_t commits_taken() const { return commits_taken_; }
  uint64_t beats_handled() const { return beats_; }
  uint64_t error_count(uint32_t code) const;
  const CpdSet& shadow() const { return shadow_; }
  const CpdSet& active() const { return active_; }

 private:
  enum class State { kDisabled, kArmed, kOpen, kOverrun, kWaiting };

  void record(uint32_t code);
  void start_frame(uint64_t data, bool eol);
  void take(uint64_t data, bool eol);
  void end_line();
  void finish_frame();

  State state_ = State::kDisabled;
  bool enable_ = false;
  bool pending_ = false;
  CpdSet shadow_;
  CpdSet active_;
  CpdFrame open_;
  uint32_t column_ = 0;  // beats stored in the open line
  uint32_t line_ = 0;    // complete lines of the open frame
  bool extra_recorded_ = false;
  bool no_sof_recorded_ = false;
  uint32_t dropped_lines_ = 0;
  uint32_t err_bits_ = 0;
  uint32_t err_first_ = 0;
  uint64_t frames_started_ = 0;
  uint64_t commits_taken_ = 0;
  uint64_t beats_ = 0;
  std::array<uint64_t, 7> error_counts_{};
  std::deque<CpdFrame> frames_;
  std::deque<CpdError> errors_;
};

// Sixteen channel values N_c (12.4 codes), indexed by code c = 4q + a
using CpdChannels = std::array<uint16_t, 16>;

// Bilinear channels of output pixel (x, y), and superpixel channels of output pixel (X, Y)
CpdChannels cpd_bilinear(const CpdFrame& frame, uint32_t x, uint32_t y);
CpdChannels cpd_superpixel(const CpdFrame& frame, uint32_t x, uint32_t y);

// Output flags of an output pixel in the frame's mode
uint8_t cpd_output_flags(const CpdFrame& frame, uint32_t x, uint32_t y);

// Gain and rounding: floor((g * T + 2^17) / 2^18)
int32_t cpd_scale(uint32_t gain, int64_t total);

// Nine components R s0, s1, s2, G s0, s1, s2, B s0, s1, s2 as 16-bit codes (s1, s2 two's complement)
std::array<uint16_t, 9> cpd_stokes(const CpdChannels& channels, const CpdSet& set);

// One output pixel
struct CpdPixel {
  std::array<uint16_t, 9> comp{};
  bool sat = false;
  bool black = false;
};

// Output image of a frame, Wout x Hout pixels in raster order
struct CpdImage {
  uint32_t number = 0;
  CpdSet set;
  uint32_t width = 0;   // Wout
  uint32_t height = 0;  // Hout
  bool values_defined = true;  // false when the map is not a permutation: compare flags only
  std::vector<CpdPixel> pixels;
};

CpdImage cpd_interpolate_and_stokes(const CpdFrame& frame);

// One output beat; pixel i holds data[9i + k] for component k
struct CpdBeat {
  std::array<uint16_t, 36> data{};
  uint32_t pixels = 4;   // pixels carried from position 0 up, with tkeep[18 * pixels - 1 : 0] set
  uint32_t user = 0;     // 9-bit tuser
  bool last = false;
  uint32_t line = 0;     // output line
  uint32_t first = 0;    // output column of position 0

  // tkeep bit n (0 to 71)
  bool keep(uint32_t bit) const { return bit < 18 * pixels; }
};

// Beats of one frame, in stream order
std::vector<CpdBeat> cpd_beats(const CpdImage& image);
