// =============================================================================
// shm_tests_share.cpp
// LLR sharing between the jobs of one ring
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "shm_pbch.h"
#include "shm_test.h"

namespace shm_tb {

namespace {

// =============================================================================
// Helpers
// =============================================================================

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

const shm::JobOutcome* find_set(const Software& sw, uint32_t cookie) {
  for (auto it = sw.done_jobs.rbegin(); it != sw.done_jobs.rend(); ++it)
    if (it->type == shm::kDescSearch && it->cpl.cookie == cookie) return &*it;
  return nullptr;
}

const shm::CplRecord* find_record(const Software& sw, int ring, uint32_t cookie) {
  for (auto it = sw.seen.rbegin(); it != sw.seen.rend(); ++it)
    if (it->ring == ring && it->cookie_valid && it->cookie == cookie) return &*it;
  return nullptr;
}

shm::Geometry job_geometry(int a, int e) { return shm::geometry(std::max(a, shm::kPadMin) + shm::kCrcBits, e); }

// jobs of a set that share their class with an earlier job of the set
int sharing_jobs(const shm::JobOutcome& outcome) {
  std::set<std::tuple<uint32_t, int, int, int>> seen;
  int                                           count = 0;
  for (const auto& job : outcome.jobs) {
    if (job.skipped || job.dup_of >= 0) continue;
    const shm::Geometry geometry = job_geometry(job.a, job.e);
    count += !seen.insert({job.llr_addr, job.e, geometry.N, static_cast<int>(geometry.mode)}).second;
  }
  return count;
}

uint64_t engine_sum(Bench& bench, uint32_t offset) {
  uint64_t sum = 0;
  for (int e = 0; e < bench.engines; e++) sum += bench.rd(reg::eng(e, offset));
  return sum;
}

// early exit of a job that the set's record does not need, decoded by the model
bool model_early(const Bench& bench, const shm::SearchDesc& desc, const shm::ExpandedJob& job) {
  shm::DecodeJob decode;
  decode.llr_bytes.resize(job.e);
  bench.mem.read_block(job.llr_addr, decode.llr_bytes.data(), decode.llr_bytes.size());
  decode.A = job.a;
  for (int t = 0; t < shm::kRntis; t++) decode.rnti[t] = desc.rnti[t];
  decode.rnti_en      = desc.rnti_en;
  decode.list         = 1 << desc.list_code;
  decode.ee_dis       = desc.ee_dis;
  decode.metric_limit = desc.metric_limit;
  decode.fast_dis     = desc.fast_dis;
  return shm::decode(decode).early_exit;
}

void report_shared(int jobs, int reads, const std::string& name) {
  const double share = jobs ? 100.0 * (jobs - reads) / jobs : 0.0;
  std::printf("  %d jobs needed LLRs, %d LLR reads, %d jobs read nothing\n", jobs, reads, jobs - reads);
  report_figure(name + " (%)", share, "(info)", true);
}

// =============================================================================
// PBCH jobs
// =============================================================================

shm::PbchDesc pbch_at(Bench& bench, Layout& layout, Rng& rng, uint32_t llr_addr) {
  const int lmaxes[3] = {4, 8, 64};
  const int lmax      = lmaxes[rng.below(3)];
  const int n_id      = static_cast<int>(rng.below(1008));
  auto      a_bar     = random_bits(rng, shm::kPbchA);
  if (lmax != 64) a_bar[30] = a_bar[31] = 0;

  shm::PbchDesc desc;
  desc.cookie      = static_cast<uint32_t>(rng.next());
  desc.llr_addr    = llr_addr;
  desc.n_id        = static_cast<uint16_t>(n_id);
  desc.lmax        = static_cast<uint8_t>(lmax);
  desc.list_code   = 3;
  desc.result_addr = layout.hits.take(2 * shm::kPbchBytes);
  Demod(bench.mem).write(llr_addr, clean_llrs(shm::pbch_encode(a_bar, n_id, lmax)), rng.next() | 1);
  return desc;
}

shm::PbchDesc clean_pbch(Bench& bench, Layout& layout, Rng& rng) {
  return pbch_at(bench, layout, rng, layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16)));
}

