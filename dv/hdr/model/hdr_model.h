// HDR merge and temporal denoiser reference model

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

#include "../../../sw/dpl_hdr_regs.h"

// Shadow register values, which default to their reset values
struct HdrSet {
  uint32_t geom = DPL_HDR_GEOM_RESET;
  uint32_t format = DPL_HDR_FORMAT_RESET;
  uint32_t clip_level = DPL_HDR_CLIP_LEVEL_RESET;
  uint32_t black0 = 0;
  uint32_t black1 = 0;
  uint32_t expo = DPL_HDR_EXPO_RESET;
  std::array<uint32_t, 4> gain{DPL_HDR_GAIN_RESET, DPL_HDR_GAIN_RESET, DPL_HDR_GAIN_RESET, DPL_HDR_GAIN_RESET};
  std::array<uint32_t, 8> weight{DPL_HDR_WEIGHT_RESET, DPL_HDR_WEIGHT_RESET, DPL_HDR_WEIGHT_RESET,
                                 DPL_HDR_WEIGHT_RESET, DPL_HDR_WEIGHT_RESET, DPL_HDR_WEIGHT_RESET,
                                 DPL_HDR_WEIGHT_RESET, DPL_HDR_WEIGHT_RESET};
  std::array<uint32_t, 8> noise{};
  uint32_t state_base_lo = 0;
  uint32_t state_base_hi = 0;
  uint32_t state_pitch = 0;
  uint32_t state_stride = 0;
  uint32_t state_ring = DPL_HDR_STATE_RING_RESET;
  uint32_t out = DPL_HDR_OUT_RESET;

  // Register access by byte offset (0x40 to 0xBC), with reserved bits cleared as the block stores
  // them and byte strobes honored. Both return false for an offset outside the shadow set.
  bool write(uint32_t offset, uint32_t value, uint32_t strobe = 0xF);
  bool read(uint32_t offset, uint32_t* value) const;

  // The same set with every reserved bit cleared
  HdrSet masked() const;

  // Frame size as a frame takes it: W rounded down to a multiple of 4, both clamped
  uint32_t width() const;
  uint32_t height() const;

  // Input bits (8, 10 or 12), full-scale code F and shift k to 12 bits
  uint32_t bits() const;
  uint32_t full_scale() const;
  uint32_t shift() const;

  // Block grid phase px, py
  uint32_t phase_x() const;
  uint32_t phase_y() const;

  uint32_t clip() const;
  uint32_t black(uint32_t x_phase, uint32_t y_phase) const;

  // Exposure cycle: n (1 to 4), counted mode, FIRST, SYNC, RESTART, C_MAX (1 to 63)
  uint32_t count() const;
  bool counted() const;
  uint32_t first() const;
  bool sync() const;
  bool restart() const;
  uint32_t c_max() const;

  // Gain g_e (Q8.8), weight w_e[L] (0 to 15) and noise N[L] (12 bits)
  uint32_t gain_of(uint32_t exposure) const;
  uint32_t weight_of(uint32_t exposure, uint32_t level) const;
  uint32_t noise_of(uint32_t level) const;

  // State layout: 40-bit byte addresses, ring of 2 or 3 buffers
  uint64_t base() const;
  uint64_t pitch() const;
  uint64_t stride() const;
  uint32_t ring() const;

  // Bus words of one state row, ceil(W / 8)
  uint32_t row_words() const;

  // Byte address of bus word j of row r of buffer k, modulo 2^40
  uint64_t address(uint32_t buffer, uint32_t row, uint32_t word) const;

  // Output: shift s (0 to 12) and largest code M (4,095 or 65,535)
  uint32_t out_shift() const;
  uint32_t out_max() const;

  // True when a commit of this set after `before` forces a restart by the layout rule (GEOM or
  // any state layout field differs) or by EXPO.RESTART
  bool forces_restart(const HdrSet& before) const;

  bool operator==(const HdrSet& other) const;
  bool operator!=(const HdrSet& other) const { return !(*this == other); }
};

// Error codes
enum HdrErrorCode : uint32_t {
  kHdrShortLine = 1,
  kHdrLongLine = 2,
  kHdrMissingEol = 3,
  kHdrEarlySof = 4,
  kHdrExtraLines = 5,
  kHdrNoSof = 6,
  kHdrReadResp = 7,
  kHdrWriteResp = 8,
  kHdrBadTag = 9,
};

