// Statistics unit testbench

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_sts.h"
#include "dpl_model.h"
#include "dpl_regs.h"
#include "tb_random.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWatchdogCycles = 200000;
constexpr uint32_t kReadTimeout = 64;
constexpr uint32_t kReleaseLatencyLimit = 16;
constexpr int32_t kS0Max = 262143;
constexpr int32_t kS0Min = -262144;

enum class Codes { random, one_bin, lane_bins, all_max };

// Cycles from frame_start to the first beat where a case sets none: drawn from 16 to 32, or --start-lead.
// At least 16 leaves time to step the tile rows once each before the first line.
uint32_t default_start_lead = 0;

struct FrameSpec {
  uint32_t width = 64;
  uint32_t height = 8;
  bool half = false;
  uint32_t threshold = 0x8000;
  Codes codes = Codes::random;
  double pad_rate = 0.0;
  double floor_rate = 0.0;
  double beat_gap = 0.0;
  uint32_t line_gap = 0;
  uint32_t frame_gap = 0;
  bool barrier = true;         // wait for the previous FRAME_DONE, as the frame barrier does
  bool start_with_eof = false; // frame_start in the cycle of the previous frame's last beat
  uint32_t start_lead = 0;     // cycles from frame_start to the first beat
  uint32_t map_delay_min = 1;
  uint32_t map_delay_max = 40;
  uint32_t bin = 0;            // bin of every pixel for Codes::one_bin
  int64_t release_after_eof = INT64_MIN;  // release at the last beat's cycle plus this

  uint32_t wout() const { return half ? width / 2 : width; }
  uint32_t hout() const { return half ? (height + 1) / 2 : height; }
  uint32_t beats() const { return (wout() + 3) / 4; }
  std::string text() const {
    char buffer[96];
    std::snprintf(buffer, sizeof buffer, "%ux%u%s thr %u", width, height, half ? " half" : "", threshold);
    return buffer;
  }
};

struct FrameRecord {
  uint32_t number = 0;
  FrameSpec spec;
  std::unique_ptr<DplStsAccumulator> expected;
  uint64_t start_cycle = 0;
  uint64_t eof_cycle = 0;
  bool ended = false;
  bool decided = false;
  bool published = false;
  uint64_t outcome_cycle = 0;
};

struct CaseFailure {
  std::string reason;
};

