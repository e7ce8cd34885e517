// Color-polarization window unit testbench

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_cpd_win.h"
#include "tb_random.h"

namespace {

constexpr int kLanes = 4;
constexpr int kCellBits = 14;
constexpr int kRows = 7;
constexpr int kCols = 10;
constexpr int kReach = 3;
constexpr int kPeriod = 4;
constexpr int kFrontLatency = 2;

// Cycles from the beat or decision that makes a window beat to its m_valid
constexpr int kLatency = 4;

constexpr int kMaxBeats = 5376 / 4;
constexpr uint64_t kDrainCycles = 200000;

enum class Gaps { kNone, kRandom, kBlanking };
enum class Space { kAlways, kRandom, kBursts };

struct Frame {
  int width = 64;
  int height = 8;
  int mode = 0;
  int abort_after = -1;
  std::vector<uint16_t> cells;
  std::vector<int64_t> arrive;

  int beats() const { return width / kLanes; }
  int out_rows() const { return mode ? (height + kPeriod - 1) / kPeriod : height; }
  int center_row(int index) const { return mode ? kPeriod * index : index; }
  uint16_t at(int x, int y) const { return cells[static_cast<size_t>(y) * width + x]; }
};

struct Profile {
  Gaps gaps = Gaps::kNone;
  Space space = Space::kAlways;
  double valid_rate = 1.0;
  double space_rate = 1.0;
  int blanking_max = 0;
  int frame_gap_max = 0;
};

std::string gaps_name(Gaps gaps) {
  return gaps == Gaps::kNone ? "no gaps" : gaps == Gaps::kRandom ? "random gaps" : "line blanking";
}

std::string space_name(Space space) {
  return space == Space::kAlways ? "space always" : space == Space::kRandom ? "random space" : "space bursts";
}

// Map a coordinate outside the frame to the one four positions further in
int border(int u, int n) {
  if (u < 0) return u + kPeriod;
  if (u > n - 1) return u - kPeriod;
  return u;
}

class WinBench {
 public:
  WinBench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vdpl_cpd_win(context, "dpl_cpd_win")), random_(seed) {
    dut_->aclk = 0;
    dut_->aresetn = 0;
    dut_->space_ok = 1;
    dut_->act_width = 64;
    dut_->act_height = 8;
    dut_->act_mode = 0;
    idle_inputs();
    dut_->eval();
  }

  ~WinBench() { dut_->final(); }

  Random& random() { return random_; }

  // One case: feed the frames with the profile and check every window beat
  bool run_case(const std::string& name, std::vector<Frame> frames, const Profile& profile) {
    context_->gotError(false);
    context_->gotFinish(false);
    errors_ = 0;
    checked_ = 0;
    frames_ = std::move(frames);
    profile_ = profile;
    for (Frame& frame : frames_) fill(frame);
    reset(8);
    run();
    if (context_->gotError()) fail("a checker assertion failed");
    std::string sizes;
    for (size_t i = 0; i < frames_.size() && i < 6; i++) {
      sizes += (i ? " " : "") + std::to_string(frames_[i].width) + "x" + std::to_string(frames_[i].height) +
               (frames_[i].mode ? "s" : "b") + (frames_[i].abort_after >= 0 ? "!" : "");
    }
    if (frames_.size() > 6) sizes += " ...";
    std::printf("case %-26s %zu frames (%s), %s, %s: %llu beats checked, %s\n", name.c_str(), frames_.size(),
                sizes.c_str(), gaps_name(profile.gaps).c_str(), space_name(profile.space).c_str(),
                static_cast<unsigned long long>(checked_), errors_ ? "FAILED" : "passed");
    std::fflush(stdout);
    return errors_ == 0 && checked_ > 0;
  }

