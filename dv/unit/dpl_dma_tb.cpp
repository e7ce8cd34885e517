// Write DMA unit testbench

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_dma.h"
#include "tb_random.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 5;
constexpr int kWordBytes = 32;
constexpr int kMaxOutstanding = 16;
constexpr int kLateWords = 64;
constexpr int kMaxPipeBeats = 120;
constexpr uint64_t kWatchdogCycles = 6000;
constexpr int kIdleGrace = 3;
constexpr int kAbortGrace = 4;

// Cycles the DMA may add to BURST_AGE before a burst reaches AW with
// memory always ready: one older 16-beat burst holding the W channel and
// eight cycles of registers from word input to AW.
constexpr int kAgeAllowance = 24;

struct CaseKnobs {
  std::string name;
  int frames = 4;
  std::vector<int> widths{32, 64, 68};
  int height_min = 2;
  int height_max = 6;
  std::vector<int> bytes{1, 2, 4};
  double slot_on = 0.6;
  double empty_frame = 0.0;
  double aw_accept = 1.0;
  double w_accept = 1.0;
  int b_latency_min = 0;
  int b_latency_max = 0;
  double abort_frame = 0.0;
  int burst_age = -1;
  double pace = 1.0;
  int pipe_min = 4;
  int pipe_max = kMaxPipeBeats;
  int line_gap_max = 4;
  int frame_gap_max = 20;
  bool cross_4k = false;
  bool reset_mid = false;
  bool check_age = false;
};

std::vector<CaseKnobs> case_table() {
  std::vector<CaseKnobs> cases;
  CaseKnobs knobs;

  knobs = CaseKnobs{};
  knobs.name = "ready";
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "bytes1";
  knobs.bytes = {1};
  knobs.slot_on = 0.8;
  knobs.aw_accept = 0.7;
  knobs.w_accept = 0.7;
  knobs.b_latency_max = 60;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "bytes2";
  knobs.bytes = {2};
  knobs.slot_on = 0.8;
  knobs.aw_accept = 0.7;
  knobs.w_accept = 0.7;
  knobs.b_latency_max = 60;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "bytes4";
  knobs.bytes = {4};
  knobs.slot_on = 0.8;
  knobs.aw_accept = 0.7;
  knobs.w_accept = 0.7;
  knobs.b_latency_max = 60;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "wide";
  knobs.frames = 3;
  knobs.widths = {5328};
  knobs.height_min = 2;
  knobs.height_max = 3;
  knobs.aw_accept = 0.6;
  knobs.w_accept = 0.6;
  knobs.b_latency_max = 200;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "cross4k";
  knobs.frames = 5;
  knobs.widths = {64, 68, 5328};
  knobs.height_min = 3;
  knobs.height_max = 8;
  knobs.cross_4k = true;
  knobs.aw_accept = 0.8;
  knobs.w_accept = 0.8;
  knobs.b_latency_max = 40;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "slowmem";
  knobs.frames = 5;
  knobs.widths = {32, 64, 68, 5328};
  knobs.height_min = 2;
  knobs.height_max = 4;
  knobs.aw_accept = 0.3;
  knobs.w_accept = 0.4;
  knobs.b_latency_max = 500;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "headroom";
  knobs.frames = 3;
  knobs.widths = {5328};
  knobs.height_min = 2;
  knobs.height_max = 2;
  knobs.bytes = {4};
  knobs.slot_on = 1.0;
  knobs.pipe_min = kMaxPipeBeats;
  knobs.aw_accept = 0.2;
  knobs.w_accept = 0.3;
  knobs.b_latency_max = 300;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "abort";
  knobs.frames = 8;
  knobs.widths = {64, 68, 5328};
  knobs.height_min = 2;
  knobs.height_max = 4;
  knobs.abort_frame = 0.5;
  knobs.aw_accept = 0.7;
  knobs.w_accept = 0.7;
  knobs.b_latency_min = 100;
  knobs.b_latency_max = 500;
  knobs.frame_gap_max = 2;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "abort_narrow";
  knobs.frames = 12;
  knobs.widths = {32, 64};
  knobs.height_min = 4;
  knobs.height_max = 8;
  knobs.abort_frame = 0.5;
  knobs.b_latency_min = 200;
  knobs.b_latency_max = 500;
  knobs.frame_gap_max = 1;
  cases.push_back(knobs);

  knobs = CaseKnobs{};
  knobs.name = "empty";
  knobs.frames = 10;
  knobs.empty_frame = 0.5;
  knobs.b_latency_max = 300;
  knobs.frame_gap_max = 1;
  cases.push_back(knobs);

  for (int age : {0, 1, 64, 255}) {
    knobs = CaseKnobs{};
    knobs.name = "age" + std::to_string(age);
    knobs.frames = 3;
    knobs.widths = {64, 68, 5328};
    knobs.height_min = 2;
    knobs.height_max = 3;
    knobs.bytes = {1, 2};
    knobs.slot_on = 0.5;
    knobs.burst_age = age;
    knobs.pace = 0.25;
    knobs.check_age = true;
    cases.push_back(knobs);
  }

  knobs = CaseKnobs{};
  knobs.name = "reset";
  knobs.frames = 5;
  knobs.widths = {64, 68, 5328};
  knobs.height_min = 2;
  knobs.height_max = 4;
  knobs.aw_accept = 0.7;
  knobs.w_accept = 0.7;
  knobs.b_latency_max = 300;
  knobs.reset_mid = true;
  cases.push_back(knobs);

  return cases;
}

