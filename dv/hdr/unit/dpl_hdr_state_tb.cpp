// State reader and writer unit testbench

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "Vdpl_hdr_state_tb.h"
#include "tb_random.h"

namespace {

constexpr int kLanes = 4;
constexpr uint32_t kMaxWords = 16;
constexpr uint32_t kMaxOutstanding = 16;
constexpr uint64_t kPage = 4096;
constexpr uint64_t kAddressMask = (1ull << 40) - 1;
constexpr uint32_t kReadFifoWords = 256;

// Cycles from admission to the state pop, and to the writer's input
constexpr uint64_t kFrontLatency = 2;
constexpr uint64_t kPipeLatency = 14;

constexpr uint64_t kStallLimit = 20000;

using Beat = std::array<uint32_t, kLanes>;

struct Burst {
  uint64_t address = 0;
  uint32_t words = 0;
};

// Cut every row of a buffer into bursts by the rule of the specification
std::vector<Burst> cut_frame(uint64_t buffer, uint64_t stride, int width, int height) {
  std::vector<Burst> bursts;
  uint32_t row_words = static_cast<uint32_t>((width + 7) / 8);
  for (int row = 0; row < height; ++row) {
    uint64_t address = (buffer + static_cast<uint64_t>(row) * stride) & kAddressMask;
    uint32_t left = row_words;
    while (left != 0) {
      uint32_t room = static_cast<uint32_t>((kPage - address % kPage) / 32);
      uint32_t words = std::min(kMaxWords, std::min(left, room));
      bursts.push_back({address, words});
      address = (address + 32ull * words) & kAddressMask;
      left -= words;
    }
  }
  return bursts;
}

struct Geometry {
  int width = 64;
  int height = 8;
  uint64_t base = 0;
  uint64_t pitch = 0;
  uint64_t stride = 0;
  int ring = 2;

  int row_beats() const { return width / kLanes; }
  int beats() const { return row_beats() * height; }
  uint64_t buffer(int index) const { return (base + static_cast<uint64_t>(index) * pitch) & kAddressMask; }
};

struct Profile {
  std::string name;
  double accept = 1.0;
  uint32_t latency_min = 1;
  uint32_t latency_max = 40;
  double read_error = 0.0;
  double write_error = 0.0;
  double admit = 1.0;
  double reset = 0.0;
};

struct ReadBurst {
  uint64_t address = 0;
  uint32_t words = 0;
  uint64_t ready = 0;
  uint32_t done = 0;
};

struct WriteBurst {
  uint64_t address = 0;
  uint32_t words = 0;
  uint32_t done = 0;
  uint64_t ready = 0;
  uint32_t resp = 0;
};

class StateBench {
 public:
  StateBench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vdpl_hdr_state_tb(context, "dpl_hdr_state_tb")), random_(seed) {}

  ~StateBench() { dut_->final(); }

  bool failed() const { return failures_ != 0; }

  // Reset the units with the memory, then check the ports in the first cycle after it
  void reset() {
    dut_->aresetn = 0;
    clear_inputs();
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    if (dut_->m_axi_arvalid || dut_->m_axi_awvalid || dut_->m_axi_wvalid || dut_->state_ok || dut_->wr_frame_done) {
      fail("request or credit left after reset");
    }
    dut_->aresetn = 1;
    dut_->eval();
    if (!dut_->m_axi_rready || !dut_->m_axi_bready) fail("responses refused in the first cycle after reset");
    reads_.clear();
    writes_.clear();
    responses_.clear();
    reads_open_ = 0;
    writes_open_ = 0;
    space_ok_ = false;
    previous_valid_ = false;
    previous_wr_buf_ = 0;
  }

