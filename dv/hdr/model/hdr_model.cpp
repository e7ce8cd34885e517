// HDR merge, output pixels and state memory

#include <algorithm>

#include "hdr_model.h"

namespace {

constexpr uint32_t kValueMask = DPL_HDR_STATE_V_MASK;
constexpr uint32_t kLargestSum = 78;

// Floor of a / 2^bits for a signed a
int64_t floor_shift(int64_t a, uint32_t bits) {
  int64_t divisor = int64_t{1} << bits;
  int64_t quotient = a / divisor;
  if (a % divisor != 0 && a < 0) --quotient;
  return quotient;
}

}  // namespace

HdrState HdrState::unpack(uint32_t word) {
  HdrState state;
  state.value = word & kValueMask;
  state.confidence = (word & DPL_HDR_STATE_C_MASK) >> DPL_HDR_STATE_C_SHIFT;
  state.bound = (word & DPL_HDR_STATE_B) != 0;
  return state;
}

uint32_t HdrState::pack() const {
  return (value & kValueMask) | ((confidence << DPL_HDR_STATE_C_SHIFT) & DPL_HDR_STATE_C_MASK) |
         (bound ? DPL_HDR_STATE_B : 0);
}

uint32_t hdr_reciprocal(uint32_t n) {
  if (n == 0 || n > kLargestSum) return 0;
  return (65536 + n / 2) / n;
}

uint32_t hdr_sample(uint32_t raw, const HdrSet& set, uint32_t exposure, uint32_t x_phase, uint32_t y_phase,
                    bool* clipped, uint32_t* level) {
  uint32_t clamped = std::min(raw & 0xFFFFu, set.full_scale());
  *clipped = clamped >= set.clip();
  *level = ((clamped << set.shift()) >> 8) & 15;
  uint32_t black = set.black(x_phase, y_phase);
  uint64_t linear = static_cast<uint64_t>(clamped > black ? clamped - black : 0) << set.shift();
  return static_cast<uint32_t>((linear * set.gain_of(exposure) + 8) >> 4);
}

uint32_t hdr_threshold(uint32_t level, const HdrSet& set, uint32_t exposure) {
  return static_cast<uint32_t>((static_cast<uint64_t>(set.noise_of(level)) * set.gain_of(exposure) + 8) >> 4);
}

int64_t hdr_delta(uint32_t sample, uint32_t value, uint32_t confidence, uint32_t weight) {
  int64_t q = static_cast<int64_t>(weight) * hdr_reciprocal(confidence + weight);
  int64_t difference = static_cast<int64_t>(sample) - static_cast<int64_t>(value);
  return floor_shift(difference * q + 32768, 16);
}

uint16_t hdr_output(const HdrState& state, const HdrSet& set) {
  uint32_t largest = set.out_max();
  if (state.confidence == 0 && state.bound) return static_cast<uint16_t>(largest);
  uint32_t shift = set.out_shift() + 4;
  uint64_t code = (static_cast<uint64_t>(state.value) + (uint64_t{1} << (shift - 1))) >> shift;
  return static_cast<uint16_t>(std::min<uint64_t>(code, largest));
}