// Plane formats by bytes a pixel
int pick_format(Random& random, int bytes) {
  static const int one[] = {4, 6};
  static const int two[] = {1, 2, 3, 5, 7};
  if (bytes == 1) return one[random.range(0, 1)];
  if (bytes == 2) return two[random.range(0, 4)];
  return 8;
}

int pick_off_format(Random& random) { return random.chance(0.5) ? 0 : static_cast<int>(random.range(9, 15)); }

template <typename Wide>
void put_bits(Wide& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1u) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

struct SlotPlan {
  bool on = false;
  int bytes = 0;
  int format = 0;
};

struct FramePlan {
  int width = 0;
  int height = 0;
  SlotPlan slot[kSlots];
  bool abort = false;
  int abort_at = 0;
  int burst_age = 0;

  bool any_on() const {
    for (const SlotPlan& plan : slot) {
      if (plan.on) return true;
    }
    return false;
  }
};

struct Layout {
  uint64_t base[kSlots];
  uint64_t stride[kSlots];
  uint64_t pitch[kSlots];
};

struct Expected {
  uint64_t frame_id;
  uint8_t data[kWordBytes];
  int bytes;
  uint64_t delivered;
};

struct OpenFrame {
  uint64_t id;
  int number;
  int ring;
  FramePlan plan;
  uint64_t start_cycle;
  uint64_t end_cycle = 0;
  bool ended = false;
  int delivered = 0;
  int written = 0;
  int in_flight = 0;
  int responses = 0;
  bool error_response = false;
  uint64_t error_cycle = 0;
  bool err_seen = false;
};

struct Burst {
  uint64_t address;
  int length;
  uint64_t frame_id;
  int slot;
  int line;
  int beats = 0;
  uint64_t aw_cycle;
  uint64_t due = 0;
  int response = 0;
};

struct PipeBeat {
  uint64_t exit;
  int line;
  int pixels;
  bool line_end;
  bool frame_end;
};

struct Word {
  uint8_t data[kWordBytes];
  int bytes;
  int line;
  int index;
  bool eol;
  bool eof;
};

enum class Phase { Config, Starting, Stream, Drain, Ending, Gap, Finished };

class DmaBench {
 public:
  DmaBench(const CaseKnobs& knobs, uint64_t seed, int argc, char** argv)
      : knobs_(knobs), random_(seed * 1000003ull + std::hash<std::string>{}(knobs.name)) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vdpl_dma>(context_.get(), "dut");
  }

  bool run();
  bool verbose = false;

 private:
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void make_layout();
  FramePlan make_plan();
  void clear_state();
  void drive_memory();
  void drive_source();
  void drive_config(const FramePlan& plan, int number);
  void advance_pipe();
  void fill_word(Word& word);
  void deliver_words();
  void sample();
  void on_aw();
  void on_w();
  void on_b();
  void on_frame_done();
  void on_err();
  void check_idle();
  void step();
  OpenFrame* frame_by_ring(int ring);
  OpenFrame* frame_by_id(uint64_t id);
  bool decode(uint64_t address, int& slot, int& ring, int& line, uint64_t& offset);

  CaseKnobs knobs_;
  Random random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdpl_dma> top_;
  Layout layout_{};
  int max_width_ = 0;
  int max_bytes_ = 0;

  uint64_t now_ = 0;
  uint64_t last_progress_ = 0;
  int errors_ = 0;
  bool in_reset_ = true;
  int reset_left_ = 0;
  uint64_t reset_cycle_ = 0;
  bool first_after_reset_ = false;

  // Frame source
  std::vector<FramePlan> plans_;
  size_t next_plan_ = 0;
  int next_number_ = 1;
  uint64_t next_id_ = 1;
  Phase phase_ = Phase::Config;
  uint64_t phase_until_ = 0;
  FramePlan current_{};
  uint64_t current_id_ = 0;
  int beats_per_line_ = 0;
  int beat_line_ = 0;
  int beat_index_ = 0;
  uint64_t line_gap_until_ = 0;
  int pipe_latency_ = 0;
  std::deque<PipeBeat> pipe_;
  int accumulated_[kSlots] = {};
  int line_words_[kSlots] = {};
  std::deque<Word> words_[kSlots];
  int late_budget_[kSlots] = {};
  bool frame_start_now_ = false;

  // Memory model
  std::map<uint64_t, Expected> expected_;
  std::deque<OpenFrame> frames_;
  std::deque<Burst> aw_queue_;
  std::deque<Burst> response_queue_;
  int in_flight_ = 0;
  bool b_valid_ = false;
  int frames_done_ = 0;
  std::map<int, int> err_pending_;

  // Observation
  bool w_started_ = false;
  uint64_t busy_since_ = 0;
  bool busy_ = false;
  uint64_t quiet_since_ = 0;
  uint64_t two_open_since_ = 0;
  uint64_t worst_wait_ = 0;
  uint64_t aw_total_ = 0;
  uint64_t w_total_ = 0;
  uint64_t words_total_ = 0;
  int aborts_seen_ = 0;
  int late_stalls_ = 0;
  int last_entry_free_ = -1;
  size_t last_open_ = 0;
  uint64_t space_low_cycles_ = 0;
  int most_late_ = 0;
};

