// =============================================================================
// shm_feed_test.cpp
// Decode feed schedule model for the busy test
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <string>
#include <thread>
#include <vector>

#include "shm_ee_settings.h"
#include "shm_model.h"

using namespace shm;

namespace {

// =============================================================================
// Draws
// =============================================================================

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

struct Draw {
  uint64_t state;
  explicit Draw(uint64_t seed) : state(mix(seed)) {}
  uint64_t next() { return state = mix(state); }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  int      range(int lo, int hi) { return lo + static_cast<int>(next() % static_cast<uint64_t>(hi - lo + 1)); }
  bool     percent(int p) { return below(100) < static_cast<uint32_t>(p); }
};

// =============================================================================
// Engine cycles
// =============================================================================

// Same schedule as the early-exit study: 32 f/g elements per path, 20 cycles
// for start and selection.
constexpr int kElements = 32;

std::vector<double> bitwise_at(const Construction& c) {
  const int n = c.g.n_log;
  const int N = c.g.N;
  std::vector<double> at(N);
  double t   = 20;
  auto   ops = [&](int depth) {
    const int outputs = 1 << (n - depth - 1);
    if (outputs > 1) t += (outputs + kElements - 1) / kElements;
  };
  for (int i = 0; i < N; ++i) {
    int start = 0;
    if (i > 0) {
      const int diff  = i ^ (i - 1);
      int       width = 0;
      while ((diff >> width) != 0) ++width;
      ops(n - width);
      start = n - width + 1;
    }
    for (int d = start; d < n; ++d) ops(d);
    if (i % 2 == 0) t += 1;
    if (c.role[i] == kInfo) t += 4;
    if (i % 2 == 1 && (c.role[i] == kInfo || c.role[i - 1] == kInfo)) t += 1;
    at[i] = t;
  }
  return at;
}

int splits_of(int type, int M, int list) {
  switch (type) {
    case kNodeRep:   return 1;
    case kNodeRate1: return std::min(list - 1, M);
    case kNodeSpc:   return std::min(list, M) - 1;
    default:         return 0;
  }
}

std::vector<double> fast_at(const Construction& c, int list) {
  std::vector<double> at(c.g.N);
  double t = 20;
  std::function<void(int, int)> walk = [&](int stage, int index) {
    const int M     = 1 << stage;
    const int first = index * M;
    if (stage <= kNodeLog) {
      const int  type  = node_type(c, stage, index);
      const bool whole = type == kNodeRate0 || (list > 1 && type != kNodeNone);
      if (whole) {
        t += (type == kNodeRate1 || type == kNodeSpc) ? 2 : 1;
        t += 4 * splits_of(type, M, list);
        if (type != kNodeRate0) t += 1;
        for (int i = first; i < first + M; ++i) at[i] = t;
        return;
      }
    }
    if (stage == 1) {
      t += 1;
      for (int i = first; i < first + 2; ++i) {
        if (c.role[i] == kInfo) t += 4;
        if (i == first + 1 && (c.role[i] == kInfo || c.role[i - 1] == kInfo)) t += 1;
        at[i] = t;
      }
      return;
    }
    const int step = (M / 2 + kElements - 1) / kElements;
    t += step;
    walk(stage - 1, 2 * index);
    t += step;
    walk(stage - 1, 2 * index + 1);
  };
  walk(c.g.n_log, 0);
  return at;
}

// Engine's remaining-time prediction at start, as the cycle counter forms it
// from N and K with the bitwise schedule.
int predict_start(int n_log, int k) {
  int total = (1 << (n_log - 1)) + 5 * k + 16;
  for (int s = 2; s <= 9; s++) {
    if (s > n_log) continue;
    int rows = ((1 << (s - 1)) > kElements) ? (1 << (s - 1)) / kElements : 1;
    if (s == n_log || s > 6) rows += 2;
    total += rows << (n_log - s + 1);
  }
  return total;
}

// =============================================================================
// Job mix
// =============================================================================

struct Job {
  int      e, N, n_log, k;
  bool     dci;
  bool     hit;
  int      beats;        // AXI beats of the LLR read
  int      bursts;       // bursts as the DMA splits it at 256-byte lines
  int      first_beats;  // beats of the first burst
  int      cycles[2];    // engine cycles, fast and bitwise rule
  int      full[2];      // the same without early exit
  int      predict;      // remaining prediction at start
};

struct Settings {
  double fast_offset = 0;   // added to the schedule's fast decode cycles
  double bit_offset  = 0;   // added to the schedule's bitwise decode cycles
  double exit_extra  = 20;  // added to a decode that ends by early exit
};

Settings g_settings;

constexpr int kJobs = 48;

// The harness's set: a third each at E 108, 216 and 432, the fourth of every
// eight hiding a DCI, shuffled in order 1. Its LLR bytes come from this
// program's own draws, so stopping points differ job by job from the harness.
std::vector<Job> make_jobs(int seed, int order) {
  const EePoint& p3 = kEePoint[2];
  Draw draw(static_cast<uint64_t>(seed) * 7919 + 4100 + order);
  struct Plan { int e; bool dci; };
  std::vector<Plan> plans;
  const int levels[3] = {108, 216, 432};
  for (int level = 0; level < 3; level++)
    for (int c = 0; c < 16; c++) plans.push_back({levels[level], c % 8 == 3});
  if (order == 1)
    for (size_t i = plans.size() - 1; i > 0; i--) std::swap(plans[i], plans[draw.below(static_cast<uint32_t>(i + 1))]);

  const uint16_t rnti = static_cast<uint16_t>(draw.next());
  uint32_t       next_addr = 0;
  std::vector<Job> jobs;
  for (const auto& plan : plans) {
    Job job{};
    job.e   = plan.e;
    job.dci = plan.dci;
    const Construction c = construct(40, plan.e);
    job.N     = c.g.N;
    job.n_log = c.g.n_log;
    job.k     = c.K;

    // layout as the harness's arena takes it
    const uint32_t offset = draw.below(16);
    next_addr             = ((next_addr + 15) / 16) * 16 + offset;
    const uint32_t addr   = next_addr;
    next_addr += plan.e + 16;
    const uint32_t first_beat = addr / 16;
    const uint32_t last_beat  = (addr + plan.e - 1) / 16;
    job.beats                 = static_cast<int>(last_beat - first_beat + 1);
    job.first_beats           = std::min<int>(job.beats, 16 - static_cast<int>(first_beat % 16));
    job.bursts                = 1 + (job.beats - job.first_beats + 15) / 16;

    std::vector<uint8_t> llrs;
    if (plan.dci) {
      std::vector<uint8_t> payload(40);
      for (auto& bit : payload) bit = draw.next() & 1u;
      llrs = bpsk_awgn_llr(encode_dci(payload, rnti, plan.e), p3.snr_db, draw.next(), p3.scale);
    } else {
      std::vector<uint8_t> bits(plan.e);
      for (auto& bit : bits) bit = draw.next() & 1u;
      llrs = bpsk_awgn_llr(bits, p3.snr_db, draw.next(), p3.scale);
    }

    for (int rule = 0; rule < 2; rule++) {
      DecodeJob dj{};
      dj.llr_bytes    = llrs;
      dj.A            = 40;
      dj.rnti[0]      = rnti;
      dj.rnti_en      = 1;
      dj.list         = 8;
      dj.ee_dis       = false;
      dj.fast_dis     = rule == 1;
      dj.metric_limit = rule ? p3.limit : p3.limit_fast;
      const auto res  = decode(dj);
      const auto at   = rule ? bitwise_at(c) : fast_at(c, 8);
      const double offset_cycles = rule ? g_settings.bit_offset : g_settings.fast_offset;
      const double extra = res.stop_bit < c.g.N - 1 ? g_settings.exit_extra : 0;
      job.cycles[rule]   = static_cast<int>(std::lround(at[res.stop_bit] + offset_cycles + extra));
      job.full[rule]   = static_cast<int>(std::lround(at.back() + offset_cycles));
      if (rule == 0) job.hit = res.hit;
    }
    job.predict = predict_start(job.n_log, job.k);
    jobs.push_back(job);
  }
  return jobs;
}

// =============================================================================
// Feed variants
// =============================================================================

struct Variant {
  const char* name;
  bool store;          // construction store, looked up at dispatch
  bool bind_at_start;  // pending list, copies in both engines, no move
  bool move;           // release 1.0 move of a waiting job
  int  buffers;
  int  lanes;          // LLRs a cycle of a slot fill
  int  store_entries;
  bool copy;           // the move loads a copy and leaves the job where it waits
};

const Variant kVariants[] = {
    {"V0 release 1.0",                      false, false, true,  7, 16, 0, false},
    {"V1 V0 + store",                       true,  false, true,  7, 16, 4, false},
    {"V2 store + bind at start",            true,  true,  false, 7, 16, 4, false},
    {"V3 V2 + 32-LLR fill",                 true,  true,  false, 7, 32, 4, false},
    {"V4 V2 + 9 buffers",                   true,  true,  false, 9, 16, 4, false},
    {"V5 V2 + 32-LLR fill + 9 buffers",     true,  true,  false, 9, 32, 4, false},
    {"V6 V1 without move",                  true,  false, false, 7, 16, 4, false},
    {"V7 V1 + 32-LLR fill",                 true,  false, true,  7, 32, 4, false},
    {"V8 V1 + 32-LLR fill + 9 buffers",     true,  false, true,  9, 32, 4, false},
    {"V9 V1 with copy for move",            true,  false, true,  7, 16, 4, true},
    {"V10 V9 + 32-LLR fill",                true,  false, true,  7, 32, 4, true},
};
constexpr int kVariantCount = sizeof(kVariants) / sizeof(kVariants[0]);

struct Memory {
  int latency_min, latency_max;
  int ready_pct;
};

// =============================================================================
// Schedule
// =============================================================================

enum Cause { kBusy = 0, kFeed = 1, kFill = 2, kHeld = 3, kStart = 4, kTail = 5 };

struct Outcome {
  double busy[2]       = {};   // fraction of the window
  double split[2][6]   = {};
  double lowest        = 0;
  int    lowest_engine = 0;
  long   span          = 0;
  int    moves         = 0;
  int    passes        = 0;
  int    dual_passes   = 0;
  int    drops         = 0;
  int    constructions = 0;
};

constexpr int  kEngines      = 2;
constexpr int  kSlots        = 2;
constexpr int  kWindow       = 32;
constexpr int  kReadsInFlight = 8;
constexpr int  kConsDepth    = 4;
constexpr int  kMoveMin      = 128;
constexpr long kNever        = -1;

// Settings that the busy figures were calibrated with (see the report).
struct Timing {
  int expand_first  = 40;  // doorbell to first expanded job
  int expand_every  = 4;   // cycles per expanded candidate
  int request_to_ar = 2;   // DMA request and burst stages
  int beat_to_fill  = 3;   // fill pipeline after the last beat
  int fill_to_ready = 1;   // last slot row to a ready slot
  int store_latency = 4;   // fill queue, RAM read and output stages of the store
  int start_gap     = 2;   // decode end to the next start on the same engine
  int end_to_free   = 1;   // decode end to a free slot
};

Timing g_timing;

int cons_cycles(int N) { return 27 + (N - 128) / 16; }

struct Op {
  int  job;
  int  cycles;
  int  targets[2][2];  // engine, slot; engine -1 when unused or dropped
  int  count;
  bool started = false;
  long end     = 0;
};

class Schedule {
 public:
  Schedule(const Variant& variant, const Memory& memory, const std::vector<Job>& jobs, int rule, uint64_t seed)
      : v_(variant), mem_(memory), jobs_(jobs), rule_(rule), draw_(seed) {}