LlrJob pbch_llr_job(const shm::PbchDesc& desc) {
  LlrJob job;
  job.addr = desc.llr_addr;
  job.e    = shm::kPbchE;
  job.n    = 512;
  job.mode = static_cast<int>(shm::RmMode::Repeat);
  job.ring = 1;
  return job;
}

// =============================================================================
// Sets whose candidates carry several sizes
// =============================================================================

// Size choices for A 0 to 3. Each E below gives some sizes equal N and mode
// and others not, for example E 108 puts A 20 at N 128 with puncturing and
// A 39 and A 60 at N 128 with shortening, and skips A 100.
const uint8_t kSizeSets[4][4] = {
    {20, 39, 60, 100},
    {12, 30, 56, 80},
    {39, 60, 0, 0},
    {40, 56, 140, 0},
};
const int kShareE[9] = {108, 140, 180, 216, 252, 280, 432, 864, 1728};

struct SizeSet {
  shm::SearchDesc        desc;
  std::vector<HiddenDci> clean;   // noiseless, so the model finds them
  std::vector<shm::Candidate> cands;
};

// size indices that the candidate can decode at its E
std::vector<int> decodable_sizes(const shm::SearchDesc& desc, uint8_t mask, int e) {
  std::vector<int> sizes;
  for (int s = 0; s < 4; s++)
    if ((mask >> s & 1) && desc.size_a[s] && std::max<int>(desc.size_a[s], shm::kPadMin) + shm::kCrcBits <= e)
      sizes.push_back(s);
  return sizes;
}

// two to four of the used sizes, one in about every eighth candidate
uint8_t random_mask(Rng& rng, uint8_t used) {
  std::vector<int> sizes;
  for (int s = 0; s < 4; s++)
    if (used >> s & 1) sizes.push_back(s);
  if (rng.below(8) == 0) return static_cast<uint8_t>(1 << sizes[rng.below(static_cast<uint32_t>(sizes.size()))]);
  uint8_t mask = 0;
  while (__builtin_popcount(mask) < 2) mask = static_cast<uint8_t>(rng.below(16) & used);
  return mask;
}

SizeSet build_size_set(Bench& bench, Layout& layout, Rng& rng, int count) {
  SetBuilder set(bench, layout, rng);
  const uint8_t* sizes = kSizeSets[rng.below(4)];
  uint8_t        used  = 0;
  for (int s = 0; s < 4; s++) {
    set.desc.size_a[s] = sizes[s];
    if (sizes[s]) used |= static_cast<uint8_t>(1 << s);
  }
  set.desc.list_code    = 1 + static_cast<int>(rng.below(3));
  set.desc.fast_dis     = rng.below(2);
  set.desc.metric_limit = kMetricLimit;
  set_rntis(set.desc, rng, 1 + static_cast<int>(rng.below(4)));

  SizeSet built;
  for (int c = 0; c < count; c++) {
    const int              e         = kShareE[rng.below(9)];
    const uint8_t          mask      = random_mask(rng, used);
    const std::vector<int> decodable = decodable_sizes(set.desc, mask, e);
    const uint32_t         pick      = rng.below(10);
    if (decodable.empty() || pick < 5) {
      set.add_noise(e, mask);
      continue;
    }
    const int  size     = decodable[rng.below(static_cast<uint32_t>(decodable.size()))];
    const int  rnti_idx = static_cast<int>(rng.below(static_cast<uint32_t>(__builtin_popcount(set.desc.rnti_en))));
    const bool clean    = pick < 8;
    set.add_dci(size, rnti_idx, e, clean ? 99.0 : 2.0, mask);
    if (clean) built.clean.push_back(set.hidden.back());
  }
  built.cands = set.cands;
  built.desc  = set.finish(static_cast<uint16_t>(4 * count));
  return built;
}

