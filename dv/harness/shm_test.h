// =============================================================================
// shm_test.h
// Test registry and stimulus helpers
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "shm_bench.h"
#include "shm_ee_settings.h"
#include "shm_jobs.h"
#include "shm_model.h"
#include "shm_sw.h"

namespace shm_tb {

// =============================================================================
// Registry
// =============================================================================

struct TestContext {
  std::string vectors;   // folder of the py3gpp vectors
  bool        perf_only = false;
};

using TestFn = void (*)(Bench&, TestContext&);

struct TestEntry {
  const char* name;
  TestFn      fn;
  uint64_t    watchdog;
};

std::vector<TestEntry>& registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFn fn, uint64_t watchdog) {
    registry().push_back({name, fn, watchdog});
  }
};

// The body runs with its bench registered, so that a figure can fail the test.
#define SHM_TEST(name, watchdog)                                                    \
  static void body_##name(Bench&, TestContext&);                                   \
  static void test_##name(Bench& bench, TestContext& context) {                    \
    FigureScope scope(bench);                                                      \
    body_##name(bench, context);                                                   \
  }                                                                                \
  static TestRegistration registration_##name(#name, test_##name, watchdog);       \
  static void body_##name(Bench& bench, [[maybe_unused]] TestContext& context)

// Metric limit used wherever early exit is on. The correct path at the test SNRs stays
// well below it, while noise-only paths cross it within the first sorts.
constexpr uint16_t kMetricLimit = 160;

// =============================================================================
// Figures
// =============================================================================

// bench of the running test, which a missed figure fails
class FigureScope {
 public:
  explicit FigureScope(Bench& bench);
  ~FigureScope();
  FigureScope(const FigureScope&)            = delete;
  FigureScope& operator=(const FigureScope&) = delete;
};

// Prints one figure. A target in parentheses, such as "(info)", marks a figure
// that is only reported. Any other target that is not met fails the test.
void report_figure(const std::string& name, double value, const std::string& target, bool met);

// =============================================================================
// Early-exit operating points
// =============================================================================

// the generated setting of point "p1", "p2" or "p3"; an unknown name throws
const shm::EePoint& ee_point(const std::string& name);

// noise-only candidate at the point's SNR and scale
std::vector<uint8_t> noise_at(Rng& rng, int e, const shm::EePoint& point);

// prescribed limit of the point under the rule that FAST_DIS selects
uint16_t point_limit(const shm::EePoint& point, bool fast_dis);

// =============================================================================
// Memory layout
// =============================================================================

constexpr uint32_t kRingArea  = 0x00010000;   // ring r at kRingArea + 0x10000 r
constexpr uint32_t kCplArea   = 0x00080000;
constexpr uint32_t kTableArea = 0x00100000;
constexpr uint32_t kHitArea   = 0x00400000;
constexpr uint32_t kLlrArea   = 0x01000000;

class Arena {
 public:
  explicit Arena(uint32_t base) : next_(base) {}
  uint32_t take(uint32_t bytes, uint32_t align = 16, uint32_t offset = 0) {
    next_ = ((next_ + align - 1) / align) * align + offset;
    const uint32_t addr = next_;
    next_ += bytes;
    return addr;
  }

 private:
  uint32_t next_;
};

struct Layout {
  Arena tables{kTableArea};
  Arena hits{kHitArea};
  Arena llrs{kLlrArea};
};

// =============================================================================
// Stimulus
// =============================================================================

std::vector<uint8_t> random_bits(Rng& rng, int count);

// +31 for a 0 bit and -31 for a 1 bit
std::vector<uint8_t> clean_llrs(const std::vector<uint8_t>& coded);

struct HiddenDci {
  int                  cand;
  int                  size;
  int                  rnti_idx;
  std::vector<uint8_t> payload;
};

// builds one search set in memory
class SetBuilder {
 public:
  SetBuilder(Bench& bench, Layout& layout, Rng& rng);

  shm::SearchDesc desc;
  std::vector<shm::Candidate> cands;
  std::vector<HiddenDci>      hidden;