  Outcome run();

 private:
  struct Slot {
    int  job      = -1;
    int  state    = 0;  // 0 free, 1 loading, 2 ready, 3 decoding
    int  ops_left = 0;
    bool dropped  = false;
    long order    = 0;
    long ready_at = 0;
  };
  struct Engine {
    Slot slots[kSlots];
    int  decoding   = -1;  // slot
    long end        = 0;
    long start      = 0;
    long next_start = 0;
    long busy       = 0;
    int  moved_out  = 0;
  };
  struct Burst {
    int  job;
    int  beats;
    long ready;
  };
  struct StoreEntry {
    int  e        = -1;
    long ready    = kNever;
    long used     = 0;
  };

  const Variant&          v_;
  const Memory&           mem_;
  const std::vector<Job>& jobs_;
  int                     rule_;
  Draw                    draw_;
  long                    now_ = 0;

  // job state
  std::vector<long> expanded_at_, dispatched_, filled_at_, started_, done_;
  std::vector<int>  beats_left_, store_of_, moves_;
  int               expand_next_ = 0;
  long              expand_at_   = 0;
  int               retired_     = 0;
  int               buffers_free_ = 0;
  std::deque<int>   pending_;          // dispatched, not started, in dispatch order
  std::deque<int>   unbound_;          // release 1.0 queue of dispatched jobs without a slot

