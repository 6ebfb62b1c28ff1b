// =============================================================================
// shm_tests_move.cpp
// Waiting-job moves and the deep reorder window
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "shm_pbch.h"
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
  uint64_t busy[2] = {};
  uint64_t busy_sum = 0;
  uint64_t jobs     = 0;
  uint64_t early    = 0;
  uint64_t moved    = 0;
};

CounterDelta counter_delta(const Bench& bench, const Counters& before, const Counters& after) {
  CounterDelta delta;
  for (int e = 0; e < bench.engines; e++) {
    delta.busy[e] = static_cast<uint32_t>(after.busy[e] - before.busy[e]);
    delta.busy_sum += delta.busy[e];
    delta.jobs += static_cast<uint32_t>(after.jobs[e] - before.jobs[e]);
    delta.early += static_cast<uint32_t>(after.early[e] - before.early[e]);
    delta.moved += static_cast<uint32_t>(after.moved[e] - before.moved[e]);
  }
  return delta;
}

// waits until ENG_JOBS has reached `floor` and stopped changing, and returns its sum
uint64_t jobs_settled(Bench& bench, const Counters& before, uint64_t floor, Counters& after) {
  const uint64_t end    = bench.cycle + 80000;
  uint64_t       stable = bench.cycle;
  after                 = read_counters(bench);
  uint64_t seen         = counter_delta(bench, before, after).jobs;
  while (bench.cycle < end && (seen < floor || bench.cycle < stable + 4000)) {
    bench.step(400);
    after             = read_counters(bench);
    const uint64_t now = counter_delta(bench, before, after).jobs;
    if (now != seen) stable = bench.cycle;
    seen = now;
  }
  return seen;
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

// A move needs an empty engine, and an engine becomes empty only by finishing
// a job, or at the start of a window.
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

// Every candidate of a move set holds one job at its own address, so no job
// can share and each candidate's beats are read once. A job that moves takes
// its LLRs from its buffer. A job after the failing one may not be read at
// all, and the failing job's read may stop after its error.
void check_llr_once(Bench& bench, const shm::JobOutcome& outcome, size_t from, const std::string& what) {
  check_llr_reads(bench, llr_jobs(outcome), from, what);
}

void check_hit_order(Bench& bench, const shm::JobOutcome& outcome, const std::string& what) {
  for (size_t h = 1; h < outcome.hits.size(); h++) {
    if (outcome.hits[h].cand < outcome.hits[h - 1].cand)
      bench.fail("hits of the model in candidate order", what, "ascending candidates", outcome.hits[h].str());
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
// Sets with long hits in the tail
// =============================================================================

// Candidate kinds of a plan string:
//   L  DCI of A 140 at E 864 (N 512, K 164), clean LLRs, decoded to the last bit
//   M  the same at E 432
//   F  an L whose LLR read fails
//   w  noise of A 140 at E 432 (N 512), ends early on the metric limit
//   q  noise of A 40 at E 108 (N 128), ends early on the metric limit
struct MoveSet {
  shm::SearchDesc        desc;
  std::vector<HiddenDci> hidden;
  int                    failing = -1;
};

MoveSet build_move_set(Bench& bench, Layout& layout, Rng& rng, const std::string& plan) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code    = 3;
  set.desc.size_a[0]    = 140;
  set.desc.size_a[1]    = 40;
  set.desc.rnti_en      = 0x3;
  set.desc.rnti[1]      = static_cast<uint16_t>(rng.next());
  set.desc.metric_limit = kMetricLimit;
  if (set.desc.rnti[1] == set.desc.rnti[0]) set.desc.rnti[1] ^= 1;

  MoveSet built;
  for (char kind : plan) {
    switch (kind) {
      case 'L':
      case 'M':
      case 'F': {
        const int cand = set.add_dci(0, static_cast<int>(rng.below(2)), kind == 'M' ? 432 : 864, 99.0, 0x1);
        if (kind != 'F') break;
        const uint32_t at = set.cands[cand].llr_addr + rng.below(set.cands[cand].e);
        bench.mem.add_error(at, at + 1, rng.below(2) ? 2 : 3, true, false);
        set.hidden.pop_back();
        if (built.failing < 0) built.failing = cand;
        break;
      }
      case 'w': set.add_noise(432, 0x1); break;
      default: set.add_noise(108, 0x2); break;
    }
  }
  built.hidden = set.hidden;
  built.desc   = set.finish(static_cast<uint16_t>(2 * plan.size()));
  return built;
}

struct MovePlan {
  const char* name;
  const char* cands;
};

// A move needs the engine beside a long decode to run dry with a job still
// waiting behind that decode. Tails of long hits only keep both engines on long
// decodes, so the last set is there to show that no move is forced.
const MovePlan kTailPlans[] = {
    {"long hits behind N 512 noise", "wLwL"},
    {"long hits ahead of N 512 noise", "LwLw"},
    {"quick noise, long hit, noise, long hit", "qqqqqqLqwL"},
    {"quick noise, then N 512 jobs", "qqqqqqqqLwwL"},
    {"quick noise, then long hits only", "qqqqqqqqLLLL"},
};

// Runs one set without errors and checks its counters. Returns the moves.
uint64_t run_move_set(Bench& bench, Software& sw, const MoveSet& set, const std::string& what) {
  const Counters before = read_counters(bench);
  const uint64_t start  = bench.cycle;
  const size_t   from   = bench.mem.reads.size();
  sw.post_search(set.desc);
  sw.run_until_done(1000000, 32);
  const Counters     after = read_counters(bench);
  const CounterDelta delta = counter_delta(bench, before, after);

  const shm::JobOutcome* found = find_set(sw, set.desc.cookie);
  if (!found) {
    bench.fail("search set completion", what, "one record", "none");
    return delta.moved;
  }
  const shm::JobOutcome outcome = *found;
  check_hit_order(bench, outcome, what);
  check_hidden_found(bench, outcome, set.hidden);
  check_llr_once(bench, outcome, from, what);

  uint64_t sorts = 0;
  for (const auto& job : outcome.jobs)
    if (job.decoded) sorts += sorts_decided(job);
  bench.check_eq("ENG_JOBS summed over engines", outcome.decoded, delta.jobs, what);
  bench.check_eq("ENG_EARLY summed over engines", outcome.early, delta.early, what);
  check_busy(bench, delta, bench.cycle - start, sorts, outcome.decoded, what);
  check_moved(bench, delta, what);
  return delta.moved;
}

}  // namespace

// =============================================================================
// Long hits at the end of a set
// =============================================================================

SHM_TEST(move_tail, 20000000) {
  Rng rng(bench.seed + 8000);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  const char* buses[2] = {"default bus", "read latency 150"};
  uint64_t    total    = 0;
  for (int bus = 0; bus < 2; bus++) {
    if (bus == 1) {
      bench.mem.cfg.read_latency_min = 150;
      bench.mem.cfg.read_latency_max = 150;
    }
    for (const MovePlan& plan : kTailPlans) {
      const std::string what  = std::string(plan.name) + " (" + plan.cands + "), " + buses[bus];
      const MoveSet     set   = build_move_set(bench, layout, rng, plan.cands);
      const uint64_t    moved = run_move_set(bench, sw, set, what);
      std::printf("  %-60s %llu moves\n", what.c_str(), static_cast<unsigned long long>(moved));
      total += moved;
    }
  }

  if (bench.build == 0 && total == 0)
    bench.fail("ENG_MOVED summed over engines", "every tail set", "at least one move", "none");
  if (bench.build == 1) {
    uint8_t        resp  = 0;
    const uint32_t value = bench.rd(reg::eng(1, reg::kEngMoved), &resp);
    bench.check_eq("ENG_MOVED of engine 1 in the small build, response", 2, resp, "read of 0x31C");
    bench.check_eq("ENG_MOVED of engine 1 in the small build, data", 0, value, "read of 0x31C");
  }
  std::printf("  %llu moves in all\n", static_cast<unsigned long long>(total));
  sw.check_end();
}

// =============================================================================
// Abort of the search ring around a move, PBCH beside it
// =============================================================================

namespace {

shm::PbchDesc clean_pbch(Bench& bench, Layout& layout, Rng& rng) {
  const int lmaxes[3] = {4, 8, 64};
  const int lmax      = lmaxes[rng.below(3)];
  const int n_id      = static_cast<int>(rng.below(1008));
  auto      a_bar     = random_bits(rng, shm::kPbchA);
  if (lmax != 64) a_bar[30] = a_bar[31] = 0;

  shm::PbchDesc desc;
  desc.cookie      = static_cast<uint32_t>(rng.next());
  desc.llr_addr    = layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
  desc.n_id        = static_cast<uint16_t>(n_id);
  desc.lmax        = static_cast<uint8_t>(lmax);
  desc.list_code   = 3;
  desc.result_addr = layout.hits.take(2 * shm::kPbchBytes);
  Demod(bench.mem).write(desc.llr_addr, clean_llrs(shm::pbch_encode(a_bar, n_id, lmax)), rng.next() | 1);
  return desc;
}

// The same jobs again, with their own cookies and output buffers, so that a
// record of an earlier pass is never taken for one of this pass.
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

// doorbells of rings 1 and 0, and the cycle in which ring 0's was taken
uint64_t ring_doorbells(Bench& bench, Software& sw) {
  auto pbch = bench.lite.write(reg::ring(1, reg::kRingProd), sw.prod[1]);
  auto set  = bench.lite.write(reg::ring(0, reg::kRingProd), sw.prod[0]);
  bench.wait_op(pbch, "RING_PROD of ring 1");
  bench.wait_op(set, "RING_PROD of ring 0");
  sw.rung[0] = sw.prod[0];
  sw.rung[1] = sw.prod[1];
  return set->accept_cycle;
}

// First change of ENG_MOVED in a pass, in cycles from the doorbell. The move
// took place after `low` and no later than `high`.
struct Watch {
  bool     seen = false;
  uint64_t low  = 0;
  uint64_t high = 0;
  uint64_t span = 0;
};

// Polls ENG_MOVED of every engine until the pass is done. A late PBCH job is
// posted `late_at` cycles after the doorbell when `late` is set.
Watch watch_pass(Bench& bench, Software& sw, uint64_t doorbell, const shm::PbchDesc* late, uint64_t late_at) {
  Watch    watch;
  uint32_t value[2]     = {};
  uint64_t last_read[2] = {};
  for (int e = 0; e < bench.engines; e++) {
    value[e]     = bench.rd(reg::eng(e, reg::kEngMoved));
    last_read[e] = bench.cycle;
  }

  const uint64_t end    = bench.cycle + 400000;
  bool           posted = late == nullptr;
  int            polls  = 0;
  while (!sw.done() || !posted) {
    if (bench.cycle > end) throw Hang("reference pass not completed");
    if (!posted && bench.cycle >= doorbell + late_at) {
      sw.post(1, late->bytes());
      posted = true;
    }
    const int e  = polls % bench.engines;
    auto      op = bench.lite.read(reg::eng(e, reg::kEngMoved));
    bench.wait_op(op, "ENG_MOVED poll");
    if (op->rdata != value[e] && !watch.seen) {
      watch.seen = true;
      watch.low  = last_read[e] - doorbell;
      watch.high = op->accept_cycle - doorbell;
    }
    value[e]     = op->rdata;
    last_read[e] = op->accept_cycle;
    if (++polls % 64 == 0) sw.service();
  }
  watch.span = bench.cycle - doorbell;
  return watch;
}

// The anchor of a pass is its first move, or half way through when none is seen.
uint64_t anchor_of(const Watch& watch) { return watch.seen ? watch.low + 1 : watch.span / 2; }

// In each scene the large build moves one job in the reference pass. The job
// that moves is the long hit, the PBCH job and a noise job of the set, in turn.
struct AbortScene {
  const char* name;
  const char* cands;
  uint64_t    pbch_at;   // cycles from the doorbell to the PBCH post, 0 to post it with the set
};

const AbortScene kAbortScenes[] = {
    {"long hit waiting behind a PBCH decode", "wL", 0},
    {"PBCH waiting behind a long hit decode", "Lw", 100},
    {"search job waiting behind a long hit, PBCH first", "wLwLww", 0},
};

const int kAbortOffsets[] = {-300, -40, -8, -4, -3, -2, -1, 0, 1, 2, 3, 5, 8, 16, 40, 120};

}  // namespace

SHM_TEST(move_abort, 30000000) {
  Rng rng(bench.seed + 8100);
  // Every channel always ready and a fixed read latency, so that a pass repeats
  // the reference pass's timing to within a few cycles of R beat interleaving.
  bench.mem.cfg = AxiMemConfig{100, 100, 100, 100, 100, 30, 30, 0, true, 32};
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 4, 6);
  bench.wr(reg::kIrqEnable, 4);
  Layout layout;

  int      trials = 0, own_status = 0, moved_before = 0, near = 0, references = 0;
  uint64_t lead = 2;
  for (const AbortScene& scene : kAbortScenes) {
    const MoveSet       base      = build_move_set(bench, layout, rng, scene.cands);
    const shm::PbchDesc pbch      = clean_pbch(bench, layout, rng);
    const shm::PbchDesc bystander = clean_pbch(bench, layout, rng);
    const bool          late      = scene.pbch_at > 0;

    // reference pass, no abort
    if (!late) sw.post(1, fresh_pbch(pbch, layout, rng).bytes(), false);
    sw.post_search(fresh_set(base.desc, layout, rng), false);
    const shm::PbchDesc first  = fresh_pbch(pbch, layout, rng);
    const Watch         watch  = watch_pass(bench, sw, ring_doorbells(bench, sw), late ? &first : nullptr,
                                            scene.pbch_at);
    const uint64_t      anchor = anchor_of(watch);
    references += watch.seen;
    std::printf("  %s (%s): reference %s in cycles %llu to %llu of %llu from the doorbell\n", scene.name,
                scene.cands, watch.seen ? "move" : "without a move, anchor",
                static_cast<unsigned long long>(watch.seen ? watch.low + 1 : anchor),
                static_cast<unsigned long long>(watch.seen ? watch.high : anchor),
                static_cast<unsigned long long>(watch.span));
    bench.step(200);
    sw.service();

    // abort passes
    std::string moved_at;
    for (int offset : kAbortOffsets) {
      if (!late) sw.post(1, fresh_pbch(pbch, layout, rng).bytes(), false);
      const shm::SearchDesc desc = fresh_set(base.desc, layout, rng);
      sw.post_search(desc, false);
      const uint64_t doorbell = ring_doorbells(bench, sw);
      const Counters before   = read_counters(bench);
      const int64_t  target   = static_cast<int64_t>(doorbell + anchor) + offset - static_cast<int64_t>(lead);

      bool     posted  = !late;
      bool     aborted = false;
      Abort    abort{};
      uint64_t issued = 0;
      while (!posted || !aborted) {
        if (!posted && bench.cycle >= doorbell + scene.pbch_at) {
          sw.post(1, fresh_pbch(pbch, layout, rng).bytes());
          posted = true;
        } else if (!aborted && static_cast<int64_t>(bench.cycle) >= target) {
          issued  = bench.cycle;
          abort   = start_abort(bench, sw, 0);
          aborted = true;
        } else {
          bench.step();
        }
      }
      lead                 = abort.cycle - issued;
      const int64_t  seen  = static_cast<int64_t>(abort.cycle) - static_cast<int64_t>(doorbell + anchor);
      const uint64_t moves = counter_delta(bench, before, read_counters(bench)).moved;

      // the PBCH ring goes on during the abort
      sw.post(1, fresh_pbch(bystander, layout, rng).bytes());
      char what[200];
      std::snprintf(what, sizeof what, "%s (%s), ABORT of ring 0 %lld cycles from the reference %s", scene.name,
                    scene.cands, static_cast<long long>(seen), watch.seen ? "move" : "anchor");
      finish_abort(bench, sw, abort, what);
      sw.run_until_done(400000, 32);
      bench.step(200);
      sw.service();

      bool own = false;
      for (const auto& record : sw.seen)
        own |= record.ring == 0 && record.cookie_valid && record.cookie == desc.cookie &&
               record.status != shm::kStAborted;
      trials++;
      own_status += own;
      moved_before += moves > 0;
      near += seen >= -1 && seen <= 8;
      if (moves) moved_at += " " + std::to_string(seen);
      if (bench.build == 1)
        bench.check_eq("ENG_MOVED in the small build", 0, counter_delta(bench, before, read_counters(bench)).moved,
                       what);
    }
    std::printf("    ABORT writes taken after a move, cycles from the anchor:%s\n",
                moved_at.empty() ? " none" : moved_at.c_str());
  }

  std::printf("  %d aborts, %d from a cycle before to 8 after the anchor, %d after a move of their pass,"
              " %d sets completed with their own status\n",
              trials, near, moved_before, own_status);
  std::printf("  %d ABORTED records checked\n", sw.aborted_records);
  if (!sw.aborted_records) bench.fail("abort with jobs in flight", "every pass", "ABORTED records", "none");
  if (bench.build == 0 && !references)
    bench.fail("moves in the reference passes", "every scene", "at least one move", "none");

  // the restarted ring decodes again
  const MoveSet after = build_move_set(bench, layout, rng, "wLwL");
  sw.post_search(after.desc);
  sw.post(1, clean_pbch(bench, layout, rng).bytes());
  sw.run_until_done(400000, 32);
  const shm::JobOutcome* outcome = find_set(sw, after.desc.cookie);
  if (outcome) check_hidden_found(bench, *outcome, after.hidden);
  sw.check_end();
}

