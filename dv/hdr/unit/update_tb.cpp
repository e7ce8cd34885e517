// HDR update unit testbench

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vdpl_hdr_update.h"
#include "tb_random.h"
#include "update_ref.h"

namespace {

using update_ref::Result;
using update_ref::Sample;
using update_ref::Settings;

constexpr int kLanes = 4;
constexpr int kLatency = 6;
constexpr int kDecW = 61;
constexpr int kSettleCycles = 4;
constexpr int kMinRowHits = 50;

struct Beat {
  bool pad = false;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  Sample lanes[kLanes];
};

struct Frame {
  Settings settings;
  std::vector<Beat> beats;
  double valid_rate = 1.0;
  int reset_after = -1;
};

struct Expected {
  int64_t due = 0;
  bool sof = false;
  bool eol = false;
  bool eof = false;
  Result lanes[kLanes];
};

struct Totals {
  int passed = 0;
  int failed = 0;
  void add(bool ok) { ok ? passed++ : failed++; }
};

// Write value into bits [lsb + width - 1 : lsb] of a Verilator wide signal
template <typename Wide>
void set_bits(Wide& words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      words[index / 32] |= mask;
    } else {
      words[index / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    value |= static_cast<uint64_t>((words[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

class UpdateBench {
 public:
  UpdateBench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vdpl_hdr_update(context, "dpl_hdr_update")), random_(seed) {
    dut_->aclk = 0;
    dut_->aresetn = 0;
    dut_->s_valid = 0;
    apply_settings(Settings());
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    dut_->aresetn = 1;
    tick();
  }

  ~UpdateBench() { dut_->final(); }

  Random& random() { return random_; }
  const int* row_hits() const { return row_hits_; }
  uint64_t lanes_checked() const { return lanes_checked_; }
  int full_scale_codes() const { return full_scale_codes_; }
  int clamped_codes() const { return clamped_codes_; }

  bool run_case(const std::string& name, const std::vector<Frame>& frames) {
    const int errors_before = errors_;
    const uint64_t checked_before = lanes_checked_;
    context_->gotError(false);
    context_->gotFinish(false);
    for (const Frame& frame : frames) run_frame(frame);
    drain();
    if (context_->gotError()) error("a checker assertion failed");
    const bool ok = errors_ == errors_before && lanes_checked_ > checked_before;
    std::printf("case %-28s %3zu frames: %7llu lanes checked, %s\n", name.c_str(), frames.size(),
                static_cast<unsigned long long>(lanes_checked_ - checked_before), ok ? "passed" : "FAILED");
    std::fflush(stdout);
    return ok;
  }

 private:
  void tick() {
    dut_->aclk = 0;
    dut_->eval();
    dut_->aclk = 1;
    dut_->eval();
    cycle_++;
  }

  void error(const std::string& what) {
    if (errors_ < 10) std::printf("  error at cycle %lld: %s\n", static_cast<long long>(cycle_), what.c_str());
    errors_++;
  }

  void apply_settings(const Settings& s) {
    dut_->frame_expo = s.expo;
    dut_->frame_pass = s.pass;
    dut_->act_cmax = s.cmax;
    dut_->act_out_shift = s.shift;
    dut_->act_out_wide = s.wide;
    for (int e = 0; e < update_ref::kExposures; e++) {
      for (int level = 0; level < update_ref::kLevels; level++) {
        set_bits(dut_->act_weight, 64 * e + 4 * level, 4, s.weight[e][level]);
      }
    }
  }

  void drive(const Beat* beat) {
    dut_->s_valid = beat != nullptr;
    if (beat == nullptr) return;
    dut_->s_sof = beat->sof;
    dut_->s_eol = beat->eol;
    dut_->s_eof = beat->eof;
    dut_->s_pad = beat->pad;
    for (int lane = 0; lane < kLanes; lane++) {
      const Sample& in = beat->lanes[lane];
      const int base = lane * kDecW;
      set_bits(dut_->s_decided, base + 0, 24, in.y);
      set_bits(dut_->s_decided, base + 24, 24, in.v);
      set_bits(dut_->s_decided, base + 48, 6, in.c);
      set_bits(dut_->s_decided, base + 54, 1, in.b);
      set_bits(dut_->s_decided, base + 55, 1, in.clip);
      set_bits(dut_->s_decided, base + 56, 4, in.level);
      set_bits(dut_->s_decided, base + 60, 1, in.moved);
    }
  }

  // Compare the outputs of the current cycle with the oldest expected beat
  void check_outputs() {
    const bool due = !expected_.empty() && expected_.front().due == cycle_;
    if (!dut_->m_valid) {
      if (due) {
        error("expected beat missing");
        expected_.pop_front();
      }
      return;
    }
    if (!due) {
      error("output beat with none expected");
      return;
    }
    const Expected want = expected_.front();
    expected_.pop_front();
    if (dut_->m_sof != want.sof || dut_->m_eol != want.eol || dut_->m_eof != want.eof) {
      error("beat flags differ");
    }
    for (int lane = 0; lane < kLanes; lane++) {
      const Result& r = want.lanes[lane];
      const uint32_t word = static_cast<uint32_t>(get_bits(dut_->m_state, 32 * lane, 32));
      const uint16_t pixel = static_cast<uint16_t>(dut_->m_pixels >> (16 * lane));
      if (word != r.word() || pixel != r.pixel) {
        char text[200];
        std::snprintf(text, sizeof(text), "lane %d (%s): state 0x%08x pixel %u, expected 0x%08x pixel %u", lane,
                      update_ref::row_name(r.row), word, pixel, r.word(), r.pixel);
        error(text);
      }
      lanes_checked_++;
    }
  }

  void step(const Beat* beat) {
    check_outputs();
    drive(beat);
    tick();
  }

  void run_frame(const Frame& frame) {
    // Empty the pipeline before the settings change, as the frame barrier does,
    // and let the exposure's weight table settle
    for (int i = 0; i < kLatency; i++) step(nullptr);
    apply_settings(frame.settings);
    for (int i = 0; i < kSettleCycles; i++) step(nullptr);

    size_t index = 0;
    while (index < frame.beats.size()) {
      if (frame.reset_after >= 0 && index == static_cast<size_t>(frame.reset_after)) {
        reset_pulse();
      }
      if (random_.uniform() >= frame.valid_rate) {
        step(nullptr);
        continue;
      }
      const Beat& beat = frame.beats[index++];
      Expected want;
      want.due = cycle_ + kLatency;
      want.sof = beat.sof;
      want.eol = beat.eol;
      want.eof = beat.eof;
      for (int lane = 0; lane < kLanes; lane++) {
        want.lanes[lane] = update_ref::merge(beat.lanes[lane], beat.pad, frame.settings);
        count(want.lanes[lane], frame.settings);
      }
      expected_.push_back(want);
      step(&beat);
    }
  }

  void count(const Result& r, const Settings& s) {
    row_hits_[r.row]++;
    const uint16_t full = s.wide ? 65535 : 4095;
    if (r.pixel == full) {
      if (r.c == 0 && r.b) {
        full_scale_codes_++;
      } else {
        clamped_codes_++;
      }
    }
  }

  // Reset with beats in flight. No beat may leave from the first edge in reset.
  void reset_pulse() {
    dut_->aresetn = 0;
    dut_->s_valid = 0;
    tick();
    expected_.clear();
    for (int i = 0; i < 2; i++) {
      if (dut_->m_valid) error("m_valid during reset");
      tick();
    }
    dut_->aresetn = 1;
    if (dut_->m_valid) error("m_valid after reset");
  }

  void drain() {
    for (int i = 0; i < kLatency + 2; i++) step(nullptr);
    if (!expected_.empty()) error("beats still expected after the drain");
    expected_.clear();
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdpl_hdr_update> dut_;
  Random random_;
  std::deque<Expected> expected_;
  int64_t cycle_ = 0;
  int errors_ = 0;
  uint64_t lanes_checked_ = 0;
  int row_hits_[update_ref::kRows] = {};
  int full_scale_codes_ = 0;
  int clamped_codes_ = 0;
};

// Values that stress the arithmetic: the ends of the range, and neighbours
uint32_t pick_value(Random& random, uint32_t other) {
  switch (random.range(0, 7)) {
    case 0:
      return 0;
    case 1:
      return update_ref::kValueMax;
    case 2:
      return static_cast<uint32_t>(random.range(0, 255));
    case 3:
      return static_cast<uint32_t>(random.range(update_ref::kValueMax - 255, update_ref::kValueMax));
    case 4: {
      const int64_t near = static_cast<int64_t>(other) + static_cast<int64_t>(random.range(0, 64)) - 32;
      return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(near, 0), update_ref::kValueMax));
    }
    case 5:
      return static_cast<uint32_t>(random.range(0, 65535));
    default:
      return static_cast<uint32_t>(random.range(0, update_ref::kValueMax));
  }
}

int pick_conf(Random& random) {
  switch (random.range(0, 4)) {
    case 0:
      return 1;
    case 1:
      return 63;
    case 2:
      return 62;
    default:
      return static_cast<int>(random.range(1, 63));
  }
}

// A sample that falls into the given row of the merge table
Sample row_sample(Random& random, int row) {
  Sample in;
  in.v = pick_value(random, 0);
  in.y = pick_value(random, in.v);
  in.level = static_cast<int>(random.range(0, update_ref::kLevels - 1));
  in.moved = random.range(0, 1);
  in.b = random.range(0, 1);
  in.c = static_cast<int>(random.range(0, 63));
  in.clip = random.range(0, 1);
  switch (row) {
    case update_ref::kCleanFirst:
      in.clip = false;
      in.c = 0;
      break;
    case update_ref::kCleanMoved:
      in.clip = false;
      in.c = pick_conf(random);
      in.moved = true;
      break;
    case update_ref::kCleanStatic:
      in.clip = false;
      in.c = pick_conf(random);
      in.moved = false;
      break;
    case update_ref::kClipFirst:
      in.clip = true;
      in.c = 0;
      in.b = false;
      break;
    case update_ref::kClipBound:
      in.clip = true;
      in.c = 0;
      in.b = true;
      break;
    case update_ref::kClipMoved:
      in.clip = true;
      in.c = pick_conf(random);
      in.moved = true;
      break;
    case update_ref::kClipStatic:
      in.clip = true;
      in.c = pick_conf(random);
      in.moved = false;
      break;
    default:
      break;
  }
  return in;
}

Settings random_settings(Random& random) {
  Settings s;
  s.expo = static_cast<int>(random.range(0, 3));
  s.pass = random.range(0, 15) == 0;
  s.cmax = random.range(0, 2) == 0 ? (random.range(0, 1) ? 1 : 63) : static_cast<int>(random.range(1, 63));
  s.shift = static_cast<int>(random.range(0, 12));
  s.wide = random.range(0, 1);
  for (auto& table : s.weight) {
    for (int& w : table) {
      const uint64_t pick = random.range(0, 5);
      w = pick == 0 ? 0 : pick == 1 ? 15 : static_cast<int>(random.range(0, 15));
    }
  }
  return s;
}

// Lay out beats as rows of a frame, with its flags
Frame make_frame(Random& random, const Settings& settings, int beats_per_row, int rows) {
  Frame frame;
  frame.settings = settings;
  for (int row = 0; row < rows; row++) {
    for (int b = 0; b < beats_per_row; b++) {
      Beat beat;
      beat.sof = row == 0 && b == 0;
      beat.eol = b == beats_per_row - 1;
      beat.eof = beat.eol && row == rows - 1;
      beat.pad = random.range(0, 11) == 0;
      for (Sample& lane : beat.lanes) {
        lane = row_sample(random, static_cast<int>(random.range(update_ref::kCleanFirst, update_ref::kRows - 1)));
      }
      frame.beats.push_back(beat);
    }
  }
  return frame;
}

// Values whose output code sits at the clamp or at a rounding step
uint32_t code_edge(Random& random, const Settings& s) {
  const int shift = s.shift + 4;
  const int64_t full = s.wide ? 65535 : 4095;
  const int64_t target = random.range(0, 1) ? full : static_cast<int64_t>(random.range(0, full));
  const int64_t base = (target << shift) - (int64_t{1} << (shift - 1));
  const int64_t value = base + static_cast<int64_t>(random.range(0, 2)) - 1;
  if (value < 0 || value > update_ref::kValueMax) return static_cast<uint32_t>(random.range(0, update_ref::kValueMax));
  return static_cast<uint32_t>(value);
}

void run_seed(uint64_t seed, Totals& totals) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  UpdateBench bench(context.get(), seed);
  Random& random = bench.random();
  const std::string tag = "seed " + std::to_string(seed) + " ";

  // Every row of the merge table with every settings corner, back to back
  {
    std::vector<Frame> frames;
    for (int row = update_ref::kKeep; row < update_ref::kRows; row++) {
      for (int corner = 0; corner < 8; corner++) {
        Settings s = random_settings(random);
        s.pass = row == update_ref::kKeep && corner % 2 == 0;
        s.cmax = (corner & 2) ? 63 : 1;
        s.wide = corner & 4;
        Frame frame = make_frame(random, s, 4, 2);
        for (Beat& beat : frame.beats) {
          beat.pad = row == update_ref::kKeep && !s.pass;
          if (row != update_ref::kKeep) {
            for (Sample& lane : beat.lanes) lane = row_sample(random, row);
          }
        }
        frames.push_back(frame);
      }
    }
    totals.add(bench.run_case(tag + "table rows", frames));
  }

  // Largest weights and confidences, and weight 0 on an estimate
  {
    std::vector<Frame> frames;
    for (int w : {0, 1, 15}) {
      for (int c : {1, 2, 62, 63}) {
        Settings s = random_settings(random);
        s.pass = false;
        s.cmax = 63;
        for (auto& table : s.weight) {
          for (int& weight : table) weight = w;
        }
        Frame frame = make_frame(random, s, 6, 2);
        for (Beat& beat : frame.beats) {
          beat.pad = false;
          for (Sample& lane : beat.lanes) {
            lane = row_sample(random, update_ref::kCleanStatic);
            lane.c = c;
          }
        }
        frames.push_back(frame);
      }
    }
    totals.add(bench.run_case(tag + "weight and confidence ends", frames));
  }

  // Output codes at the clamp and at rounding steps, for every shift
  {
    std::vector<Frame> frames;
    for (int shift = 0; shift <= 12; shift++) {
      for (int wide = 0; wide < 2; wide++) {
        Settings s = random_settings(random);
        s.shift = shift;
        s.wide = wide;
        s.pass = true;
        Frame frame = make_frame(random, s, 4, 2);
        for (Beat& beat : frame.beats) {
          for (Sample& lane : beat.lanes) {
            lane.v = code_edge(random, s);
            lane.c = random.range(0, 3) == 0 ? 0 : static_cast<int>(random.range(1, 63));
          }
        }
        frames.push_back(frame);
      }
    }
    totals.add(bench.run_case(tag + "output codes", frames));
  }

  // Random settings, samples and gaps
  for (int round = 0; round < 4; round++) {
    std::vector<Frame> frames;
    const int count = static_cast<int>(random.range(4, 10));
    for (int i = 0; i < count; i++) {
      Frame frame = make_frame(random, random_settings(random), static_cast<int>(random.range(1, 16)),
                               static_cast<int>(random.range(1, 8)));
      frame.valid_rate = random.range(0, 1) ? 1.0 : 0.2 + 0.8 * random.uniform();
      frames.push_back(frame);
    }
    totals.add(bench.run_case(tag + "random " + std::to_string(round), frames));
  }

  // Reset with beats in the pipeline, then frames after it
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 3; i++) {
      Frame frame = make_frame(random, random_settings(random), 8, 4);
      if (i != 2) frame.reset_after = static_cast<int>(random.range(1, frame.beats.size() - 1));
      frames.push_back(frame);
    }
    totals.add(bench.run_case(tag + "reset mid-stream", frames));
  }

  // Every row must have been exercised
  bool covered = true;
  for (int row = 0; row < update_ref::kRows; row++) {
    if (bench.row_hits()[row] < kMinRowHits) covered = false;
    std::printf("  row %-22s %6d lanes\n", update_ref::row_name(row), bench.row_hits()[row]);
  }
  std::printf("  full-scale codes of lower bounds %d, clamped codes %d\n", bench.full_scale_codes(),
              bench.clamped_codes());
  covered = covered && bench.full_scale_codes() > 0 && bench.clamped_codes() > 0;
  std::printf("case %-28s %s\n", (tag + "row coverage").c_str(), covered ? "passed" : "FAILED");
  totals.add(covered);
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
    std::printf("dpl_hdr_update unit test, seed %llu\n", static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    run_seed(seed, totals);
  }
  std::printf("%d passed, %d failed\n", totals.passed, totals.failed);
  return totals.failed == 0 && totals.passed > 0 ? 0 : 1;
}