// The candidates of `first` again, with masks drawn anew, so that a job may
// share the LLRs of a job of the earlier set.
SizeSet reuse_size_set(Bench& bench, Layout& layout, Rng& rng, const SizeSet& first) {
  SetBuilder set(bench, layout, rng);
  for (int s = 0; s < 4; s++) set.desc.size_a[s] = first.desc.size_a[s];
  for (int t = 0; t < shm::kRntis; t++) set.desc.rnti[t] = first.desc.rnti[t];
  set.desc.rnti_en      = first.desc.rnti_en;
  set.desc.list_code    = first.desc.list_code;
  set.desc.fast_dis     = first.desc.fast_dis;
  set.desc.metric_limit = first.desc.metric_limit;
  uint8_t used          = 0;
  for (int s = 0; s < 4; s++)
    if (set.desc.size_a[s]) used |= static_cast<uint8_t>(1 << s);

  SizeSet built;
  for (size_t c = 0; c < first.cands.size(); c++) {
    const uint8_t mask = random_mask(rng, used);
    set.add_at(first.cands[c].llr_addr, first.cands[c].e, mask);
    for (const auto& dci : first.clean)
      if (dci.cand == static_cast<int>(c) && (mask >> dci.size & 1)) built.clean.push_back(dci);
  }
  built.cands = set.cands;
  built.desc  = set.finish(static_cast<uint16_t>(4 * first.cands.size()));
  return built;
}

}  // namespace

// =============================================================================
// Sizes of one candidate sharing a read
// =============================================================================

SHM_TEST(share_sizes, 2000000) {
  Rng rng(bench.seed + 9000);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  int jobs = 0, reads = 0, sharing = 0;
  for (int round = 0; round < 8; round++) {
    bench.mem.cfg = round == 0 ? AxiMemConfig{} : random_bus(rng);

    // Rounds 2, 5 and 7 post a second set on the bytes of the first.
    std::vector<SizeSet> sets;
    sets.push_back(build_size_set(bench, layout, rng, 6 + static_cast<int>(rng.below(11))));
    if (round % 3 == 2 || round == 7) sets.push_back(reuse_size_set(bench, layout, rng, sets[0]));
    else if (round % 2) sets.push_back(build_size_set(bench, layout, rng, 4 + static_cast<int>(rng.below(5))));

    const size_t from = bench.mem.reads.size();
    for (const auto& set : sets) sw.post_search(set.desc);
    sw.run_until_done(2000000, 32);

    std::vector<LlrJob> needed;
    char                what[96];
    std::snprintf(what, sizeof what, "round %d, %zu sets%s", round, sets.size(),
                  sets.size() == 2 && sets[1].cands[0].llr_addr == sets[0].cands[0].llr_addr
                      ? " on the same LLRs"
                      : "");
    for (const auto& set : sets) {
      const shm::JobOutcome* outcome = find_set(sw, set.desc.cookie);
      if (!outcome) {
        bench.fail("search set completion", what, "one record", "none");
        continue;
      }
      check_hidden_found(bench, *outcome, set.clean);
      const auto set_jobs = llr_jobs(*outcome);
      needed.insert(needed.end(), set_jobs.begin(), set_jobs.end());
      sharing += sharing_jobs(*outcome);
      std::printf("  %s: %d candidates, %zu jobs, %d decoded, %d hits, %d may share\n", what,
                  set.desc.cand_count, outcome->jobs.size(), outcome->decoded, outcome->cpl.count,
                  sharing_jobs(*outcome));
    }
    const LlrReads count = check_llr_reads(bench, needed, from, what);
    std::printf("    %d classes, %d jobs, %d LLR reads\n", count.classes, count.jobs, count.reads);
    jobs += count.jobs;
    reads += count.reads;
  }
  if (!sharing) bench.fail("jobs that may share", "every round", "at least one", "none");
  report_shared(jobs, reads, "jobs that read no LLRs");
  sw.check_end();
}

// =============================================================================
// LLR read error on a candidate whose sizes share
// =============================================================================

