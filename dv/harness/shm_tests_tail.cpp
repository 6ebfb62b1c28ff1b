// =============================================================================
// shm_tests_tail.cpp
// Long hits ahead of short noise, starts and moves
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "shm_test.h"

namespace shm_tb {

namespace {

// =============================================================================
// Engine counters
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

struct CounterDelta {
  uint64_t busy[2]    = {};
  uint64_t jobs_of[2] = {};
  uint64_t busy_sum   = 0;
  uint64_t jobs       = 0;
  uint64_t early      = 0;
  uint64_t moved      = 0;
};

CounterDelta counter_delta(const Bench& bench, const Counters& before, const Counters& after) {
  CounterDelta delta;
  for (int e = 0; e < bench.engines; e++) {
    delta.busy[e]    = static_cast<uint32_t>(after.busy[e] - before.busy[e]);
    delta.jobs_of[e] = static_cast<uint32_t>(after.jobs[e] - before.jobs[e]);
    delta.busy_sum += delta.busy[e];
    delta.jobs += delta.jobs_of[e];
    delta.early += static_cast<uint32_t>(after.early[e] - before.early[e]);
    delta.moved += static_cast<uint32_t>(after.moved[e] - before.moved[e]);
  }
  return delta;
}

// One sort per information bit decided, and the sorts of a decode follow each
// other, so a job keeps its engine at least that many cycles.
uint64_t sorts_decided(const shm::ExpandedJob& job) {
  const shm::Construction cons  = shm::construct(job.a, job.e);
  uint64_t                count = 0;
  for (int i = 0; i <= job.result.stop_bit && i < cons.g.N; i++) count += cons.role[i] == shm::kInfo;
  return count;
}

// cycle target of the longest decode (N 512, K 164, list 8, no early exit)
uint64_t decode_cap(const Bench& bench) { return bench.build == 1 ? 2200 : 1800; }

void check_busy(Bench& bench, const CounterDelta& delta, uint64_t span, uint64_t sorts, uint64_t decodes,
                const std::string& what) {
  for (int e = 0; e < bench.engines; e++) {
    if (delta.busy[e] > span)
      bench.fail("ENG_BUSY of engine " + std::to_string(e), what, "at most the " + std::to_string(span) + " cycles",
                 std::to_string(delta.busy[e]));
  }
  const uint64_t cap = decodes * decode_cap(bench);
  if (delta.busy_sum < sorts || delta.busy_sum > cap)
    bench.fail("ENG_BUSY summed over engines", what,
               std::to_string(sorts) + " (one cycle a sort) to " + std::to_string(cap),
               std::to_string(delta.busy_sum));
}

// A move needs an engine with nothing in either slot, which it reaches only
// by finishing a job, or at the start of a set.
void check_moved(Bench& bench, const CounterDelta& delta, const std::string& what) {
  if (bench.build == 1) {
    bench.check_eq("ENG_MOVED in the small build", 0, delta.moved, what);
    return;
  }
  if (delta.moved > delta.jobs + bench.engines)
    bench.fail("ENG_MOVED summed over engines", what,
               "at most " + std::to_string(delta.jobs + bench.engines) + ", the jobs finished and one per engine",
               std::to_string(delta.moved));
}

// Every candidate of these sets holds one job at its own address, so no job
// can share, and a job that moves takes its LLRs from its buffer. Each
// candidate's beats are therefore read once.
void check_llr_once(Bench& bench, const shm::JobOutcome& outcome, size_t from, const std::string& what) {
  check_llr_reads(bench, llr_jobs(outcome), from, what);
}

// hits of the model in expansion order, which the records were checked against
void check_hit_order(Bench& bench, const shm::JobOutcome& outcome, const std::string& what) {
  for (size_t h = 1; h < outcome.hits.size(); h++) {
    const auto& last = outcome.hits[h - 1];
    const auto& hit  = outcome.hits[h];
    if (hit.cand < last.cand || (hit.cand == last.cand && hit.size_idx <= last.size_idx))
      bench.fail("hit records in expansion order", what, "ascending candidate, then size", hit.str());
  }
}

const shm::JobOutcome* find_set(const Software& sw, uint32_t cookie) {
  for (auto it = sw.done_jobs.rbegin(); it != sw.done_jobs.rend(); ++it)
    if (it->type == shm::kDescSearch && it->cpl.cookie == cookie) return &*it;
  return nullptr;
}

AxiMemConfig random_bus(Rng& rng) {
  AxiMemConfig cfg;
  cfg.aw_ready_pct     = rng.range(40, 100);
  cfg.w_ready_pct      = rng.range(40, 100);
  cfg.ar_ready_pct     = rng.range(30, 100);
  cfg.b_valid_pct      = rng.range(40, 100);
  cfg.r_valid_pct      = rng.range(40, 100);
  cfg.read_latency_min = rng.range(2, 60);
  cfg.read_latency_max = cfg.read_latency_min + rng.range(0, 120);
  return cfg;
}

// =============================================================================
// Starts
// =============================================================================

// Each job of the set that is neither skipped nor a duplicate starts exactly
// once, and nothing else starts. probe_take gives the LLR address of the job
// taken, so the started addresses must equal the set's jobs as a multiset.
// Returns the starts.
int check_starts(Bench& bench, const shm::JobOutcome& outcome, size_t from, const CounterDelta& delta,
                 const std::string& what) {
  std::map<uint32_t, int> expected;
  std::map<uint32_t, int> seen;
  std::map<uint32_t, int> cand_of;
  for (const auto& job : outcome.jobs) {
    if (job.skipped || job.dup_of >= 0) continue;
    expected[job.llr_addr]++;
    cand_of[job.llr_addr] = job.cand;
  }
  for (size_t k = from; k < bench.takes.size(); k++) seen[bench.takes[k].llr_addr]++;

  for (const auto& [addr, count] : expected) {
    const int started = seen.count(addr) ? seen[addr] : 0;
    if (started != count)
      bench.fail("starts of candidate " + std::to_string(cand_of[addr]) + " (LLRs at " + hex32(addr) + ")", what,
                 std::to_string(count) + " start" + (count == 1 ? "" : "s"), std::to_string(started));
  }
  for (const auto& [addr, count] : seen) {
    if (!expected.count(addr))
      bench.fail("start of a job outside the set", what, "LLR addresses of the set's jobs only",
                 hex32(addr) + ", " + std::to_string(count) + " start" + (count == 1 ? "" : "s"));
  }

  // A moved job is counted on the engine that takes it.
  uint64_t taken[2] = {};
  for (size_t k = from; k < bench.takes.size(); k++) taken[bench.takes[k].engine]++;
  for (int e = 0; e < bench.engines; e++)
    bench.check_eq("ENG_JOBS of engine " + std::to_string(e) + " against its starts", taken[e], delta.jobs_of[e],
                   what);

  for (int e = 0; e < bench.engines; e++) {
    std::string order;
    for (size_t k = from; k < bench.takes.size(); k++) {
      if (bench.takes[k].engine != e) continue;
      const auto found = cand_of.find(bench.takes[k].llr_addr);
      order += " " + (found == cand_of.end() ? hex32(bench.takes[k].llr_addr) : std::to_string(found->second));
    }
    std::printf("    engine %d started candidates%s\n", e, order.empty() ? " none" : order.c_str());
  }
  return static_cast<int>(bench.takes.size() - from);
}

// =============================================================================
// Sets with long hits ahead of short noise
// =============================================================================

// Candidate kinds of a plan string, one job each:
//   L  DCI of A 140 at E 864 (N 512, K 164), noiseless, decoded to the last bit
//   H  DCI of A 140 at E 216 (N 256, K 164), noiseless
//   M  DCI of A 40 at E 432 (N 512, K 64), noiseless
//   h  DCI of A 40 at E 216 (N 256, K 64), noiseless
//   w  noise of A 140 at E 432 (N 512), ends early on the metric limit
//   q  noise of A 40 at E 108 (N 128), ends early on the metric limit
struct TailSet {
  shm::SearchDesc        desc;
  std::vector<HiddenDci> hidden;
};

TailSet build_tail_set(Bench& bench, Layout& layout, Rng& rng, const std::string& plan, bool fast_dis) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code    = 3;
  set.desc.ee_dis       = false;
  set.desc.fast_dis     = fast_dis;
  set.desc.size_a[0]    = 140;
  set.desc.size_a[1]    = 40;
  set.desc.rnti_en      = 0x3;
  set.desc.rnti[1]      = static_cast<uint16_t>(rng.next());
  set.desc.metric_limit = kMetricLimit;
  if (set.desc.rnti[1] == set.desc.rnti[0]) set.desc.rnti[1] ^= 1;