void hdr_merge(const HdrFrame& frame, const std::vector<uint32_t>& old_state, HdrResult* result) {
  const HdrSet& set = frame.set;
  const uint32_t width = set.width(), height = set.height();
  const size_t size = static_cast<size_t>(width) * height;
  const uint32_t exposure = frame.exposure;
  const bool pass = frame.bad_tag;
  const uint32_t phase_x = set.phase_x(), phase_y = set.phase_y();
  const uint32_t c_max = set.c_max();

  result->old_state = old_state;
  result->state.assign(size, 0);
  result->pixels.assign(size, 0);
  result->moved.assign(size, 0);
  result->merge_row.assign(size, kHdrKeep);

  // Condition every real sample
  std::vector<uint32_t> sample(size, 0), level(size, 0);
  std::vector<uint8_t> clipped(size, 0);
  for (uint32_t y = 0; y < height; ++y) {
    for (uint32_t x = 0; x < width; ++x) {
      size_t index = static_cast<size_t>(y) * width + x;
      if (!frame.real[index]) continue;
      bool clip = false;
      sample[index] = hdr_sample(frame.raw[index], set, exposure, x & 1, y & 1, &clip, &level[index]);
      clipped[index] = clip;
    }
  }

  // Sum d and t over each 2x2 block; block column (x + 2 - px) / 2 keeps a leading half block at 0
  const uint32_t block_columns = (width + 2) / 2 + 1, block_rows = (height + 2) / 2 + 1;
  std::vector<uint64_t> sum_d(static_cast<size_t>(block_columns) * block_rows, 0);
  std::vector<uint64_t> sum_t(sum_d.size(), 0);
  auto block_of = [&](uint32_t x, uint32_t y) {
    return static_cast<size_t>((y + 2 - phase_y) / 2) * block_columns + (x + 2 - phase_x) / 2;
  };
  if (!pass) {
    for (uint32_t y = 0; y < height; ++y) {
      for (uint32_t x = 0; x < width; ++x) {
        size_t index = static_cast<size_t>(y) * width + x;
        HdrState old = HdrState::unpack(old_state[index]);
        if (!frame.real[index] || old.confidence == 0) continue;
        uint32_t y_value = sample[index];
        uint64_t d = 0;
        if (clipped[index]) {
          d = y_value > old.value ? y_value - old.value : 0;
        } else {
          d = y_value > old.value ? y_value - old.value : old.value - y_value;
        }
        sum_d[block_of(x, y)] += d;
        sum_t[block_of(x, y)] += hdr_threshold(level[index], set, exposure);
      }
    }
  }

  // Apply the merge table
  for (uint32_t y = 0; y < height; ++y) {
    for (uint32_t x = 0; x < width; ++x) {
      size_t index = static_cast<size_t>(y) * width + x;
      HdrState old = HdrState::unpack(old_state[index]);
      HdrState next = old;
      uint8_t row = kHdrKeep;
      bool moved = !pass && sum_d[block_of(x, y)] > sum_t[block_of(x, y)];
      if (frame.real[index] && !pass) {
        uint32_t weight = set.weight_of(exposure, level[index]);
        uint32_t y_value = sample[index];
        if (!clipped[index]) {
          if (old.confidence == 0 || moved) {
            next.value = y_value;
            next.confidence = std::min(weight, c_max);
            row = old.confidence == 0 ? kHdrFresh : kHdrFreshMoved;
          } else {
            int64_t delta = hdr_delta(y_value, old.value, old.confidence, weight);
            next.value = static_cast<uint32_t>(static_cast<int64_t>(old.value) + delta);
            next.confidence = std::min(old.confidence + weight, c_max);
            row = kHdrAverage;
          }
          next.bound = false;
        } else if (old.confidence == 0) {
          next.value = old.bound ? std::max(old.value, y_value) : y_value;
          next.confidence = 0;
          next.bound = true;
          row = old.bound ? kHdrBoundMax : kHdrBoundFirst;
        } else if (moved) {
          next.value = y_value;
          next.confidence = 0;
          next.bound = true;
          row = kHdrBoundMoved;
        } else {
          next.bound = false;
          row = kHdrHold;
        }
      }
      result->state[index] = next.pack();
      result->pixels[index] = hdr_output(next, set);
      result->moved[index] = moved;
      result->merge_row[index] = row;
    }
  }
}

std::vector<HdrBurst> hdr_bursts(const HdrSet& set, uint32_t buffer) {
  std::vector<HdrBurst> bursts;
  const uint32_t words = set.row_words();
  for (uint32_t row = 0; row < set.height(); ++row) {
    uint32_t word = 0;
    while (word < words) {
      HdrBurst burst;
      burst.address = set.address(buffer, row, word);
      burst.row = row;
      uint32_t to_boundary = static_cast<uint32_t>((4096 - (burst.address & 4095)) / 32);
      burst.words = std::min({16u, words - word, to_boundary});
      bursts.push_back(burst);
      word += burst.words;
    }
  }
  return bursts;
}