namespace {

// Kinds of a plan string, all candidates trying every size of {20, 39, 60, 100}:
//   F  noise at the failing E of the case, an SLVERR or DECERR on one byte
//   D  clean DCI at E 432 (all four sizes N 512 with puncturing)
//   d  clean DCI at E 108, sizes 0 to 2 decoded, A 100 skipped
//   n  noise at E 216 (sizes 0 to 2 share, A 100 alone)
//   s  noise at E 50, every size but A 20 skipped
//   b  noise at E 864, decoded ahead of smaller N
struct ErrorCase {
  const char* name;
  const char* plan;
  int         failing_e;
};

const ErrorCase kErrorCases[] = {
    {"failing candidate first", "FdnDsn", 432},
    {"failing candidate first, larger N after", "FdsbnD", 216},
    {"failing candidate mid-set", "dsnDFdnb", 432},
    {"failing candidate mid-set, two classes", "sdDnFbdn", 140},
    {"failing candidate mid-set at E 864", "dnsFdD", 864},
    {"failing candidate last", "dDsnbdF", 432},
    {"failing candidate last, two classes", "snDdF", 180},
};

struct ErrorSet {
  shm::SearchDesc        desc;
  std::vector<HiddenDci> hidden;
  int                    failing = -1;
};

ErrorSet build_error_set(Bench& bench, Layout& layout, Rng& rng, const ErrorCase& plan) {
  SetBuilder set(bench, layout, rng);
  const uint8_t sizes[4] = {20, 39, 60, 100};
  for (int s = 0; s < 4; s++) set.desc.size_a[s] = sizes[s];
  set.desc.list_code    = 1 + static_cast<int>(rng.below(3));
  set.desc.metric_limit = kMetricLimit;
  set_rntis(set.desc, rng, 2);

  ErrorSet built;
  for (const char* kind = plan.plan; *kind; kind++) {
    const int rnti_idx = static_cast<int>(rng.below(2));
    switch (*kind) {
      case 'F': {
        const int      cand = set.add_noise(plan.failing_e, 0xF);
        const uint32_t at   = set.cands[cand].llr_addr + rng.below(static_cast<uint32_t>(plan.failing_e));
        bench.mem.add_error(at, at + 1, rng.below(2) ? 2 : 3, true, false);
        built.failing = cand;
        break;
      }
      case 'D': set.add_dci(static_cast<int>(rng.below(4)), rnti_idx, 432, 99.0, 0xF); break;
      case 'd': set.add_dci(static_cast<int>(rng.below(3)), rnti_idx, 108, 99.0, 0xF); break;
      case 's': set.add_noise(50, 0xF); break;
      case 'b': set.add_noise(864, 0xF); break;
      default: set.add_noise(216, 0xF); break;
    }
  }
  built.hidden = set.hidden;
  built.desc   = set.finish(static_cast<uint16_t>(4 * std::string(plan.plan).size()));
  return built;
}

}  // namespace

SHM_TEST(share_llr_error, 2000000) {
  Rng rng(bench.seed + 9100);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  for (int pass = 0; pass < 2; pass++) {
    for (const ErrorCase& plan : kErrorCases) {
      bench.mem.cfg      = pass ? random_bus(rng) : AxiMemConfig{};
      const ErrorSet set = build_error_set(bench, layout, rng, plan);
      char           what[160];
      std::snprintf(what, sizeof what, "%s (%s, failing E %d), %s", plan.name, plan.plan, plan.failing_e,
                    pass ? "random bus" : "default bus");

      const uint64_t jobs_before  = engine_sum(bench, reg::kEngJobs);
      const uint64_t early_before = engine_sum(bench, reg::kEngEarly);
      const size_t   from         = bench.mem.reads.size();
      sw.post_search(set.desc);
      sw.run_until_done(1000000, 32);
      const shm::JobOutcome* found = find_set(sw, set.desc.cookie);
      if (!found) {
        bench.fail("search set completion", what, "one record", "none");
        continue;
      }
      const shm::JobOutcome outcome = *found;

      // the record of the model against the rule of the expansion order
      int failing_order = -1, skipped_before = 0;
      for (size_t i = 0; i < outcome.jobs.size() && failing_order < 0; i++) {
        if (outcome.jobs[i].llr_err) failing_order = static_cast<int>(i);
        else skipped_before += outcome.jobs[i].skipped;
      }
      int hits_before = 0;
      for (const auto& dci : set.hidden) hits_before += dci.cand < set.failing;
      bench.check_eq("status in the model", shm::kStReadErr, outcome.cpl.status, what);
      bench.check_eq("failing index in the model", static_cast<uint64_t>(set.failing), outcome.cpl.fail_idx, what);
      bench.check_eq("skipped count in the model", static_cast<uint64_t>(skipped_before), outcome.cpl.skipped, what);
      bench.check_eq("hits written in the model", static_cast<uint64_t>(hits_before), outcome.cpl.count, what);
      std::vector<HiddenDci> before_failing;
      for (const auto& dci : set.hidden)
        if (dci.cand < set.failing) before_failing.push_back(dci);
      check_hidden_found(bench, outcome, before_failing);

      // A job that shares with the failing one returns its error, so ENG_JOBS
      // counts it like any job dispatched after the failing one.
      uint64_t jobs_lo = 0, jobs_hi = 0, early_lo = 0, early_hi = 0;
      for (size_t i = 0; i < outcome.jobs.size(); i++) {
        const shm::ExpandedJob& job = outcome.jobs[i];
        if (job.skipped || job.dup_of >= 0) continue;
        jobs_hi++;
        if (static_cast<int>(i) <= failing_order) {
          jobs_lo++;
          early_lo += job.decoded && job.result.early_exit;
        } else if (!job.llr_err) {
          early_hi += model_early(bench, set.desc, job);
        }
      }
      early_hi += early_lo;
      const uint64_t end     = bench.cycle + 60000;
      uint64_t       counted = engine_sum(bench, reg::kEngJobs) - jobs_before;
      while (counted < jobs_lo && bench.cycle < end) {
        bench.step(500);
        counted = engine_sum(bench, reg::kEngJobs) - jobs_before;
      }
      bench.step(4000);
      counted              = engine_sum(bench, reg::kEngJobs) - jobs_before;
      const uint64_t early = engine_sum(bench, reg::kEngEarly) - early_before;
      if (counted < jobs_lo || counted > jobs_hi)
        bench.fail("ENG_JOBS summed over engines", what, std::to_string(jobs_lo) + " to " + std::to_string(jobs_hi),
                   std::to_string(counted));
      if (early < early_lo || early > early_hi)
        bench.fail("ENG_EARLY summed over engines", what,
                   std::to_string(early_lo) + " to " + std::to_string(early_hi), std::to_string(early));

      const LlrReads count = check_llr_reads(bench, llr_jobs(outcome), from, what);
      std::printf("  %-72s %d hits, %d skipped, %llu of %llu jobs counted, %d LLR reads for %d\n", what,
                  outcome.cpl.count, outcome.cpl.skipped, static_cast<unsigned long long>(counted),
                  static_cast<unsigned long long>(jobs_hi), count.reads, count.jobs);
    }
  }
  bench.mem.clear_errors();
  sw.check_end();
}

