// Portable random source

#pragma once

#include <cmath>
#include <cstdint>

// Use xoshiro256** so that a seed gives the same run with any C++ library
class Random {
 public:
  explicit Random(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    uint64_t mix = seed;
    for (uint64_t& word : state_) {
      mix += 0x9E3779B97F4A7C15ull;
      uint64_t value = mix;
      value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
      value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
      word = value ^ (value >> 31);
    }
  }

  uint64_t next() {
    uint64_t result = rotate(state_[1] * 5, 7) * 9;
    uint64_t shifted = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= shifted;
    state_[3] = rotate(state_[3], 45);
    return result;
  }

  double uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }

  // Integer in [low, high]
  uint64_t range(uint64_t low, uint64_t high) { return low + next() % (high - low + 1); }

  bool chance(double probability) { return probability >= 1.0 || uniform() < probability; }

  double gaussian() {
    double first = uniform();
    double second = uniform();
    if (first < 1e-300) first = 1e-300;
    return std::sqrt(-2.0 * std::log(first)) * std::cos(6.283185307179586 * second);
  }

 private:
  static uint64_t rotate(uint64_t value, int count) { return (value << count) | (value >> (64 - count)); }
  uint64_t state_[4];
};
