// =============================================================================
// shm_rand.h
// Seeded random source for the harness
// =============================================================================

#pragma once

#include <cstdint>

namespace shm_tb {

// xoshiro256** seeded by splitmix64, identical on every host
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { this->seed(seed); }

  void seed(uint64_t seed) {
    for (auto& word : state_) {
      seed += 0x9E3779B97F4A7C15ull;
      uint64_t z = seed;
      z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
      z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
      word = z ^ (z >> 31);
    }
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t      = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  // uniform in [0, n)
  uint32_t below(uint32_t n) { return n ? static_cast<uint32_t>(next() % n) : 0; }

  // uniform in [lo, hi]
  int range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint32_t>(hi - lo + 1))); }

  bool percent(int pct) { return static_cast<int>(below(100)) < pct; }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  uint64_t state_[4];
};

}  // namespace shm_tb