void DmaBench::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("dma: error at cycle %llu: ", static_cast<unsigned long long>(now_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  ++errors_;
}

// Place planes apart, with optional 4 KB straddles
void DmaBench::make_layout() {
  max_width_ = 0;
  for (int width : knobs_.widths) max_width_ = std::max(max_width_, width);
  max_bytes_ = 0;
  for (int bytes : knobs_.bytes) max_bytes_ = std::max(max_bytes_, bytes);
  uint64_t line_bytes = static_cast<uint64_t>(max_width_) * max_bytes_;
  uint64_t line_span = (line_bytes + 31) / 32 * 32;
  for (int slot = 0; slot < kSlots; ++slot) {
    uint64_t stride = line_span + 32 * random_.range(0, 8);
    if (knobs_.cross_4k) stride = line_span + 32 * (2 * random_.range(0, 40) + 1);
    uint64_t pitch = stride * knobs_.height_max + 32 * random_.range(0, 64);
    uint64_t base = (static_cast<uint64_t>(slot) << 36) | (random_.range(0, 15) << 32) |
                    (random_.range(0, (1u << 20) - 1) << 12);
    if (knobs_.cross_4k) base += 4096 - 32 * random_.range(1, 4);
    if (random_.chance(0.5)) base |= 1ull << 39;
    layout_.base[slot] = base;
    layout_.stride[slot] = stride;
    layout_.pitch[slot] = pitch;
  }
}

FramePlan DmaBench::make_plan() {
  FramePlan plan;
  plan.width = knobs_.widths[random_.range(0, knobs_.widths.size() - 1)];
  plan.height = static_cast<int>(random_.range(knobs_.height_min, knobs_.height_max));
  bool empty = random_.chance(knobs_.empty_frame);
  for (int slot = 0; slot < kSlots; ++slot) {
    SlotPlan& slot_plan = plan.slot[slot];
    slot_plan.on = !empty && random_.chance(knobs_.slot_on);
    if (slot_plan.on) {
      slot_plan.bytes = knobs_.bytes[random_.range(0, knobs_.bytes.size() - 1)];
      slot_plan.format = pick_format(random_, slot_plan.bytes);
    } else {
      slot_plan.format = pick_off_format(random_);
    }
  }
  if (!empty && !plan.any_on()) {
    plan.slot[0].on = true;
    plan.slot[0].bytes = knobs_.bytes[0];
    plan.slot[0].format = pick_format(random_, plan.slot[0].bytes);
  }
  plan.abort = plan.any_on() && random_.chance(knobs_.abort_frame);
  plan.abort_at = static_cast<int>(random_.range(0, plan.height * 2));
  plan.burst_age = knobs_.burst_age >= 0 ? knobs_.burst_age : static_cast<int>(random_.range(0, 255));
  return plan;
}

void DmaBench::clear_state() {
  pipe_.clear();
  for (int slot = 0; slot < kSlots; ++slot) {
    words_[slot].clear();
    accumulated_[slot] = 0;
    line_words_[slot] = 0;
    late_budget_[slot] = kLateWords;
  }
  expected_.clear();
  frames_.clear();
  aw_queue_.clear();
  response_queue_.clear();
  err_pending_.clear();
  in_flight_ = 0;
  b_valid_ = false;
  w_started_ = false;
  busy_ = false;
  quiet_since_ = now_;
  next_number_ = 1;
  phase_ = Phase::Config;
  phase_until_ = 0;
}

void DmaBench::drive_config(const FramePlan& plan, int number) {
  uint32_t formats = 0;
  for (int slot = 0; slot < kSlots; ++slot) {
    formats |= static_cast<uint32_t>(plan.slot[slot].format) << (4 * slot);
    put_bits(top_->act_plane_base, 40 * slot, 40, layout_.base[slot]);
    put_bits(top_->act_plane_stride, 24 * slot, 24, layout_.stride[slot]);
    put_bits(top_->act_plane_pitch, 32 * slot, 32, layout_.pitch[slot]);
  }
  top_->act_plane_fmt = formats;
  top_->act_burst_age = plan.burst_age;
  top_->frame_number = number & 0xFFFF;
}

OpenFrame* DmaBench::frame_by_ring(int ring) {
  for (OpenFrame& frame : frames_) {
    if (frame.ring == ring) return &frame;
  }
  return nullptr;
}

OpenFrame* DmaBench::frame_by_id(uint64_t id) {
  for (OpenFrame& frame : frames_) {
    if (frame.id == id) return &frame;
  }
  return nullptr;
}

// Map an address back to plane slot, ring slot, line and byte offset
bool DmaBench::decode(uint64_t address, int& slot, int& ring, int& line, uint64_t& offset) {
  for (slot = 0; slot < kSlots; ++slot) {
    uint64_t base = layout_.base[slot];
    if (address < base || address >= base + 3 * layout_.pitch[slot]) continue;
    uint64_t relative = address - base;
    ring = static_cast<int>(relative / layout_.pitch[slot]);
    uint64_t in_frame = relative % layout_.pitch[slot];
    line = static_cast<int>(in_frame / layout_.stride[slot]);
    offset = in_frame % layout_.stride[slot];
    return true;
  }
  return false;
}

// Memory inputs: random acceptance and in-order responses
void DmaBench::drive_memory() {
  top_->m_axi_awready = !in_reset_ && random_.chance(knobs_.aw_accept);
  top_->m_axi_wready = !in_reset_ && random_.chance(knobs_.w_accept);
  if (!b_valid_ && !in_reset_ && !response_queue_.empty() && response_queue_.front().due <= now_) {
    b_valid_ = true;
  }
  top_->m_axi_bvalid = b_valid_;
  top_->m_axi_bresp = b_valid_ ? response_queue_.front().response : 0;
}

// Random data, with the frame number's low bits in the first byte for the
// outstanding-burst checker
void DmaBench::fill_word(Word& word) {
  for (uint8_t& byte : word.data) byte = static_cast<uint8_t>(random_.next());
  OpenFrame* frame = frame_by_id(current_id_);
  int tag = frame ? frame->number & 3 : 0;
  word.data[0] = static_cast<uint8_t>((word.data[0] & 0xFC) | tag);
}

void DmaBench::advance_pipe() {
  while (!pipe_.empty() && pipe_.front().exit <= now_) {
    PipeBeat beat = pipe_.front();
    pipe_.pop_front();
    for (int slot = 0; slot < kSlots; ++slot) {
      const SlotPlan& plan = current_.slot[slot];
      if (!plan.on) continue;
      accumulated_[slot] += beat.pixels * plan.bytes;
      int total_words = (current_.width * plan.bytes + kWordBytes - 1) / kWordBytes;
      while (accumulated_[slot] > kWordBytes || (accumulated_[slot] == kWordBytes && !beat.line_end)) {
        Word word{};
        fill_word(word);
        word.bytes = kWordBytes;
        word.line = beat.line;
        word.index = line_words_[slot]++;
        word.eol = false;
        word.eof = false;
        words_[slot].push_back(word);
        accumulated_[slot] -= kWordBytes;
      }
      if (beat.line_end) {
        Word word{};
        fill_word(word);
        word.bytes = accumulated_[slot];
        word.line = beat.line;
        word.index = line_words_[slot]++;
        word.eol = true;
        word.eof = beat.frame_end;
        if (word.index != total_words - 1) fail("testbench packed %d words for a %d-word line", word.index + 1, total_words);
        words_[slot].push_back(word);
        accumulated_[slot] = 0;
        line_words_[slot] = 0;
      }
    }
  }
}

// Deliver at most one word a slot, within the late-word allowance
void DmaBench::deliver_words() {
  bool space_ok = top_->space_ok;
  top_->s_word_valid = 0;
  top_->s_word_eol = 0;
  top_->s_word_eof = 0;
  uint32_t byte_field = 0;
  if (!space_ok && !in_reset_) ++space_low_cycles_;
  for (int slot = 0; slot < kSlots; ++slot) {
    if (space_ok) late_budget_[slot] = kLateWords;
    if (words_[slot].empty()) continue;
    if (!space_ok && late_budget_[slot] == 0) {
      ++late_stalls_;
      continue;
    }
    if (!space_ok) {
      --late_budget_[slot];
      most_late_ = std::max(most_late_, kLateWords - late_budget_[slot]);
    }
    Word word = words_[slot].front();
    words_[slot].pop_front();
    top_->s_word_valid |= 1u << slot;
    if (word.eol) top_->s_word_eol |= 1u << slot;
    if (word.eof) top_->s_word_eof |= 1u << slot;
    byte_field |= static_cast<uint32_t>(word.bytes & 0x3F) << (6 * slot);
    for (int lane = 0; lane < 8; ++lane) {
      uint32_t value = 0;
      std::memcpy(&value, word.data + 4 * lane, 4);
      top_->s_word_data[8 * slot + lane] = value;
    }

    // Record what memory must receive
    OpenFrame* frame = frame_by_id(current_id_);
    uint64_t address = layout_.base[slot] + frame->ring * layout_.pitch[slot] +
                       static_cast<uint64_t>(word.line) * layout_.stride[slot] +
                       static_cast<uint64_t>(word.index) * kWordBytes;
    Expected entry{};
    entry.frame_id = current_id_;
    std::memcpy(entry.data, word.data, kWordBytes);
    entry.bytes = word.bytes;
    entry.delivered = now_;
    if (expected_.count(address)) fail("testbench reused address %010llx", static_cast<unsigned long long>(address));
    expected_[address] = entry;
    ++frame->delivered;
    ++words_total_;
    last_progress_ = now_;
  }
  top_->s_word_bytes = byte_field;
}

// Frame source: configuration, start, beats through the pipeline, end
void DmaBench::drive_source() {
  top_->frame_start = 0;
  top_->frame_end = 0;
  frame_start_now_ = false;
  if (in_reset_) {
    top_->s_word_valid = 0;
    return;
  }

  switch (phase_) {
    case Phase::Config:
      if (next_plan_ >= plans_.size()) {
        phase_ = Phase::Finished;
        break;
      }
      current_ = plans_[next_plan_];
      drive_config(current_, next_number_);
      phase_ = Phase::Starting;
      phase_until_ = first_after_reset_ ? now_ : now_ + random_.range(0, 3);
      [[fallthrough]];
    case Phase::Starting:
      if (now_ < phase_until_) break;
      if (!top_->entry_free) {
        if (first_after_reset_) fail("entry_free low in the first cycle after reset");
        break;
      }
      top_->frame_start = 1;
      frame_start_now_ = true;
      {
        OpenFrame frame;
        frame.id = next_id_++;
        frame.number = next_number_ & 0xFFFF;
        frame.ring = (next_number_ - 1) % 3;
        frame.plan = current_;
        frame.start_cycle = now_;
        frames_.push_back(frame);
        current_id_ = frame.id;
      }
      std::printf("dma: frame %d start, %dx%d, planes", next_number_, current_.width, current_.height);
      for (int slot = 0; slot < kSlots; ++slot) {
        if (current_.slot[slot].on) std::printf(" %d:%dB", slot, current_.slot[slot].bytes);
      }
      std::printf("%s, age %d\n", current_.abort ? ", error planned" : "", current_.burst_age);
      ++next_plan_;
      ++next_number_;
      first_after_reset_ = false;
      beats_per_line_ = (current_.width + 3) / 4;
      beat_line_ = 0;
      beat_index_ = 0;
      pipe_latency_ = static_cast<int>(random_.range(knobs_.pipe_min, knobs_.pipe_max));
      phase_ = current_.any_on() ? Phase::Stream : Phase::Drain;
      phase_until_ = now_ + random_.range(8, 40);
      line_gap_until_ = phase_until_;
      last_progress_ = now_;
      break;
    case Phase::Stream:
      if (now_ < line_gap_until_ || !top_->space_ok || !random_.chance(knobs_.pace)) break;
      {
        PipeBeat beat;
        beat.exit = now_ + pipe_latency_;
        beat.line = beat_line_;
        beat.pixels = std::min(4, current_.width - 4 * beat_index_);
        beat.line_end = beat_index_ == beats_per_line_ - 1;
        beat.frame_end = beat.line_end && beat_line_ == current_.height - 1;
        pipe_.push_back(beat);
        if (beat.line_end) {
          beat_index_ = 0;
          ++beat_line_;
          line_gap_until_ = now_ + 1 + random_.range(0, knobs_.line_gap_max);
          if (beat.frame_end) phase_ = Phase::Drain;
        } else {
          ++beat_index_;
        }
      }
      break;
    default:
      break;
  }

  advance_pipe();
  deliver_words();

  if (phase_ == Phase::Drain && now_ >= phase_until_ && pipe_.empty()) {
    bool drained = true;
    for (const auto& queue : words_) drained = drained && queue.empty();
    if (drained) {
      phase_ = Phase::Ending;
      phase_until_ = now_ + random_.range(0, 3);
    }
  }
  if (phase_ == Phase::Ending && now_ >= phase_until_) {
    top_->frame_end = 1;
    OpenFrame* frame = frame_by_id(current_id_);
    if (frame) {
      frame->ended = true;
      frame->end_cycle = now_;
    }
    phase_ = Phase::Gap;
    phase_until_ = now_ + 1 + random_.range(0, knobs_.frame_gap_max);
  }
  if (phase_ == Phase::Gap && now_ >= phase_until_) phase_ = Phase::Config;
}

void DmaBench::on_aw() {
  ++aw_total_;
  last_progress_ = now_;
  uint64_t address = top_->m_axi_awaddr;
  int length = top_->m_axi_awlen + 1;
  if (top_->m_axi_awsize != 5) fail("awsize %d", top_->m_axi_awsize);
  if (top_->m_axi_awburst != 1) fail("awburst %d", top_->m_axi_awburst);
  if (top_->m_axi_awcache != 3) fail("awcache %d", top_->m_axi_awcache);
  if (top_->m_axi_awprot != 0) fail("awprot %d", top_->m_axi_awprot);
  if (address % kWordBytes) fail("awaddr %010llx not word aligned", static_cast<unsigned long long>(address));
  if (length > 16) fail("burst of %d beats", length);
  if ((address & 0xFFF) + static_cast<uint64_t>(length) * kWordBytes > 4096) {
    fail("burst at %010llx of %d beats crosses 4 KB", static_cast<unsigned long long>(address), length);
  }
  if (in_flight_ >= kMaxOutstanding) fail("AW with %d bursts outstanding", in_flight_);

  Burst burst{};
  burst.address = address;
  burst.length = length;
  burst.aw_cycle = now_;
  int ring = 0;
  uint64_t offset = 0;
  OpenFrame* frame = nullptr;
  if (!decode(address, burst.slot, ring, burst.line, offset)) {
    fail("AW to %010llx, outside every plane", static_cast<unsigned long long>(address));
  } else if (!(frame = frame_by_ring(ring))) {
    fail("AW to %010llx in ring slot %d, which holds no open frame", static_cast<unsigned long long>(address), ring);
  } else {
    const SlotPlan& plan = frame->plan.slot[burst.slot];
    uint64_t line_span = (static_cast<uint64_t>(frame->plan.width) * plan.bytes + 31) / 32 * 32;
    if (!plan.on) fail("AW to plane slot %d, which frame %d has off", burst.slot, frame->number);
    if (burst.line >= frame->plan.height) fail("AW to line %d of a %d-line frame", burst.line, frame->plan.height);
    if (offset + static_cast<uint64_t>(length) * kWordBytes > line_span) {
      fail("burst at %010llx of %d beats runs past line %d of slot %d", static_cast<unsigned long long>(address),
           length, burst.line, burst.slot);
    }
    if (frame->error_response && now_ > frame->error_cycle + kAbortGrace) {
      fail("AW for frame %d, %llu cycles after its error response", frame->number,
           static_cast<unsigned long long>(now_ - frame->error_cycle));
    }
    burst.frame_id = frame->id;
    ++frame->in_flight;
  }

  // Measure how long the burst's words waited
  for (int beat = 0; beat < length; ++beat) {
    auto found = expected_.find(address + static_cast<uint64_t>(beat) * kWordBytes);
    if (found == expected_.end()) continue;
    uint64_t wait = now_ - found->second.delivered;
    if (wait > worst_wait_) worst_wait_ = wait;
    if (knobs_.check_age && frame && wait > static_cast<uint64_t>(frame->plan.burst_age + kAgeAllowance)) {
      fail("word at %010llx waited %llu cycles for its AW, BURST_AGE %d allows %d",
           static_cast<unsigned long long>(found->first), static_cast<unsigned long long>(wait),
           frame->plan.burst_age, frame->plan.burst_age + kAgeAllowance);
    }
  }
  ++in_flight_;
  aw_queue_.push_back(burst);
}

void DmaBench::on_w() {
  ++w_total_;
  last_progress_ = now_;
  if (aw_queue_.empty()) {
    fail("W beat with no AW transferred");
    return;
  }
  Burst& burst = aw_queue_.front();
  uint64_t address = burst.address + static_cast<uint64_t>(burst.beats) * kWordBytes;
  bool last = burst.beats == burst.length - 1;
  if (top_->m_axi_wlast != last) fail("wlast %d on beat %d of %d", top_->m_axi_wlast, burst.beats + 1, burst.length);

  uint8_t data[kWordBytes];
  for (int lane = 0; lane < 8; ++lane) {
    uint32_t value = top_->m_axi_wdata[lane];
    std::memcpy(data + 4 * lane, &value, 4);
  }
  uint32_t strobe = top_->m_axi_wstrb;
  auto found = expected_.find(address);
  if (found == expected_.end()) {
    fail("write to %010llx, which holds no delivered word or was already written",
         static_cast<unsigned long long>(address));
  } else {
    Expected& entry = found->second;
    uint32_t expected_strobe = entry.bytes >= 32 ? 0xFFFFFFFFu : ((1u << entry.bytes) - 1);
    if (strobe != expected_strobe) {
      fail("wstrb %08x at %010llx, expected %08x", strobe, static_cast<unsigned long long>(address), expected_strobe);
    }
    for (int byte = 0; byte < entry.bytes; ++byte) {
      if (data[byte] != entry.data[byte]) {
        fail("byte %d at %010llx is %02x, expected %02x", byte, static_cast<unsigned long long>(address), data[byte],
             entry.data[byte]);
        break;
      }
    }
    if (entry.frame_id != burst.frame_id) fail("burst carries a word of another frame");
    OpenFrame* frame = frame_by_id(entry.frame_id);
    if (frame) ++frame->written;
    expected_.erase(found);
  }

  ++burst.beats;
  w_started_ = !last;
  if (last) {
    Burst done = burst;
    aw_queue_.pop_front();
    uint64_t ready = now_ + 1 + random_.range(knobs_.b_latency_min, knobs_.b_latency_max);
    if (!response_queue_.empty()) ready = std::max(ready, response_queue_.back().due + 1);
    done.due = ready;
    done.response = random_.chance(0.1) ? 1 : 0;
    OpenFrame* frame = frame_by_id(done.frame_id);
    if (frame) {
      if (frame->plan.abort && (frame->responses == frame->plan.abort_at ||
                                (frame->responses > frame->plan.abort_at && random_.chance(0.05)))) {
        done.response = random_.chance(0.5) ? 2 : 3;
      }
      ++frame->responses;
    }
    response_queue_.push_back(done);
  }
}

void DmaBench::on_b() {
  last_progress_ = now_;
  Burst burst = response_queue_.front();
  response_queue_.pop_front();
  b_valid_ = false;
  --in_flight_;
  OpenFrame* frame = frame_by_id(burst.frame_id);
  if (!frame) return;
  --frame->in_flight;
  if (burst.response >= 2 && !frame->error_response) {
    frame->error_response = true;
    frame->error_cycle = now_;
    std::printf("dma: error response %d for frame %d at %010llx\n", burst.response, frame->number,
                static_cast<unsigned long long>(burst.address));
  }
}

void DmaBench::on_err() {
  int number = top_->err_frame;
  bool known = false;
  for (OpenFrame& frame : frames_) {
    if (frame.number == number && frame.error_response && frame.error_cycle < now_) {
      frame.err_seen = true;
      known = true;
    }
  }
  if (!known) fail("err for frame %d, which has had no error response", number);
  ++aborts_seen_;
}

void DmaBench::on_frame_done() {
  last_progress_ = now_;
  int number = top_->done_frame;
  int slot = top_->done_slot;
  if (frames_.empty()) {
    fail("frame_done for frame %d with no frame open", number);
    return;
  }
  OpenFrame& frame = frames_.front();
  if (number != frame.number) fail("frame_done for frame %d, oldest open frame is %d", number, frame.number);
  if (slot != frame.ring) fail("frame %d done in ring slot %d, expected %d", frame.number, slot, frame.ring);
  if (!frame.ended || frame.end_cycle >= now_) fail("frame %d done before its frame_end", frame.number);
  if (frame.in_flight != 0) fail("frame %d done with %d of its bursts outstanding", frame.number, frame.in_flight);
  if (frame.error_response && !frame.err_seen) fail("frame %d aborted but err not raised", frame.number);
  if (!frame.error_response && frame.written != frame.delivered) {
    fail("frame %d done with %d of %d words written", frame.number, frame.written, frame.delivered);
  }
  int dropped = 0;
  for (auto entry = expected_.begin(); entry != expected_.end();) {
    if (entry->second.frame_id == frame.id) {
      ++dropped;
      entry = expected_.erase(entry);
    } else {
      ++entry;
    }
  }
  std::printf("dma: frame %d done in slot %d, %d words written%s\n", frame.number, slot, frame.written,
              frame.error_response ? (", aborted, " + std::to_string(dropped) + " dropped").c_str() : "");
  frames_.pop_front();
  ++frames_done_;
}

// Idle is high exactly when nothing is open or in flight
void DmaBench::check_idle() {
  // A frame started in this cycle counts from the next one
  size_t open = frames_.size() - (frame_start_now_ ? 1 : 0);
  bool busy = open != 0 || in_flight_ != 0;
  if (busy && !busy_) busy_since_ = now_;
  if (!busy && busy_) quiet_since_ = now_;
  busy_ = busy;
  if (busy && top_->idle && now_ > busy_since_ + kIdleGrace) fail("idle high with frames or bursts in flight");
  if (!busy && !top_->idle && now_ > quiet_since_ + 8) fail("idle low with nothing in flight");
  if (frames_.size() != last_open_ || frame_start_now_ || top_->frame_done) two_open_since_ = now_;
  last_open_ = frames_.size();
  if (frames_.size() == 2 && top_->entry_free && now_ > two_open_since_ + kIdleGrace) {
    fail("entry_free high with two frames open");
  }
}

void DmaBench::sample() {
  if (verbose && (top_->frame_start || top_->frame_end || top_->frame_done || top_->err ||
                  top_->entry_free != last_entry_free_)) {
    std::printf("dma: cycle %llu start %d end %d done %d err %d entry_free %d idle %d open %zu in flight %d\n",
                static_cast<unsigned long long>(now_), top_->frame_start, top_->frame_end, top_->frame_done,
                top_->err, top_->entry_free, top_->idle, frames_.size(), in_flight_);
  }
  last_entry_free_ = top_->entry_free;
  if (in_reset_) {
    if (now_ > reset_cycle_ && (top_->m_axi_awvalid || top_->m_axi_wvalid)) fail("valid driven in reset");
    return;
  }
  if (top_->m_axi_awvalid && top_->m_axi_awready) on_aw();
  if (w_started_ && !top_->m_axi_wvalid) fail("gap inside a W burst");
  if (top_->m_axi_wvalid && top_->m_axi_wready) on_w();
  if (top_->m_axi_bvalid && !top_->m_axi_bready) {
    // A response waits for bready, as AXI allows
  } else if (top_->m_axi_bvalid && top_->m_axi_bready) {
    on_b();
  }
  if (in_flight_ > kMaxOutstanding) fail("%d bursts outstanding", in_flight_);
  if (top_->err) on_err();
  if (top_->frame_done) on_frame_done();
  check_idle();
}

void DmaBench::step() {
  drive_memory();
  drive_source();
  top_->aresetn = !in_reset_;
  top_->aclk = 0;
  top_->eval();
  sample();
  top_->aclk = 1;
  top_->eval();
  ++now_;
  if (in_reset_ && --reset_left_ <= 0) {
    in_reset_ = false;
    first_after_reset_ = true;
  }
}

bool DmaBench::run() {
  make_layout();
  for (int frame = 0; frame < knobs_.frames; ++frame) plans_.push_back(make_plan());
  std::printf("dma: case %s, %d frames\n", knobs_.name.c_str(), knobs_.frames);

  uint64_t reset_at = 0;
  bool reset_done = !knobs_.reset_mid;
  int reset_frame = 2;

  clear_state();
  in_reset_ = true;
  reset_left_ = static_cast<int>(random_.range(1, 4));
  reset_cycle_ = 0;
  top_->aclk = 0;
  top_->eval();

  while (true) {
    // Reset in mid-traffic, memory side included
    if (!reset_done && !in_reset_ && next_number_ > reset_frame && phase_ == Phase::Stream && in_flight_ > 4) {
      if (reset_at == 0) reset_at = now_ + random_.range(0, 200);
      if (now_ >= reset_at) {
        std::printf("dma: reset at cycle %llu with %d bursts outstanding\n", static_cast<unsigned long long>(now_),
                    in_flight_);
        clear_state();
        in_reset_ = true;
        reset_left_ = static_cast<int>(random_.range(1, 4));
        reset_cycle_ = now_;
        reset_done = true;
      }
    }

    step();

    if (errors_ > 20) break;
    if (context_->gotError() || context_->gotFinish()) {
      fail("an assertion failed");
      break;
    }
    if (now_ > last_progress_ + kWatchdogCycles) {
      fail("no progress for %llu cycles (%zu frames open, %d bursts outstanding)",
           static_cast<unsigned long long>(kWatchdogCycles), frames_.size(), in_flight_);
      break;
    }
    if (phase_ == Phase::Finished && frames_.empty() && in_flight_ == 0) break;
  }

  // Let the unit settle, then check that it stays quiet
  for (int cycle = 0; cycle < 200 && errors_ == 0; ++cycle) {
    step();
    if (top_->m_axi_awvalid || top_->m_axi_wvalid) {
      fail("traffic after every frame is done");
      break;
    }
  }
  if (errors_ == 0 && !top_->idle) fail("idle low at the end");
  if (errors_ == 0 && !expected_.empty()) fail("%zu words never written", expected_.size());
  if (errors_ == 0 && !reset_done) fail("reset case never reached its reset point");
  if (context_->gotError()) fail("an assertion failed");
  top_->final();

  std::printf("dma: %llu cycles, %llu words in, %llu bursts, %llu beats, %d err pulses, worst word wait %llu cycles, "
              "space_ok low %llu cycles, at most %d late words a slot, %d words held back\n",
              static_cast<unsigned long long>(now_), static_cast<unsigned long long>(words_total_),
              static_cast<unsigned long long>(aw_total_), static_cast<unsigned long long>(w_total_), aborts_seen_,
              static_cast<unsigned long long>(worst_wait_), static_cast<unsigned long long>(space_low_cycles_),
              most_late_, late_stalls_);
  return errors_ == 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    std::string arg = argv[index];
    if (arg == "--case" && index + 1 < argc) {
      name = argv[++index];
    } else if (arg == "--seed" && index + 1 < argc) {
      seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (arg == "--list") {
      for (const CaseKnobs& knobs : case_table()) std::printf("%s\n", knobs.name.c_str());
      return 0;
    }
  }
  for (const CaseKnobs& knobs : case_table()) {
    if (knobs.name != name) continue;
    DmaBench bench(knobs, seed, argc, argv);
    for (int index = 1; index < argc; ++index) {
      if (std::string(argv[index]) == "--verbose") bench.verbose = true;
    }
    bool passed = bench.run();
    std::printf("dma: case %s seed %llu %s\n", name.c_str(), static_cast<unsigned long long>(seed),
                passed ? "PASS" : "FAIL");
    return passed ? 0 : 1;
  }
  std::printf("dma: unknown case '%s'\n", name.c_str());
  return 2;
}
