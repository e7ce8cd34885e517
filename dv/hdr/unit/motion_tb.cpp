// HDR motion unit testbench

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_hdr_motion.h"
#include "tb_random.h"

namespace {

constexpr int kLanes = 4;
constexpr int kMaxWidth = 5376;

// Normalized sample fields
constexpr int kSampleBits = 108;
constexpr int kYLsb = 0;
constexpr int kVLsb = 24;
constexpr int kCLsb = 48;
constexpr int kBBit = 54;
constexpr int kClipBit = 55;
constexpr int kLevelLsb = 56;
constexpr int kDLsb = 60;
constexpr int kTLsb = 84;
constexpr int kKeptBits = 60;
constexpr int kDecidedBits = 61;
constexpr uint32_t kValueMax = (1u << 24) - 1;

// Cycles from an input beat to the stored beat it releases, and from a cycle
// with space in the flush to its beat. The flush may start three cycles after
// the frame's last beat.
constexpr int kLatency = 7;
constexpr int kFlushLatency = kLatency - 2;
constexpr int kFlushStart = 3;

constexpr uint64_t kDrainCycles = 20000;

enum class Pads { kNone, kScattered, kShortRows, kEarlyCut };
enum class Values { kMixed, kClose, kExtreme };
enum class Space { kAlways, kRandom, kBursts };

struct Pixel {
  uint32_t y = 0;
  uint32_t v = 0;
  uint32_t c = 0;
  uint32_t b = 0;
  uint32_t clip = 0;
  uint32_t level = 0;
  uint32_t d = 0;
  uint32_t t = 0;
};

struct Frame {
  int width = 64;
  int height = 8;
  int phase_x = 0;
  int phase_y = 0;
  Pads pads = Pads::kNone;
  Values values = Values::kMixed;
  int abort_after = -1;
  std::vector<Pixel> pixels;
  std::vector<uint8_t> pad;
  std::vector<uint8_t> moved;