  // LLRs placed at a random byte offset
  int add_llrs(const std::vector<uint8_t>& llrs, uint8_t mask, int offset = -1);
  int add_at(uint32_t llr_addr, int e, uint8_t mask);
  int add_dci(int size, int rnti_idx, int e, double snr_db, uint8_t mask = 0xF);
  int add_noise(int e, uint8_t mask = 0xF);

  // the same at an early-exit operating point
  int add_dci_at(int size, int rnti_idx, int e, const shm::EePoint& point, uint8_t mask = 0xF);
  int add_noise_at(int e, const shm::EePoint& point, uint8_t mask = 0xF);
  shm::SearchDesc finish(uint16_t hit_cap);

  uint32_t last_llr_addr = 0;

 private:
  Bench&  bench_;
  Layout& layout_;
  Rng&    rng_;
  Demod   demod_;
};

// standard rings: ring r at kRingArea + 0x10000 r, completion ring at kCplArea
void standard_setup(Bench& bench, Software& sw, int ring_log = 6, int cpl_log = 6,
                    const int prio[4] = nullptr);

// runs the search set to completion against the model and returns its outcome
shm::JobOutcome run_set(Bench& bench, Software& sw, const shm::SearchDesc& desc,
                        uint64_t max_cycles = 400000);

// =============================================================================
// Ring abort
// =============================================================================

struct Abort {
  int      ring;
  uint64_t cycle;   // ABORT write accepted
  uint16_t prod;    // RING_PROD at the write
};

// writes RING_CTRL.ABORT with EN and PRIO as configured
Abort start_abort(Bench& bench, Software& sw, int ring);

// waits for abort-done, checks RING_STAT, IRQ_STATUS, RING_CONS and the records, then restarts the ring
void finish_abort(Bench& bench, Software& sw, const Abort& abort, const std::string& what);

// every hidden DCI appears among the hits with its RNTI and payload
void check_hidden_found(Bench& bench, const shm::JobOutcome& outcome,
                        const std::vector<HiddenDci>& hidden);

// the first `count` RNTIs enabled, all different
void set_rntis(shm::SearchDesc& desc, Rng& rng, int count);

// =============================================================================
// LLR reads
// =============================================================================

// A job that needs its LLRs. Jobs of one ring with equal address, E, N and
// rate-matching mode may share one read.
struct LlrJob {
  uint32_t addr    = 0;
  int      e       = 0;
  int      n       = 0;
  int      mode    = 0;
  int      ring    = 0;
  int      cand    = -1;      // -1 for a PBCH job
  bool     must    = true;    // read at least once by its class
  bool     failing = false;   // its read may stop after the error
};

// Jobs of a search set that are neither skipped nor duplicates. Without
// `floor` no job must read, as after an abort. Jobs after the first LLR error
// never must, and that error's job is failing.
std::vector<LlrJob> llr_jobs(const shm::JobOutcome& set, bool floor = true);

struct LlrReads {
  int jobs    = 0;
  int reads   = 0;   // bursts that start on a job's first beat
  int classes = 0;
};

// Checks the ID 2 bursts from log position `from` on. Each class of equal ring,
// address, E, N and mode is read by at least one job when one of its jobs
// must, and by at most all of them. A beat range that no other range overlaps
// is read whole by every read that starts on it.
LlrReads check_llr_reads(Bench& bench, const std::vector<LlrJob>& jobs, size_t from, const std::string& what);

// =============================================================================
// Independent references
// =============================================================================

// SC decisions of the paper's recursion on the slot's channel LLRs, then the CRC
struct ScPrediction {
  bool                 hit      = false;
  int                  rnti_idx = 0;
  std::vector<uint8_t> payload;
  std::vector<uint8_t> u;   // N decisions
};

ScPrediction sc_predict(const std::vector<uint8_t>& llrs, int a, const uint16_t rnti[4], uint8_t rnti_en,
                        bool* exact_agrees = nullptr);

// Largest A at N = E whose Bhattacharyya sum over the information set at
// erasure probability 0.5 is below 0.9, with that sum, or 0 when none.
int erasure_size(int e, double* bound);

}  // namespace shm_tb
