// =============================================================================
// shm_feed.h
// Decode feed schedule model, job mixes
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace feed {

uint64_t mix(uint64_t x);

struct Draw {
  uint64_t state;
  explicit Draw(uint64_t seed) : state(mix(seed)) {}
  uint64_t next() { return state = mix(state); }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  int      range(int lo, int hi) { return lo + static_cast<int>(next() % static_cast<uint64_t>(hi - lo + 1)); }
  bool     percent(int p) { return below(100) < static_cast<uint32_t>(p); }
};

struct Job {
  int      a, e, N, n_log, k;
  int      candidate;    // index in the set's candidate list
  bool     dci;
  bool     hit;
  uint32_t addr;         // first LLR byte
  int      cycles[2];    // engine cycles, fast and bitwise rule
  int      full[2];      // the same without early exit
  int      predict;      // remaining prediction at start, bitwise schedule

  // first attempt of list escalation at kStartList, fast rule
  int      first;        // engine cycles
  int      first_full;   // the same without early exit
  bool     first_hit;
  bool     first_limit;  // final because the smallest metric rose above the limit
  bool     retry;        // decoded again at list 8 from the same slot
};

constexpr int kStartList = 2;

struct Settings {
  double fast_offset = 0;   // added to the schedule's fast decode cycles
  double bit_offset  = 0;   // added to the schedule's bitwise decode cycles
  double exit_extra  = 20;  // added to a decode that ends by early exit
};

extern Settings g_settings;

enum MixKind { kTestMix = 0, kSearchMix = 1 };

// calibrate the decode offsets against the measured fast full decode
void calibrate(double* fast, double* bitwise);

// Full fast decodes of N 512, K 164 at list 8 and at kStartList, on the node
// walk of a build with `elements` f/g elements a path, offset so that list 8
// takes the measured cycles of that build.
struct FullDecodes {
  double walk8, walk_start;  // node walk alone
  double list8, start;       // with the offset
};
FullDecodes full_decodes(int elements, double measured);

constexpr double kMeasuredLarge = 743;   // make perf, large build
constexpr double kMeasuredSmall = 1063;  // make perf, small build

// order 0 aggregation-level order, 1 shuffled; bitwise decodes only when asked
std::vector<Job> make_jobs(MixKind kind, int seed, int order, bool bitwise);

}  // namespace feed