  // Random frame size: the named widths and heights of the range, or random ones
  Frame random_frame(int mode) {
    static const int kNamedWidths[] = {64, 68, 5324, 5376};
    Frame frame;
    frame.mode = mode;
    const uint64_t pick = random_.range(0, 9);
    if (pick < 3) {
      frame.width = kNamedWidths[random_.range(0, 3)];
    } else if (pick < 8) {
      frame.width = 4 * static_cast<int>(random_.range(16, 80));
    } else {
      frame.width = 4 * static_cast<int>(random_.range(16, kMaxBeats));
    }
    if (frame.width > 1024 || random_.range(0, 9) < 6) {
      frame.height = static_cast<int>(random_.range(8, 13));
    } else {
      frame.height = static_cast<int>(random_.range(14, frame.width <= 256 ? 70 : 24));
    }
    return frame;
  }

 private:
  void idle_inputs() {
    dut_->s_valid = 0;
    dut_->s_sof = 0;
    dut_->s_eol = 0;
    dut_->s_eof = 0;
    dut_->s_pixels = 0;
  }

  void fail(const std::string& what) {
    if (errors_ < 10) std::printf("  error at cycle %lld: %s\n", static_cast<long long>(cycle_), what.c_str());
    errors_++;
  }

  void fill(Frame& frame) {
    frame.cells.resize(static_cast<size_t>(frame.width) * frame.height);
    for (uint16_t& cell : frame.cells) cell = static_cast<uint16_t>(random_.next() & ((1u << kCellBits) - 1));
    frame.arrive.assign(static_cast<size_t>(frame.beats()) * frame.height, -1);
  }