  for (char kind : plan) {
    const int rnti_idx = static_cast<int>(rng.below(2));
    switch (kind) {
      case 'L': set.add_dci(0, rnti_idx, 864, 99.0, 0x1); break;
      case 'H': set.add_dci(0, rnti_idx, 216, 99.0, 0x1); break;
      case 'M': set.add_dci(1, rnti_idx, 432, 99.0, 0x2); break;
      case 'h': set.add_dci(1, rnti_idx, 216, 99.0, 0x2); break;
      case 'w': set.add_noise(432, 0x1); break;
      default: set.add_noise(108, 0x2); break;
    }
  }
  TailSet built;
  built.hidden = set.hidden;
  built.desc   = set.finish(static_cast<uint16_t>(2 * plan.size()));
  return built;
}

struct TailPlan {
  const char* name;
  std::string cands;
};

// The largest-N rule dispatches the long jobs first. A third long job then
// waits in a slot beside one of the first two while the noise behind it goes
// to whichever engine frees first, as at the end of release 1.0's seed 6.
std::vector<TailPlan> tail_plans(Rng& rng) {
  std::vector<TailPlan> plans = {
      {"N 256 hit after two long N 512 hits", "LLH" + std::string(16, 'q')},
      {"N 256 hit beside N 512 noise", "wwH" + std::string(16, 'q')},
      {"N 256 hit after a long hit and N 512 noise", "LwH" + std::string(16, 'q')},
      {"N 512 hit after a long hit and N 512 noise", "LwL" + std::string(16, 'q')},
      {"N 256 hit after a short and a long N 512 hit", "MLh" + std::string(12, 'q')},
      {"long N 512 hit after a short N 512 hit and N 512 noise", "MwL" + std::string(12, 'q')},
      {"N 256 hit beside N 512 noise and a long hit", "wLH" + std::string(14, 'q')},
      {"long hits behind long hits", "LLHM" + std::string(10, 'q')},
      {"long hits among short noise", "qqqLqqMqqHqqhqqqqqq"},
  };
  std::string mixed;
  for (int c = 0; c < 2 + static_cast<int>(rng.below(3)); c++) mixed += "LHMhw"[rng.below(5)];
  mixed += std::string(8 + rng.below(9), 'q');
  plans.push_back({"random long jobs, then short noise", mixed});
  return plans;
}

// Runs one set and checks its counters and starts. Software checks the
// completion and every hit record against the model. Returns the moves.
uint64_t run_tail_set(Bench& bench, Software& sw, const TailSet& set, const std::string& what) {
  const Counters before = read_counters(bench);
  const uint64_t start  = bench.cycle;
  const size_t   reads  = bench.mem.reads.size();
  const size_t   takes  = bench.takes.size();
  sw.post_search(set.desc);
  sw.run_until_done(1000000, 32);
  const Counters     after = read_counters(bench);
  const CounterDelta delta = counter_delta(bench, before, after);

  std::printf("  %s\n", what.c_str());
  const shm::JobOutcome* found = find_set(sw, set.desc.cookie);
  if (!found) {
    bench.fail("search set completion", what, "one record", "none");
    return delta.moved;
  }
  const shm::JobOutcome outcome = *found;
  check_hit_order(bench, outcome, what);
  check_hidden_found(bench, outcome, set.hidden);
  check_llr_once(bench, outcome, reads, what);

  uint64_t sorts = 0;
  for (const auto& job : outcome.jobs)
    if (job.decoded) sorts += sorts_decided(job);
  bench.check_eq("ENG_JOBS summed over engines", outcome.decoded, delta.jobs, what);
  bench.check_eq("ENG_EARLY summed over engines", outcome.early, delta.early, what);
  check_busy(bench, delta, bench.cycle - start, sorts, outcome.decoded, what);
  check_moved(bench, delta, what);

  const int started = check_starts(bench, outcome, takes, delta, what);
  std::printf("    %d jobs, %d started, %d hits, %d early, %llu moves\n", outcome.decoded, started,
              static_cast<int>(outcome.hits.size()), outcome.early, static_cast<unsigned long long>(delta.moved));
  return delta.moved;
}

}  // namespace