// One recorded error, the frame number that ERR_FIRST would give it, and the count of model
// calls before it (an ordering key for the harness)
struct HdrError {
  uint32_t code = 0;
  uint32_t frame = 0;  // modulo 2^16
  uint64_t event = 0;
};

// Restart causes of a frame, as bits
enum HdrRestartCause : uint32_t {
  kHdrRestartReset = 1,        // first frame after reset
  kHdrRestartDisable = 2,      // CTRL.ENABLE was 0 since the previous frame was handled
  kHdrRestartWriteError = 4,   // a write error response of the previous frame
  kHdrRestartCommit = 8,       // the frame took a commit with EXPO.RESTART set
  kHdrRestartLayout = 16,      // the frame took a commit that changed GEOM or the state layout
};

// Merge table row of one pixel, in the order of the specification's table
enum HdrMergeRow : uint8_t {
  kHdrKeep = 0,          // pad, or any pixel of a pass frame
  kHdrFresh = 1,         // not clipped, C = 0
  kHdrFreshMoved = 2,    // not clipped, C > 0, moved
  kHdrAverage = 3,       // not clipped, C > 0, not moved
  kHdrBoundFirst = 4,    // clipped, C = 0, B = 0
  kHdrBoundMax = 5,      // clipped, C = 0, B = 1
  kHdrBoundMoved = 6,    // clipped, C > 0, moved
  kHdrHold = 7,          // clipped, C > 0, not moved
};

// State word fields
struct HdrState {
  uint32_t value = 0;       // V, unsigned 20.4
  uint32_t confidence = 0;  // C
  bool bound = false;       // B
  static HdrState unpack(uint32_t word);
  uint32_t pack() const;  // bit 31 written 0
};

// A frame as the front end completes it: exactly W x H pixels, each a real sample or a pad
struct HdrFrame {
  uint64_t sequence = 0;  // frames handled since reset, from 0, not wrapped
  uint32_t number = 0;    // frame number modulo 2^16
  HdrSet set;
  bool took_commit = false;   // this frame raised COMMIT_TAKEN
  bool out_enable = true;     // CTRL.OUT_ENABLE as the frame took it
  uint32_t tag = 0;           // tuser[2:1] of its start-of-frame beat
  uint32_t exposure = 0;      // index e, which STATUS.EXPO shows (a bad tag too)
  bool bad_tag = false;       // a pass frame
  uint32_t restart_causes = 0;  // HdrRestartCause bits known at its start of frame
  bool cut_by_sof = false;
  bool cut_by_disable = false;
  std::vector<uint16_t> raw;  // 16-bit input lane value at index y * W + x
  std::vector<uint8_t> real;  // 1 for a pixel of a real beat, 0 for a pad pixel
  uint32_t width() const { return set.width(); }
  uint32_t height() const { return set.height(); }
};

// One burst of either channel: first byte address and bus words (arlen / awlen + 1)
struct HdrBurst {
  uint64_t address = 0;
  uint32_t words = 0;
  uint32_t row = 0;
};

// Bursts of one buffer in issue order, cut at 16 words, 4 KB boundaries and row ends
std::vector<HdrBurst> hdr_bursts(const HdrSet& set, uint32_t buffer);

// One write bus word: 8 state words (pixel 8j + i in data[i]) and its 32-bit wstrb
struct HdrBusWord {
  uint64_t address = 0;
  std::array<uint32_t, 8> data{};
  uint32_t strobe = 0xFFFFFFFFu;
};

// One output beat: pixel i in bits 16i + 15 : 16i
struct HdrOutBeat {
  uint64_t data = 0;
  bool sof = false;
  bool eol = false;
};