  void tick() {
    dut_->aclk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->aclk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  void reset(int cycles) {
    idle_inputs();
    dut_->aresetn = 0;
    for (int i = 0; i < cycles; i++) {
      record(0, dut_->space_ok);
      tick();
    }
    dut_->aresetn = 1;
  }

  void record(int valid, int space) {
    valid_history_.push_back(static_cast<uint8_t>(valid));
    space_history_.push_back(static_cast<uint8_t>(space));
  }

  bool space_at(int64_t cycle) const { return cycle >= 0 && space_history_[cycle]; }
  bool valid_at(int64_t cycle) const { return cycle >= 0 && valid_history_[cycle]; }

  // First cycle after a beat in which the unit may close its row
  int64_t next_decision(int64_t after) const {
    int64_t cycle = after + 1;
    while (cycle < cycle_ && !valid_at(cycle) && !space_at(cycle)) cycle++;
    return cycle;
  }

  bool next_space() {
    switch (profile_.space) {
      case Space::kAlways:
        return true;
      case Space::kRandom:
        return random_.uniform() < profile_.space_rate;
      default:
        if (burst_left_ == 0) {
          burst_high_ = !burst_high_;
          burst_left_ = static_cast<int>(burst_high_ ? random_.range(1, 200) : random_.range(1, 60));
        }
        burst_left_--;
        return burst_high_;
    }
  }

  // Compare one window beat with the border rule applied to the frame that was fed
  void check_beat() {
    if (out_frame_ >= feed_frame_ + (feeding_ ? 1 : 0) || out_frame_ >= frames_.size()) {
      fail("window beat with no frame in flight");
      return;
    }
    const Frame& frame = frames_[out_frame_];
    const int beats = frame.beats();
    const int c = frame.center_row(out_row_);
    const int b = out_beat_;
    const bool last_row = out_row_ == frame.out_rows() - 1;
    const int sof = out_row_ == 0 && b == 0;
    const int eol = b == beats - 1;
    const int eof = eol && last_row;
    char where[96];
    std::snprintf(where, sizeof(where), "frame %zu row %d beat %d", out_frame_, c, b);
    if (dut_->m_sof != sof || dut_->m_eol != eol || dut_->m_eof != eof || dut_->m_row != (c & 3)) {
      fail(std::string(where) + ": markers sof/eol/eof/row " + std::to_string(dut_->m_sof) + std::to_string(dut_->m_eol) +
           std::to_string(dut_->m_eof) + "/" + std::to_string(dut_->m_row) + ", expected " + std::to_string(sof) +
           std::to_string(eol) + std::to_string(eof) + "/" + std::to_string(c & 3));
    }

    int bad = 0;
    for (int r = 0; r < kRows && bad < 3; r++) {
      for (int k = 0; k < kCols && bad < 3; k++) {
        const int y = border(c + r - kReach, frame.height);
        const int x = border(kLanes * b + k - kReach, frame.width);
        const int bit = (r * kCols + k) * kCellBits;
        uint32_t got = 0;
        for (int i = 0; i < kCellBits; i++) got |= ((dut_->m_window[(bit + i) / 32] >> ((bit + i) % 32)) & 1u) << i;
        if (got != frame.at(x, y)) {
          char text[160];
          std::snprintf(text, sizeof(text), "%s: cell (%d,%d) is 0x%04x, expected 0x%04x from pixel (%d,%d)", where,
                        r, k, got, frame.at(x, y), x, y);
          fail(text);
          bad++;
        }
      }
    }

    // Timing: a beat comes with the next input beat, a row's last beat at the
    // first later cycle with space or input, and flush beats under space_ok
    const int64_t decision = cycle_ - kLatency;
    const int input_row = c + kReach;
    if (input_row < frame.height && b < beats - 1) {
      const int64_t trigger = frame.arrive[static_cast<size_t>(input_row) * beats + b + 1];
      if (trigger != decision) {
        fail(std::string(where) + ": came " + std::to_string(cycle_ - trigger) + " cycles after its input beat");
      }
    } else if (input_row < frame.height) {
      const int64_t last = frame.arrive[static_cast<size_t>(input_row) * beats + beats - 1];
      if (decision != next_decision(last)) {
        fail(std::string(where) + ": row end decided at cycle " + std::to_string(decision) + ", expected " +
             std::to_string(next_decision(last)));
      }
    } else if (!space_at(decision) || valid_at(decision)) {
      fail(std::string(where) + ": flush beat decided without space_ok or beside an input beat");
    } else if (frame.mode == 0 && flush_decision_ >= 0) {
      int64_t expected = flush_decision_ + 1;
      while (expected < decision && !space_at(expected)) expected++;
      if (expected != decision) fail(std::string(where) + ": flush idled with space_ok high");
    }
    flush_decision_ = (input_row >= frame.height - 1 && (b == beats - 1 || input_row >= frame.height)) ? decision : -1;
    checked_++;

    // Advance the expected position
    if (eol) {
      out_beat_ = 0;
      out_row_++;
      if (eof) {
        out_frame_++;
        out_row_ = 0;
        last_eof_cycle_ = cycle_;
      }
    } else {
      out_beat_++;
    }
  }

  void run() {
    feed_frame_ = 0;
    feed_beat_ = 0;
    feeding_ = false;
    out_frame_ = 0;
    out_row_ = 0;
    out_beat_ = 0;
    flush_decision_ = -1;
    last_eof_cycle_ = -1;
    settings_frame_ = -1;
    gap_left_ = static_cast<int>(random_.range(0, 3));
    burst_left_ = 0;
    const uint64_t limit = cycle_ + kDrainCycles + 40ull * [this] {
      uint64_t beats = 0;
      for (const Frame& frame : frames_) beats += static_cast<uint64_t>(frame.beats()) * (frame.height + 3);
      return beats;
    }();

    while (out_frame_ < frames_.size() && static_cast<uint64_t>(cycle_) < limit) {
      // Observe the window beat of this cycle
      if (dut_->m_valid) check_beat();

      // Space downstream, and the input beat that the front end admitted two cycles ago
      const int space = next_space();
      dut_->space_ok = space;
      idle_inputs();
      drive_input();
      record(dut_->s_valid, space);
      tick();

      // Reset in the middle of a frame: the frame and its window beats are gone
      if (aborted_) {
        aborted_ = false;
        reset(static_cast<int>(random_.range(1, 6)));
        out_frame_ = feed_frame_;
        out_row_ = 0;
        out_beat_ = 0;
        flush_decision_ = -1;
        last_eof_cycle_ = cycle_ - 1;
      }
    }
    if (out_frame_ < frames_.size()) {
      fail("frame " + std::to_string(out_frame_) + " did not finish: row " + std::to_string(out_row_) + " beat " +
           std::to_string(out_beat_));
    }

    // Nothing more may come out
    for (int i = 0; i < 3 * kMaxBeats && errors_ == 0; i++) {
      if (dut_->m_valid) fail("window beat after the last frame");
      dut_->space_ok = 1;
      idle_inputs();
      record(0, 1);
      tick();
    }
  }

  void drive_input() {
    if (feed_frame_ >= frames_.size()) return;
    Frame& frame = frames_[feed_frame_];
    const int beats = frame.beats();

    // A new frame waits for the previous frame's last window beat
    if (!feeding_) {
      if (feed_frame_ > 0 && out_frame_ < feed_frame_) return;
      if (feed_frame_ > 0 && last_eof_cycle_ >= cycle_) return;
      if (settings_frame_ != static_cast<int64_t>(feed_frame_) && random_.range(0, 2) == 0) apply_settings(frame);
      if (gap_left_ > 0) {
        gap_left_--;
        return;
      }
    } else if (gap_left_ > 0) {
      gap_left_--;
      return;
    }
    if (!space_at(cycle_ - kFrontLatency) && cycle_ >= kFrontLatency) return;
    if (profile_.gaps == Gaps::kRandom && random_.uniform() >= profile_.valid_rate) return;
    if (settings_frame_ != static_cast<int64_t>(feed_frame_)) apply_settings(frame);

    const int y = feed_beat_ / beats;
    const int b = feed_beat_ % beats;
    uint64_t pixels = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      pixels |= static_cast<uint64_t>(frame.at(kLanes * b + lane, y)) << (kCellBits * lane);
    }
    dut_->s_valid = 1;
    dut_->s_sof = feed_beat_ == 0;
    dut_->s_eol = b == beats - 1;
    dut_->s_eof = b == beats - 1 && y == frame.height - 1;
    dut_->s_pixels = pixels;
    frame.arrive[feed_beat_] = cycle_;
    feeding_ = true;
    feed_beat_++;

    if (frame.abort_after >= 0 && feed_beat_ == frame.abort_after) {
      aborted_ = true;
      feed_frame_++;
      feed_beat_ = 0;
      feeding_ = false;
      gap_left_ = static_cast<int>(random_.range(0, 4));
      return;
    }
    if (b == beats - 1 && profile_.gaps == Gaps::kBlanking) {
      gap_left_ = static_cast<int>(random_.range(0, profile_.blanking_max));
    }
    if (feed_beat_ == beats * frame.height) {
      feed_frame_++;
      feed_beat_ = 0;
      feeding_ = false;
      gap_left_ = static_cast<int>(random_.range(0, profile_.frame_gap_max));
    }
  }