// =============================================================================
// Long hits ahead of short noise
// =============================================================================

SHM_TEST(feed_tail, 30000000) {
  Rng rng(bench.seed + 8600);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  const char* buses[3] = {"default bus", "read latency 150", "random bus"};
  uint64_t    moved    = 0;
  for (int bus = 0; bus < 3; bus++) {
    if (bus == 1) bench.mem.cfg.read_latency_min = bench.mem.cfg.read_latency_max = 150;
    if (bus == 2) bench.mem.cfg = random_bus(rng);
    const std::vector<TailPlan> plans = tail_plans(rng);
    for (size_t index = 0; index < plans.size(); index++) {
      const bool        fast_dis = (index + bus) % 2 == 1;
      const std::string what     = std::string(plans[index].name) + " (" + plans[index].cands + "), " +
                               buses[bus] + (fast_dis ? ", bitwise rule" : ", fast rule");
      const TailSet set = build_tail_set(bench, layout, rng, plans[index].cands, fast_dis);
      moved += run_tail_set(bench, sw, set, what);
    }
  }

  if (bench.build == 1)
    bench.check_eq("ENG_MOVED of engine 0 in the small build", 0, bench.rd(reg::eng(0, reg::kEngMoved)),
                   "every tail set");
  std::printf("  %llu moves in all\n",
              static_cast<unsigned long long>(moved));
  sw.check_end();
}

}  // namespace shm_tb