// A frame after the merge, everything that the block shows of it
struct HdrResult {
  uint64_t sequence = 0;
  uint32_t number = 0;
  HdrSet set;
  bool took_commit = false;
  bool out_enable = true;
  uint32_t exposure = 0;
  bool pass = false;            // bad tag
  bool restart = false;
  uint32_t restart_causes = 0;  // HdrRestartCause bits
  uint32_t read_buffer = 0;     // meaningful when not a restart frame
  uint32_t write_buffer = 0;    // STATUS.BUFFER once the frame raised FRAME_DONE
  bool cut_by_sof = false;
  bool cut_by_disable = false;
  std::vector<uint32_t> old_state;  // as read, zero in a restart frame and in error words
  std::vector<uint32_t> state;      // new state word of every pixel, y * W + x
  std::vector<uint16_t> pixels;     // output code of every pixel
  std::vector<uint8_t> moved;       // motion decision of the pixel's block, 0 in a pass frame
  std::vector<uint8_t> merge_row;   // HdrMergeRow of every pixel
  std::vector<HdrBurst> reads;      // empty in a restart frame
  std::vector<HdrBurst> writes;
  std::vector<uint64_t> read_errors;  // addresses of read beats answered with an error
  uint32_t width() const { return set.width(); }
  uint32_t height() const { return set.height(); }
};

// Bus words written by a frame, in address order of each row, rows in order
std::vector<HdrBusWord> hdr_state_words(const HdrResult& result);

// Output beats of a frame in stream order (sent only when out_enable is set)
std::vector<HdrOutBeat> hdr_output_beats(const HdrResult& result);

// Arithmetic of the specification, exposed for the self-test and the unit benches
uint32_t hdr_reciprocal(uint32_t n);  // R[n], n = 1 to 78
uint32_t hdr_sample(uint32_t raw, const HdrSet& set, uint32_t exposure, uint32_t x_phase, uint32_t y_phase,
                    bool* clipped, uint32_t* level);  // y
uint32_t hdr_threshold(uint32_t level, const HdrSet& set, uint32_t exposure);  // t
int64_t hdr_delta(uint32_t sample, uint32_t value, uint32_t confidence, uint32_t weight);  // Δ
uint16_t hdr_output(const HdrState& state, const HdrSet& set);

// Merge of one frame given its samples and the old state of every pixel, which the model uses
// and which the dump program and the self-test call directly
void hdr_merge(const HdrFrame& frame, const std::vector<uint32_t>& old_state, HdrResult* result);

// Sparse image of the state memory: 32-byte bus words by address, zero where never written
class HdrMemory {
 public:
  std::array<uint32_t, 8> read(uint64_t address) const;
  void write(uint64_t address, const std::array<uint32_t, 8>& data, uint32_t strobe);
  void clear() { words_.clear(); }
  size_t size() const { return words_.size(); }

 private:
  std::unordered_map<uint64_t, std::array<uint32_t, 8>> words_;
};

// The block at transaction level. Feed it, in the order of the clock cycles, every beat that the
// front end handles and every register write and memory response that the block takes. Within
// one cycle, make the calls in this order: clear_err(), beat(), read_beat(), write_response(),
// then set_shadow(), commit() and set_ctrl(). A register write therefore acts from the next
// cycle on, and the outcomes of "Requests that meet" follow.
//
// beat() for a start of frame stands for the cycle in which the front end handles it. If the
// harness knows the earlier cycle in which an early start of frame first reaches the front end,
// it can call sof_seen() then: codes 3 and 4 are recorded and the cut-short frame is completed
// with pads at that call, and the later beat() only starts the new frame. A COMMIT or shadow
// write between the two calls is taken by the new frame, and a CTRL.ENABLE of 0 between them
// drops the beat.
//
// With track_memory set (the default), the harness reports every read beat and write response
// that the block takes, in order, and a frame's result is ready once its front end frame is
// complete, all its read beats have come and every write response of the frame before it has
// come (a write error there makes it a restart frame). The results of frames before it must be
// formed first, because each frame reads the state that the one before it wrote.
// read_beat() and write_response() return false when the block could not have taken that
// transfer (no read is outstanding in the model, or the address is not the next read word), and
// problem() then says why. With track_memory clear, every response is taken as OKAY and a result
// is ready as soon as its frame is complete.
//
// The model keeps its own state memory: each frame reads the words that the model wrote before
// it and writes its own when its result is formed. memory() gives that image.
class HdrModel {
 public:
  explicit HdrModel(bool track_memory = true);

  // aresetn: every block state is cleared and a restart is pending, the memory is kept, and
  // results not yet popped are dropped
  void reset();

  // Register writes
  void set_shadow(const HdrSet& set);
  void commit();
  void set_ctrl(uint32_t ctrl);  // CTRL: ENABLE and OUT_ENABLE
  void set_enable(bool enable);
  void set_out_enable(bool enable);
  void clear_err(uint32_t bits);  // W1C write to ERR