std::vector<HdrBusWord> hdr_state_words(const HdrResult& result) {
  std::vector<HdrBusWord> out;
  const HdrSet& set = result.set;
  const uint32_t width = set.width();
  for (uint32_t row = 0; row < set.height(); ++row) {
    for (uint32_t word = 0; word < set.row_words(); ++word) {
      HdrBusWord bus;
      bus.address = set.address(result.write_buffer, row, word);
      for (uint32_t n = 0; n < 8; ++n) {
        uint32_t x = 8 * word + n;
        if (x < width) bus.data[n] = result.state[static_cast<size_t>(row) * width + x];
      }
      bus.strobe = 8 * word + 8 > width ? 0x0000FFFFu : 0xFFFFFFFFu;
      out.push_back(bus);
    }
  }
  return out;
}

std::vector<HdrOutBeat> hdr_output_beats(const HdrResult& result) {
  std::vector<HdrOutBeat> out;
  const uint32_t width = result.width(), height = result.height();
  for (uint32_t y = 0; y < height; ++y) {
    for (uint32_t b = 0; b < width / 4; ++b) {
      HdrOutBeat beat;
      for (uint32_t lane = 0; lane < DPL_HDR_LANES; ++lane)
        beat.data |= static_cast<uint64_t>(result.pixels[static_cast<size_t>(y) * width + 4 * b + lane])
                     << (16 * lane);
      beat.sof = y == 0 && b == 0;
      beat.eol = b + 1 == width / 4;
      out.push_back(beat);
    }
  }
  return out;
}

std::array<uint32_t, 8> HdrMemory::read(uint64_t address) const {
  auto found = words_.find(address);
  return found == words_.end() ? std::array<uint32_t, 8>{} : found->second;
}

void HdrMemory::write(uint64_t address, const std::array<uint32_t, 8>& data, uint32_t strobe) {
  std::array<uint32_t, 8>& word = words_[address];
  for (uint32_t n = 0; n < 8; ++n) {
    uint32_t mask = 0;
    for (uint32_t byte = 0; byte < 4; ++byte)
      if (strobe & (1u << (4 * n + byte))) mask |= 0xFFu << (8 * byte);
    word[n] = (word[n] & ~mask) | (data[n] & mask);
  }
}

void HdrModel::form(Work* work) {
  const HdrFrame& frame = work->frame;
  const HdrSet& set = frame.set;
  const uint32_t width = set.width();
  std::vector<uint32_t> old_state(static_cast<size_t>(width) * set.height(), 0);

  // Read the previous state, leaving error words at no estimate
  if (!work->restart) {
    size_t beat = 0;
    for (uint32_t row = 0; row < set.height(); ++row) {
      for (uint32_t word = 0; word < set.row_words(); ++word, ++beat) {
        if (track_memory_ && work->read_failed[beat]) continue;
        std::array<uint32_t, 8> data = memory_.read(set.address(work->read_buffer, row, word));
        for (uint32_t n = 0; n < 8 && 8 * word + n < width; ++n)
          old_state[static_cast<size_t>(row) * width + 8 * word + n] = data[n];
      }
    }
  }

  // Merge and fill in what the block shows
  HdrResult result;
  hdr_merge(frame, old_state, &result);
  result.sequence = frame.sequence;
  result.number = frame.number;
  result.set = set;
  result.took_commit = frame.took_commit;
  result.out_enable = frame.out_enable;
  result.exposure = frame.exposure;
  result.pass = frame.bad_tag;
  result.restart = work->restart;
  result.restart_causes = work->restart_causes;
  result.read_buffer = work->read_buffer;
  result.write_buffer = work->write_buffer;
  result.cut_by_sof = frame.cut_by_sof;
  result.cut_by_disable = frame.cut_by_disable;
  result.reads = work->reads;
  result.writes = hdr_bursts(set, work->write_buffer);
  result.read_errors = work->read_errors;

  // Write the new state
  for (const HdrBusWord& bus : hdr_state_words(result)) memory_.write(bus.address, bus.data, bus.strobe);

  work->formed = true;
  work->frame.raw.clear();
  work->frame.real.clear();
  results_.push_back(std::move(result));
}