// =============================================================================
// LLR read error of a long job while moves are likely
// =============================================================================

SHM_TEST(move_llr_error, 20000000) {
  Rng rng(bench.seed + 8200);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  std::vector<MovePlan> plans = {
      {"failing long hit last, behind a long hit", "wLwF"},
      {"failing long hit behind a long hit, noise after", "LwFw"},
      {"failing long hit first, then a move", "FwLw"},
      {"failing long hit ahead of a move", "qqqqqqFqwL"},
      {"failing long hit among N 512 jobs", "qqqqqqqqLwwF"},
  };
  // a random placement among long hits and noise
  std::string mixed = "qqqqqq";
  for (int c = 0; c < 5; c++) mixed += "LMwq"[rng.below(4)];
  mixed[6 + rng.below(5)] = 'F';
  plans.push_back({"random tail with one failing long hit", nullptr});

  uint64_t total = 0;
  for (size_t index = 0; index < plans.size(); index++) {
    const std::string cands = plans[index].cands ? plans[index].cands : mixed;
    if (index % 2) bench.mem.cfg = random_bus(rng);
    else bench.mem.cfg = AxiMemConfig{};
    const MoveSet  set = build_move_set(bench, layout, rng, cands);
    char what[160];
    std::snprintf(what, sizeof what, "%s (%s), candidate %d failing", plans[index].name, cands.c_str(), set.failing);

    const Counters before = read_counters(bench);
    const size_t   from   = bench.mem.reads.size();
    sw.post_search(set.desc);
    sw.run_until_done(1000000, 32);
    const shm::JobOutcome* found = find_set(sw, set.desc.cookie);
    if (!found) {
      bench.fail("search set completion", what, "one record", "none");
      continue;
    }
    const shm::JobOutcome outcome = *found;

    // the stimulus, from the model
    bench.check_eq("status in the model", shm::kStReadErr, outcome.cpl.status, what);
    bench.check_eq("failing index in the model", static_cast<uint64_t>(set.failing), outcome.cpl.fail_idx, what);
    for (const auto& hit : outcome.hits)
      if (hit.cand >= set.failing)
        bench.fail("hits of the model before the failing candidate", what,
                   "candidates below " + std::to_string(set.failing), hit.str());
    check_hit_order(bench, outcome, what);
    std::vector<HiddenDci> before_failing;
    for (const auto& dci : set.hidden)
      if (dci.cand < set.failing) before_failing.push_back(dci);
    check_hidden_found(bench, outcome, before_failing);

    // ENG_JOBS from the jobs up to the failing one to every decodable job, ENG_EARLY
    // from the early exits before it to those plus every later one the model exits early
    int failing_order = -1;
    for (size_t i = 0; i < outcome.jobs.size() && failing_order < 0; i++)
      if (outcome.jobs[i].llr_err) failing_order = static_cast<int>(i);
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

    Counters       after;
    const uint64_t counted = jobs_settled(bench, before, jobs_lo, after);
    const CounterDelta delta = counter_delta(bench, before, after);
    if (counted < jobs_lo || counted > jobs_hi)
      bench.fail("ENG_JOBS summed over engines", what, std::to_string(jobs_lo) + " to " + std::to_string(jobs_hi),
                 std::to_string(counted));
    if (delta.early < early_lo || delta.early > early_hi)
      bench.fail("ENG_EARLY summed over engines", what,
                 std::to_string(early_lo) + " to " + std::to_string(early_hi), std::to_string(delta.early));
    check_moved(bench, delta, what);
    check_llr_once(bench, outcome, from, what);
    total += delta.moved;
    std::printf("  %-72s %d hits, %llu of %llu jobs counted, %llu moves\n", what, outcome.cpl.count,
                static_cast<unsigned long long>(counted), static_cast<unsigned long long>(jobs_hi),
                static_cast<unsigned long long>(delta.moved));
  }
  std::printf("  %llu moves in all\n", static_cast<unsigned long long>(total));
  sw.check_end();
}