  // bus
  std::deque<Burst> ar_queue_;
  std::deque<long>  ar_valid_at_;
  std::deque<Burst> in_flight_;

  // construction and fills
  std::deque<int>   cons_queue_;   // store entry (store) or op index (release 1.0)
  long              cons_busy_ = 0;
  std::vector<StoreEntry> store_;
  std::vector<Op>   ops_;
  std::deque<int>   readout_, replay_;   // op indices, the second also release 1.0 construction
  long              readout_busy_ = 0, replay_busy_ = 0;

  Engine eng_[kEngines];
  long   bind_count_ = 0;
  std::vector<uint8_t> cause_[kEngines];
  Outcome out_;

  int  decode_cycles(int job) const { return jobs_[job].cycles[rule_]; }
  int  remaining(int e) const;
  bool holds(int e, int job) const {
    for (const auto& s : eng_[e].slots)
      if (s.state != 0 && s.job == job && !s.dropped) return true;
    return false;
  }
  int  free_slots(int e) const {
    int count = 0;
    for (const auto& s : eng_[e].slots) count += s.state == 0;
    return count;
  }
  bool idle(int e) const { return eng_[e].decoding < 0 && free_slots(e) == kSlots; }

  void expand();
  void dispatch();
  void bus();
  void engines();
  void bind_at_pick();
  void move();
  void load_at_start();
  void units();
  void slot_op_done(int e, int s);
  int  new_op(int job, int cycles);
  void record();
  void drop_copy(int e, int job);
};

int Schedule::remaining(int e) const {
  const Engine& en = eng_[e];
  if (en.decoding < 0) return 0;
  const Job& job     = jobs_[en.slots[en.decoding].job];
  const double full  = job.full[rule_];
  const double over  = 70.0 * job.N / 512;
  const double spent = static_cast<double>(now_ - en.start);
  const double rest  = job.predict - (job.predict - over) * std::min(1.0, spent / full);
  return static_cast<int>(std::max(0.0, rest));
}

int Schedule::new_op(int job, int cycles) {
  Op op{};
  op.job    = job;
  op.cycles = cycles;
  op.count  = 0;
  ops_.push_back(op);
  return static_cast<int>(ops_.size()) - 1;
}

void Schedule::expand() {
  if (expand_next_ >= kJobs || now_ < expand_at_) return;
  if (expand_next_ >= kWindow + retired_) return;
  expanded_at_[expand_next_++] = now_;
  expand_at_ = now_ + g_timing.expand_every;
}

// largest N first, then expansion order, one a cycle while a buffer is free
void Schedule::dispatch() {
  if (buffers_free_ == 0) return;
  int pick = -1;
  for (int j = 0; j < expand_next_; j++) {
    if (dispatched_[j] != kNever) continue;
    if (pick < 0 || jobs_[j].N > jobs_[pick].N) pick = j;
  }
  if (pick < 0) return;
  if (v_.store) {
    int hit = -1;
    for (size_t i = 0; i < store_.size(); i++)
      if (store_[i].e == jobs_[pick].e) hit = static_cast<int>(i);
    if (hit < 0) {
      if (static_cast<int>(cons_queue_.size()) >= kConsDepth) return;
      // least recently used entry; none is pinned in this test, so a job never waits for one
      int victim = 0;
      for (size_t i = 1; i < store_.size(); i++)
        if (store_[i].used < store_[victim].used) victim = static_cast<int>(i);
      store_[victim].e     = jobs_[pick].e;
      store_[victim].ready = kNever;
      cons_queue_.push_back(victim);
      hit = victim;
      out_.constructions++;
    }
    store_[hit].used = now_;
    store_of_[pick]  = hit;
  }
  dispatched_[pick] = now_;
  buffers_free_--;
  pending_.push_back(pick);
  unbound_.push_back(pick);
  const Job& job = jobs_[pick];
  beats_left_[pick] = job.beats;
  int rest = job.beats;
  int size = job.first_beats;
  for (int b = 0; b < job.bursts; b++) {
    ar_queue_.push_back({pick, size, 0});
    ar_valid_at_.push_back(now_ + g_timing.request_to_ar + b);
    rest -= size;
    size = std::min(16, rest);
  }
}

// One read ID for every LLR read, so bursts return in issue order.
void Schedule::bus() {
  if (!ar_queue_.empty() && ar_valid_at_.front() <= now_ && static_cast<int>(in_flight_.size()) < kReadsInFlight &&
      draw_.percent(mem_.ready_pct)) {
    Burst burst = ar_queue_.front();
    burst.ready = now_ + draw_.range(mem_.latency_min, mem_.latency_max);
    ar_queue_.pop_front();
    ar_valid_at_.pop_front();
    in_flight_.push_back(burst);
  }
  if (draw_.percent(mem_.ready_pct) && !in_flight_.empty() && in_flight_.front().ready <= now_) {
    Burst& burst = in_flight_.front();
    const int job = burst.job;
    if (--burst.beats == 0) in_flight_.pop_front();
    if (--beats_left_[job] == 0) filled_at_[job] = now_ + g_timing.beat_to_fill;
  }
}

void Schedule::slot_op_done(int e, int s) {
  Slot& slot = eng_[e].slots[s];
  if (--slot.ops_left > 0) return;
  if (slot.dropped) {
    slot = Slot{};
    return;
  }
  slot.state    = 2;
  slot.ready_at = now_ + g_timing.fill_to_ready + (v_.store ? g_timing.store_latency : 0);
}

// construction, read-out and store replay, each one operation at a time in order
void Schedule::units() {
  // construction
  if (!v_.store) {
    // release 1.0: construction rows go straight to the slot
    if (!replay_.empty()) {
      Op& op = ops_[replay_.front()];
      if (!op.started) {
        op.started = true;
        op.end     = now_ + op.cycles;
      }
      if (now_ >= op.end) {
        for (int t = 0; t < op.count; t++)
          if (op.targets[t][0] >= 0) slot_op_done(op.targets[t][0], op.targets[t][1]);
        replay_.pop_front();
      }
    }
  } else {
    if (!cons_queue_.empty()) {
      StoreEntry& entry = store_[cons_queue_.front()];
      if (cons_busy_ == 0) cons_busy_ = now_ + cons_cycles(construct(40, entry.e).g.N);
      if (now_ >= cons_busy_) {
        entry.ready = now_;
        cons_queue_.pop_front();
        cons_busy_ = 0;
      }
    }
    if (!replay_.empty()) {
      Op& op = ops_[replay_.front()];
      if (!op.started) {
        bool live = false;
        for (int t = 0; t < op.count; t++) live |= op.targets[t][0] >= 0;
        if (!live) {
          replay_.pop_front();
        } else if (store_[store_of_[op.job]].ready != kNever && store_[store_of_[op.job]].ready <= now_ &&
                   now_ >= replay_busy_) {
          op.started = true;
          op.end     = now_ + op.cycles;
        }
      }
      if (op.started && now_ >= op.end) {
        for (int t = 0; t < op.count; t++)
          if (op.targets[t][0] >= 0) slot_op_done(op.targets[t][0], op.targets[t][1]);
        replay_busy_ = now_;
        replay_.pop_front();
      }
    }
  }

  // LLR read-out
  if (!readout_.empty()) {
    Op& op = ops_[readout_.front()];
    if (!op.started) {
      bool live = false;
      for (int t = 0; t < op.count; t++) live |= op.targets[t][0] >= 0;
      if (!live) {
        readout_.pop_front();
      } else if (filled_at_[op.job] != kNever && filled_at_[op.job] <= now_ && now_ >= readout_busy_) {
        op.started = true;
        op.end     = now_ + op.cycles;
      }
    }
    if (op.started && now_ >= op.end) {
      for (int t = 0; t < op.count; t++)
        if (op.targets[t][0] >= 0) slot_op_done(op.targets[t][0], op.targets[t][1]);
      readout_busy_ = now_;
      readout_.pop_front();
    }
  }
}

void Schedule::drop_copy(int e, int job) {
  for (int s = 0; s < kSlots; s++) {
    Slot& slot = eng_[e].slots[s];
    if (slot.state == 0 || slot.job != job || slot.state == 3) continue;
    out_.drops++;
    if (slot.state == 2) {
      slot = Slot{};
      continue;
    }
    // a queued operation forgets the slot, a running one finishes into it
    slot.dropped = true;
    for (auto& op : ops_) {
      if (op.job != job || op.started) continue;
      for (int t = 0; t < op.count; t++)
        if (op.targets[t][0] == e && op.targets[t][1] == s) {
          op.targets[t][0] = -1;
          if (--slot.ops_left == 0) slot = Slot{};
        }
    }
  }
}

void Schedule::engines() {
  for (int e = 0; e < kEngines; e++) {
    Engine& en = eng_[e];
    if (en.decoding >= 0 && now_ >= en.end) {
      Slot& slot      = en.slots[en.decoding];
      done_[slot.job] = now_;
      slot            = Slot{};
      en.decoding     = -1;
      en.next_start   = now_ + g_timing.start_gap;
      while (retired_ < kJobs && done_[retired_] != kNever) retired_++;
    }
  }
  for (int e = 0; e < kEngines; e++) {
    Engine& en = eng_[e];
    if (en.decoding >= 0 || now_ < en.next_start) continue;
    int pick = -1;
    for (int s = 0; s < kSlots; s++) {
      const Slot& slot = en.slots[s];
      if (slot.state != 2 || slot.ready_at > now_) continue;
      if (v_.bind_at_start) {
        if (!pending_.empty() && slot.job == pending_.front()) pick = s;
      } else if (pick < 0 || slot.order < en.slots[pick].order) {
        pick = s;
      }
    }
    if (pick < 0) continue;
    Slot& slot  = en.slots[pick];
    slot.state  = 3;
    en.decoding = pick;
    en.start    = now_;
    en.end      = now_ + decode_cycles(slot.job);
    en.busy += en.end - en.start;
    started_[slot.job] = now_;
    buffers_free_++;
    pending_.erase(std::find(pending_.begin(), pending_.end(), slot.job));
    if (v_.bind_at_start || v_.copy) drop_copy(1 - e, slot.job);
  }
}

// Release 1.0: the oldest dispatched job takes a slot when one is free, idle
// engine first, then more free slots, then the shorter predicted rest.
void Schedule::bind_at_pick() {
  if (unbound_.empty()) return;
  if (!v_.store && static_cast<int>(replay_.size()) >= kConsDepth) return;
  int best = -1;
  for (int e = 0; e < kEngines; e++) {
    if (free_slots(e) == 0) continue;
    if (best < 0) {
      best = e;
    } else if (idle(e) != idle(best)) {
      if (idle(e)) best = e;
    } else if (free_slots(e) != free_slots(best)) {
      if (free_slots(e) > free_slots(best)) best = e;
    } else if (remaining(e) < remaining(best)) {
      best = e;
    }
  }
  if (best < 0) return;
  const int job = unbound_.front();
  unbound_.pop_front();
  const int s = eng_[best].slots[0].state == 0 ? 0 : 1;
  Slot& slot  = eng_[best].slots[s];
  slot        = Slot{};
  slot.job    = job;
  slot.state  = 1;
  slot.order  = bind_count_++;
  slot.ops_left = 2;
  const Job& geometry = jobs_[job];
  const int fill = v_.store ? geometry.N / v_.lanes + 12 : cons_cycles(geometry.N);
  const int cons = new_op(job, fill);
  const int read = new_op(job, geometry.N / v_.lanes + 4);
  for (int op : {cons, read}) {
    ops_[op].targets[0][0] = best;
    ops_[op].targets[0][1] = s;
    ops_[op].count         = 1;
  }
  replay_.push_back(cons);
  readout_.push_back(read);
  out_.passes++;
}

// Release 1.0 move of a job waiting in a loaded slot to an idle engine.
void Schedule::move() {
  if (!v_.move || !unbound_.empty()) return;
  if (!v_.store && static_cast<int>(replay_.size()) >= kConsDepth) return;
  for (int e = 0; e < kEngines; e++) {
    const int other = 1 - e;
    if (!idle(e) || eng_[other].decoding < 0 || remaining(other) <= kMoveMin) continue;
    for (int s = 0; s < kSlots; s++) {
      Slot& slot = eng_[other].slots[s];
      if (slot.state != 2 || moves_[slot.job] > 0) continue;
      const int job = slot.job;
      if (!v_.copy) slot = Slot{};
      moves_[job]++;
      out_.moves++;
      unbound_.push_front(job);
      bind_at_pick();
      return;
    }
  }
}

// Binding at start: every free slot takes the oldest pending job that its
// engine does not hold. Both engines' slots are filled by one pass when they
// ask for the same job in the same cycle. One pass is commanded a cycle.
void Schedule::load_at_start() {
  int want[kEngines];
  for (int e = 0; e < kEngines; e++) {
    want[e] = -1;
    if (free_slots(e) == 0) continue;
    for (int job : pending_)
      if (!holds(e, job)) {
        want[e] = job;
        break;
      }
  }
  int job = -1;
  for (int e = 0; e < kEngines; e++) {
    if (want[e] < 0) continue;
    if (job < 0 || dispatched_[want[e]] < dispatched_[job]) job = want[e];
  }
  if (job < 0) return;
  const Job& geometry = jobs_[job];
  const int cons = new_op(job, geometry.N / v_.lanes + 12);
  const int read = new_op(job, geometry.N / v_.lanes + 4);
  int count = 0;
  for (int e = 0; e < kEngines; e++) {
    if (want[e] != job) continue;
    const int s = eng_[e].slots[0].state == 0 ? 0 : 1;
    Slot& slot  = eng_[e].slots[s];
    slot        = Slot{};
    slot.job    = job;
    slot.state  = 1;
    slot.order  = bind_count_;
    slot.ops_left = 2;
    for (int op : {cons, read}) {
      ops_[op].targets[count][0] = e;
      ops_[op].targets[count][1] = s;
      ops_[op].count             = count + 1;
    }
    count++;
  }
  bind_count_++;
  replay_.push_back(cons);
  readout_.push_back(read);
  out_.passes++;
  if (count == 2) out_.dual_passes++;
}

void Schedule::record() {
  bool all_out = true;
  for (int j = 0; j < kJobs && all_out; j++) {
    if (started_[j] != kNever) continue;
    bool loaded = false;
    for (int e = 0; e < kEngines; e++) loaded |= holds(e, j);
    all_out = loaded;
  }
  for (int e = 0; e < kEngines; e++) {
    const Engine& en = eng_[e];
    uint8_t cause;
    if (en.decoding >= 0) {
      cause = kBusy;
    } else if (free_slots(e) == kSlots) {
      cause = all_out ? kTail : kFeed;
    } else {
      bool ready = false;
      for (const auto& s : en.slots) ready |= s.state == 2;
      cause = ready ? kStart : kFill;
    }
    cause_[e].push_back(cause);
  }
}

Outcome Schedule::run() {
  expanded_at_.assign(kJobs, kNever);
  dispatched_.assign(kJobs, kNever);
  filled_at_.assign(kJobs, kNever);
  started_.assign(kJobs, kNever);
  done_.assign(kJobs, kNever);
  beats_left_.assign(kJobs, 0);
  store_of_.assign(kJobs, -1);
  moves_.assign(kJobs, 0);
  store_.assign(v_.store_entries, StoreEntry{});
  buffers_free_ = v_.buffers;
  expand_at_    = g_timing.expand_first;

  for (now_ = 0; retired_ < kJobs; now_++) {
    if (now_ > 2000000) {
      std::fprintf(stderr, "schedule hung: %s\n", v_.name);
      std::exit(2);
    }
    engines();
    bus();
    units();
    expand();
    dispatch();
    if (v_.bind_at_start) {
      load_at_start();
    } else {
      bind_at_pick();
      move();
    }
    record();
  }

  long first = kNever, last = 0;
  for (int j = 0; j < kJobs; j++) {
    if (first == kNever || started_[j] < first) first = started_[j];
    last = std::max(last, done_[j]);
  }
  out_.span   = last - first;
  out_.lowest = 1.0;
  for (int e = 0; e < kEngines; e++) {
    out_.busy[e] = static_cast<double>(eng_[e].busy) / out_.span;
    for (long c = first; c < last; c++) out_.split[e][cause_[e][c]] += 1.0 / out_.span;
    if (out_.busy[e] < out_.lowest) {
      out_.lowest        = out_.busy[e];
      out_.lowest_engine = e;
    }
  }
  return out_;
}

// =============================================================================
// Runs
// =============================================================================

struct JobSet {
  std::vector<Job> jobs[2];  // by order
};

void parallel_for(int count, int threads, const std::function<void(int)>& body) {
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; t++)
    pool.emplace_back([&, t] {
      for (int i = t; i < count; i += threads) body(i);
    });
  for (auto& worker : pool) worker.join();
}