  int beats() const { return width / kLanes; }
  int total() const { return beats() * height; }
  int lag() const { return beats() + phase_x; }
  const Pixel& at(int x, int y) const { return pixels[static_cast<size_t>(y) * width + x]; }
};

struct Profile {
  double valid_rate = 1.0;
  int blanking_max = 0;
  int frame_gap_max = 4;
  Space space = Space::kAlways;
  double space_rate = 1.0;
};

struct Expected {
  size_t frame;
  int beat;
  int64_t cycle;
};

int floor_half(int value) { return value >= 0 ? value / 2 : -((1 - value) / 2); }

const char* pads_name(Pads pads) {
  switch (pads) {
    case Pads::kNone:
      return "no pads";
    case Pads::kScattered:
      return "pad beats";
    case Pads::kShortRows:
      return "short rows";
    default:
      return "early cut";
  }
}

// Decide every block. The pixels of a block are those of columns
// 2*floor((x - px)/2) + px and the next, and rows likewise, inside the frame.
// Pad pixels take no part, and a block moved when its sum of d exceeds its
// sum of t.
void decide(Frame& frame) {
  const int block_cols = frame.width / 2 + 2;
  const int block_rows = frame.height / 2 + 2;
  std::vector<int64_t> sum_d(static_cast<size_t>(block_cols) * block_rows, 0);
  std::vector<int64_t> sum_t(sum_d.size(), 0);
  auto block = [&](int x, int y) {
    const int column = floor_half(x - frame.phase_x) + 1;
    const int row = floor_half(y - frame.phase_y) + 1;
    return static_cast<size_t>(row) * block_cols + column;
  };

  for (int y = 0; y < frame.height; y++) {
    for (int x = 0; x < frame.width; x++) {
      if (frame.pad[static_cast<size_t>(y) * frame.beats() + x / kLanes]) continue;
      sum_d[block(x, y)] += frame.at(x, y).d;
      sum_t[block(x, y)] += frame.at(x, y).t;
    }
  }

  frame.moved.assign(frame.pixels.size(), 0);
  for (int y = 0; y < frame.height; y++) {
    for (int x = 0; x < frame.width; x++) {
      const size_t index = block(x, y);
      frame.moved[static_cast<size_t>(y) * frame.width + x] = sum_d[index] > sum_t[index];
    }
  }
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

uint64_t kept_bits(const Pixel& pixel) {
  return static_cast<uint64_t>(pixel.y) | static_cast<uint64_t>(pixel.v) << kVLsb |
         static_cast<uint64_t>(pixel.c) << kCLsb | static_cast<uint64_t>(pixel.b) << kBBit |
         static_cast<uint64_t>(pixel.clip) << kClipBit | static_cast<uint64_t>(pixel.level) << kLevelLsb;
}

class MotionBench {
 public:
  MotionBench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vdpl_hdr_motion(context, "dpl_hdr_motion")), random_(seed) {
    dut_->aclk = 0;
    dut_->aresetn = 0;
    dut_->space_ok = 1;
    dut_->act_width = 64;
    dut_->act_height = 8;
    dut_->act_phase_x = 0;
    dut_->act_phase_y = 0;
    idle_inputs();
    dut_->eval();
  }

  ~MotionBench() { dut_->final(); }

  Random& random() { return random_; }

  Frame make_frame(int width, int height, int phase_x, int phase_y) {
    Frame frame;
    frame.width = width;
    frame.height = height;
    frame.phase_x = phase_x;
    frame.phase_y = phase_y;
    frame.pads = static_cast<Pads>(random_.range(0, 3));
    frame.values = static_cast<Values>(random_.range(0, 9) < 6 ? 0 : random_.range(1, 2));
    return frame;
  }

  Frame random_frame() {
    static const int kNamedWidths[] = {64, 68, 72, 76, 132, 5372, 5376};
    int width;
    const uint64_t pick = random_.range(0, 9);
    if (pick < 4) {
      width = kNamedWidths[random_.range(0, 6)];
    } else if (pick < 9) {
      width = 4 * static_cast<int>(random_.range(16, 120));
    } else {
      width = 4 * static_cast<int>(random_.range(16, kMaxWidth / kLanes));
    }
    const int height = width > 1024 ? static_cast<int>(random_.range(8, 11)) : static_cast<int>(random_.range(8, 24));
    return make_frame(width, height, static_cast<int>(random_.range(0, 1)), static_cast<int>(random_.range(0, 1)));
  }

  // One case: feed the frames with the profile and check every output beat
  bool run_case(const std::string& name, std::vector<Frame> frames, const Profile& profile) {
    context_->gotError(false);
    context_->gotFinish(false);
    const int assertions_before = context_->errorCount();
    errors_ = 0;
    checked_ = 0;
    frames_ = std::move(frames);
    profile_ = profile;
    for (Frame& frame : frames_) fill(frame);
    reset(static_cast<int>(random_.range(2, 8)));
    run();
    if (context_->gotError() || context_->errorCount() != assertions_before) fail("a checker assertion failed");

    std::string shapes;
    for (size_t i = 0; i < frames_.size() && i < 4; i++) {
      const Frame& frame = frames_[i];
      shapes += (i ? " " : "") + std::to_string(frame.width) + "x" + std::to_string(frame.height) + " p" +
                std::to_string(frame.phase_x) + std::to_string(frame.phase_y);
    }
    if (frames_.size() > 4) shapes += " ...";
    std::printf("case %-24s %3zu frames (%s): %llu beats checked, %s\n", name.c_str(), frames_.size(), shapes.c_str(),
                static_cast<unsigned long long>(checked_), errors_ ? "FAILED" : "passed");
    std::fflush(stdout);
    return errors_ == 0 && checked_ > 0;
  }

 private:
  void idle_inputs() {
    dut_->s_valid = 0;
    dut_->s_sof = 0;
    dut_->s_eol = 0;
    dut_->s_eof = 0;
    dut_->s_pad = 0;
  }

  void fail(const std::string& what) {
    if (errors_ < 10) std::printf("  error at cycle %lld: %s\n", static_cast<long long>(cycle_), what.c_str());
    errors_++;
  }

  // Random samples. Pixels without an estimate carry d = t = 0, as the
  // normalization unit sends them.
  void fill(Frame& frame) {
    frame.pixels.resize(static_cast<size_t>(frame.width) * frame.height);
    for (Pixel& pixel : frame.pixels) {
      pixel.y = static_cast<uint32_t>(random_.next() & kValueMax);
      pixel.v = static_cast<uint32_t>(random_.next() & kValueMax);
      pixel.c = random_.chance(0.2) ? 0 : static_cast<uint32_t>(random_.range(1, 63));
      pixel.b = static_cast<uint32_t>(random_.range(0, 1));
      pixel.clip = static_cast<uint32_t>(random_.range(0, 1));
      pixel.level = static_cast<uint32_t>(random_.range(0, 15));
      if (pixel.c == 0) continue;
      switch (frame.values) {
        case Values::kClose: {
          pixel.t = static_cast<uint32_t>(random_.range(2, 4095));
          pixel.d = pixel.t + static_cast<uint32_t>(random_.range(0, 2)) - 1;
          break;
        }
        case Values::kExtreme:
          pixel.d = random_.chance(0.5) ? kValueMax : static_cast<uint32_t>(random_.range(0, 3));
          pixel.t = random_.chance(0.5) ? kValueMax : static_cast<uint32_t>(random_.range(0, 3));
          break;
        default:
          if (random_.chance(0.5)) {
            pixel.d = static_cast<uint32_t>(random_.next() & kValueMax);
            pixel.t = static_cast<uint32_t>(random_.next() & kValueMax);
          } else {
            pixel.d = static_cast<uint32_t>(random_.range(0, 255));
            pixel.t = static_cast<uint32_t>(random_.range(0, 255));
          }
          break;
      }
    }

    // Pad beats: scattered, the tails of some rows, or every beat from a cut on
    const int beats = frame.beats();
    frame.pad.assign(static_cast<size_t>(frame.total()), 0);
    switch (frame.pads) {
      case Pads::kScattered:
        for (uint8_t& pad : frame.pad) pad = random_.chance(0.08);
        break;
      case Pads::kShortRows:
        for (int row = 0; row < frame.height; row++) {
          if (!random_.chance(0.4)) continue;
          const int from = static_cast<int>(random_.range(0, beats - 1));
          for (int beat = from; beat < beats; beat++) frame.pad[static_cast<size_t>(row) * beats + beat] = 1;
        }
        break;
      case Pads::kEarlyCut: {
        const int from = static_cast<int>(random_.range(1, frame.total() - 1));
        for (int beat = from; beat < frame.total(); beat++) frame.pad[beat] = 1;
        break;
      }
      default:
        break;
    }
    decide(frame);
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
    for (int i = 0; i < cycles; i++) tick();
    dut_->aresetn = 1;
  }

  bool next_space() {
    switch (profile_.space) {
      case Space::kAlways:
        return true;
      case Space::kRandom:
        return random_.chance(profile_.space_rate);
      default:
        if (burst_left_ == 0) {
          burst_high_ = !burst_high_;
          burst_left_ = static_cast<int>(burst_high_ ? random_.range(1, 40) : random_.range(1, 60));
        }
        burst_left_--;
        return burst_high_;
    }
  }

  void apply_settings(const Frame& frame) {
    dut_->act_width = static_cast<uint16_t>(frame.width);
    dut_->act_height = static_cast<uint16_t>(frame.height);
    dut_->act_phase_x = static_cast<uint8_t>(frame.phase_x);
    dut_->act_phase_y = static_cast<uint8_t>(frame.phase_y);
  }

  // Drive one beat of the frame
  void drive_beat(const Frame& frame, int index) {
    const int beats = frame.beats();
    const int row = index / beats;
    const int col = index % beats;
    dut_->s_valid = 1;
    dut_->s_sof = index == 0;
    dut_->s_eol = col == beats - 1;
    dut_->s_eof = index == frame.total() - 1;
    dut_->s_pad = frame.pad[index];
    uint32_t* words = &dut_->s_samples[0];
    for (int lane = 0; lane < kLanes; lane++) {
      const Pixel& pixel = frame.at(kLanes * col + lane, row);
      const int base = lane * kSampleBits;

      // Pads carry samples too, which the unit must pass on untouched
      set_bits(words, base + kYLsb, kKeptBits, kept_bits(pixel));
      set_bits(words, base + kDLsb, 24, pixel.d);
      set_bits(words, base + kTLsb, 24, pixel.t);
    }
  }

  // Compare one output beat with the reference
  void check_beat() {
    if (expected_.empty() || expected_.front().cycle != cycle_) {
      fail("output beat that no input beat or flush cycle released");
      return;
    }
    const Expected expected = expected_.front();
    expected_.pop_front();
    const Frame& frame = frames_[expected.frame];
    const int beats = frame.beats();
    const int row = expected.beat / beats;
    const int col = expected.beat % beats;
    char where[96];
    std::snprintf(where, sizeof(where), "frame %zu row %d beat %d", expected.frame, row, col);

    const int sof = expected.beat == 0;
    const int eol = col == beats - 1;
    const int eof = expected.beat == frame.total() - 1;
    const int pad = frame.pad[expected.beat];
    if (dut_->m_sof != sof || dut_->m_eol != eol || dut_->m_eof != eof || dut_->m_pad != pad) {
      fail(std::string(where) + ": sof/eol/eof/pad " + std::to_string(dut_->m_sof) + std::to_string(dut_->m_eol) +
           std::to_string(dut_->m_eof) + std::to_string(dut_->m_pad) + ", expected " + std::to_string(sof) +
           std::to_string(eol) + std::to_string(eof) + std::to_string(pad));
    }

    const uint32_t* words = &dut_->m_decided[0];
    for (int lane = 0; lane < kLanes; lane++) {
      const int x = kLanes * col + lane;
      const Pixel& pixel = frame.at(x, row);
      const uint64_t kept = get_bits(words, lane * kDecidedBits, kKeptBits);
      const uint64_t moved = get_bits(words, lane * kDecidedBits + kKeptBits, 1);
      const uint64_t moved_expected = frame.moved[static_cast<size_t>(row) * frame.width + x];
      if (kept != kept_bits(pixel)) {
        char text[160];
        std::snprintf(text, sizeof(text), "%s lane %d: sample 0x%015llx, expected 0x%015llx", where, lane,
                      static_cast<unsigned long long>(kept), static_cast<unsigned long long>(kept_bits(pixel)));
        fail(text);
      }
      if (moved != moved_expected) {
        fail(std::string(where) + " lane " + std::to_string(lane) + ": moved " + std::to_string(moved) +
             ", expected " + std::to_string(moved_expected));
      }
    }
    checked_++;
  }

  void run() {
    size_t feed_frame = 0;
    int feed_beat = 0;
    int wait_left = static_cast<int>(random_.range(0, 3));
    int flush_left = 0;
    int64_t flush_from = 0;
    bool settings_applied = false;
    size_t done_frames = 0;
    int64_t frame_beats_left = 0;
    expected_.clear();
    burst_left_ = 0;

    uint64_t beats = 0;
    for (const Frame& frame : frames_) beats += static_cast<uint64_t>(frame.total()) * 2 + 16;
    const uint64_t limit = static_cast<uint64_t>(cycle_) + kDrainCycles +
                           static_cast<uint64_t>(beats / (profile_.valid_rate > 0.1 ? profile_.valid_rate : 0.1)) * 4;

    while (done_frames < frames_.size() && static_cast<uint64_t>(cycle_) < limit) {
      // The next frame's settings and first beat come only after the cycle in
      // which the last beat of the frame before it left
      const bool barrier_open = feed_frame == done_frames && flush_left == 0;

      // Observe the output beat of this cycle, or one that is missing
      if (dut_->m_valid) {
        check_beat();
        if (--frame_beats_left == 0) done_frames++;
      } else if (!expected_.empty() && expected_.front().cycle == cycle_) {
        fail("no output beat where the frame's beat " + std::to_string(expected_.front().beat) + " was due");
        expected_.pop_front();
        if (--frame_beats_left == 0) done_frames++;
      }

      // Space downstream, which only the flush may use
      const bool space = next_space();
      dut_->space_ok = space;
      idle_inputs();
      if (flush_left > 0 && cycle_ >= flush_from && space) {
        const Frame& frame = frames_[feed_frame - 1];
        expected_.push_back({feed_frame - 1, frame.total() - flush_left, cycle_ + kFlushLatency});
        flush_left--;
      }

      if (feed_frame < frames_.size() && barrier_open) {
        const Frame& frame = frames_[feed_frame];
        if (!settings_applied) {
          apply_settings(frame);
          settings_applied = true;
          frame_beats_left = frame.total();
          wait_left = static_cast<int>(random_.range(0, profile_.frame_gap_max));
        }
      }
      if (feed_frame < frames_.size() && settings_applied) {
        const Frame& frame = frames_[feed_frame];
        if (wait_left > 0) {
          wait_left--;
        } else if (random_.chance(profile_.valid_rate)) {
          drive_beat(frame, feed_beat);
          if (feed_beat >= frame.lag()) {
            expected_.push_back({feed_frame, feed_beat - frame.lag(), cycle_ + kLatency});
          }
          if (dut_->s_eol && profile_.blanking_max > 0) {
            wait_left = static_cast<int>(random_.range(0, profile_.blanking_max));
          }

          // Reset in mid-frame: the frame and its beats are gone
          if (feed_beat == frame.abort_after) {
            tick();
            reset(static_cast<int>(random_.range(1, 6)));
            expected_.clear();
            feed_frame++;
            done_frames = feed_frame;
            feed_beat = 0;
            settings_applied = false;
            continue;
          }

          if (dut_->s_eof) {
            flush_left = frame.lag();
            flush_from = cycle_ + kFlushStart;
            feed_frame++;
            feed_beat = 0;
            settings_applied = false;
          } else {
            feed_beat++;
          }
        }
      }
      tick();
    }

    if (done_frames < frames_.size()) {
      fail("frame " + std::to_string(done_frames) + " did not finish, " + std::to_string(expected_.size()) +
           " beats still due");
    }

    // Nothing may leave after the last frame
    idle_inputs();
    for (int i = 0; i < 2 * kLatency; i++) {
      if (dut_->m_valid) fail("output beat after the last frame");
      tick();
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdpl_hdr_motion> dut_;
  Random random_;
  std::vector<Frame> frames_;
  Profile profile_;
  std::deque<Expected> expected_;
  int64_t cycle_ = 0;
  int errors_ = 0;
  uint64_t checked_ = 0;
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
  profile.valid_rate = random.chance(0.3) ? 1.0 : 0.3 + 0.7 * random.uniform();
  profile.blanking_max = random.chance(0.5) ? 0 : static_cast<int>(random.range(1, 40));
  profile.frame_gap_max = static_cast<int>(random.range(0, 30));
  profile.space = static_cast<Space>(random.range(0, 2));
  profile.space_rate = 0.2 + 0.75 * random.uniform();
  return profile;
}

void run_seed(uint64_t seed, Totals& totals) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  MotionBench bench(context.get(), seed);
  Random& random = bench.random();
  const std::string tag = "seed " + std::to_string(seed) + " ";

  // Every grid phase on the small widths and heights, without gaps and with
  for (int gaps = 0; gaps < 2; gaps++) {
    std::vector<Frame> frames;
    for (int phase = 0; phase < 4; phase++) {
      for (int width : {64, 68, 72}) {
        for (int height = 8; height <= 11; height++) {
          frames.push_back(bench.make_frame(width, height, phase & 1, phase >> 1));
        }
      }
    }
    Profile profile;
    profile.space = Space::kRandom;
    profile.space_rate = 0.6;
    profile.frame_gap_max = gaps ? 20 : 0;
    profile.valid_rate = gaps ? 0.6 : 1.0;
    profile.blanking_max = gaps ? 12 : 0;
    totals.add(bench.run_case(tag + (gaps ? "phases, gaps" : "phases, no gaps"), frames, profile));
  }

  // Each kind of pad beat in every phase
  for (Pads pads : {Pads::kScattered, Pads::kShortRows, Pads::kEarlyCut}) {
    std::vector<Frame> frames;
    for (int phase = 0; phase < 4; phase++) {
      for (int i = 0; i < 3; i++) {
        Frame frame = bench.make_frame(4 * static_cast<int>(random.range(16, 40)),
                                       static_cast<int>(random.range(8, 13)), phase & 1, phase >> 1);
        frame.pads = pads;
        frames.push_back(frame);
      }
    }
    totals.add(bench.run_case(tag + pads_name(pads), frames, random_profile(random)));
  }

  // Sums close to their thresholds, and the widest values
  for (Values values : {Values::kClose, Values::kExtreme}) {
    std::vector<Frame> frames;
    for (int phase = 0; phase < 4; phase++) {
      Frame frame = bench.make_frame(4 * static_cast<int>(random.range(16, 40)), static_cast<int>(random.range(8, 13)),
                                     phase & 1, phase >> 1);
      frame.values = values;
      frames.push_back(frame);
    }
    totals.add(bench.run_case(tag + (values == Values::kClose ? "close sums" : "extreme sums"), frames,
                              random_profile(random)));
  }

  // The widest rows fill both buffers
  {
    std::vector<Frame> frames;
    for (int phase = 0; phase < 4; phase++) {
      frames.push_back(bench.make_frame(phase < 2 ? 5376 : 5372, 8 + phase, phase & 1, phase >> 1));
    }
    Profile profile;
    profile.space = Space::kBursts;
    totals.add(bench.run_case(tag + "widest", frames, profile));
  }

  // Long stalls in the flush
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 6; i++) frames.push_back(bench.random_frame());
    Profile profile;
    profile.space = Space::kRandom;
    profile.space_rate = 0.1;
    totals.add(bench.run_case(tag + "flush stalls", frames, profile));
  }