// =============================================================================
// Sets of 17 to 48 expanded jobs through the 32-entry window
// =============================================================================

namespace {

struct DeepPlan {
  int  jobs;
  bool held;      // LLR data held back, so that the window fills
  bool same_a;    // sizes 0 and 1 share A, so size 1 is a duplicate of size 0
  bool pbch;      // two PBCH jobs beside the set
  int  hit_cap;   // 0 for two records a job
};

const DeepPlan kDeepPlans[] = {
    {17, false, false, false, 0}, {24, true, false, true, 0},  {31, false, true, false, 0},
    {32, true, false, false, 0},  {33, false, false, true, 0}, {40, true, true, false, 0},
    {47, false, false, false, 4}, {48, true, false, true, 0},
};

const int kDeepLevels[6] = {108, 140, 216, 280, 432, 864};

struct DeepSet {
  shm::SearchDesc        desc;
  std::vector<HiddenDci> hidden;
  int                    unused_size = 0;   // candidates whose mask holds the unused size
};

// drops used sizes from the top of the mask, `keep` last, until `room` remain
uint8_t trim_mask(uint8_t mask, uint8_t used, int keep, int room) {
  for (int s = 3; s >= 0 && __builtin_popcount(mask & used) > room; s--)
    if (s != keep) mask = static_cast<uint8_t>(mask & ~(1u << s));
  if (keep >= 0 && __builtin_popcount(mask & used) > room) mask = static_cast<uint8_t>(mask & ~(1u << keep));
  return mask;
}

enum class DeepKind { Noise, Dci, ShortE, Unread, Duplicate, SameAddress, AllSizes };

DeepKind pick_kind(Rng& rng, size_t cands) {
  static const DeepKind kMix[12] = {
      DeepKind::Noise,     DeepKind::Noise,     DeepKind::Noise,       DeepKind::Noise,
      DeepKind::Dci,       DeepKind::Dci,       DeepKind::ShortE,      DeepKind::Unread,
      DeepKind::Duplicate, DeepKind::Duplicate, DeepKind::SameAddress, DeepKind::AllSizes,
  };
  if (cands == 0) return DeepKind::Noise;
  if (cands < 3) return DeepKind::Dci;
  return kMix[rng.below(12)];
}

DeepSet build_deep_set(Bench& bench, Layout& layout, Rng& rng, const DeepPlan& plan) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code    = static_cast<int>(rng.below(4));
  set.desc.size_a[0]    = 40;
  set.desc.size_a[1]    = plan.same_a ? 40 : 0;
  set.desc.size_a[2]    = 60;
  set.desc.size_a[3]    = 20;
  set.desc.rnti_en      = static_cast<uint8_t>(1 + rng.below(15));
  set.desc.metric_limit = kMetricLimit;
  for (int t = 1; t < shm::kRntis; t++) set.desc.rnti[t] = static_cast<uint16_t>(set.desc.rnti[0] + 97 * t);

