// =============================================================================
// shm_tests_feed.cpp
// Decode dispatch order and descriptor reads after a write
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

#include "shm_test.h"

namespace shm_tb {

namespace {

// =============================================================================
// First LLR reads against the expansion
// =============================================================================

struct FeedJob {
  int      order     = 0;       // expansion index within the set
  int      cand      = 0;
  int      size      = 0;
  int      n         = 0;
  uint32_t beat      = 0;       // first LLR beat
  int      share     = 0;       // class of equal LLR address, E, N and mode
  bool     must_read = false;   // decoded, so its LLRs were read or copied
  int      read      = -1;      // position of its first LLR AR in the log
  int      source    = -1;      // the same for the read whose LLRs it copied
};

struct ReadGroup {
  std::vector<int> jobs;    // indices into the job list, expansion order
  std::vector<int> reads;   // log positions, in AR order
};

struct OrderCheck {
  std::vector<FeedJob> jobs;
  int                  reordered  = 0;   // pairs read against expansion order
  int                  dispatched = 0;
  int                  shared     = 0;   // dispatched without a read
};

std::string job_text(const FeedJob& job) {
  return "job " + std::to_string(job.order) + " (candidate " + std::to_string(job.cand) + " size " +
         std::to_string(job.size) + " N " + std::to_string(job.n) + ")";
}

// A job without a read of its own shares the LLRs of the last earlier job of
// its class that read. Jobs of equal N are dispatched in expansion order, and
// a class holds a buffer from that read on, so no later job of it reads while
// the earlier source is held.
void find_sources(std::vector<FeedJob>& jobs) {
  for (size_t j = 0; j < jobs.size(); j++) {
    jobs[j].source = -1;
    if (jobs[j].read >= 0) continue;
    for (size_t k = 0; k < j; k++)
      if (jobs[k].share == jobs[j].share && jobs[k].read >= 0) jobs[j].source = jobs[k].read;
  }
}

// Pairs a before b in expansion order with N_a >= N_b where b was read but a
// was not read ahead of it. The largest-N rule allows none of them. A job
// that shares is dispatched after its source, so its source's read stands in.
int order_violations(const std::vector<FeedJob>& jobs, std::vector<std::pair<int, int>>* pairs = nullptr) {
  int count = 0;
  for (size_t b = 0; b < jobs.size(); b++) {
    if (jobs[b].read < 0) continue;
    for (size_t a = 0; a < b; a++) {
      if (jobs[a].n < jobs[b].n) continue;
      const int read = jobs[a].read >= 0 ? jobs[a].read : jobs[a].source;
      if (read >= 0 && read < jobs[b].read) continue;
      count++;
      if (pairs) pairs->push_back({static_cast<int>(a), static_cast<int>(b)});
    }
  }
  return count;
}

// Jobs that share a first beat (the sizes of one candidate, or one address
// with two E values) cannot be told apart on the bus. Every assignment of a
// group's reads to some of its jobs is tried, and the one with the fewest
// violations is kept. A job left without a read must have a source.
class Assigner {
 public:
  Assigner(std::vector<FeedJob>& jobs, std::vector<ReadGroup>& groups) : jobs_(jobs), groups_(groups) {}

  int run() {
    best_ = -1;
    search(0);
    if (best_ >= 0) jobs_ = best_jobs_;
    return best_;
  }

 private:
  void search(size_t g) {
    if (best_ == 0 || tries_ > 200000) return;
    if (g == groups_.size()) {
      tries_++;
      find_sources(jobs_);
      bool usable = true;
      for (const FeedJob& job : jobs_) usable &= !job.must_read || job.read >= 0 || job.source >= 0;
      if (!usable) return;
      const int count = order_violations(jobs_);
      if (best_ < 0 || count < best_) {
        best_      = count;
        best_jobs_ = jobs_;
      }
      return;
    }
    ReadGroup&       group = groups_[g];
    std::vector<int> perm  = group.jobs;
    std::sort(perm.begin(), perm.end());
    do {
      for (size_t k = 0; k < perm.size(); k++) jobs_[perm[k]].read = k < group.reads.size() ? group.reads[k] : -1;
      search(g + 1);
    } while (std::next_permutation(perm.begin(), perm.end()) && best_ != 0);
  }