class StsBench {
 public:
  StsBench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vdpl_sts(context, "dpl_sts")), random_(seed), seed_(seed) {}

  ~StsBench() { dut_->final(); }

  // Case bookkeeping
  void begin_case(const std::string& name) {
    case_name_ = name;
    errors_ = 0;
    first_error_.clear();
    history_.clear();
    banks_read_ = 0;
    std::printf("case %s (seed %llu)\n", name.c_str(), static_cast<unsigned long long>(seed_));
    std::fflush(stdout);
    reset(8);
  }

  bool end_case() {
    if (errors_ == 0) {
      std::printf("  PASS %s, %u banks read, cycle %llu\n", case_name_.c_str(), banks_read_,
                  static_cast<unsigned long long>(cycle_));
    } else {
      std::printf("  FAIL %s: %u errors, first: %s\n", case_name_.c_str(), errors_, first_error_.c_str());
    }
    std::fflush(stdout);
    return errors_ == 0;
  }

  void error(const std::string& text) {
    if (errors_ == 0) first_error_ = "[cycle " + std::to_string(cycle_) + "] " + text;
    if (errors_ < 8) std::printf("  ERROR [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
    errors_++;
  }

  void fatal(const std::string& text) {
    error(text);
    throw CaseFailure{text};
  }

  Random& random() { return random_; }
  uint64_t cycle() const { return cycle_; }
  uint32_t next_number() const { return next_number_; }
  void set_next_number(uint32_t number) { next_number_ = number & 0xFFFFu; }

  // Reset for a number of cycles with every input idle
  void reset(uint32_t cycles) {
    clear_inputs();
    dut_->aresetn = 0;
    for (uint32_t i = 0; i < cycles; i++) {
      tick();
      if (i > 0) check_reset_outputs();
    }
    dut_->aresetn = 1;
    frames_.clear();
    queue_.clear();
    map_ends_.clear();
    releases_.clear();
    driving_ = nullptr;
    next_driving_ = nullptr;
    frame_gap_ = 0;
    control_.reset();
    previous_published_ = false;
    previous_pub_frame_ = 0;
    last_progress_ = cycle_;
    release_pending_ = false;
  }

  // Drop the frame in flight: reset in mid-frame
  void reset_now(uint32_t cycles) {
    if (driving_)
      std::printf("  reset for %u cycles in frame %u\n", cycles, driving_->number);
    else
      std::printf("  reset for %u cycles between frames\n", cycles);
    reset(cycles);
  }

  void queue(const FrameSpec& spec) {
    queue_.push_back(spec);
    FrameSpec& queued = queue_.back();
    if (queued.start_lead == 0)
      queued.start_lead = default_start_lead != 0 ? default_start_lead : static_cast<uint32_t>(random_.range(16, 32));
  }

  // Release in the next cycle
  void release() { release_pending_ = true; }

  size_t queued() const { return queue_.size(); }

  // Run one cycle with the background processes
  void step() {
    drive();
    tick();
    monitor();
    if (cycle_ - last_progress_ > kWatchdogCycles) fatal("watchdog: no progress for " + std::to_string(kWatchdogCycles) + " cycles");
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  void run_until(const std::function<bool()>& done, const char* what) {
    uint64_t start = cycle_;
    while (!done()) {
      step();
      if (cycle_ - start > 400000000ull) fatal(std::string("gave up waiting for ") + what);
    }
  }

  // Every queued frame driven, decided and done
  void drain() {
    run_until([&] { return queue_.empty() && driving_ == nullptr && frames_.empty() && map_ends_.empty(); },
              "every frame to finish");
    run(32);
    if (control_.open_frames() != 0) error("frames left without FRAME_DONE: " + std::to_string(control_.open_frames()));
  }

  bool published() const { return control_.published(); }
  uint32_t overruns() const { return control_.overruns(); }
  uint32_t published_frame() const { return control_.published_frame(); }
  uint32_t frames_outstanding() const { return static_cast<uint32_t>(frames_.size()); }

  // Newest frame with a number, since numbers wrap
  const FrameRecord* record(uint32_t number) const {
    for (auto it = history_.rbegin(); it != history_.rend(); ++it)
      if ((*it)->number == number) return it->get();
    return nullptr;
  }

  // Read the whole published bank and compare it with the published frame's reference
  void read_bank() {
    if (!control_.published()) fatal("read_bank with no bank published");
    const uint32_t number = control_.published_frame();
    const FrameRecord* frame = record(number);
    if (!frame || !frame->published) fatal("no reference for published frame " + std::to_string(number));

    uint32_t bad_tiles = 0;
    uint32_t words[kDplTileWords];
    for (uint32_t tile = 0; tile < kDplTiles; tile++) {
      for (uint32_t word = 0; word < kDplTileWords; word++) words[word] = read_word(tile, word);
      std::string why;
      if (!DplStats::check(frame->expected->tiles()[tile], words, &why)) {
        if (bad_tiles < 3) {
          error("frame " + std::to_string(number) + " (" + frame->spec.text() + ") tile " + std::to_string(tile) +
                ": " + why);
        }
        bad_tiles++;
      }
      if (control_.published_frame() != number || !control_.published())
        fatal("published bank changed while it was read");
    }
    if (bad_tiles != 0) error(std::to_string(bad_tiles) + " of 256 tiles wrong in frame " + std::to_string(number));
    banks_read_++;
  }

  uint32_t read_word(uint32_t tile, uint32_t word) {
    dut_->rd_en = 1;
    dut_->rd_addr = static_cast<uint16_t>((tile << 6) | word);
    step();
    dut_->rd_en = 0;
    for (uint32_t wait = 0; wait < kReadTimeout; wait++) {
      if (dut_->rd_valid) {
        last_progress_ = cycle_;
        return dut_->rd_data;
      }
      step();
    }
    fatal("no rd_valid within " + std::to_string(kReadTimeout) + " cycles of a read");
    return 0;
  }

  // Cycles from a frame's last beat to its outcome, and from a release to PUBLISHED falling
  int64_t outcome_latency(uint32_t number) const {
    const FrameRecord* frame = record(number);
    return frame && frame->decided ? static_cast<int64_t>(frame->outcome_cycle - frame->eof_cycle) : -1;
  }
  int64_t release_latency() const { return release_latency_; }
  void set_release_latency(int64_t cycles) { release_latency_ = cycles; }

 private:
  struct MapEnd {
    uint64_t cycle;
  };

  void clear_inputs() {
    dut_->frame_start = 0;
    dut_->s_valid = 0;
    dut_->s_sof = 0;
    dut_->s_eol = 0;
    dut_->s_eof = 0;
    dut_->s_mask = 0;
    dut_->s_pad = 0;
    dut_->s_floor = 0;
    dut_->map_frame_end = 0;
    dut_->rd_en = 0;
    dut_->release_req = 0;
  }

  void tick() {
    dut_->aclk = 0;
    dut_->eval();
    dut_->aclk = 1;
    dut_->eval();
    cycle_++;

    // Count every failed assertion; the simulator stops reporting after the first unless cleared
    if (context_->errorCount() != assertion_errors_ || context_->gotError()) {
      assertion_errors_ = context_->errorCount();
      context_->gotError(false);
      context_->gotFinish(false);
      error("assertion failed in the unit's checker");
    }
  }

  void check_reset_outputs() {
    if (dut_->published || dut_->frame_done || dut_->overrun || dut_->rd_valid)
      error("an output is active during reset");
  }

  // Inputs of the coming cycle: stream, map_frame_end, release
  void drive() {
    dut_->frame_start = 0;
    dut_->s_valid = 0;
    dut_->s_sof = 0;
    dut_->s_eol = 0;
    dut_->s_eof = 0;
    dut_->map_frame_end = 0;
    dut_->release_req = 0;

    drive_stream();

    if (!map_ends_.empty() && map_ends_.front().cycle <= cycle_ + 1) {
      dut_->map_frame_end = 1;
      map_ends_.pop_front();
      std::string why;
      if (!control_.done(&why)) error(why);
    }

    bool release_now = release_pending_;
    release_pending_ = false;
    for (auto& frame : frames_) {
      if (frame->spec.release_after_eof == INT64_MIN || frame->predicted_eof == 0) continue;
      if (static_cast<int64_t>(cycle_ + 1) == frame->release_cycle()) release_now = true;
    }
    if (release_now) {
      dut_->release_req = 1;
      releases_.push_back(cycle_ + 1);
    }
  }

  // Frame in flight plus timing helpers
  struct Driven : FrameRecord {
    uint32_t line = 0;
    uint32_t beat = 0;
    uint32_t gap = 0;
    uint64_t first_beat_cycle = 0;
    uint64_t emitted = 0;
    uint64_t predicted_eof = 0;
    int64_t release_cycle() const { return static_cast<int64_t>(predicted_eof) + spec.release_after_eof; }
  };

  // Every earlier frame has had its FRAME_DONE
  bool previous_left() const { return frames_.empty() && map_ends_.empty(); }

  void start_frame(const FrameSpec& spec) {
    auto frame = std::make_shared<Driven>();
    frame->number = next_number_;
    next_number_ = (next_number_ + 1) & 0xFFFFu;
    frame->spec = spec;
    frame->expected.reset(new DplStsAccumulator(spec.wout(), spec.hout(), spec.threshold, 0, 0));
    frame->start_cycle = cycle_ + 1;
    frame->first_beat_cycle = cycle_ + 1 + spec.start_lead;
    if (spec.beat_gap == 0.0 && spec.line_gap == 0)
      frame->predicted_eof = cycle_ + spec.start_lead + static_cast<uint64_t>(spec.beats()) * spec.hout();
    if (spec.release_after_eof != INT64_MIN && frame->predicted_eof == 0)
      fatal("a timed release needs a frame without gaps");

    dut_->frame_start = 1;
    dut_->frame_number = static_cast<uint16_t>(frame->number);
    dut_->act_width = static_cast<uint16_t>(spec.width);
    dut_->act_height = static_cast<uint16_t>(spec.height);
    dut_->act_half = spec.half ? 1 : 0;
    dut_->act_sts_thresh = static_cast<uint16_t>(spec.threshold);
    control_.open(frame->number);
    frames_.push_back(frame);
    history_.push_back(frame);
    if (history_.size() > 64) history_.pop_front();
    if (driving_ == nullptr)
      driving_ = frame.get();
    else
      next_driving_ = frame.get();
  }

  void drive_stream() {
    if (driving_ == nullptr) {
      if (queue_.empty()) return;
      const FrameSpec& spec = queue_.front();
      if (spec.barrier && !previous_left()) return;
      if (frame_gap_ < spec.frame_gap) {
        frame_gap_++;
        return;
      }
      frame_gap_ = 0;
      FrameSpec next = spec;
      queue_.pop_front();
      start_frame(next);
      return;
    }

    Driven& frame = static_cast<Driven&>(*driving_);
    const FrameSpec& spec = frame.spec;
    if (cycle_ + 1 < frame.first_beat_cycle) return;
    if (frame.gap > 0) {
      frame.gap--;
      return;
    }
    if (spec.beat_gap > 0.0 && random_.chance(spec.beat_gap)) return;

    // Back-to-back: frame_start of the next frame so that its first beat follows this frame's last
    const uint64_t total = static_cast<uint64_t>(spec.beats()) * spec.hout();
    if (next_driving_ == nullptr && !queue_.empty() && queue_.front().start_with_eof &&
        total - frame.emitted <= queue_.front().start_lead) {
      FrameSpec next = queue_.front();
      queue_.pop_front();
      start_frame(next);
    }

    emit_beat(frame);
    frame.emitted++;
    last_progress_ = cycle_;
    const bool last_beat = frame.beat == spec.beats() - 1;
    const bool last_line = frame.line == spec.hout() - 1;
    if (last_beat && last_line) {
      frame.ended = true;
      frame.eof_cycle = cycle_ + 1;
      if (frame.predicted_eof != 0 && frame.predicted_eof != frame.eof_cycle)
        error("stream timing: last beat not at the predicted cycle");
      uint64_t when = frame.eof_cycle + random_.range(spec.map_delay_min, spec.map_delay_max);
      if (!map_ends_.empty() && when <= map_ends_.back().cycle) when = map_ends_.back().cycle + 1;
      map_ends_.push_back({when});
      driving_ = next_driving_;
      next_driving_ = nullptr;
      return;
    }
    if (last_beat) {
      frame.line++;
      frame.beat = 0;
      if (spec.line_gap > 0) frame.gap = static_cast<uint32_t>(random_.range(0, spec.line_gap));
    } else {
      frame.beat++;
    }
  }

  // Codes of one lane as the upstream units would set them
  DplStsPixel pixel_codes(const FrameSpec& spec, uint32_t lane, uint32_t beat) {
    DplStsPixel p;
    if (spec.codes == Codes::all_max) {
      p.s0 = kS0Max;
      p.dolp = 65535;
      p.aolp = 65534;
      return p;
    }
    if (random_.chance(spec.pad_rate)) {
      p.pad = true;
      p.floor = random_.chance(0.5);
      p.s0 = 0;
      p.dolp = 0;
      p.aolp = DPL_AOLP16_INVALID;
      return p;
    }
    if (random_.chance(spec.floor_rate)) {
      p.floor = true;
      p.s0 = static_cast<int32_t>(random_.range(0, kS0Max - kS0Min)) + kS0Min;
      p.dolp = 0;
      p.aolp = DPL_AOLP16_INVALID;
      return p;
    }

    // s0 spread over small codes, the clamp point and the top of the range
    switch (random_.range(0, 3)) {
      case 0: p.s0 = static_cast<int32_t>(random_.range(1, 4095)); break;
      case 1: p.s0 = static_cast<int32_t>(random_.range(65500, 65600)); break;
      case 2: p.s0 = static_cast<int32_t>(random_.range(1, kS0Max)); break;
      default: p.s0 = static_cast<int32_t>(random_.range(1, 65535)); break;
    }

    // DoLP16 sometimes on or beside the threshold
    uint32_t choice = static_cast<uint32_t>(random_.range(0, 7));
    if (choice == 0) {
      p.dolp = spec.threshold;
    } else if (choice == 1) {
      p.dolp = std::min<uint32_t>(65535, spec.threshold + 1);
    } else if (choice == 2) {
      p.dolp = 65535;
    } else {
      p.dolp = static_cast<uint32_t>(random_.range(0, 65535));
    }

    switch (spec.codes) {
      case Codes::one_bin: p.aolp = spec.bin * 2048 + static_cast<uint32_t>(random_.range(0, 2047)); break;
      case Codes::lane_bins: p.aolp = ((lane * 8 + beat * 3) % 32) * 2048 + static_cast<uint32_t>(random_.range(0, 2047)); break;
      default:
        p.aolp = random_.chance(0.3) ? previous_aolp_ : static_cast<uint32_t>(random_.range(0, 65534));
        break;
    }
    if (p.aolp >= DPL_AOLP16_INVALID) p.aolp = DPL_AOLP16_INVALID - 1;
    previous_aolp_ = p.aolp;
    return p;
  }

  void emit_beat(Driven& frame) {
    const FrameSpec& spec = frame.spec;
    unsigned __int128 s0 = 0;
    uint64_t dolp = 0;
    uint64_t aolp = 0;
    uint8_t mask = 0;
    uint8_t pad = 0;
    uint8_t floor = 0;
    for (uint32_t lane = 0; lane < 4; lane++) {
      const uint32_t x = 4 * frame.beat + lane;
      DplStsPixel p;
      if (x < spec.wout()) {
        p = pixel_codes(spec, lane, frame.beat);
        mask |= 1u << lane;
        frame.expected->add(x, frame.line, p);
      } else {
        // Lanes past the line's end carry noise, which the unit must ignore
        p.s0 = static_cast<int32_t>(random_.range(0, kS0Max));
        p.dolp = static_cast<uint32_t>(random_.range(0, 65535));
        p.aolp = static_cast<uint32_t>(random_.range(0, 65534));
      }
      s0 |= static_cast<unsigned __int128>(static_cast<uint32_t>(p.s0) & 0x7FFFFu) << (19 * lane);
      dolp |= static_cast<uint64_t>(p.dolp & 0xFFFFu) << (16 * lane);
      aolp |= static_cast<uint64_t>(p.aolp & 0xFFFFu) << (16 * lane);
      pad |= (p.pad ? 1u : 0u) << lane;
      floor |= (p.floor ? 1u : 0u) << lane;
    }
    dut_->s_valid = 1;
    dut_->s_sof = frame.line == 0 && frame.beat == 0;
    dut_->s_eol = frame.beat == spec.beats() - 1;
    dut_->s_eof = dut_->s_eol && frame.line == spec.hout() - 1;
    dut_->s_mask = mask;
    dut_->s_pad = pad;
    dut_->s_floor = floor;
    dut_->s_s0[0] = static_cast<uint32_t>(s0);
    dut_->s_s0[1] = static_cast<uint32_t>(s0 >> 32);
    dut_->s_s0[2] = static_cast<uint32_t>(s0 >> 64) & 0xFFFu;
    dut_->s_dolp = dolp;
    dut_->s_aolp = aolp;
  }

  // Outputs after the clock edge
  void monitor() {
    const bool release_effective = release_latency_ >= 0 && !releases_.empty() &&
                                   releases_.front() + static_cast<uint64_t>(release_latency_) == cycle_;
    if (release_effective) releases_.pop_front();
    while (!releases_.empty() && release_latency_ >= 0 &&
           releases_.front() + static_cast<uint64_t>(release_latency_) < cycle_)
      releases_.pop_front();

    // Outcome of the oldest ended frame
    const bool published_now = dut_->published != 0;
    const uint32_t pub_frame_now = dut_->pub_frame;
    const bool new_publish = published_now && (!previous_published_ || pub_frame_now != previous_pub_frame_);
    const bool discard = dut_->overrun != 0;
    if (new_publish && discard) error("publish and overrun in one cycle");

    if (previous_published_ && !published_now) {
      if (release_latency_ < 0 && !releases_.empty()) {
        release_latency_ = static_cast<int64_t>(cycle_ - releases_.front());
        releases_.pop_front();
        std::printf("  release takes effect %lld cycles after release_req\n", static_cast<long long>(release_latency_));
        if (release_latency_ > kReleaseLatencyLimit) error("release latency above the testbench's limit");
        control_.step(true, false, 0);
      }
    }

    if (new_publish || discard) {
      last_progress_ = cycle_;
      Driven* frame = nullptr;
      for (auto& candidate : frames_)
        if (!candidate->decided) {
          frame = candidate.get();
          break;
        }
      if (frame == nullptr || !frame->ended) {
        error(std::string(discard ? "overrun" : "publish") + " with no frame ended (pub_frame " +
              std::to_string(pub_frame_now) + ")");
      } else {
        auto outcome = control_.step(release_effective, true, frame->number);
        frame->decided = true;
        frame->published = new_publish;
        frame->outcome_cycle = cycle_;
        const bool expect_publish = outcome == DplStsControl::Outcome::published;
        if (expect_publish != new_publish)
          error("frame " + std::to_string(frame->number) + " (" + frame->spec.text() + ") was " +
                (new_publish ? "published" : "discarded") + ", the publish rules say " +
                (expect_publish ? "published" : "discarded") + (release_effective ? " (release in the same cycle)" : ""));
      }
    } else if (release_effective) {
      control_.step(true, false, 0);
    }

    // PUBLISHED follows the rules in every cycle; report each disagreement once, when it starts
    std::string disagreement;
    if ((release_latency_ >= 0 || releases_.empty()) && published_now != control_.published())
      disagreement = std::string("PUBLISHED is ") + (published_now ? "1" : "0") + ", the publish rules say " +
                     (control_.published() ? "1" : "0");
    else if (published_now && pub_frame_now != control_.published_frame())
      disagreement = "pub_frame " + std::to_string(pub_frame_now) + ", expected " +
                     std::to_string(control_.published_frame());
    if (!disagreement.empty() && disagreement != last_disagreement_) error(disagreement);
    last_disagreement_ = disagreement;

    if (dut_->frame_done) {
      last_progress_ = cycle_;
      uint32_t number = 0;
      std::string why;
      if (!control_.frame_done(&number, &why)) {
        error(why);
      } else {
        for (auto it = frames_.begin(); it != frames_.end(); ++it)
          if ((*it)->number == number) {
            frames_.erase(it);
            break;
          }
      }
    }

    previous_published_ = published_now;
    previous_pub_frame_ = pub_frame_now;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdpl_sts> dut_;
  Random random_;
  uint64_t seed_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  std::string case_name_;
  uint32_t errors_ = 0;
  std::string first_error_;

  uint32_t next_number_ = 1;
  std::deque<FrameSpec> queue_;
  std::deque<std::shared_ptr<Driven>> frames_;
  std::deque<std::shared_ptr<Driven>> history_;
  Driven* driving_ = nullptr;
  Driven* next_driving_ = nullptr;
  uint32_t frame_gap_ = 0;
  std::deque<MapEnd> map_ends_;
  std::deque<uint64_t> releases_;
  bool release_pending_ = false;
  int64_t release_latency_ = -1;
  uint32_t previous_aolp_ = 0;
  int assertion_errors_ = 0;
  std::string last_disagreement_;

  DplStsControl control_;
  bool previous_published_ = false;
  uint32_t previous_pub_frame_ = 0;
  uint32_t banks_read_ = 0;
};

}  // namespace

namespace {

// Firmware: read a newly published bank when asked, then release it after a delay
struct Firmware {
  double read_chance = 1.0;
  uint32_t release_delay_min = 1;
  uint32_t release_delay_max = 20;
  uint32_t handled = 0x10000;

  void serve(StsBench& bench) {
    if (!bench.published() || bench.published_frame() == handled) return;
    handled = bench.published_frame();
    if (bench.random().chance(read_chance)) bench.read_bank();
    bench.run(bench.random().range(release_delay_min, release_delay_max));
    bench.release();
    bench.step();
  }

  void run_to_end(StsBench& bench) {
    bench.run_until(
        [&] {
          serve(bench);
          return bench.queued() == 0 && bench.frames_outstanding() == 0;
        },
        "frames with firmware serving the bank");
    bench.drain();
  }
};

// Publish one frame into a free bank, read it and release it
void publish_read_release(StsBench& bench, const FrameSpec& spec) {
  std::printf("  frame %s\n", spec.text().c_str());
  std::fflush(stdout);
  if (bench.published()) {
    bench.release();
    bench.run(kReleaseLatencyLimit + 2);
  }
  const uint32_t number = bench.next_number();
  bench.queue(spec);
  bench.run_until([&] { const FrameRecord* r = bench.record(number); return r && r->decided; }, "the frame's outcome");
  if (!bench.record(number)->published) bench.fatal("frame into a free bank was not published");
  bench.read_bank();
  bench.release();
  bench.drain();
}

void case_release_latency(StsBench& bench) {
  FrameSpec spec;
  spec.codes = Codes::random;
  bench.set_release_latency(-1);
  const uint32_t number = bench.next_number();
  bench.queue(spec);
  bench.run_until([&] { const FrameRecord* r = bench.record(number); return r && r->decided; }, "the first outcome");
  if (!bench.record(number)->published) bench.fatal("the first frame after reset was not published");
  std::printf("  frame end to publish: %lld cycles after the last beat\n",
              static_cast<long long>(bench.outcome_latency(number)));
  bench.read_bank();
  bench.release();
  bench.run(kReleaseLatencyLimit + 2);
  if (bench.release_latency() < 0) bench.fatal("PUBLISHED did not fall after a release");
  bench.drain();
}

void case_one_bin(StsBench& bench) {
  const uint32_t sizes[][3] = {{64, 8, 5}, {128, 16, 31}, {68, 9, 0}, {400, 24, 17}};
  for (const auto& size : sizes) {
    FrameSpec spec;
    spec.width = size[0];
    spec.height = size[1];
    spec.codes = Codes::one_bin;
    spec.bin = size[2];
    spec.threshold = static_cast<uint32_t>(bench.random().range(0, 65535));
    publish_read_release(bench, spec);
  }
}

void case_lane_bins(StsBench& bench) {
  const uint32_t sizes[][2] = {{64, 8}, {100, 17}, {68, 16}};
  for (const auto& size : sizes) {
    FrameSpec spec;
    spec.width = size[0];
    spec.height = size[1];
    spec.codes = Codes::lane_bins;
    publish_read_release(bench, spec);
  }
}

void case_tile_edges(StsBench& bench) {
  const uint32_t widths[] = {64, 68, 100, 5324};
  const uint32_t heights[] = {8, 9, 17, 300};
  for (uint32_t width : widths)
    for (uint32_t height : heights) {
      FrameSpec spec;
      spec.width = width;
      spec.height = height;
      spec.pad_rate = 0.05;
      spec.floor_rate = 0.05;
      spec.beat_gap = 0.1;
      spec.line_gap = 3;
      spec.threshold = static_cast<uint32_t>(bench.random().range(0, 65535));
      publish_read_release(bench, spec);
    }
}

void case_one_beat_tiles(StsBench& bench) {
  const uint32_t heights[] = {8, 16, 64};
  for (uint32_t height : heights) {
    FrameSpec spec;
    spec.width = 64;
    spec.height = height;
    spec.floor_rate = 0.1;
    publish_read_release(bench, spec);
  }

  // Idle cycles between one-beat segments move the write-back against the next read
  const double gaps[] = {0.2, 0.5, 0.8};
  for (double gap : gaps) {
    FrameSpec spec;
    spec.width = 64;
    spec.height = 32;
    spec.beat_gap = gap;
    spec.codes = Codes::lane_bins;
    publish_read_release(bench, spec);
  }
}

void case_half(StsBench& bench) {
  const uint32_t sizes[][2] = {{68, 9}, {100, 17}, {5324, 9}, {64, 8}, {72, 300}, {132, 31}};
  for (const auto& size : sizes) {
    FrameSpec spec;
    spec.width = size[0];
    spec.height = size[1];
    spec.half = true;
    spec.pad_rate = 0.05;
    spec.floor_rate = 0.05;
    spec.beat_gap = 0.05;
    publish_read_release(bench, spec);
  }
}

// Half-resolution lines of 8 to 16 beats step the tile column by one or two. Gaps between beats
// bring the write-back two or three segments behind the read, on tiles up to four columns apart.
// Every tile row spans two lines or more, so that tiles are read again.
void case_half_narrow(StsBench& bench) {
  for (uint32_t width = 64; width <= 128; width += 4) {
    FrameSpec spec;
    spec.width = width;
    spec.height = 72;
    spec.half = true;
    spec.beat_gap = 0.3;
    spec.codes = Codes::lane_bins;
    publish_read_release(bench, spec);
  }
}

// Back-to-back frames: frame_start right after the last beat, or early enough for no idle cycle at all
void back_to_back(StsBench& bench, bool start_with_eof) {
  bench.set_next_number(65533);
  FrameSpec spec;
  spec.barrier = false;
  spec.start_with_eof = start_with_eof;
  spec.map_delay_min = 1;
  spec.map_delay_max = 8;
  spec.pad_rate = 0.02;
  spec.floor_rate = 0.02;
  for (int i = 0; i < 10; i++) bench.queue(spec);
  Firmware firmware;
  firmware.read_chance = 0.3;
  firmware.release_delay_max = 200;
  firmware.run_to_end(bench);
}

void case_back_to_back(StsBench& bench) { back_to_back(bench, false); }

// As fast as the frame barrier lets frames follow each other
void case_back_to_back_barrier(StsBench& bench) {
  bench.set_next_number(65533);
  FrameSpec spec;
  spec.map_delay_min = 1;
  spec.map_delay_max = 8;
  spec.start_lead = 2;
  for (int i = 0; i < 10; i++) bench.queue(spec);
  Firmware firmware;
  firmware.read_chance = 0.3;
  firmware.release_delay_max = 200;
  firmware.run_to_end(bench);
}
void case_back_to_back_zero_gap(StsBench& bench) { back_to_back(bench, true); }

// frame_start in the cycle just before the first beat
void case_start_lead_one(StsBench& bench) {
  const uint32_t sizes[][2] = {{64, 8}, {68, 9}, {100, 17}};
  for (const auto& size : sizes) {
    FrameSpec spec;
    spec.width = size[0];
    spec.height = size[1];
    spec.start_lead = 1;
    publish_read_release(bench, spec);
  }
}

// Short leads where the first line lies several tile rows down
void case_start_lead_short(StsBench& bench) {
  const uint32_t leads[] = {2, 4, 8};
  const uint32_t sizes[][3] = {{64, 8, 0}, {68, 9, 1}, {5324, 9, 1}};
  for (uint32_t lead : leads)
    for (const auto& size : sizes) {
      FrameSpec spec;
      spec.width = size[0];
      spec.height = size[1];
      spec.half = size[2] != 0;
      spec.start_lead = lead;
      std::printf("  lead %u:", lead);
      publish_read_release(bench, spec);
    }
}

// A slow reader: frames that end while a bank is published are discarded and leave it intact
void case_overrun(StsBench& bench) {
  FrameSpec spec;
  spec.width = 64;
  spec.height = 16;
  spec.frame_gap = 300;
  spec.pad_rate = 0.05;
  spec.floor_rate = 0.05;
  for (int i = 0; i < 5; i++) bench.queue(spec);

  // Read the first bank, let three frames be discarded over it, and read it again
  bench.run_until([&] { return bench.published(); }, "the first publish");
  const uint32_t kept = bench.published_frame();
  bench.read_bank();
  bench.run_until([&] { return bench.overruns() >= 3; }, "three discarded frames");
  std::printf("  frame %u kept over %u discarded frames\n", kept, bench.overruns());
  bench.read_bank();
  if (bench.published_frame() != kept) bench.error("the kept bank changed");

  // Once released, the next frame publishes
  bench.release();
  bench.queue(spec);
  Firmware firmware;
  firmware.handled = kept;
  firmware.run_to_end(bench);
  std::printf("  %u of 6 frames discarded\n", bench.overruns());
  if (bench.overruns() != 4) bench.error("expected exactly the 4 frames after the first to be discarded");
}

// Release a few cycles before, in and after the cycle of the frame end
void case_release_same_cycle(StsBench& bench) {
  FrameSpec spec;
  spec.map_delay_min = 20;
  spec.map_delay_max = 20;
  const uint32_t first = bench.next_number();
  bench.queue(spec);
  bench.run_until([&] { const FrameRecord* r = bench.record(first); return r && r->decided; }, "the free frame");
  const int64_t latency = bench.outcome_latency(first);
  bench.drain();
  for (int64_t delta = -3; delta <= 2; delta++) {
    if (!bench.published()) {
      FrameSpec filler = spec;
      const uint32_t number = bench.next_number();
      bench.queue(filler);
      bench.run_until([&] { const FrameRecord* r = bench.record(number); return r && r->decided; }, "a filler frame");
      bench.drain();
    }
    FrameSpec timed = spec;
    timed.release_after_eof = latency - bench.release_latency() + delta;
    const uint32_t number = bench.next_number();
    bench.queue(timed);
    bench.run_until([&] { const FrameRecord* r = bench.record(number); return r && r->decided; }, "the timed frame");
    const FrameRecord* r = bench.record(number);
    const bool publish = r->published;
    std::printf("  release %+lld cycles from the frame end: frame %s\n", static_cast<long long>(delta),
                publish ? "published" : "discarded");
    if (bench.outcome_latency(number) != latency)
      bench.error("frame end latency changed from " + std::to_string(latency) + " to " +
                  std::to_string(bench.outcome_latency(number)) + ", so the release was not timed");
    if (publish != (delta <= 0))
      bench.error("release " + std::to_string(delta) + " cycles from the frame end: frame " +
                  (publish ? "published" : "discarded"));
    if (publish) bench.read_bank();
    bench.drain();
  }
}

// Reset in mid-frame with data in both banks, then frames that leave most tiles empty
void case_reset_mid_frame(StsBench& bench) {
  FrameSpec full;
  full.width = 128;
  full.height = 32;
  publish_read_release(bench, full);
  publish_read_release(bench, full);

  const uint32_t number = bench.next_number();
  bench.queue(full);
  bench.queue(full);
  bench.run_until([&] { return bench.record(number) != nullptr && bench.cycle() > bench.record(number)->start_cycle + 300; },
                  "the middle of a frame");
  bench.reset_now(3);
  const uint64_t reset_end = bench.cycle();

  // A frame and a release in the first cycle after reset
  FrameSpec small;
  small.width = 64;
  small.height = 8;
  small.half = true;
  bench.release();
  const uint32_t after = bench.next_number();
  bench.queue(small);

  // A read in that cycle too; with no bank published the window reads 0
  const uint32_t first_read = bench.read_word(17, DPL_STS_S0_LO);
  if (first_read != 0) bench.error("read with no bank published returned " + std::to_string(first_read));
  bench.run_until([&] { const FrameRecord* r = bench.record(after); return r && r->decided; }, "the frame after reset");
  if (bench.record(after)->start_cycle != reset_end + 1) bench.error("testbench: frame_start missed the first cycle after reset");
  bench.read_bank();
  bench.release();
  bench.drain();
  publish_read_release(bench, small);

  // Reset while a bank is published, then a frame must publish
  publish_read_release(bench, full);
  bench.queue(full);
  bench.run_until([&] { return bench.published(); }, "a published bank");
  bench.reset_now(2);
  FrameSpec other;
  other.width = 100;
  other.height = 9;
  publish_read_release(bench, other);
}

// Every pixel at its largest code, so each sum reaches its widest value
void case_largest_tile(StsBench& bench, uint32_t height) {
  FrameSpec spec;
  spec.width = 5376;
  spec.height = height;
  spec.codes = Codes::all_max;
  spec.threshold = 0;
  publish_read_release(bench, spec);
}

void case_random(StsBench& bench) {
  Random& random = bench.random();
  Firmware firmware;
  firmware.read_chance = 0.5;
  firmware.release_delay_max = 1000;
  for (int i = 0; i < 80; i++) {
    FrameSpec spec;
    spec.width = 4 * static_cast<uint32_t>(random.chance(0.1) ? random.range(16, 1344) : random.range(16, 100));
    spec.height = static_cast<uint32_t>(random.range(8, 40));
    spec.half = random.chance(0.3);
    spec.threshold = static_cast<uint32_t>(random.range(0, 65535));
    spec.pad_rate = random.chance(0.5) ? 0.1 : 0.0;
    spec.floor_rate = random.chance(0.5) ? 0.1 : 0.0;
    spec.beat_gap = random.chance(0.5) ? random.uniform() * 0.5 : 0.0;
    spec.line_gap = static_cast<uint32_t>(random.range(0, 20));
    spec.frame_gap = static_cast<uint32_t>(random.range(0, 500));
    spec.map_delay_min = 1;
    spec.map_delay_max = static_cast<uint32_t>(random.range(1, 300));
    bench.queue(spec);
  }
  firmware.run_to_end(bench);
}

struct Case {
  const char* name;
  std::function<void(StsBench&)> body;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  uint32_t large_height = 8192;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--case") && i + 1 < argc) {
      // A comma-separated list; release_latency always runs first
      only = argv[++i];
    } else if (!std::strcmp(argv[i], "--start-lead") && i + 1 < argc) {
      default_start_lead = std::max(1ul, std::strtoul(argv[++i], nullptr, 0));
    } else if (!std::strcmp(argv[i], "--large-height") && i + 1 < argc) {
      large_height = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    } else if (argv[i][0] != '+') {
      std::printf("dpl_sts_tb: unknown option %s\n0 passed, 1 failed\n", argv[i]);
      return 2;
    }
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  StsBench bench(context.get(), seed);

  const std::vector<Case> cases = {
      {"release_latency", case_release_latency},
      {"one_bin", case_one_bin},
      {"lane_bins", case_lane_bins},
      {"tile_edges", case_tile_edges},
      {"one_beat_tiles", case_one_beat_tiles},
      {"half", case_half},
      {"half_narrow", case_half_narrow},
      {"start_lead_one", case_start_lead_one},
      {"start_lead_short", case_start_lead_short},
      {"back_to_back_barrier", case_back_to_back_barrier},
      {"back_to_back", case_back_to_back},
      {"back_to_back_zero_gap", case_back_to_back_zero_gap},
      {"overrun", case_overrun},
      {"release_same_cycle", case_release_same_cycle},
      {"reset_mid_frame", case_reset_mid_frame},
      {"largest_tile", [&](StsBench& b) { case_largest_tile(b, large_height); }},
      {"random", case_random},
  };

  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    // The release latency is measured first, and every later case relies on it
    const bool listed = ("," + only + ",").find(std::string(",") + c.name + ",") != std::string::npos;
    if (!only.empty() && !listed && std::strcmp(c.name, "release_latency") != 0) continue;
    bench.begin_case(c.name);
    try {
      c.body(bench);
    } catch (const CaseFailure&) {
      std::printf("  case stopped\n");
    }
    if (bench.end_case()) {
      passed++;
    } else {
      failed++;
    }
  }
  const size_t named = only.empty() ? 0 : 1 + std::count(only.begin(), only.end(), ',');
  if (!only.empty() && static_cast<size_t>(passed + failed) < named + (only.find("release_latency") == std::string::npos)) {
    std::printf("dpl_sts_tb: a case in %s does not exist\n", only.c_str());
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