  std::vector<int> enabled;
  for (int t = 0; t < shm::kRntis; t++)
    if (set.desc.rnti_en >> t & 1) enabled.push_back(t);

  DeepSet       built;
  const uint8_t used     = plan.same_a ? 0xF : 0xD;
  int           expanded = 0;
  while (expanded < plan.jobs && set.cands.size() < static_cast<size_t>(shm::kCandsMax)) {
    const int      room = plan.jobs - expanded;
    const int      e    = kDeepLevels[rng.below(6)];

    // A capped plan must overflow. Once the jobs left barely cover the DCIs still
    // needed for more hits than the cap, each candidate hides a DCI at one size.
    const int      short_of_hits = plan.hit_cap ? plan.hit_cap + 1 - static_cast<int>(set.hidden.size()) : 0;
    const bool     forced        = short_of_hits > 0 && room - short_of_hits < 4;
    const DeepKind kind          = forced ? DeepKind::Dci : pick_kind(rng, set.cands.size());
    uint8_t        mask = static_cast<uint8_t>(1 + rng.below(15));
    if (!(mask & used)) mask |= 0x1;

    if (kind == DeepKind::Dci) {
      // With sizes 0 and 1 of equal A, a DCI of size 0 is reported there and size 1 is its duplicate.
      int size = 0;
      if (plan.same_a) {
        mask |= 0x1;
      } else {
        std::vector<int> sizes;
        for (int s = 0; s < 4; s++)
          if (mask & used & (1 << s)) sizes.push_back(s);
        size = sizes[rng.below(static_cast<uint32_t>(sizes.size()))];
      }
      mask = trim_mask(mask, used, size, forced ? 1 : room);
      set.add_dci(size, enabled[rng.below(static_cast<uint32_t>(enabled.size()))], e, 99.0, mask);
    } else {
      if (kind == DeepKind::AllSizes) mask = static_cast<uint8_t>(mask | (0xF & ~used));
      mask = trim_mask(mask, used, -1, room);
      const shm::Candidate earlier =
          set.cands.empty() ? shm::Candidate{} : set.cands[rng.below(static_cast<uint32_t>(set.cands.size()))];
      switch (kind) {
        // E of 50 decodes A 20 alone (N 64), E of 20 decodes nothing
        case DeepKind::ShortE: set.add_noise(rng.below(2) ? 50 : 20, mask); break;

        // E of 0 or above 8,192, skipped without a read
        case DeepKind::Unread:
          set.add_at(layout.llrs.take(16), rng.below(2) ? 0 : rng.range(shm::kEMax + 1, 9000), mask);
          break;

        case DeepKind::Duplicate: set.add_at(earlier.llr_addr, earlier.e, mask); break;

        // one address read again with a shorter E, no duplicate
        case DeepKind::SameAddress:
          if (earlier.e > 108 && earlier.e <= shm::kEMax) set.add_at(earlier.llr_addr, 108, mask);
          else set.add_noise(e, mask);
          break;

        default: set.add_noise(e, mask); break;
      }
    }
    expanded += __builtin_popcount(mask & used);
    built.unused_size += (mask & ~used & 0xF) != 0;
  }
  built.hidden = set.hidden;
  built.desc   = set.finish(static_cast<uint16_t>(plan.hit_cap ? plan.hit_cap : 2 * plan.jobs));
  return built;
}

}  // namespace