  // Run frames of one geometry, the first a restart frame
  void run(const Geometry& geometry, const Profile& profile, int frames, bool measure) {
    geometry_ = geometry;
    profile_ = profile;
    std::printf("state-unit: %s, %dx%d, base %010llx, pitch %llx, stride %llx, ring %d, %d frames\n",
                profile.name.c_str(), geometry.width, geometry.height,
                static_cast<unsigned long long>(geometry.base), static_cast<unsigned long long>(geometry.pitch),
                static_cast<unsigned long long>(geometry.stride), geometry.ring, frames);
    bool restart = true;
    for (int frame = 0; frame < frames && !failed(); ++frame) {
      if (frame > 0 && random_.chance(0.1)) restart = true;
      restart = run_frame(restart, measure && frame > 0) || failed();
    }
  }

 private:
  void fail(const char* what) {
    if (failures_ < 10) {
      std::printf("state-unit: FAIL at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what);
    }
    ++failures_;
  }

  void clear_inputs() {
    dut_->m_axi_arready = 0;
    dut_->m_axi_rvalid = 0;
    dut_->m_axi_rlast = 0;
    dut_->m_axi_rresp = 0;
    dut_->m_axi_awready = 0;
    dut_->m_axi_wready = 0;
    dut_->m_axi_bvalid = 0;
    dut_->m_axi_bresp = 0;
    dut_->sof_take = 0;
    dut_->frame_start = 0;
    dut_->state_take = 0;
    dut_->state_pop = 0;
    dut_->s_valid = 0;
    dut_->s_eol = 0;
    dut_->s_eof = 0;
  }

  void tick() {
    dut_->aclk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->aclk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  uint32_t latency() { return static_cast<uint32_t>(random_.range(profile_.latency_min, profile_.latency_max)); }

  uint32_t lane(uint64_t address) const {
    auto found = memory_.find(address >> 2);
    return found == memory_.end() ? static_cast<uint32_t>(0xA5000000u ^ (address >> 2)) : found->second;
  }

  // Drive the memory's side of the channels for the coming cycle
  void drive_memory() {
    dut_->m_axi_arready = random_.chance(profile_.accept);
    dut_->m_axi_awready = random_.chance(profile_.accept);
    dut_->m_axi_wready = random_.chance(profile_.accept);

    dut_->m_axi_rvalid = 0;
    dut_->m_axi_rlast = 0;
    dut_->m_axi_rresp = 0;
    if (!reads_.empty() && reads_.front().ready <= cycle_ && random_.chance(profile_.accept)) {
      const ReadBurst& burst = reads_.front();
      uint64_t address = (burst.address + 32ull * burst.done) & kAddressMask;
      for (int index = 0; index < 8; ++index) dut_->m_axi_rdata[index] = lane(address + 4ull * index);
      dut_->m_axi_rvalid = 1;
      dut_->m_axi_rlast = (burst.done + 1 == burst.words);
      dut_->m_axi_rresp = random_.chance(profile_.read_error) ? (random_.chance(0.5) ? 2 : 3) : 0;
    }

    dut_->m_axi_bvalid = 0;
    dut_->m_axi_bresp = 0;
    if (!responses_.empty() && responses_.front().ready <= cycle_ && random_.chance(profile_.accept)) {
      dut_->m_axi_bvalid = 1;
      dut_->m_axi_bresp = responses_.front().resp;
    }
  }

  // Follow the transfers of this cycle, before the edge
  void sample_memory() {
    if (dut_->m_axi_arvalid && dut_->m_axi_arready) {
      Burst got{dut_->m_axi_araddr, static_cast<uint32_t>(dut_->m_axi_arlen) + 1};
      if (expected_reads_.empty()) {
        fail("read burst beyond the frame");
      } else {
        const Burst& want = expected_reads_.front();
        if (got.address != want.address || got.words != want.words) {
          char text[160];
          std::snprintf(text, sizeof(text), "read burst %010llx x%u, expected %010llx x%u",
                        static_cast<unsigned long long>(got.address), got.words,
                        static_cast<unsigned long long>(want.address), want.words);
          fail(text);
        }
        expected_reads_.pop_front();
      }
      if (++reads_open_ > kMaxOutstanding) fail("more than 16 read bursts outstanding");
      reads_.push_back({got.address, got.words, cycle_ + latency(), 0});
      words_requested_ += got.words;
    }

    if (dut_->m_axi_rvalid && dut_->m_axi_rready) {
      ReadBurst& burst = reads_.front();
      uint64_t address = (burst.address + 32ull * burst.done) & kAddressMask;
      if (dut_->m_axi_rresp & 2) error_words_.insert(address >> 5);
      if (++burst.done == burst.words) {
        reads_.pop_front();
        --reads_open_;
      }
      ++words_returned_;
      if (words_requested_ - words_popped_ > kReadFifoWords) fail("reads run past the FIFO");
    }

    if (dut_->m_axi_awvalid && dut_->m_axi_awready) {
      Burst got{dut_->m_axi_awaddr, static_cast<uint32_t>(dut_->m_axi_awlen) + 1};
      if (expected_writes_.empty()) {
        fail("write burst beyond the frame");
      } else {
        const Burst& want = expected_writes_.front();
        if (got.address != want.address || got.words != want.words) {
          char text[160];
          std::snprintf(text, sizeof(text), "write burst %010llx x%u, expected %010llx x%u",
                        static_cast<unsigned long long>(got.address), got.words,
                        static_cast<unsigned long long>(want.address), want.words);
          fail(text);
        }
        expected_writes_.pop_front();
      }
      if (++writes_open_ > kMaxOutstanding) fail("more than 16 write bursts outstanding");
      writes_.push_back({got.address, got.words, 0, 0, 0});
    }

    if (dut_->m_axi_wvalid && dut_->m_axi_wready) {
      if (writes_.empty()) {
        fail("write data before its address");
      } else {
        WriteBurst& burst = writes_.front();
        uint64_t address = (burst.address + 32ull * burst.done) & kAddressMask;
        bool last = (burst.done + 1 == burst.words);
        if (dut_->m_axi_wlast != last) fail("wlast on the wrong beat");
        uint32_t strobe = dut_->m_axi_wstrb;
        if (strobe != 0xFFFFFFFFu && !(strobe == 0x0000FFFFu && last)) fail("write strobe");
        for (int index = 0; index < 8; ++index) {
          if (!((strobe >> (4 * index)) & 1)) continue;
          uint64_t key = (address + 4ull * index) >> 2;
          if (!written_.insert(key).second) fail("pixel written twice in a frame");
          memory_[key] = dut_->m_axi_wdata[index];
        }
        if (last) {
          burst.ready = cycle_ + latency();
          burst.resp = random_.chance(profile_.write_error) ? (random_.chance(0.5) ? 2 : 3) : 0;
          if (burst.resp) write_failed_ = true;
          responses_.push_back(burst);
          writes_.pop_front();
        } else {
          ++burst.done;
        }
      }
    }

    if (dut_->m_axi_bvalid && dut_->m_axi_bready) {
      responses_.pop_front();
      --writes_open_;
      last_response_ = cycle_;
    }
  }

  Beat expected_state(int beat) const {
    Beat zero{};
    if (frame_restart_) return zero;
    int row = beat / geometry_.row_beats();
    int column = beat % geometry_.row_beats();
    uint64_t address = (geometry_.buffer(rd_buf_) + static_cast<uint64_t>(row) * geometry_.stride
                        + 32ull * (column / 2)) & kAddressMask;
    if (error_words_.count(address >> 5)) return zero;
    return previous_[beat];
  }

  // One frame through the reader and the writer, true when the next must restart
  bool run_frame(bool restart, bool measure) {
    const Geometry& g = geometry_;
    int total = g.beats();
    int row_beats = g.row_beats();

    frame_restart_ = restart || !previous_valid_;
    rd_buf_ = previous_wr_buf_;
    wr_buf_ = frame_restart_ ? 0 : (previous_wr_buf_ + 1) % g.ring;
    std::vector<Burst> reads = frame_restart_ ? std::vector<Burst>() : cut_frame(g.buffer(rd_buf_), g.stride, g.width, g.height);
    std::vector<Burst> writes = cut_frame(g.buffer(wr_buf_), g.stride, g.width, g.height);
    expected_reads_.assign(reads.begin(), reads.end());
    expected_writes_.assign(writes.begin(), writes.end());
    error_words_.clear();
    written_.clear();
    write_failed_ = false;
    words_requested_ = words_returned_ = words_popped_ = 0;

    std::vector<Beat> next(total);
    for (Beat& beat : next) {
      for (uint32_t& word : beat) word = static_cast<uint32_t>(random_.next()) & 0x7FFFFFFFu;
    }

    // Start of frame handled, then the tags and the active set
    clear_inputs();
    dut_->sof_take = 1;
    drive_memory();
    dut_->aclk = 0;
    dut_->eval();
    sample_memory();
    tick();

    dut_->sof_take = 0;
    dut_->act_width = g.width;
    dut_->act_height = g.height;
    dut_->act_base = g.base;
    dut_->act_pitch = static_cast<uint32_t>(g.pitch);
    dut_->act_stride = static_cast<uint16_t>(g.stride);
    dut_->frame_restart = frame_restart_;
    dut_->frame_rd_buf = rd_buf_;
    dut_->frame_wr_buf = wr_buf_;
    dut_->frame_start = 1;

    int admitted = 0;
    int flushed = 0;
    int sent = 0;
    int popped = 0;
    std::deque<std::pair<uint64_t, int>> pops;
    std::deque<std::pair<uint64_t, int>> arrivals;
    uint64_t wanted = 0;
    uint64_t accepted = 0;
    uint64_t idle = 0;
    bool done = false;
    uint64_t reset_at = random_.chance(profile_.reset) ? cycle_ + random_.range(20, 4000) : 0;

    while (!done && !failed()) {
      // Reset the units and the memory together in the middle of the frame
      if (cycle_ == reset_at) {
        std::printf("state-unit: reset in the frame at cycle %llu, %u reads and %u writes open\n",
                    static_cast<unsigned long long>(cycle_), reads_open_, writes_open_);
        reset();
        return true;
      }

      // Admit a beat with a state credit and room downstream
      bool want = admitted < total && random_.chance(profile_.admit);
      bool take = want && dut_->state_ok && space_ok_ && !dut_->frame_start;
      if (admitted < total && !dut_->frame_start) ++wanted;
      dut_->state_take = take;
      if (take) {
        ++accepted;
        pops.push_back({cycle_ + kFrontLatency, admitted});
        if (admitted >= row_beats) arrivals.push_back({cycle_ + kPipeLatency, sent++});
        ++admitted;
      } else if (admitted == total && sent < total && space_ok_) {
        arrivals.push_back({cycle_ + kPipeLatency, sent++});
        ++flushed;
      }

      // Join the state of an admitted beat
      dut_->state_pop = !pops.empty() && pops.front().first == cycle_;
      int pop_beat = dut_->state_pop ? pops.front().second : -1;
      if (dut_->state_pop) pops.pop_front();

      // New state of a beat one row later
      dut_->s_valid = !arrivals.empty() && arrivals.front().first == cycle_;
      if (dut_->s_valid) {
        int beat = arrivals.front().second;
        arrivals.pop_front();
        dut_->s_eol = (beat % row_beats) == row_beats - 1;
        dut_->s_eof = beat == total - 1;
        for (int index = 0; index < kLanes; ++index) dut_->s_state[index] = next[beat][index];
      } else {
        dut_->s_eol = 0;
        dut_->s_eof = 0;
      }

      drive_memory();
      dut_->aclk = 0;
      dut_->eval();

      if (pop_beat >= 0) {
        Beat want_state = expected_state(pop_beat);
        bool same = true;
        for (int index = 0; index < kLanes; ++index) same &= dut_->state_data[index] == want_state[index];
        if (!same) {
          char text[200];
          std::snprintf(text, sizeof(text), "state of beat %d is %08x %08x %08x %08x, expected %08x %08x %08x %08x",
                        pop_beat, dut_->state_data[3], dut_->state_data[2], dut_->state_data[1], dut_->state_data[0],
                        want_state[3], want_state[2], want_state[1], want_state[0]);
          fail(text);
        }
        if ((pop_beat % 2 == 1) || (pop_beat % row_beats == row_beats - 1)) ++words_popped_;
        ++popped;
      }

      if (dut_->wr_frame_done) {
        if (sent < total || !arrivals.empty()) fail("frame done before its last beat");
        if (writes_open_ != 0 || !expected_writes_.empty()) fail("frame done with writes left");
        if (last_response_ + 1 != cycle_) fail("frame done not in the cycle after the last response");
        done = true;
      }

      sample_memory();
      bool space_now = dut_->wr_space_ok;
      bool progress = take || dut_->s_valid || dut_->m_axi_rvalid || dut_->m_axi_bvalid || dut_->m_axi_wvalid;
      idle = progress ? 0 : idle + 1;
      if (idle > kStallLimit) fail("no progress");

      // The output unit registers wr_space_ok once more before the front end sees it
      tick();
      dut_->frame_start = 0;
      space_ok_ = space_now;
    }

    // Let the last pops and responses settle, then check the buffer
    clear_inputs();
    for (int cycle = 0; cycle < 4; ++cycle) {
      drive_memory();
      dut_->m_axi_bvalid = 0;
      dut_->aclk = 0;
      dut_->eval();
      sample_memory();
      tick();
    }
    if (!pops.empty() || popped != total) fail("state beats left unused");
    if (!expected_reads_.empty() || reads_open_ != 0) fail("reads left at the frame end");
    if (written_.size() != static_cast<size_t>(g.width) * g.height) fail("pixels written other than the frame's");
    for (int beat = 0; beat < total && !failed(); ++beat) {
      int row = beat / row_beats;
      int column = beat % row_beats;
      for (int index = 0; index < kLanes; ++index) {
        uint64_t address = (g.buffer(wr_buf_) + static_cast<uint64_t>(row) * g.stride
                            + 16ull * column + 4ull * index) & kAddressMask;
        if (lane(address) != next[beat][index]) {
          char text[120];
          std::snprintf(text, sizeof(text), "pixel %d of row %d holds %08x, expected %08x", 4 * column + index, row,
                        lane(address), next[beat][index]);
          fail(text);
          break;
        }
      }
    }

    if (measure) {
      double rate = wanted ? 100.0 * static_cast<double>(accepted) / static_cast<double>(wanted) : 100.0;
      std::printf("state-unit: %s frame accepted %.2f %% of %llu cycles\n", frame_restart_ ? "restart" : "steady", rate,
                  static_cast<unsigned long long>(wanted));
      if (rate < 99.0) fail("acceptance below 99 %");
    }

    previous_ = next;
    previous_valid_ = true;
    previous_wr_buf_ = wr_buf_;
    return write_failed_;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdpl_hdr_state_tb> dut_;
  Random random_;
  Geometry geometry_;
  Profile profile_;
  uint64_t cycle_ = 0;
  int failures_ = 0;

  std::unordered_map<uint64_t, uint32_t> memory_;
  std::unordered_set<uint64_t> written_;
  std::unordered_set<uint64_t> error_words_;
  std::deque<Burst> expected_reads_;
  std::deque<Burst> expected_writes_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<WriteBurst> responses_;
  uint32_t reads_open_ = 0;
  uint32_t writes_open_ = 0;
  uint64_t words_requested_ = 0;
  uint64_t words_returned_ = 0;
  uint64_t words_popped_ = 0;
  uint64_t last_response_ = 0;
  bool write_failed_ = false;
  bool space_ok_ = false;

  bool frame_restart_ = true;
  int rd_buf_ = 0;
  int wr_buf_ = 0;
  bool previous_valid_ = false;
  int previous_wr_buf_ = 0;
  std::vector<Beat> previous_;
};

// Draw a geometry whose buffers stay apart, with rows that start anywhere in a page
Geometry random_geometry(Random& random, int width, int height) {
  Geometry g;
  g.width = width;
  g.height = height;
  uint64_t row_bytes = 32ull * ((width + 7) / 8);
  g.stride = std::min<uint64_t>(0xFFE0, row_bytes + 32ull * random.range(0, 40));
  if (g.stride < row_bytes) g.stride = row_bytes;
  g.pitch = (g.stride * height + 32ull * random.range(0, 200)) & ~31ull;
  if (random.chance(0.4)) g.pitch = random.range(g.pitch, 0xFFFFFFE0ull) & ~31ull;
  g.ring = random.chance(0.5) ? 3 : 2;
  if (random.chance(0.2)) {
    g.base = (kAddressMask + 1 - g.pitch * 2 + 32ull * random.range(0, 20)) & kAddressMask & ~31ull;
  } else {
    g.base = (random.next() & kAddressMask) & ~31ull;
  }
  return g;
}

int random_width(Random& random) {
  static const int widths[] = {64, 68, 72, 124, 128, 132, 508, 516, 1028, 5324, 5328, 5376};
  if (random.chance(0.5)) return widths[random.range(0, sizeof(widths) / sizeof(widths[0]) - 1)];
  return 4 * static_cast<int>(random.range(16, 1344));
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<uint64_t> seeds;
  bool quick = false;
  for (int index = 1; index < argc; ++index) {
    if (!std::strcmp(argv[index], "--seed") && index + 1 < argc) {
      seeds.push_back(std::strtoull(argv[++index], nullptr, 0));
    } else if (!std::strcmp(argv[index], "--quick")) {
      quick = true;
    }
  }
  if (seeds.empty()) seeds.push_back(1);

  int failed = 0;
  bool first = true;
  for (uint64_t seed : seeds) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->randReset(2);
    StateBench bench(context.get(), seed);
    Random random(seed * 7919 + 1);
    std::printf("state-unit: seed %llu\n", static_cast<unsigned long long>(seed));
    bench.reset();

    // Random geometries under random memory behaviour, with error responses
    int runs = quick ? 4 : 12;
    for (int run = 0; run < runs && !bench.failed(); ++run) {
      Profile profile;
      profile.name = "random memory";
      profile.accept = 0.3 + 0.7 * random.uniform();
      profile.latency_min = 1;
      profile.latency_max = static_cast<uint32_t>(random.range(1, 40));
      profile.read_error = random.chance(0.3) ? 0.01 : 0.0;
      profile.write_error = random.chance(0.2) ? 0.02 : 0.0;
      profile.admit = 0.5 + 0.5 * random.uniform();
      profile.reset = 0.1;
      int width = random_width(random);
      int height = static_cast<int>(random.range(8, width > 1024 ? 10 : 24));
      bench.run(random_geometry(random, width, height), profile, static_cast<int>(random.range(2, 4)), false);
    }

    // Throughput at full input rate, responses after 1 to 40 cycles and after 200, on the first seed
    if (!quick && first) {
      Profile fast{"60 % ready, 1 to 40 cycles", 0.6, 1, 40, 0.0, 0.0, 1.0};
      Profile slow{"60 % ready, 200 cycles", 0.6, 200, 200, 0.0, 0.0, 1.0};
      for (const Profile& profile : {fast, slow}) {
        if (bench.failed()) break;
        bench.run(random_geometry(random, 5328, 64), profile, 3, true);
      }
    }

    if (bench.failed()) {
      std::printf("state-unit: seed %llu FAILED\n", static_cast<unsigned long long>(seed));
      ++failed;
    } else {
      std::printf("state-unit: seed %llu passed\n", static_cast<unsigned long long>(seed));
    }
    first = false;
  }
  return failed ? 1 : 0;
}