  // Random frames and profiles
  for (int round = 0; round < 3; round++) {
    std::vector<Frame> frames;
    const int count = static_cast<int>(random.range(3, 8));
    for (int i = 0; i < count; i++) frames.push_back(bench.random_frame());
    totals.add(bench.run_case(tag + "random " + std::to_string(round), frames, random_profile(random)));
  }

  // Reset in the middle of a frame, then frames over the stale buffers
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 6; i++) {
      Frame frame = bench.random_frame();
      if (i % 2 == 0) frame.abort_after = static_cast<int>(random.range(0, frame.total() - 1));
      frames.push_back(frame);
    }
    Profile profile = random_profile(random);
    profile.frame_gap_max = 0;
    totals.add(bench.run_case(tag + "reset mid-frame", frames, profile));
  }

  // Write the cover counts of a coverage build while the model still exists
#if VM_COVERAGE
  const std::string file = "coverage_hdr_motion_" + std::to_string(seed) + ".dat";
  context->coveragep()->write(file.c_str());
#endif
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
    std::printf("dpl_hdr_motion unit test, seed %llu\n", static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    run_seed(seed, totals);
  }
  std::printf("%d passed, %d failed\n", totals.passed, totals.failed);
  return totals.failed == 0 && totals.passed > 0 ? 0 : 1;
}