const Memory kRandom = {2, 24, 70};
const Memory kLat150 = {150, 150, 70};

Outcome run_one(const Variant& v, const Memory& m, const std::vector<Job>& jobs, int rule, int seed, int order) {
  Schedule schedule(v, m, jobs, rule, static_cast<uint64_t>(seed) * 131 + order * 17 + (m.latency_min == 150) * 7);
  return schedule.run();
}

// job rates of the feed resources over the test's mix
void feed_rates(FILE* f, const std::vector<JobSet>& sets) {
  double beats = 0, bursts = 0, cons = 0, n16 = 0, n32 = 0, decode = 0, count = 0;
  for (const auto& set : sets)
    for (const auto& job : set.jobs[0]) {
      beats += job.beats;
      bursts += job.bursts;
      cons += cons_cycles(job.N);
      n16 += job.N / 16.0;
      n32 += job.N / 32.0;
      decode += job.cycles[0];
      count++;
    }
  beats /= count;
  bursts /= count;
  cons /= count;
  n16 /= count;
  n32 /= count;
  decode /= count;
  const double beat_time = beats / 0.7;
  const double lat150    = bursts * (150 + 0.5 * (2 + beats / bursts / 0.7)) / kReadsInFlight;
  std::fprintf(f, "| Resource | Cycles a job |\n|---|---|\n");
  std::fprintf(f, "| Mean decode, fast rule, two engines | %.1f (%.1f each) |\n", decode / 2, decode);
  std::fprintf(f, "| Construction, release 1.0 (every job) | %.1f |\n", cons);
  std::fprintf(f, "| Construction, store (3 misses in 48 jobs) | %.1f |\n", cons * 3 / kJobs);
  std::fprintf(f, "| LLR reads at a 70%% beat rate (%.2f beats, %.2f bursts a job) | %.1f |\n", beats, bursts, beat_time);
  std::fprintf(f, "| LLR reads at latency 150, eight bursts in flight | %.1f |\n", std::max(lat150, beat_time));
  std::fprintf(f, "| 7 buffers at latency 150, release 1.0 (5 feed buffers) | %.1f |\n",
               (150 + beats / 0.7 + n16 + 10) / 5);
  std::fprintf(f, "| Read-out, 16 LLRs a cycle (N/16 + 4) | %.1f |\n", n16 + 4);
  std::fprintf(f, "| Store replay, 16 a cycle (N/16 + 12) | %.1f |\n", n16 + 12);
  std::fprintf(f, "| Read-out, 32 LLRs a cycle (N/32 + 4) | %.1f |\n", n32 + 4);
  std::fprintf(f, "| Store replay, 32 a cycle (N/32 + 12) | %.1f |\n", n32 + 12);
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  int seeds   = 21;
  int threads = 2;
  std::string out_path;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg == "--seeds" && i + 1 < argc) seeds = std::atoi(argv[++i]);
    else if (arg == "--threads" && i + 1 < argc) threads = std::max(1, std::atoi(argv[++i]));
    else if (arg == "--out" && i + 1 < argc) out_path = argv[++i];
    else if (arg == "--exit-extra" && i + 1 < argc) g_settings.exit_extra = std::atof(argv[++i]);
    else if (arg == "--start-gap" && i + 1 < argc) g_timing.start_gap = std::atoi(argv[++i]);
    else if (arg == "--expand-every" && i + 1 < argc) g_timing.expand_every = std::atoi(argv[++i]);
    else {
      std::fprintf(stderr, "usage: %s [--seeds N] [--threads N] [--out FILE]\n", argv[0]);
      return 2;
    }
  }

  // decode cycle offset from the measured fast full decode, N 512 K 164 list 8
  {
    const Construction c = construct(140, 864);
    const double fast    = fast_at(c, 8).back();
    const double bitwise = bitwise_at(c).back();
    g_settings.fast_offset = 743 - fast;
    g_settings.bit_offset  = g_settings.fast_offset;
    std::printf("schedule, N 512 K 164 list 8: fast %.0f, bitwise %.0f cycles; offset %+.0f to the measured 743\n",
                fast, bitwise, g_settings.fast_offset);
  }

  std::vector<JobSet> sets(seeds);
  parallel_for(seeds * 2, threads, [&](int i) { sets[i / 2].jobs[i % 2] = make_jobs(i / 2 + 1, i % 2); });

  FILE* f = out_path.empty() ? stdout : std::fopen(out_path.c_str(), "w");
  if (!f) {
    std::perror(out_path.c_str());
    return 2;
  }

  {
    int hits = 0, dci = 0;
    double noise[3] = {}, count[3] = {};
    for (const auto& set : sets)
      for (const auto& job : set.jobs[0]) {
        dci += job.dci;
        hits += job.dci && job.hit;
        if (!job.dci) {
          const int level = job.n_log - 7;
          noise[level] += job.cycles[0];
          count[level]++;
        }
      }
    std::fprintf(f, "Job mix: %d of %d hidden DCIs decoded. Noise-only fast decode, mean cycles: N 128 %.1f, "
                    "N 256 %.1f, N 512 %.1f.\n\n",
                 hits, dci, noise[0] / count[0], noise[1] / count[1], noise[2] / count[2]);
  }
  feed_rates(f, sets);
  std::fprintf(f, "\n");

  // every variant, rule, memory, seed and order
  const Memory* memories[2] = {&kRandom, &kLat150};
  const char*   mem_names[2] = {"random", "lat150"};
  struct Row {
    int     variant, rule, mem;
    Outcome o[64][2];
  };
  std::vector<Row> rows;
  for (int v = 0; v < kVariantCount; v++)
    for (int rule = 0; rule < 2; rule++) {
      if (rule == 1 && v > 0) continue;
      for (int m = 0; m < 2; m++) rows.push_back({v, rule, m, {}});
    }
  parallel_for(static_cast<int>(rows.size()), threads, [&](int r) {
    Row& row = rows[r];
    for (int s = 0; s < seeds; s++)
      for (int order = 0; order < 2; order++)
        row.o[s][order] = run_one(kVariants[row.variant], *memories[row.mem], sets[s].jobs[order], row.rule, s + 1, order);
  });

  std::fprintf(f, "Seed 1, lowest-engine busy and that engine's idle split (%% of the window: no slot, "
                  "loading, ready waiting, held, tail).\n\n");
  std::fprintf(f, "| Variant | Rule | Memory | Order | Busy %% | No slot | Loading | Ready waiting | Held | Tail | "
                  "Other engine busy %% | Moves | Dual passes |\n|---|---|---|---|---|---|---|---|---|---|---|---|---|\n");
  for (const auto& row : rows)
    for (int order = 0; order < 2; order++) {
      const Outcome& o = row.o[0][order];
      std::fprintf(f, "| %s | %s | %s | %s | %.1f | ", kVariants[row.variant].name, row.rule ? "bitwise" : "fast",
                   mem_names[row.mem], order ? "random" : "aggregation", 100 * o.lowest);
      const int e = o.lowest_engine;
      std::fprintf(f, "%.1f | %.1f | %.1f | %.1f | %.1f | %.1f | %d | %d/%d |\n", 100 * o.split[e][kFeed],
                   100 * o.split[e][kFill], 100 * o.split[e][kStart], 100 * o.split[e][kHeld],
                   100 * o.split[e][kTail], 100 * o.busy[1 - e], o.moves, o.dual_passes, o.passes);
    }

  std::fprintf(f, "\nSeeds 1 to %d, both orders: lowest-engine busy (lowest, mean, count under 92%% of %d) "
                  "and the mean idle split of the lowest engine.\n\n", seeds, 2 * seeds);
  std::fprintf(f, "| Variant | Rule | Memory | Lowest %% | Lowest at | Mean %% | Under 92 | No slot | Loading | "
                  "Ready waiting | Held | Tail |\n|---|---|---|---|---|---|---|---|---|---|---|---|\n");
  for (const auto& row : rows) {
    double lowest = 1, mean = 0, split[6] = {};
    int under = 0, at_seed = 0, at_order = 0;
    for (int s = 0; s < seeds; s++)
      for (int order = 0; order < 2; order++) {
        const Outcome& o = row.o[s][order];
        mean += o.lowest / (2 * seeds);
        under += o.lowest < 0.92;
        for (int k = 0; k < 6; k++) split[k] += o.split[o.lowest_engine][k] / (2 * seeds);
        if (o.lowest < lowest) {
          lowest   = o.lowest;
          at_seed  = s + 1;
          at_order = order;
        }
      }
    std::fprintf(f, "| %s | %s | %s | %.1f | seed %d %s | %.1f | %d | %.1f | %.1f | %.1f | %.1f | %.1f |\n",
                 kVariants[row.variant].name, row.rule ? "bitwise" : "fast", mem_names[row.mem], 100 * lowest,
                 at_seed, at_order ? "random" : "aggregation", 100 * mean, under, 100 * split[kFeed],
                 100 * split[kFill], 100 * split[kStart], 100 * split[kHeld], 100 * split[kTail]);
  }
  if (f != stdout) std::fclose(f);
  return 0;
}