// =============================================================================
// Ring abort with sharing jobs in flight
// =============================================================================

namespace {

// Four sizes that share at E 432 and E 864 (N 512), three that share at E
// 216 beside one that does not, decoded to the last bit.
shm::SearchDesc abort_set(Bench& bench, Layout& layout, Rng& rng, std::vector<HiddenDci>* hidden) {
  SetBuilder set(bench, layout, rng);
  const uint8_t sizes[4] = {20, 39, 60, 100};
  for (int s = 0; s < 4; s++) set.desc.size_a[s] = sizes[s];
  set.desc.list_code    = 3;
  set.desc.ee_dis       = true;
  set.desc.metric_limit = kMetricLimit;
  set_rntis(set.desc, rng, 2);
  set.add_dci(static_cast<int>(rng.below(4)), 0, 864, 99.0, 0xF);
  set.add_noise(432, 0x7);
  set.add_dci(static_cast<int>(rng.below(3)), 1, 216, 99.0, 0xF);
  set.add_noise(864, 0x3);
  if (hidden) *hidden = set.hidden;
  return set.finish(16);
}

shm::SearchDesc fresh_set(const shm::SearchDesc& desc, Layout& layout, Rng& rng) {
  shm::SearchDesc copy = desc;
  copy.cookie          = static_cast<uint32_t>(rng.next());
  copy.hit_addr        = layout.hits.take(shm::kHitBytes * (desc.hit_cap + 4u));
  return copy;
}

shm::PbchDesc fresh_pbch(const shm::PbchDesc& desc, Layout& layout, Rng& rng) {
  shm::PbchDesc copy = desc;
  copy.cookie        = static_cast<uint32_t>(rng.next());
  copy.result_addr   = layout.hits.take(2 * shm::kPbchBytes);
  return copy;
}

uint64_t ring_doorbells(Bench& bench, Software& sw) {
  auto pbch = bench.lite.write(reg::ring(1, reg::kRingProd), sw.prod[1]);
  auto set  = bench.lite.write(reg::ring(0, reg::kRingProd), sw.prod[0]);
  bench.wait_op(pbch, "RING_PROD of ring 1");
  bench.wait_op(set, "RING_PROD of ring 0");
  sw.rung[0] = sw.prod[0];
  sw.rung[1] = sw.prod[1];
  return set->accept_cycle;
}

// Cycles from the doorbell in the reference pass: the first LLR AR of the set,
// the last R beat of the first candidate, and the first two decode starts of
// the set's jobs.
struct Anchors {
  uint64_t first_ar   = 0;
  uint64_t first_data = 0;
  uint64_t start[2]   = {};
};

Anchors find_anchors(const Bench& bench, const shm::SearchDesc& desc, size_t reads, size_t takes,
                     uint64_t doorbell) {
  uint8_t raw[shm::kCandBytes];
  bench.mem.read_block(desc.cand_addr, raw, sizeof raw);
  const shm::Candidate first = shm::Candidate::parse(raw);

  std::set<uint32_t> addrs;
  for (int c = 0; c < desc.cand_count; c++) {
    bench.mem.read_block(desc.cand_addr + shm::kCandBytes * c, raw, sizeof raw);
    addrs.insert(shm::Candidate::parse(raw).llr_addr);
  }

  Anchors anchors;
  for (size_t i = reads; i < bench.mem.reads.size() && !anchors.first_ar; i++) {
    const ReadLog& read = bench.mem.reads[i];
    for (uint32_t addr : addrs)
      if (read.id == 2 && (read.addr & ~15u) == (addr & ~15u)) anchors.first_ar = read.ar_cycle - doorbell;
  }
  const ReadSeen data = bench.mem.find_read(2, first.llr_addr + first.e - 1, 1, doorbell);
  if (data.returned) anchors.first_data = data.r_cycle - doorbell;
  int found = 0;
  for (size_t k = takes; k < bench.takes.size() && found < 2; k++)
    if (addrs.count(bench.takes[k].llr_addr)) anchors.start[found++] = bench.takes[k].cycle - doorbell;
  return anchors;
}

struct AbortPoint {
  const char* stage;
  int         anchor;   // 0 first AR, 1 last R beat of candidate 0, 2 and 3 decode starts
  int         offset;
};

// Around the last R beat of candidate 0 its own recovery, the copies of its
// other sizes (N / 16 = 32 cycles each) and the slot fills run.
const AbortPoint kAbortPoints[] = {
    {"dispatched, read not yet issued", 0, -3},
    {"dispatched, read issued", 0, 4},
    {"dispatched, data returning", 1, -6},
    {"source recovering", 1, 2},
    {"copying", 1, 12},
    {"copying", 1, 24},
    {"copying", 1, 40},
    {"copying or loading", 1, 56},
    {"loading", 1, 72},
    {"loading", 1, 96},
    {"loaded beside a decode", 2, -2},
    {"decoding", 2, 1},
    {"decoding", 2, 30},
    {"decoding, second job loaded", 3, -1},
    {"decoding, second job started", 3, 5},
    {"decoding, later jobs waiting", 3, 400},
};

}  // namespace