  std::vector<FeedJob>&   jobs_;
  std::vector<ReadGroup>& groups_;
  std::vector<FeedJob>    best_jobs_;
  int                     best_  = -1;
  long                    tries_ = 0;
};

// Matches the first LLR AR of each job of a finished set from log position
// `from` on and checks the dispatch order. Jobs after an LLR error may or may
// not have been dispatched.
OrderCheck check_dispatch(Bench& bench, const shm::JobOutcome& outcome, size_t from, const std::string& what) {
  OrderCheck check;
  int        failing = -1;
  for (size_t i = 0; i < outcome.jobs.size() && failing < 0; i++)
    if (outcome.jobs[i].llr_err) failing = static_cast<int>(i);

  std::set<uint32_t> unread_beats;
  std::map<std::tuple<uint32_t, int, int, int>, int> share_of;
  for (size_t i = 0; i < outcome.jobs.size(); i++) {
    const shm::ExpandedJob& expanded = outcome.jobs[i];
    if (expanded.skipped) unread_beats.insert(expanded.llr_addr & ~15u);
    if (expanded.skipped || expanded.dup_of >= 0) continue;
    const int           k        = std::max(expanded.a, shm::kPadMin) + shm::kCrcBits;
    const shm::Geometry geometry = shm::geometry(k, expanded.e);
    FeedJob             job;
    job.order     = static_cast<int>(i);
    job.cand      = expanded.cand;
    job.size      = expanded.size;
    job.n         = geometry.N;
    job.beat      = expanded.llr_addr & ~15u;
    job.must_read = failing < 0 || static_cast<int>(i) <= failing;
    const auto key = std::make_tuple(expanded.llr_addr, expanded.e, geometry.N, static_cast<int>(geometry.mode));
    job.share      = share_of.emplace(key, static_cast<int>(share_of.size())).first->second;
    check.jobs.push_back(job);
  }

  // every ID 2 burst that starts on a job's first beat
  std::map<uint32_t, ReadGroup> by_beat;
  for (size_t j = 0; j < check.jobs.size(); j++) {
    by_beat[check.jobs[j].beat].jobs.push_back(static_cast<int>(j));
    unread_beats.erase(check.jobs[j].beat);
  }
  for (size_t i = from; i < bench.mem.reads.size(); i++) {
    const ReadLog& read = bench.mem.reads[i];
    if (read.id != 2) continue;
    auto group = by_beat.find(read.addr & ~15u);
    if (group != by_beat.end()) group->second.reads.push_back(static_cast<int>(i));
    if (unread_beats.count(read.addr & ~15u))
      bench.fail("LLR read of a skipped job", what, "no read", "AR " + std::to_string(i) + " at " + hex32(read.addr));
  }

  // at most one read for each job, at least one for each class that must read
  std::vector<ReadGroup> groups;
  for (auto& entry : by_beat) {
    ReadGroup&    group = entry.second;
    std::set<int> must;
    for (int j : group.jobs)
      if (check.jobs[j].must_read) must.insert(check.jobs[j].share);
    if (group.reads.size() > group.jobs.size()) {
      bench.fail("LLR read twice for one size", what,
                 "at most " + std::to_string(group.jobs.size()) + " first bursts at " + hex32(entry.first),
                 std::to_string(group.reads.size()));
      group.reads.resize(group.jobs.size());
    }
    if (group.reads.size() < must.size()) {
      bench.fail("decoded job without an LLR read of its class", what,
                 "at least " + std::to_string(must.size()) + " first bursts at " + hex32(entry.first),
                 std::to_string(group.reads.size()));
      for (int j : group.jobs) check.jobs[j].must_read = false;
    }
    groups.push_back(group);
  }

  Assigner assigner(check.jobs, groups);
  const int violations = assigner.run();
  if (violations < 0) bench.fail("LLR reads matched to the jobs", what, "a source for every job without a read",
                                 "no assignment of the reads gives one");
  if (violations > 0) {
    std::vector<std::pair<int, int>> pairs;
    order_violations(check.jobs, &pairs);
    for (size_t p = 0; p < pairs.size() && p < 3; p++) {
      const FeedJob& a = check.jobs[pairs[p].first];
      const FeedJob& b = check.jobs[pairs[p].second];
      bench.fail("largest-N dispatch order", what,
                 job_text(a) + " read before " + job_text(b),
                 a.read >= 0   ? "AR " + std::to_string(a.read) + " after AR " + std::to_string(b.read)
                 : a.source >= 0 ? "the first shares AR " + std::to_string(a.source) + ", after AR " +
                                       std::to_string(b.read)
                                 : "no read of the first, second at AR " + std::to_string(b.read));
    }
  }

  for (size_t b = 0; b < check.jobs.size(); b++) {
    check.shared += check.jobs[b].read < 0 && check.jobs[b].source >= 0;
    if (check.jobs[b].read < 0) continue;
    check.dispatched++;
    for (size_t a = 0; a < b; a++) check.reordered += check.jobs[a].read > check.jobs[b].read;
  }
  return check;
}

const shm::JobOutcome* find_set(const Software& sw, uint32_t cookie) {
  for (auto it = sw.done_jobs.rbegin(); it != sw.done_jobs.rend(); ++it)
    if (it->type == shm::kDescSearch && it->cpl.cookie == cookie) return &*it;
  return nullptr;
}

struct EngineCounts {
  uint64_t jobs  = 0;
  uint64_t early = 0;
};

EngineCounts engine_counts(Bench& bench) {
  EngineCounts counts;
  for (int e = 0; e < bench.engines; e++) {
    counts.jobs += bench.rd(reg::eng(e, reg::kEngJobs));
    counts.early += bench.rd(reg::eng(e, reg::kEngEarly));
  }
  return counts;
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
// Set plans
// =============================================================================

enum class Kind { Noise, Dci, Skip, Dup, ShortE, Fail };

struct Slot {
  int  e;
  Kind kind;
  int  size = 0;
  int  mask = 0x1;
};

struct BuiltSet {
  shm::SearchDesc        desc;
  std::vector<HiddenDci> clean;   // noiseless, so the model finds them
  int                    failing = -1;
};

// E of 108 to 432 gives N 128 to 512 for A of 40 (K 64) and 60 (K 84). At E
// 140 the two sizes differ, N 128 for A 40 and N 256 for A 60.
BuiltSet build_set(Bench& bench, Layout& layout, Rng& rng, const std::vector<Slot>& slots, int list_code) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code    = list_code;
  set.desc.size_a[0]    = 40;
  set.desc.size_a[1]    = 60;
  set.desc.rnti_en      = 0x3;
  set.desc.rnti[1]      = static_cast<uint16_t>(rng.next());
  set.desc.metric_limit = kMetricLimit;

  BuiltSet built;
  for (const Slot& slot : slots) {
    const uint8_t mask = static_cast<uint8_t>(slot.mask);
    switch (slot.kind) {
      case Kind::Dci: {
        const bool clean = rng.below(2);
        set.add_dci(slot.size, static_cast<int>(rng.below(2)), slot.e, clean ? 99.0 : 3.0, mask);
        if (clean) built.clean.push_back(set.hidden.back());
        break;
      }
      case Kind::Skip: set.add_noise(rng.below(2) ? 50 : 20, mask); break;
      case Kind::Dup:
        if (set.cands.empty()) set.add_noise(slot.e, mask);
        else {
          const shm::Candidate& earlier = set.cands[rng.below(static_cast<uint32_t>(set.cands.size()))];
          set.add_at(earlier.llr_addr, earlier.e, mask);
        }
        break;
      case Kind::ShortE:
        if (set.cands.empty() || set.cands.back().e <= 108) set.add_noise(slot.e, mask);
        else set.add_at(set.cands.back().llr_addr, 108, mask);
        break;
      case Kind::Fail: {
        const int cand = slot.size < 0 ? set.add_noise(slot.e, mask)
                                       : set.add_dci(slot.size, 0, slot.e, 99.0, mask);
        const uint32_t at = set.cands[cand].llr_addr + static_cast<uint32_t>(rng.below(slot.e));
        bench.mem.add_error(at, at + 1, rng.below(2) ? 2 : 3, true, false);
        if (built.failing < 0) built.failing = cand;
        if (slot.size >= 0) set.hidden.pop_back();
        break;
      }
      default: set.add_noise(slot.e, mask); break;
    }
  }
  built.desc = set.finish(static_cast<uint16_t>(2 * slots.size()));
  return built;
}

const int kLevels[5] = {108, 140, 216, 280, 432};

std::vector<Slot> random_slots(Rng& rng, int count, int order) {
  std::vector<Slot> slots;
  for (int c = 0; c < count; c++) {
    Slot slot{kLevels[rng.below(5)], Kind::Noise};
    slot.mask = static_cast<int>(1 + rng.below(3));
    const uint32_t pick = rng.below(10);
    if (pick < 3) {
      slot.kind = Kind::Dci;
      slot.size = slot.mask == 0x2 ? 1 : 0;
    } else if (pick == 3) {
      slot.kind = Kind::Skip;
    } else if (pick == 4) {
      slot.kind = Kind::Dup;
    } else if (pick == 5) {
      slot.kind = Kind::ShortE;
    }
    slots.push_back(slot);
  }

  // orders by E, which sets N for both sizes apart from E 140
  auto by_e = [](const Slot& x, const Slot& y) { return x.e < y.e; };
  if (order == 0) std::stable_sort(slots.begin(), slots.end(), by_e);
  if (order == 1) std::stable_sort(slots.rbegin(), slots.rend(), by_e);
  if (order == 3) {
    std::stable_sort(slots.begin(), slots.end(), by_e);
    std::vector<Slot> mixed;
    for (size_t lo = 0, hi = slots.size(); lo < hi;) {
      mixed.push_back(slots[lo++]);
      if (lo < hi) mixed.push_back(slots[--hi]);
    }
    slots = mixed;
  }

  // duplicates and shorter reads refer back, so none leads
  if (!slots.empty() && (slots[0].kind == Kind::Dup || slots[0].kind == Kind::ShortE)) slots[0].kind = Kind::Noise;
  return slots;
}

// The set's LLR data is held back for 3,000 cycles, so that every LLR buffer is
// taken and later jobs are expanded and wait behind them. Which of those go
// first after the release is free at the ports, so the order rule is checked
// and the order itself is reported.
void held_feed(Bench& bench, Software& sw, Layout& layout, Rng& rng, const std::vector<int>& waiting,
               const std::string& what) {
  std::vector<Slot> slots(6, Slot{108, Kind::Noise});
  for (int e : waiting) slots.push_back({e, Kind::Noise});
  for (int c = 0; c < 6; c++) slots.push_back({108, Kind::Noise});

  const uint32_t lo  = layout.llrs.take(0);
  const BuiltSet set = build_set(bench, layout, rng, slots, 1);
  const uint32_t hi  = layout.llrs.take(0);
  std::vector<uint32_t> starts;
  for (int c = 0; c < set.desc.cand_count; c++) {
    uint8_t raw[shm::kCandBytes];
    bench.mem.read_block(set.desc.cand_addr + shm::kCandBytes * c, raw, sizeof raw);
    starts.push_back(shm::Candidate::parse(raw).llr_addr & ~15u);
  }
  auto first_reads = [&](size_t from) {
    std::vector<int> cands;
    for (size_t i = from; i < bench.mem.reads.size(); i++) {
      const ReadLog& read = bench.mem.reads[i];
      if (read.id != 2 || read.addr < lo || read.addr >= hi) continue;
      const auto hit = std::find(starts.begin(), starts.end(), read.addr & ~15u);
      if (hit != starts.end()) cands.push_back(static_cast<int>(hit - starts.begin()));
    }
    return cands;
  };

  const int    stall = bench.mem.stall_reads(lo, hi, 2);
  const size_t from  = bench.mem.reads.size();
  sw.post_search(set.desc);
  bench.step(3000);
  const size_t held = first_reads(from).size();
  bench.mem.release_stall(stall);
  sw.run_until_done(400000, 32);

  const std::vector<int> order = first_reads(from);
  std::string            text;
  for (size_t k = held; k < order.size() && k < held + 4; k++)
    text += " " + std::to_string(order[k]) + " (N " +
            std::to_string(shm::geometry(40 + shm::kCrcBits, slots[order[k]].e).N) + ")";
  std::printf("  %s: %zu LLR reads with data held, then candidates%s\n", what.c_str(), held, text.c_str());
  const shm::JobOutcome* outcome = find_set(sw, set.desc.cookie);
  if (outcome) check_dispatch(bench, *outcome, from, what);
}

}  // namespace

// =============================================================================
// Largest-N dispatch order
// =============================================================================

SHM_TEST(dispatch_order, 20000000) {
  Rng rng(bench.seed + 7000);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  // N 512 and N 256 behind N 128, then N 512 behind a tie at N 256
  held_feed(bench, sw, layout, rng, {108, 432, 216, 108}, "N 128, 512, 256 and 128 waiting");
  held_feed(bench, sw, layout, rng, {216, 108, 432, 216}, "N 256, 128, 512 and 256 waiting");

  const char* order_names[4] = {"N ascending", "N descending", "random", "N alternating"};
  int reordered = 0, dispatched = 0, shared = 0;
  for (int round = 0; round < 8; round++) {
    bench.mem.cfg = random_bus(rng);
    const int order = round % 4;

    std::vector<BuiltSet> sets;
    for (int s = 0; s < 2; s++) {
      const int count = s == 0 ? 14 + static_cast<int>(rng.below(9)) : 4 + static_cast<int>(rng.below(5));
      sets.push_back(build_set(bench, layout, rng, random_slots(rng, count, order), 1 + static_cast<int>(rng.below(3))));
    }
    const size_t from = bench.mem.reads.size();
    for (const auto& set : sets) sw.post_search(set.desc);
    sw.run_until_done(3000000, 32);

    for (size_t s = 0; s < sets.size(); s++) {
      char what[96];
      std::snprintf(what, sizeof what, "round %d, %s, set %zu of %d candidates", round, order_names[order], s,
                    sets[s].desc.cand_count);
      const shm::JobOutcome* outcome = find_set(sw, sets[s].desc.cookie);
      if (!outcome) {
        bench.fail("search set completion", what, "one record", "none");
        continue;
      }
      const OrderCheck check = check_dispatch(bench, *outcome, from, what);
      check_llr_reads(bench, llr_jobs(*outcome), from, what);
      reordered += check.reordered;
      dispatched += check.dispatched;
      shared += check.shared;
      check_hidden_found(bench, *outcome, sets[s].clean);
    }
  }
  std::printf("  %d jobs read their LLRs, %d shared them, %d pairs read against expansion order\n", dispatched,
              shared, reordered);
  sw.check_end();
}

// =============================================================================
// LLR read errors with jobs dispatched out of expansion order
// =============================================================================

SHM_TEST(llr_error_order, 12000000) {
  Rng rng(bench.seed + 7100);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  // A held case keeps the set's LLR data back for 3,000 cycles, so that the
  // jobs after the first few wait together and may leave out of expansion order.
  struct Case {
    const char*       name;
    std::vector<Slot> slots;
    bool              held = false;
  };
  const Kind N = Kind::Noise, D = Kind::Dci, S = Kind::Skip, U = Kind::Dup, F = Kind::Fail;
  std::vector<Case> cases = {
      {"failing N 128 job early, larger N after",
       {{108, D}, {50, S}, {108, F, -1}, {432, D}, {432, N}, {216, D}, {432, N}, {432, D}, {216, N}}},
      {"failing N 512 job after smaller-N jobs",
       {{108, D}, {108, N}, {140, D}, {50, S}, {108, U}, {108, N}, {432, F, 0}, {108, D}, {432, D}, {216, N}}},
      {"failing first job",
       {{108, F, -1}, {432, D}, {216, D}, {432, N}}},
      {"two failing jobs, the later one of N 512",
       {{140, D}, {108, F, -1}, {108, D}, {216, N}, {432, F, -1}, {432, D}, {108, D}}},
      {"failing job of two sizes at E 140 among N 512 jobs",
       {{432, D}, {140, D, 1, 0x3}, {140, F, -1, 0x3}, {432, N}, {432, D, 0, 0x3}, {108, D, 1, 0x2}}},
      {"failing N 128 job waiting with larger N after it",
       {{108, N}, {108, N}, {108, N}, {108, N}, {108, N}, {108, D}, {108, F, -1}, {432, D}, {432, N}, {216, D},
        {108, D}},
       true},
      {"failing N 512 job waiting with smaller N before it",
       {{108, N}, {108, N}, {108, N}, {108, N}, {108, N}, {108, D}, {108, N}, {140, D}, {432, F, 0}, {108, D},
        {216, N}},
       true},
  };
  for (int extra = 0; extra < 5; extra++) {
    std::vector<Slot> slots = random_slots(rng, 8 + static_cast<int>(rng.below(6)), 2);
    const size_t      at    = rng.below(static_cast<uint32_t>(slots.size()));
    slots[at].kind          = Kind::Fail;
    slots[at].size          = rng.below(2) ? -1 : (slots[at].mask == 0x2 ? 1 : 0);
    cases.push_back({"random set", slots});
  }

  int ahead = 0, behind = 0, counted_as_read = 0;
  for (size_t index = 0; index < cases.size(); index++) {
    bench.mem.cfg = random_bus(rng);
    const Case&    plan = cases[index];
    const uint32_t lo   = layout.llrs.take(0);
    const BuiltSet set  = build_set(bench, layout, rng, plan.slots, 1 + static_cast<int>(rng.below(3)));
    const int      hold = plan.held ? bench.mem.stall_reads(lo, layout.llrs.take(0), 2) : -1;
    char what[128];
    std::snprintf(what, sizeof what, "case %zu, %s, candidate %d failing", index, plan.name, set.failing);

    const EngineCounts before = engine_counts(bench);
    const size_t       from   = bench.mem.reads.size();
    sw.post_search(set.desc);
    if (hold >= 0) {
      bench.step(3000);
      bench.mem.release_stall(hold);
    }
    sw.run_until_done(2000000, 32);
    const shm::JobOutcome* found = find_set(sw, set.desc.cookie);
    if (!found) {
      bench.fail("search set completion", what, "one record", "none");
      continue;
    }
    const shm::JobOutcome  copy    = *found;
    const shm::JobOutcome* outcome = &copy;

    // the stimulus, from the model
    bench.check_eq("status in the model", shm::kStReadErr, outcome->cpl.status, what);
    bench.check_eq("failing index in the model", static_cast<uint64_t>(set.failing), outcome->cpl.fail_idx, what);
    for (size_t h = 0; h < outcome->hits.size(); h++) {
      if (outcome->hits[h].cand >= set.failing || (h > 0 && outcome->hits[h].cand < outcome->hits[h - 1].cand))
        bench.fail("hits of the model before the failing candidate", what, "ascending candidates below " +
                   std::to_string(set.failing), outcome->hits[h].str());
    }

    const OrderCheck check = check_dispatch(bench, *outcome, from, what);
    check_llr_reads(bench, llr_jobs(*outcome), from, what);
    int failing_read = -1, failing_order = -1;
    for (const auto& job : check.jobs) {
      if (job.cand != set.failing || failing_order >= 0) continue;
      failing_read  = job.read;
      failing_order = job.order;
    }
    if (failing_read < 0) {
      bench.fail("LLR read of the failing job", what, "requested", "no read");
      continue;
    }
    for (const auto& job : check.jobs) {
      if (job.read < 0) continue;
      ahead += job.order > failing_order && job.read < failing_read;
      behind += job.order < failing_order && job.read > failing_read;
    }
    // ENG_JOBS lies between the jobs up to the failing one and every job that
    // is neither skipped nor a duplicate. The jobs before the failing one are
    // decoded as usual, and a later one counts in ENG_EARLY only if the model's
    // decode of it exits early.
    uint64_t jobs_lo = 0, early_lo = 0, early_hi = 0;
    for (const auto& job : check.jobs) {
      const shm::ExpandedJob& expanded = outcome->jobs[job.order];
      if (job.order <= failing_order) {
        jobs_lo++;
        early_lo += expanded.decoded && expanded.result.early_exit;
      } else {
        early_hi += !expanded.llr_err && model_early(bench, set.desc, expanded);
      }
    }
    early_hi += early_lo;
    const uint64_t jobs_hi = check.jobs.size();
    const uint64_t end     = bench.cycle + 40000;
    EngineCounts   after   = engine_counts(bench);
    while (after.jobs - before.jobs < jobs_lo && bench.cycle < end) {
      bench.step(500);
      after = engine_counts(bench);
    }
    bench.step(4000);
    after = engine_counts(bench);
    const uint64_t counted = after.jobs - before.jobs;
    const uint64_t early   = after.early - before.early;
    if (counted < jobs_lo || counted > jobs_hi)
      bench.fail("ENG_JOBS summed over engines", what, std::to_string(jobs_lo) + " to " + std::to_string(jobs_hi),
                 std::to_string(counted));
    if (early < early_lo || early > early_hi)
      bench.fail("ENG_EARLY summed over engines", what, std::to_string(early_lo) + " to " + std::to_string(early_hi),
                 std::to_string(early));
    counted_as_read += counted == static_cast<uint64_t>(check.dispatched + check.shared);

    std::printf("  %s: %d hits, %d skipped, %d of %zu jobs read, %d shared\n", what, outcome->cpl.count,
                outcome->cpl.skipped, check.dispatched, check.jobs.size(), check.shared);
  }
  std::printf("  %d later jobs read ahead of a failing job, %d earlier jobs read after it\n", ahead, behind);
  std::printf("  ENG_JOBS equal to the jobs read or shared in %d of %zu sets\n", counted_as_read, cases.size());
  sw.check_end();
}

// =============================================================================
// Descriptor reads after ABORT, RING_CTRL.EN clear and CTRL.EN clear
// =============================================================================

namespace {

enum class Stop { Abort, RingEnable, BlockEnable };

const char* stop_name(Stop stop) {
  switch (stop) {
    case Stop::Abort: return "RING_CTRL.ABORT";
    case Stop::RingEnable: return "RING_CTRL.EN clear";
    default: return "CTRL.EN clear";
  }
}

struct Posted {
  int      ring;
  uint16_t index;
  uint64_t cycle;
};

struct StopTally {
  int held_ar   = 0;   // raised by the cycle after the write, taken later
  int in_flight = 0;   // raised by then, data back after the write
  int returned  = 0;   // data back before the write
  int unread    = 0;   // not raised by then
  int same      = 0;   // last beat in the cycle of the write
  int late      = 0;   // ARs raised after the cycle after the write
};

uint32_t slot_addr(const Software& sw, int ring, uint16_t index) {
  return sw.rings[ring].base + shm::kDescBytes * (index & ((1u << sw.rings[ring].size_log) - 1));
}

bool in_ring(const Software& sw, int ring, const ReadLog& read) {
  const uint32_t lo = sw.rings[ring].base;
  return read.id == 0 && read.addr >= lo && read.addr < lo + (shm::kDescBytes << sw.rings[ring].size_log);
}

// descriptor ARs of `ring` raised after `limit` and no later than `until`
int late_reads(Bench& bench, const Software& sw, int ring, size_t from, uint64_t limit, uint64_t until,
               const std::string& what) {
  int late = 0;
  for (size_t i = from; i < bench.mem.reads.size(); i++) {
    const ReadLog& read = bench.mem.reads[i];
    if (!in_ring(sw, ring, read) || read.ar_valid_cycle <= limit || read.ar_valid_cycle > until) continue;
    if (!late++)
      bench.fail("descriptor AR raised after the write", what,
                 "no AR of ring " + std::to_string(ring) + " raised after cycle " + std::to_string(limit),
                 "AR at " + hex32(read.addr) + " raised in cycle " + std::to_string(read.ar_valid_cycle) +
                     ", taken in " + std::to_string(read.ar_cycle));
  }
  return late;
}

// waits until every posted descriptor of `ring` has completed
void drain_ring(Bench& bench, Software& sw, int ring, const std::string& after) {
  const uint64_t end = bench.cycle + 50000;
  while (sw.completed[ring] != sw.prod[ring]) {
    if (bench.cycle > end)
      throw Hang("ring " + std::to_string(ring) + " completed to " + std::to_string(sw.completed[ring]) + " of " +
                 std::to_string(sw.prod[ring]) + " after " + after);
    bench.step(16);
    sw.service();
  }
}

// COOKIE_VALID from the read log, every open index once and in ring order
void check_abort_cookies(Bench& bench, const Software& sw, const std::vector<Posted>& posts, int ring,
                         uint16_t open_from, size_t seen_from, uint64_t accept, const std::string& what) {
  uint16_t expected = open_from;
  for (size_t k = seen_from; k < sw.seen.size(); k++) {
    const shm::CplRecord& rec = sw.seen[k];
    if (rec.ring != ring) continue;
    if (rec.index != expected) {
      bench.fail("aborted ring out of order", what, "index " + std::to_string(expected), rec.str());
      return;
    }
    expected++;

    const Posted* post = nullptr;
    for (const Posted& p : posts)
      if (p.ring == ring && p.index == rec.index) post = &p;
    if (!post) continue;
    const ReadSeen read   = bench.mem.find_read(0, slot_addr(sw, ring, rec.index), shm::kDescBytes, post->cycle);
    const bool     before = read.returned && !read.error && read.r_cycle < accept;
    const bool     same   = read.returned && !read.error && read.r_cycle == accept;
    const bool     own    = rec.cookie_valid && (rec.status == shm::kStOk || rec.status == shm::kStAborted);
    const bool     none   = !rec.cookie_valid && rec.cookie == 0 && rec.status == shm::kStAborted;
    if (before ? own : same ? own || none : none) continue;

    char stimulus[360];
    std::snprintf(stimulus, sizeof stimulus, "%s, descriptor %u: AR raised %llu, taken %llu, last beat %s%llu",
                  what.c_str(), rec.index, static_cast<unsigned long long>(read.ar_valid_cycle),
                  static_cast<unsigned long long>(read.ar_cycle), read.returned ? "" : "none ",
                  static_cast<unsigned long long>(read.r_cycle));
    bench.fail("completion under abort", stimulus,
               before ? "its cookie with COOKIE_VALID 1" : "ABORTED with COOKIE_VALID 0", rec.str());
  }
  if (expected != sw.rung[ring])
    bench.fail("records of the aborted ring", what, "indices up to " + std::to_string(sw.rung[ring] - 1),
               "up to " + std::to_string(expected - 1));
}

}  // namespace

SHM_TEST(desc_read_after_write, 30000000) {
  Rng rng(bench.seed + 7200);
  bench.reset();
  bench.lite.b_ready_pct = 100;
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  StopTally   tally[3];
  int         cases    = 0;
  std::string last[shm::kRings];
  const Stop  stops[3] = {Stop::Abort, Stop::RingEnable, Stop::BlockEnable};
  for (int traffic = 0; traffic < 2; traffic++) {
    for (int kind = 0; kind < 3; kind++) {
      for (int offset = 0; offset <= 40; offset++) {
        const Stop stop  = stops[kind];
        const int  ring  = 1 + (offset + kind) % 3;
        const int  other = 1 + ring % 3;
        const int  stall = (offset + traffic) % 3;
        drain_ring(bench, sw, ring, last[ring].empty() ? "set-up" : last[ring]);

        const size_t        from      = bench.mem.reads.size();
        const size_t        seen_from = sw.seen.size();
        uint16_t            first[shm::kRings];
        std::vector<Posted> posts;
        for (int r = 0; r < shm::kRings; r++) first[r] = sw.prod[r];

        // other rings' traffic, rung at once
        if (traffic) {
          if (static_cast<uint16_t>(sw.prod[0] - sw.completed[0]) < 8) {
            SetBuilder set(bench, layout, rng);
            set.desc.list_code = 1;
            for (int c = 0; c < 2; c++) set.add_dci(0, 0, 432, 99.0, 0x1);
            const uint64_t cycle = bench.cycle;
            posts.push_back({0, sw.post_search(set.finish(4)), cycle});
          }
          for (int i = 0; i < 3 && static_cast<uint16_t>(sw.prod[other] - sw.completed[other]) < 12; i++) {
            const uint64_t cycle = bench.cycle;
            posts.push_back({other, sw.post(other, shm::simple_desc(shm::kDescNop, 0xB000u + i)), cycle});
          }
        }

        // ring under test, rung with the stop write queued behind
        const int count = 3 + static_cast<int>(rng.below(3));
        for (int i = 0; i < count; i++) {
          const uint64_t cycle  = bench.cycle;
          const uint32_t cookie = 0xA000u + 0x100u * ring + i;
          posts.push_back({ring, sw.post(ring, shm::simple_desc(shm::kDescNop, cookie), false), cycle});
        }
        if (stall == 1) bench.mem.close_ar(bench.cycle, bench.cycle + offset + 12);
        if (stall == 2) bench.mem.close_ar(bench.cycle + offset, bench.cycle + offset + 40);
        auto bell     = bench.lite.write(reg::ring(ring, reg::kRingProd), sw.prod[ring]);
        sw.rung[ring] = sw.prod[ring];
        bench.step(offset);

        const uint32_t ctrl  = 0x1u | (uint32_t(sw.rings[ring].prio & 3) << 4);
        const uint32_t addr  = stop == Stop::BlockEnable ? reg::kCtrl : reg::ring(ring, reg::kRingCtrl);
        uint32_t       value = 0;
        if (stop == Stop::Abort) value = ctrl | 0x100u;
        if (stop == Stop::RingEnable) value = ctrl & ~1u;
        auto write = bench.lite.write(addr, value);
        bench.wait_op(write, stop_name(stop));
        bench.wait_op(bell, "RING_PROD");
        const uint64_t accept = write->accept_cycle;
        cases++;

        char what[200];
        std::snprintf(what, sizeof what,
                      "%s of ring %d accepted in cycle %llu, %llu after the doorbell, other rings %s, %s",
                      stop_name(stop), ring, static_cast<unsigned long long>(accept),
                      static_cast<unsigned long long>(accept - bell->accept_cycle),
                      traffic ? "busy" : "idle",
                      stall == 0 ? "random AR stalls" : stall == 1 ? "AR closed from the doorbell" : "AR closed at the write");

        last[ring] = what;
        if (stop == Stop::Abort) {
          sw.abort_started(ring, accept);
          finish_abort(bench, sw, Abort{ring, accept, sw.rung[ring]}, what);
          tally[kind].late += late_reads(bench, sw, ring, from, accept + 1, bench.cycle, what);
          check_abort_cookies(bench, sw, posts, ring, first[ring], seen_from, accept, what);
        } else {
          // reads raised by then return, with AR open again
          bench.mem.close_ar(0, 0);
          const uint64_t settle = bench.cycle + (stall ? 700 : 500);
          while (bench.cycle < settle) {
            bench.step(16);
            sw.service();
          }

          std::vector<int> rings = {ring};
          if (stop == Stop::BlockEnable) rings = {ring, 1 + (ring + 1) % 3, 1 + ring % 3, 0};
          for (int r : rings) {
            uint16_t fetched = 0;
            for (const Posted& post : posts) {
              if (post.ring != r) continue;
              const ReadSeen read = bench.mem.find_read(0, slot_addr(sw, r, post.index), shm::kDescBytes, post.cycle);
              fetched += read.issued && read.ar_valid_cycle <= accept + 1;
            }
            const uint16_t cons = static_cast<uint16_t>(bench.rd(reg::ring(r, reg::kRingCons)));
            const std::string on_ring = std::string(what) + ", ring " + std::to_string(r);
            if (r == ring) {
              bench.check_eq("RING_CONS after the reads raised by the cycle after the write",
                             static_cast<uint16_t>(first[r] + fetched), cons, on_ring);
              const uint64_t end = bench.cycle + 4000;
              while (static_cast<uint16_t>(sw.completed[r] - first[r]) < fetched && bench.cycle < end) {
                bench.step(16);
                sw.service();
              }
              bench.check_eq("descriptors read before the clear processed", fetched,
                             static_cast<uint16_t>(sw.completed[r] - first[r]), on_ring);
            } else if (fetched && static_cast<int16_t>(cons - first[r]) < fetched) {
              bench.fail("RING_CONS after the reads raised by the cycle after the write", on_ring,
                         "at least " + std::to_string(first[r] + fetched), std::to_string(cons));
            }
            tally[kind].late += late_reads(bench, sw, r, from, accept + 1, bench.cycle, on_ring);
          }
          bench.wr(addr, stop == Stop::BlockEnable ? 1u : ctrl);
          drain_ring(bench, sw, ring, std::string(what) + ", enabled again");
        }
        bench.mem.close_ar(0, 0);

        // the log is complete for the reads raised by the cycle after the write
        StopTally& count_of = tally[kind];
        for (const Posted& post : posts) {
          if (post.ring != ring) continue;
          const ReadSeen read = bench.mem.find_read(0, slot_addr(sw, ring, post.index), shm::kDescBytes, post.cycle);
          const bool     raised = read.issued && read.ar_valid_cycle <= accept + 1;
          if (!raised) count_of.unread++;
          else if (read.returned && read.r_cycle < accept) count_of.returned++;
          else if (read.returned && read.r_cycle == accept) count_of.same++;
          else count_of.in_flight++;
          count_of.held_ar += raised && read.ar_cycle > accept + 1;
        }
        sw.service();
      }
    }
  }
  sw.run_until_done(2000000, 32);

  int held = 0;
  std::printf("  %d writes, descriptors of the ring written\n", cases);
  for (int kind = 0; kind < 3; kind++) {
    const StopTally& t = tally[kind];
    std::printf("  %-20s %3d read before the write, %3d in its cycle, %3d in flight (%d held on AR), %3d not read,"
                " %d late ARs\n",
                stop_name(stops[kind]), t.returned, t.same, t.in_flight, t.held_ar, t.unread, t.late);
    held += t.held_ar;
  }
  if (!held) bench.fail("descriptor AR held over the write", "the whole sweep", "at least one case", "none");
  sw.check_end();
}

}  // namespace shm_tb