  // Input: one beat handled by the front end, tag = tuser[2:1]
  void beat(uint64_t data, bool sof, bool eol, uint32_t tag = 0);
  void sof_seen();

  // Memory responses, each one transfer taken at the port
  bool read_beat(uint64_t address, bool error);
  bool write_response(bool error);

  // Address of the next read beat that the model expects, false when none is known yet
  bool next_read(uint64_t* address) const;

  // Write responses still owed by frames whose buffers are known
  uint64_t writes_owed() const;

  // Read and write bursts of a frame in flight, by sequence, false while its restart is open
  bool bursts(uint64_t sequence, std::vector<HdrBurst>* reads, std::vector<HdrBurst>* writes) const;

  // Results in frame order
  bool pop_result(HdrResult* result);
  size_t results_ready() const { return results_.size(); }

  // Frames handled whose result is not formed yet or whose write responses are still owed
  size_t frames_in_flight() const { return work_.size(); }

  // Recorded errors, oldest first
  bool pop_error(HdrError* error);

  // Register-visible state
  uint32_t err_bits() const { return err_bits_; }
  uint32_t err_first() const { return err_first_; }
  bool enabled() const { return enable_; }
  bool out_enabled() const { return out_enable_; }
  bool pending() const { return pending_; }
  bool frame_open() const;
  uint32_t frame_count() const { return static_cast<uint32_t>(frames_started_ & 0xFFFFu); }
  uint64_t frames_started() const { return frames_started_; }
  uint32_t status_expo() const { return last_exposure_; }
  uint64_t commits_taken() const { return commits_taken_; }
  uint64_t error_count(uint32_t code) const;
  const HdrSet& shadow() const { return shadow_; }
  const HdrSet& active() const { return active_; }

  HdrMemory& memory() { return memory_; }
  const HdrMemory& memory() const { return memory_; }

  // First call that the model refused, empty when none
  const std::string& problem() const { return problem_; }

 private:
  enum class State { kDisabled, kArmed, kOpen, kOverrun, kWaiting, kSofSeen };

  // A handled frame on its way to a result
  struct Work {
    HdrFrame frame;
    bool closed = false;
    bool formed = false;  // result pushed; kept until its write responses are in
    bool restart_known = false;
    bool restart = false;
    uint32_t restart_causes = 0;
    uint32_t read_buffer = 0;
    uint32_t write_buffer = 0;
    std::vector<HdrBurst> reads;
    std::vector<uint64_t> read_words;  // addresses of every read beat, in order
    std::vector<uint8_t> read_failed;  // 1 where that beat came with an error response
    size_t reads_taken = 0;
    std::vector<uint64_t> read_errors;
    uint32_t write_bursts = 0;
    uint32_t writes_taken = 0;
    uint32_t write_errors = 0;
  };

  void record(uint32_t code, uint32_t frame);
  void record_geometry(uint32_t code);
  void start_frame(uint64_t data, bool eol, uint32_t tag);
  void take(uint64_t data, bool eol);
  void end_line();
  void close_frame();
  void cut_frame(bool by_sof);
  void resolve();
  void form(Work* work);
  bool refuse(const std::string& why);

  bool track_memory_ = true;
  State state_ = State::kDisabled;
  bool enable_ = false;
  bool out_enable_ = true;
  bool pending_ = false;
  uint32_t restart_pending_ = kHdrRestartReset;
  HdrSet shadow_;
  HdrSet active_;
  uint32_t last_exposure_ = 3;
  uint32_t column_ = 0;
  uint32_t line_ = 0;
  bool extra_recorded_ = false;
  bool no_sof_recorded_ = false;
  uint32_t dropped_lines_ = 0;
  uint32_t err_bits_ = 0;
  uint32_t err_first_ = 0;
  uint64_t frames_started_ = 0;
  uint64_t commits_taken_ = 0;
  uint64_t events_ = 0;
  bool have_previous_ = false;  // a frame was handled since reset
  uint32_t previous_buffer_ = 0;
  std::array<uint64_t, 10> error_counts_{};
  std::deque<Work> work_;  // handled frames, oldest first; the open frame is the last one
  std::deque<HdrResult> results_;
  std::deque<HdrError> errors_;
  HdrMemory memory_;
  std::string problem_;
};