SHM_TEST(share_abort, 2000000) {
  Rng rng(bench.seed + 9200);
  // Every channel ready and a fixed read latency, so that a pass repeats the
  // timing of the reference pass to within a few cycles.
  bench.mem.cfg = AxiMemConfig{100, 100, 100, 100, 100, 30, 30, 0, true, 32};
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 4, 6);
  bench.wr(reg::kIrqEnable, 4);
  Layout layout;

  // reference pass
  const shm::SearchDesc base      = abort_set(bench, layout, rng, nullptr);
  const shm::PbchDesc   pbch      = clean_pbch(bench, layout, rng);
  const shm::PbchDesc   bystander = clean_pbch(bench, layout, rng);
  sw.post(1, fresh_pbch(pbch, layout, rng).bytes(), false);
  const shm::SearchDesc reference = fresh_set(base, layout, rng);
  sw.post_search(reference, false);
  const size_t   reads    = bench.mem.reads.size();
  const size_t   takes    = bench.takes.size();
  const uint64_t doorbell = ring_doorbells(bench, sw);
  sw.run_until_done(400000, 32);
  const Anchors anchors = find_anchors(bench, reference, reads, takes, doorbell);
  std::printf("  reference: first LLR AR %llu, candidate 0 returned %llu, starts %llu and %llu cycles from the"
              " doorbell\n",
              static_cast<unsigned long long>(anchors.first_ar), static_cast<unsigned long long>(anchors.first_data),
              static_cast<unsigned long long>(anchors.start[0]), static_cast<unsigned long long>(anchors.start[1]));
  if (!anchors.first_ar || !anchors.first_data || !anchors.start[0])
    bench.fail("reference pass", "abort set without an abort", "an LLR read, its data and a decode start",
               "missing");
  const uint64_t at[4] = {anchors.first_ar, anchors.first_data, anchors.start[0],
                          anchors.start[1] ? anchors.start[1] : anchors.start[0] + 200};

  int      own = 0, aborted = 0;
  uint64_t lead = 2;
  for (const AbortPoint& point : kAbortPoints) {
    bench.step(200);
    sw.service();
    sw.post(1, fresh_pbch(pbch, layout, rng).bytes(), false);
    const shm::SearchDesc desc = fresh_set(base, layout, rng);
    sw.post_search(desc, false);
    const size_t   from   = bench.mem.reads.size();
    const uint64_t bell   = ring_doorbells(bench, sw);
    const int64_t  target = static_cast<int64_t>(bell + at[point.anchor]) + point.offset - static_cast<int64_t>(lead);
    while (static_cast<int64_t>(bench.cycle) < target) bench.step();
    const uint64_t issued = bench.cycle;
    const Abort    abort  = start_abort(bench, sw, 0);
    lead                  = abort.cycle - issued;

    // the PBCH ring goes on during the abort
    sw.post(1, fresh_pbch(bystander, layout, rng).bytes());
    char what[160];
    std::snprintf(what, sizeof what, "ABORT of ring 0 %lld cycles from anchor %d (%s)",
                  static_cast<long long>(abort.cycle) - static_cast<long long>(bell + at[point.anchor]), point.anchor,
                  point.stage);
    finish_abort(bench, sw, abort, what);
    sw.run_until_done(400000, 32);

    const shm::CplRecord*  record  = find_record(sw, 0, desc.cookie);
    const shm::JobOutcome* outcome = find_set(sw, desc.cookie);
    const bool             whole   = record && record->status != shm::kStAborted;
    own += whole;
    aborted += !whole;
    if (outcome) check_llr_reads(bench, llr_jobs(*outcome, whole), from, what);
    std::printf("  %-72s set %s\n", what, whole ? "completed with its own status" : "ABORTED");
  }
  std::printf("  %d aborts, %d sets completed with their own status, %d ABORTED records checked\n",
              static_cast<int>(sizeof kAbortPoints / sizeof kAbortPoints[0]), own, sw.aborted_records);
  if (!aborted) bench.fail("abort with sharing jobs in flight", "every pass", "ABORTED records", "none");

  // the restarted ring decodes sharing jobs again
  std::vector<HiddenDci> hidden;
  const shm::SearchDesc  after = abort_set(bench, layout, rng, &hidden);
  const size_t           from  = bench.mem.reads.size();
  sw.post_search(after);
  sw.post(1, clean_pbch(bench, layout, rng).bytes());
  sw.run_until_done(400000, 32);
  const shm::JobOutcome* outcome = find_set(sw, after.cookie);
  if (!outcome) bench.fail("search set after the aborts", "abort set", "one record", "none");
  else {
    check_hidden_found(bench, *outcome, hidden);
    check_llr_reads(bench, llr_jobs(*outcome), from, "search set after the aborts");
  }
  sw.check_end();
}