SHM_TEST(window_deep, 30000000) {
  Rng rng(bench.seed + 8300);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  for (size_t index = 0; index < sizeof kDeepPlans / sizeof kDeepPlans[0]; index++) {
    const DeepPlan& plan = kDeepPlans[index];
    bench.mem.cfg        = random_bus(rng);
    const uint32_t lo    = layout.llrs.take(0);
    const DeepSet  set   = build_deep_set(bench, layout, rng, plan);
    const uint32_t hi    = layout.llrs.take(0);

    const auto jobs = sw.model.expand(set.desc);
    int skipped = 0, dups = 0;
    for (const auto& job : jobs) {
      skipped += job.skipped;
      dups += job.dup_of >= 0;
    }
    char what[200];
    std::snprintf(what, sizeof what, "set %zu: %d candidates (%d with the unused size), %zu jobs (%d skipped, %d"
                  " duplicates)%s%s%s", index, set.desc.cand_count, set.unused_size, jobs.size(), skipped, dups,
                  plan.held ? ", LLR data held" : "", plan.same_a ? ", sizes 0 and 1 of equal A" : "",
                  plan.pbch ? ", two PBCH jobs" : "");
    bench.check_eq("expanded jobs of the plan", static_cast<uint64_t>(plan.jobs), jobs.size(), what);

    const Counters before       = read_counters(bench);
    const int      decoded_from = sw.expected_decoded;
    const int      early_from   = sw.expected_early;
    const uint64_t start        = bench.cycle;
    const int      hold         = plan.held ? bench.mem.stall_reads(lo, hi, 2) : -1;
    sw.post_search(set.desc);
    if (plan.pbch)
      for (int i = 0; i < 2; i++) sw.post(1, clean_pbch(bench, layout, rng).bytes());
    if (hold >= 0) {
      bench.step(3000);
      bench.mem.release_stall(hold);
    }
    sw.run_until_done(2000000, 32);
    const Counters     after = read_counters(bench);
    const CounterDelta delta = counter_delta(bench, before, after);

    const shm::JobOutcome* found = find_set(sw, set.desc.cookie);
    if (!found) {
      bench.fail("search set completion", what, "one record", "none");
      continue;
    }
    const shm::JobOutcome outcome = *found;
    check_hit_order(bench, outcome, what);
    if (plan.hit_cap) bench.check_eq("status in the model", shm::kStOverflow, outcome.cpl.status, what);
    else check_hidden_found(bench, outcome, set.hidden);

    uint64_t sorts = 0;
    for (const auto& job : outcome.jobs)
      if (job.decoded) sorts += sorts_decided(job);
    const int decodes = sw.expected_decoded - decoded_from;
    bench.check_eq("ENG_JOBS summed over engines", static_cast<uint64_t>(decodes), delta.jobs, what);
    bench.check_eq("ENG_EARLY summed over engines", static_cast<uint64_t>(sw.expected_early - early_from), delta.early,
                   what);
    check_busy(bench, delta, bench.cycle - start, sorts, static_cast<uint64_t>(decodes), what);
    check_moved(bench, delta, what);
    std::printf("  %s: %s, %d hits, %d skipped, %llu moves\n", what, shm::status_name(outcome.cpl.status),
                outcome.cpl.count, outcome.cpl.skipped, static_cast<unsigned long long>(delta.moved));
  }
  sw.check_end();
}

}  // namespace shm_tb