  // The active set changes between the previous frame's last window beat and the new frame's first beat
  void apply_settings(const Frame& frame) {
    dut_->act_width = frame.width;
    dut_->act_height = frame.height;
    dut_->act_mode = frame.mode;
    settings_frame_ = static_cast<int64_t>(feed_frame_);
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdpl_cpd_win> dut_;
  Random random_;
  std::vector<Frame> frames_;
  Profile profile_;
  std::vector<uint8_t> valid_history_;
  std::vector<uint8_t> space_history_;
  int64_t cycle_ = 0;
  int errors_ = 0;
  uint64_t checked_ = 0;
  size_t feed_frame_ = 0;
  int feed_beat_ = 0;
  bool feeding_ = false;
  bool aborted_ = false;
  int gap_left_ = 0;
  size_t out_frame_ = 0;
  int out_row_ = 0;
  int out_beat_ = 0;
  int64_t flush_decision_ = -1;
  int64_t last_eof_cycle_ = -1;
  int64_t settings_frame_ = -1;
  int burst_left_ = 0;
  bool burst_high_ = false;
};

struct Totals {
  int passed = 0;
  int failed = 0;
  void add(bool ok) { (ok ? passed : failed)++; }
};

Profile random_profile(Random& random) {
  Profile profile;
  profile.gaps = static_cast<Gaps>(random.range(0, 2));
  profile.space = static_cast<Space>(random.range(0, 2));
  profile.valid_rate = 0.3 + 0.7 * random.uniform();
  profile.space_rate = 0.3 + 0.65 * random.uniform();
  profile.blanking_max = static_cast<int>(random.range(1, 400));
  profile.frame_gap_max = static_cast<int>(random.range(0, 1) ? 0 : random.range(1, 60));
  return profile;
}

void run_seed(uint64_t seed, Totals& totals) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  WinBench bench(context.get(), seed);
  Random& random = bench.random();
  const std::string tag = "seed " + std::to_string(seed) + " ";