// =============================================================================
// PBCH job and search candidate on one LLR address
// =============================================================================

namespace {

struct RingCase {
  const char* name;
  bool        pbch_first;
  bool        held;        // LLR data held back, so that both jobs wait with their reads
  int         pbch_jobs;
  uint8_t     mask;        // sizes of the candidate on the PBCH bytes
  int         prio1;       // PRIO of ring 1
};

const RingCase kRingCases[] = {
    {"PBCH posted first", true, false, 1, 0x3, 0},
    {"set posted first", false, false, 1, 0x3, 0},
    {"data held, PBCH first", true, true, 1, 0xF, 0},
    {"data held, set first", false, true, 1, 0x1, 0},
    {"two PBCH jobs, ring 1 above ring 0", true, true, 2, 0xF, 3},
    {"two PBCH jobs, random bus", false, false, 2, 0x7, 0},
};

}  // namespace

SHM_TEST(share_rings, 1000000) {
  Rng rng(bench.seed + 9300);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  int index = 0;
  for (const RingCase& plan : kRingCases) {
    bench.mem.cfg = index == 5 ? random_bus(rng) : AxiMemConfig{};
    sw.rings[1].prio = plan.prio1;
    bench.wr(reg::ring(1, reg::kRingCtrl), 1u | (uint32_t(plan.prio1) << 4));

    // the PBCH bytes, then a set with one candidate on them among others
    const uint32_t      lo   = layout.llrs.take(0);
    const uint32_t      addr = layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
    const shm::PbchDesc pbch = pbch_at(bench, layout, rng, addr);
    std::vector<shm::PbchDesc> pbchs = {pbch};
    if (plan.pbch_jobs > 1) {
      shm::PbchDesc again = pbch;
      again.cookie        = static_cast<uint32_t>(rng.next());
      again.result_addr   = layout.hits.take(2 * shm::kPbchBytes);
      pbchs.push_back(again);
    }

    SetBuilder set(bench, layout, rng);
    const uint8_t sizes[4] = {20, 39, 60, 100};
    for (int s = 0; s < 4; s++) set.desc.size_a[s] = sizes[s];
    set.desc.metric_limit = kMetricLimit;
    set_rntis(set.desc, rng, 2);
    set.add_dci(static_cast<int>(rng.below(2)), 0, 432, 99.0, 0x3);
    const int on_pbch = set.add_at(addr, shm::kPbchE, plan.mask);
    set.add_dci(2, 1, 864, 99.0, 0xF);
    const shm::SearchDesc desc = set.finish(16);
    const uint32_t        hi   = layout.llrs.take(0);

    const size_t from = bench.mem.reads.size();
    const int    hold = plan.held ? bench.mem.stall_reads(lo, hi, 2) : -1;
    if (!plan.pbch_first) sw.post_search(desc);
    for (const auto& job : pbchs) sw.post(1, job.bytes());
    if (plan.pbch_first) sw.post_search(desc);
    if (hold >= 0) {
      bench.step(2500);
      bench.mem.release_stall(hold);
    }
    sw.run_until_done(600000, 32);

    char what[128];
    std::snprintf(what, sizeof what, "%s, candidate %d of sizes 0x%x on the PBCH bytes at %s", plan.name, on_pbch,
                  plan.mask, hex32(addr).c_str());
    const shm::JobOutcome* outcome = find_set(sw, desc.cookie);
    if (!outcome) {
      bench.fail("search set completion", what, "one record", "none");
      continue;
    }
    check_hidden_found(bench, *outcome, set.hidden);
    int on_address = 0;
    for (const auto& job : outcome->jobs) on_address += job.cand == on_pbch && job.decoded;
    bench.check_eq("jobs of the candidate on the PBCH bytes decoded by the model",
                   static_cast<uint64_t>(__builtin_popcount(plan.mask)), static_cast<uint64_t>(on_address), what);
    for (const auto& job : pbchs) {
      const shm::CplRecord* record = find_record(sw, 1, job.cookie);
      if (!record || record->status != shm::kStOk)
        bench.fail("PBCH job on the candidate's bytes", what, "completed OK", record ? record->str() : "no record");
    }

    // Jobs of different rings never share, so the first beat is read at
    // least once for the set and once for the PBCH jobs.
    std::vector<LlrJob> needed = llr_jobs(*outcome);
    for (const auto& job : pbchs) needed.push_back(pbch_llr_job(job));
    const LlrReads count = check_llr_reads(bench, needed, from, what);
    int            reads = 0;
    for (size_t i = from; i < bench.mem.reads.size(); i++)
      reads += bench.mem.reads[i].id == 2 && (bench.mem.reads[i].addr & ~15u) == (addr & ~15u);
    if (reads < 2)
      bench.fail("reads of the PBCH bytes", what, "at least 2, one for each ring", std::to_string(reads));
    std::printf("  %s: %d reads of the shared bytes, %d LLR reads for %d jobs\n", what, reads, count.reads,
                count.jobs);
    index++;
  }
  sw.check_end();
}

}  // namespace shm_tb
