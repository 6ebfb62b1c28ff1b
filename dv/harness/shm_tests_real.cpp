// =============================================================================
// shm_tests_real.cpp
// Engine busy fraction on a realistic search mix
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "shm_test.h"

namespace shm_tb {

namespace {

// =============================================================================
// Mix
// =============================================================================

constexpr int kLevels                 = 5;
constexpr int kLevelE[kLevels]        = {108, 216, 432, 864, 1728};
constexpr int kLevelCount[kLevels]    = {12, 12, 12, 8, 4};
constexpr int kSizeA[2]               = {39, 60};
constexpr int kHiddenCount            = 6;
constexpr int kWindowJobs             = 32;

int store_entries(const Bench& bench) { return bench.build == 1 ? 4 : 8; }

struct MixCand {
  int e;
  int dci_size;   // -1 for noise only
};

// Candidates in aggregation-level order. The first three drawn hide a DCI of
// size 0 and the last three one of size 1.
std::vector<MixCand> real_mix(Rng& rng) {
  std::vector<MixCand> mix;
  for (int level = 0; level < kLevels; level++)
    for (int c = 0; c < kLevelCount[level]; c++) mix.push_back({kLevelE[level], -1});

  for (int h = 0; h < kHiddenCount;) {
    MixCand& cand = mix[rng.below(static_cast<uint32_t>(mix.size()))];
    if (cand.dci_size >= 0) continue;
    cand.dci_size = h < kHiddenCount / 2 ? 0 : 1;
    h++;
  }
  return mix;
}

// =============================================================================
// Counters and busy window
// =============================================================================

struct Counters {
  uint32_t busy[2]  = {};
  uint32_t jobs[2]  = {};
  uint32_t early[2] = {};
  uint32_t moved[2] = {};
};

Counters read_counters(Bench& bench) {
  Counters counters;
  for (int e = 0; e < bench.engines; e++) {
    counters.busy[e]  = bench.rd(reg::eng(e, reg::kEngBusy));
    counters.jobs[e]  = bench.rd(reg::eng(e, reg::kEngJobs));
    counters.early[e] = bench.rd(reg::eng(e, reg::kEngEarly));
    counters.moved[e] = bench.rd(reg::eng(e, reg::kEngMoved));
  }
  return counters;
}

Counters counter_delta(const Bench& bench, const Counters& before, const Counters& after) {
  Counters delta;
  for (int e = 0; e < bench.engines; e++) {
    delta.busy[e]  = after.busy[e] - before.busy[e];
    delta.jobs[e]  = after.jobs[e] - before.jobs[e];
    delta.early[e] = after.early[e] - before.early[e];
    delta.moved[e] = after.moved[e] - before.moved[e];
  }
  return delta;
}

struct Run {
  Counters delta;
  uint64_t first = 0;   // first and last ENG_BUSY change seen by polling
  uint64_t last  = 0;
  uint64_t span  = 0;   // doorbell to the last record
};

// Rings the doorbells and polls ENG_BUSY until every job has completed, so
// that the busy window is seen from the register port.
Run run_and_watch(Bench& bench, Software& sw, uint64_t max_cycles) {
  Run            run;
  const Counters before = read_counters(bench);
  uint32_t       seen[2] = {before.busy[0], before.busy[1]};
  const uint64_t start   = bench.cycle;
  for (int r = 0; r < shm::kRings; r++)
    if (sw.rung[r] != sw.prod[r]) sw.doorbell(r);

  const uint64_t end   = bench.cycle + max_cycles;
  int            polls = 0;
  while (!sw.done()) {
    if (bench.cycle > end) throw Hang("jobs of the mix not completed");
    for (int e = 0; e < bench.engines; e++) {
      auto op = bench.lite.read(reg::eng(e, reg::kEngBusy));
      bench.wait_op(op, "ENG_BUSY");
      if (op->rdata != seen[e]) {
        if (!run.first) run.first = op->accept_cycle;
        run.last = op->accept_cycle;
        seen[e]  = op->rdata;
      }
    }
    if (++polls % 16 == 0) sw.service();
  }
  run.span = bench.cycle - start;
  bench.step(64);
  run.delta = counter_delta(bench, before, read_counters(bench));
  return run;
}

// =============================================================================
// Checks
// =============================================================================

const shm::JobOutcome* find_set(const Software& sw, uint32_t cookie) {
  for (auto it = sw.done_jobs.rbegin(); it != sw.done_jobs.rend(); ++it)
    if (it->type == shm::kDescSearch && it->cpl.cookie == cookie) return &*it;
  return nullptr;
}

// records were checked against these, so their order is that of the records
void check_hit_order(Bench& bench, const shm::JobOutcome& outcome, const std::string& what) {
  for (size_t h = 1; h < outcome.hits.size(); h++) {
    const auto& last = outcome.hits[h - 1];
    const auto& hit  = outcome.hits[h];
    if (hit.cand < last.cand || (hit.cand == last.cand && hit.size_idx <= last.size_idx))
      bench.fail("hit records in candidate order", what, "ascending candidate, then size", hit.str());
  }
}

// One sort per information bit decided, one after the other.
uint64_t sorts_decided(const shm::ExpandedJob& job) {
  const shm::Construction cons  = shm::construct(job.a, job.e);
  uint64_t                count = 0;
  for (int i = 0; i <= job.result.stop_bit && i < cons.g.N; i++) count += cons.role[i] == shm::kInfo;
  return count;
}

void check_counters(Bench& bench, const shm::JobOutcome& outcome, const Run& run, const std::string& what) {
  uint64_t jobs = 0, early = 0, busy = 0, moved = 0;
  for (int e = 0; e < bench.engines; e++) {
    jobs += run.delta.jobs[e];
    early += run.delta.early[e];
    busy += run.delta.busy[e];
    moved += run.delta.moved[e];
    if (run.delta.busy[e] > run.span)
      bench.fail("ENG_BUSY of engine " + std::to_string(e), what,
                 "at most the " + std::to_string(run.span) + " cycles of the run", std::to_string(run.delta.busy[e]));
  }
  bench.check_eq("ENG_JOBS summed over engines", outcome.decoded, jobs, what);
  bench.check_eq("ENG_EARLY summed over engines", outcome.early, early, what);

  uint64_t sorts = 0;
  for (const auto& job : outcome.jobs)
    if (job.decoded) sorts += sorts_decided(job);
  const uint64_t cap = static_cast<uint64_t>(outcome.decoded) * (bench.build == 1 ? 2200 : 1800);
  if (busy < sorts || busy > cap)
    bench.fail("ENG_BUSY summed over engines", what,
               std::to_string(sorts) + " (one cycle a sort) to " + std::to_string(cap), std::to_string(busy));

  if (bench.build == 1) bench.check_eq("ENG_MOVED in the small build", 0, moved, what);
  else if (moved > jobs + bench.engines)
    bench.fail("ENG_MOVED summed over engines", what,
               "at most " + std::to_string(jobs + bench.engines) + ", the jobs finished and one per engine",
               std::to_string(moved));
}

// Each decoded job starts exactly once, known by its LLR address and A, and
// ENG_JOBS of each engine equals the starts seen there.
void check_starts(Bench& bench, const shm::JobOutcome& outcome, size_t from, const Run& run,
                  const std::string& what) {
  using Key = std::pair<uint32_t, int>;
  std::map<Key, int> expected, seen, cand_of;
  for (const auto& job : outcome.jobs) {
    if (job.skipped || job.dup_of >= 0) continue;
    expected[{job.llr_addr, job.a}]++;
    cand_of[{job.llr_addr, job.a}] = job.cand;
  }

  uint64_t taken[2] = {};
  for (size_t k = from; k < bench.takes.size(); k++) {
    seen[{bench.takes[k].llr_addr, bench.takes[k].a}]++;
    taken[bench.takes[k].engine]++;
  }

  for (const auto& [key, count] : expected) {
    const int started = seen.count(key) ? seen[key] : 0;
    if (started != count)
      bench.fail("starts of candidate " + std::to_string(cand_of[key]) + " at A " + std::to_string(key.second), what,
                 std::to_string(count) + " start", std::to_string(started));
  }
  for (const auto& [key, count] : seen)
    if (!expected.count(key))
      bench.fail("start of a job outside the set", what, "jobs of the set only",
                 hex32(key.first) + " at A " + std::to_string(key.second) + ", " + std::to_string(count) + " starts");

  for (int e = 0; e < bench.engines; e++)
    bench.check_eq("ENG_JOBS of engine " + std::to_string(e) + " against its starts", taken[e], run.delta.jobs[e],
                   what);
}

// Jobs of a candidate with equal N and mode may share one read, so the
// candidate's beats are read from once up to once for each of its jobs.
LlrReads check_set_reads(Bench& bench, const shm::JobOutcome& outcome, size_t from, const std::string& what) {
  return check_llr_reads(bench, llr_jobs(outcome), from, what);
}

void report_shared(const LlrReads& reads, const std::string& label) {
  const double share = reads.jobs ? 100.0 * (reads.jobs - reads.reads) / reads.jobs : 0.0;
  report_figure("jobs that read no LLRs, " + label + " (%)", share, "(info)", true);
}

// distinct (A, E) pairs among the jobs that fill the window at the start
int first_window_pairs(const shm::JobOutcome& outcome) {
  std::set<std::pair<int, int>> pairs;
  for (size_t j = 0; j < outcome.jobs.size() && j < kWindowJobs; j++)
    pairs.insert({outcome.jobs[j].a, outcome.jobs[j].e});
  return static_cast<int>(pairs.size());
}

// =============================================================================
// Figures
// =============================================================================

// Busy fraction of each engine over the window, and its idle cycles by cause
// as percentages of the window, from the tb's probe.
void report_busy(Bench& bench, const Run& run, const std::string& name) {
  static const char* const kCauses[6] = {"busy", "feed", "fill", "held", "start", "tail"};
  bench.probe_on    = false;
  const double span = static_cast<double>(run.last - run.first);
  for (int e = 0; e < bench.engines; e++) {
    const std::string engine = name + ", engine " + std::to_string(e);
    const double      busy   = span > 0 ? run.delta.busy[e] / span : 0.0;
    if (bench.build == 0) report_figure(engine + " (%)", 100.0 * busy, ">= 92", busy >= 0.92);
    else report_figure(engine + " (%)", 100.0 * busy, "(small, info)", true);

    uint64_t count[6] = {};
    for (uint64_t c = run.first; c < run.last; c++) {
      const uint64_t index = c - bench.probe_start;
      if (index < bench.probe_log[e].size()) count[bench.probe_log[e][index]]++;
    }
    std::printf("  idle split, %s:", engine.c_str());
    for (int k = 1; k < 6; k++) std::printf(" %s %.1f%%", kCauses[k], span > 0 ? 100.0 * count[k] / span : 0.0);
    std::printf("\n");
    for (int k : {2, 4, 5})
      report_figure(engine + ", idle " + kCauses[k] + " (%)", span > 0 ? 100.0 * count[k] / span : 0.0, "(info)",
                    true);
  }
}

// =============================================================================
// Measurement
// =============================================================================

// The mix at the P3 point with its prescribed limit and the fast rule, one
// RNTI, LLRs at random byte offsets. A read latency of 0 keeps the memory
// model's random latency and stalls.
void measure_real(Bench& bench, int read_latency, const std::string& label) {
  const shm::EePoint&  point = ee_point("p3");
  Rng                  plan_rng(bench.seed + 4300);
  std::vector<MixCand> orders[2];
  orders[0] = real_mix(plan_rng);
  orders[1] = orders[0];
  for (size_t i = orders[1].size() - 1; i > 0; i--)
    std::swap(orders[1][i], orders[1][plan_rng.below(static_cast<uint32_t>(i + 1))]);

  for (int order = 0; order < 2; order++) {
    Rng rng(bench.seed + 4310 + order);
    if (read_latency > 0) {
      bench.mem.cfg.read_latency_min = read_latency;
      bench.mem.cfg.read_latency_max = read_latency;
    }
    bench.reset();
    Software sw(bench);
    standard_setup(bench, sw);
    Layout layout;

    SetBuilder set(bench, layout, rng);
    set.desc.size_a[0]    = kSizeA[0];
    set.desc.size_a[1]    = kSizeA[1];
    set.desc.fast_dis     = false;
    set.desc.metric_limit = point_limit(point, false);
    for (const auto& cand : orders[order]) {
      if (cand.dci_size >= 0) set.add_dci_at(cand.dci_size, 0, cand.e, point, 0x3);
      else set.add_noise_at(cand.e, point, 0x3);
    }
    const shm::SearchDesc desc = set.finish(16);

    const std::string name = "engine busy, real mix, " + label + (order ? "random order" : "aggregation-level order");
    std::string       hidden_at;
    for (const auto& dci : set.hidden)
      hidden_at += " " + std::to_string(dci.cand) + "/" + std::to_string(dci.size);
    std::printf("  %s: DCIs at candidate/size%s\n", name.c_str(), hidden_at.c_str());

    sw.post_search(desc, false);
    const size_t reads = bench.mem.reads.size();
    const size_t takes = bench.takes.size();
    bench.probe_begin(2 * orders[order].size());
    const Run run = run_and_watch(bench, sw, 8000000);

    const shm::JobOutcome* found = find_set(sw, desc.cookie);
    if (!found) {
      bench.fail("completion of the mix", name, "one record", "none");
      continue;
    }
    const shm::JobOutcome& outcome = *found;
    bench.check_eq("jobs of the mix decoded by the model", 2 * orders[order].size(), outcome.decoded, name);
    report_figure("distinct A and E pairs in the first window, " + label + (order ? "random" : "level order"),
                  first_window_pairs(outcome), "(info)", true);

    report_busy(bench, run, name);
    check_hidden_found(bench, outcome, set.hidden);
    check_hit_order(bench, outcome, name);
    check_counters(bench, outcome, run, name);
    check_starts(bench, outcome, takes, run, name);
    report_shared(check_set_reads(bench, outcome, reads, name), label + (order ? "random" : "level order"));
    std::printf("    %d jobs, %d hits, %d early, %u moves, window %llu cycles\n", outcome.decoded,
                static_cast<int>(outcome.hits.size()), outcome.early, run.delta.moved[0] + run.delta.moved[1],
                static_cast<unsigned long long>(run.last - run.first));
    sw.check_end();
  }
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================

SHM_TEST(perf_busy_real, 12000000) { measure_real(bench, 0, ""); }

SHM_TEST(perf_busy_real_lat150, 16000000) { measure_real(bench, 150, "read latency 150, "); }

// Two long decodes hold both engines while ten short jobs of ten other (A, E)
// pairs are dispatched behind them, so more pairs wait than the store has
// entries, and a job waits for an entry to free.
SHM_TEST(store_pairs_overflow, 2000000) {
  Rng rng(bench.seed + 4400);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;

  SetBuilder set(bench, layout, rng);
  set.desc.size_a[0]    = kSizeA[0];
  set.desc.size_a[1]    = kSizeA[1];
  set.desc.ee_dis       = true;
  set.desc.fast_dis     = true;
  set.desc.metric_limit = kMetricLimit;
  set.add_dci(0, 0, 864, 99.0, 0x1);
  set.add_dci(0, 0, 864, 99.0, 0x1);
  const int short_e[5] = {108, 144, 180, 216, 252};
  for (int c = 0; c < 5; c++) set.add_dci(c % 2, 0, short_e[c], 99.0, 0x3);
  const shm::SearchDesc desc = set.finish(16);

  const std::string what = "two N 512 decodes, then 5 candidates at 10 (A, E) pairs";
  sw.post_search(desc, false);
  const size_t reads = bench.mem.reads.size();
  const size_t takes = bench.takes.size();
  const Run    run   = run_and_watch(bench, sw, 1000000);

  const shm::JobOutcome* found = find_set(sw, desc.cookie);
  if (!found) {
    bench.fail("completion of the set", what, "one record", "none");
    return;
  }
  const shm::JobOutcome& outcome = *found;
  std::set<std::pair<int, int>> pairs;
  for (const auto& job : outcome.jobs) pairs.insert({job.a, job.e});
  if (static_cast<int>(pairs.size()) <= store_entries(bench))
    bench.fail("distinct (A, E) pairs of the set", what, "more than " + std::to_string(store_entries(bench)),
               std::to_string(pairs.size()));
  bench.check_eq("jobs of the set decoded by the model", 12, outcome.decoded, what);

  check_hidden_found(bench, outcome, set.hidden);
  check_hit_order(bench, outcome, what);
  check_counters(bench, outcome, run, what);
  check_starts(bench, outcome, takes, run, what);
  const LlrReads read = check_set_reads(bench, outcome, reads, what);
  std::printf("  %s: %d jobs, %d hits, %zu pairs, %d LLR reads\n", what.c_str(), outcome.decoded,
              static_cast<int>(outcome.hits.size()), pairs.size(), read.reads);
  sw.check_end();
}

// Two long decodes hold both engines while the jobs behind them bring the
// set to 5 to 8 distinct (A, E) pairs, as many as the large build's store
// holds, and then to 9 and 12. A pair is tried by one to three candidates, so
// later jobs find their construction stored.
SHM_TEST(store_eight_pairs, 2000000) {
  Rng rng(bench.seed + 4500);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;

  const int short_e[11] = {108, 120, 132, 144, 156, 168, 180, 200, 216, 240, 252};
  for (int wanted : {5, 6, 7, 8, 9, 12}) {
    SetBuilder set(bench, layout, rng);
    set.desc.size_a[0]    = kSizeA[0];
    set.desc.size_a[1]    = kSizeA[1];
    set.desc.ee_dis       = true;
    set.desc.fast_dis     = true;
    set.desc.metric_limit = kMetricLimit;
    set_rntis(set.desc, rng, 2);
    set.add_dci(0, 0, 864, 99.0, 0x1);
    set.add_dci(0, 1, 864, 99.0, 0x1);

    // short pairs, in a random order of E
    std::vector<int> order(short_e, short_e + 11);
    for (size_t i = order.size() - 1; i > 0; i--) std::swap(order[i], order[rng.below(static_cast<uint32_t>(i + 1))]);
    int left = wanted - 1;
    for (size_t k = 0; k < order.size() && left > 0; k++) {
      const uint8_t mask = left == 1 ? static_cast<uint8_t>(1 + rng.below(2)) : static_cast<uint8_t>(1 + rng.below(3));
      left -= __builtin_popcount(mask);
      const int copies = 1 + static_cast<int>(rng.below(3));
      for (int c = 0; c < copies; c++) {
        if (c == 0) set.add_dci(mask == 0x2 ? 1 : 0, static_cast<int>(rng.below(2)), order[k], 99.0, mask);
        else set.add_noise(order[k], mask);
      }
    }
    const shm::SearchDesc desc = set.finish(64);

    char what[96];
    std::snprintf(what, sizeof what, "two N 512 decodes, then %d candidates, %d (A, E) pairs in all",
                  desc.cand_count - 2, wanted);
    sw.post_search(desc, false);
    const size_t reads = bench.mem.reads.size();
    const size_t takes = bench.takes.size();
    const Run    run   = run_and_watch(bench, sw, 1000000);

    const shm::JobOutcome* found = find_set(sw, desc.cookie);
    if (!found) {
      bench.fail("completion of the set", what, "one record", "none");
      continue;
    }
    const shm::JobOutcome&        outcome = *found;
    std::set<std::pair<int, int>> pairs;
    for (const auto& job : outcome.jobs)
      if (!job.skipped && job.dup_of < 0) pairs.insert({job.a, job.e});
    bench.check_eq("distinct (A, E) pairs of the set", static_cast<uint64_t>(wanted), pairs.size(), what);

    check_hidden_found(bench, outcome, set.hidden);
    check_hit_order(bench, outcome, what);
    check_counters(bench, outcome, run, what);
    check_starts(bench, outcome, takes, run, what);
    const LlrReads read = check_set_reads(bench, outcome, reads, what);
    std::printf("  %s: %d jobs, %d hits, %d LLR reads, %s the %d store entries\n", what, outcome.decoded,
                static_cast<int>(outcome.hits.size()), read.reads,
                wanted > store_entries(bench) ? "more pairs than" : "within", store_entries(bench));
  }
  sw.check_end();
}

}  // namespace shm_tb