  // Back-to-back lines and frames at full rate, every named width, both modes
  {
    std::vector<Frame> frames;
    for (int width : {64, 68, 5324, 5376}) {
      for (int mode = 0; mode < 2; mode++) {
        Frame frame;
        frame.width = width;
        frame.height = static_cast<int>(random.range(8, 13));
        frame.mode = mode;
        frames.push_back(frame);
      }
    }
    totals.add(bench.run_case(tag + "back to back", frames, Profile()));
  }

  // The tallest frames, where the row counters run past the height
  {
    std::vector<Frame> frames;
    for (int mode = 0; mode < 2; mode++) {
      Frame frame;
      frame.width = 64;
      frame.height = 8192 - static_cast<int>(random.range(0, 3));
      frame.mode = mode;
      frames.push_back(frame);
    }
    Profile profile;
    profile.space = Space::kBursts;
    totals.add(bench.run_case(tag + "tallest", frames, profile));
  }

  // Every height from 8 to 16 with random space, in both modes
  {
    std::vector<Frame> frames;
    for (int height = 8; height <= 16; height++) {
      for (int mode = 0; mode < 2; mode++) {
        Frame frame;
        frame.width = 4 * static_cast<int>(random.range(16, 40));
        frame.height = height;
        frame.mode = mode;
        frames.push_back(frame);
      }
    }
    Profile profile;
    profile.space = Space::kRandom;
    profile.space_rate = 0.5;
    totals.add(bench.run_case(tag + "heights", frames, profile));
  }

  // Random frames and profiles
  for (int round = 0; round < 3; round++) {
    std::vector<Frame> frames;
    const int count = static_cast<int>(random.range(3, 8));
    for (int i = 0; i < count; i++) frames.push_back(bench.random_frame(static_cast<int>(random.range(0, 1))));
    totals.add(bench.run_case(tag + "random " + std::to_string(round), frames, random_profile(random)));
  }

  // Reset in the middle of a frame, then frames over the stale line buffers
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 4; i++) {
      Frame frame = bench.random_frame(static_cast<int>(random.range(0, 1)));
      if (i % 2 == 0) frame.abort_after = static_cast<int>(random.range(1, frame.beats() * frame.height - 1));
      frames.push_back(frame);
    }
    totals.add(bench.run_case(tag + "reset mid-frame", frames, random_profile(random)));
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<uint64_t> seeds;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--seed") == 0 && i + 1 < argc) seeds.push_back(std::strtoull(argv[++i], nullptr, 10));
  }
  if (seeds.empty()) seeds.push_back(1);
  Totals totals;
  for (uint64_t seed : seeds) {
    std::printf("dpl_cpd_win unit test, seed %llu\n", static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    run_seed(seed, totals);
  }
  std::printf("%d passed, %d failed\n", totals.passed, totals.failed);
  return totals.failed == 0 && totals.passed > 0 ? 0 : 1;
}
