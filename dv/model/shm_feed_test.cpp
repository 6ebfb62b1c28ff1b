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

#include "shm_feed.h"

using namespace feed;

namespace {

// =============================================================================
// Feed variants
// =============================================================================

struct Variant {
  std::string name;
  bool store         = true;   // construction store, looked up at dispatch
  bool bind_at_start = false;  // pending list, copies in both engines, no move
  bool move          = true;   // move of a waiting job
  int  buffers       = 7;
  int  lanes         = 16;     // LLRs a cycle of a slot fill
  int  rows          = 1;      // construction rows a cycle of a slot fill
  int  store_entries = 4;
  bool copy          = false;  // the move loads a copy and leaves the job where it waits
  int  window        = 32;     // reorder window, jobs
  int  pick_latency  = 0;      // cycles from expansion to a job the pick sees
  int  slots         = 2;      // slots an engine, 3 bounds fills overlapping the decode
  int  start_gap     = -1;     // decode end to the next start, -1 takes the timing's
  int  burst         = 16;     // beats of an LLR burst at most
  bool tight         = false;  // rest predicted from the fast schedule's node counts
  int  move_min      = 128;    // predicted rest above which a job moves
  bool prefer_stored = false;  // pick prefers a stored construction among equal N
  bool share_read    = false;  // a candidate's second job takes the first job's LLR bytes
  bool escalate      = false;  // first attempt at kStartList, retry at list 8
  unsigned features  = 0;
};

// Release 1.0 study, on the test mix only
std::vector<Variant> legacy_variants() {
  std::vector<Variant> list;
  auto add = [&](const char* name, bool store, bool bind, bool move, int buffers, int lanes, bool copy) {
    Variant v;
    v.name          = name;
    v.store         = store;
    v.bind_at_start = bind;
    v.move          = move;
    v.buffers       = buffers;
    v.lanes         = lanes;
    v.store_entries = store ? 4 : 0;
    v.copy          = copy;
    list.push_back(v);
  };
  add("V0 release 1.0",                  false, false, true,  7, 16, false);
  add("V1 V0 + store",                   true,  false, true,  7, 16, false);
  add("V2 store + bind at start",        true,  true,  false, 7, 16, false);
  add("V3 V2 + 32-LLR fill",             true,  true,  false, 7, 32, false);
  add("V4 V2 + 9 buffers",               true,  true,  false, 9, 16, false);
  add("V5 V2 + 32-LLR fill + 9 buffers", true,  true,  false, 9, 32, false);
  add("V6 V1 without move",              true,  false, false, 7, 16, false);
  add("V7 V1 + 32-LLR fill",             true,  false, true,  7, 32, false);
  add("V8 V1 + 32-LLR fill + 9 buffers", true,  false, true,  9, 32, false);
  add("V9 V1 with copy for move",        true,  false, true,  7, 16, true);
  add("V10 V9 + 32-LLR fill",            true,  false, true,  7, 32, true);
  return list;
}

// Feed rework features, each added to release 1.1 (V1)
enum Feature : unsigned {
  kWindow64 = 1u << 0,   // 64-job window, pick over it 2 cycles late
  kPick1    = 1u << 1,   // the same pick 1 cycle late
  kFill32   = 1u << 2,   // 32 LLRs and two construction rows a cycle
  kSlot3    = 1u << 3,   // third slot, the bound of fills overlapping the decode
  kGap1     = 1u << 4,   // next start in the cycle after a decode ends
  kGap0     = 1u << 5,   // next start overlapped with the last steps
  kBurst64  = 1u << 6,   // LLR bursts of up to 64 beats
  kTight    = 1u << 7,   // rest predicted from node counts, move above 64
  kStore8   = 1u << 8,
  kStore16  = 1u << 9,
  kPrefer   = 1u << 10,  // registered hit bits, stored construction first among equal N
  kShare    = 1u << 11,  // one LLR read for both sizes of a candidate
};
constexpr int kFeatureCount = 12;
const char* const kFeatureName[kFeatureCount] = {"W64", "W64/1", "F32", "S3", "G1", "G0",
                                                 "B64", "T",     "E8",  "E16", "P", "R"};

Variant feature_variant(unsigned features) {
  Variant v;
  v.features = features;
  if (features == 0) v.name = "release 1.1";
  for (int f = 0; f < kFeatureCount; f++)
    if (features & (1u << f)) v.name += (v.name.empty() ? "" : " + ") + std::string(kFeatureName[f]);
  if (features & (kWindow64 | kPick1)) {
    v.window       = 64;
    v.pick_latency = (features & kPick1) ? 1 : 2;
  }
  if (features & kFill32) {
    v.lanes = 32;
    v.rows  = 2;
  }
  if (features & kSlot3) v.slots = 3;
  if (features & kGap1) v.start_gap = 1;
  if (features & kGap0) v.start_gap = 0;
  if (features & kBurst64) v.burst = 64;
  if (features & kTight) {
    v.tight    = true;
    v.move_min = 64;
  }
  if (features & kStore8) v.store_entries = 8;
  if (features & kStore16) v.store_entries = 16;
  if (features & kPrefer) v.prefer_stored = true;
  if (features & kShare) v.share_read = true;
  return v;
}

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
  int    jobs          = 0;
  int    moves         = 0;
  int    passes        = 0;
  int    dual_passes   = 0;
  int    drops         = 0;
  int    constructions = 0;
  int    retries       = 0;
};

constexpr int  kEngines      = 2;
constexpr int  kSlotsMax     = 3;
constexpr int  kReadsInFlight = 8;
constexpr int  kConsDepth    = 4;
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
      : v_(variant), mem_(memory), jobs_(jobs), rule_(rule), draw_(seed), jobs_count_(static_cast<int>(jobs.size())) {}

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
    Slot slots[kSlotsMax];
    int  decoding   = -1;  // slot
    long end        = 0;
    long start      = 0;
    long next_start = 0;
    long busy       = 0;
    bool retrying   = false;
    int  moved_out  = 0;
  };
  struct Burst {
    int  job;
    int  beats;
    long ready;
  };
  struct StoreEntry {
    int  a        = -1;
    int  e        = -1;
    int  N        = 0;
    bool building = false;
    long used     = 0;
    int  users    = 0;  // dispatched jobs not yet started
  };

  const Variant&          v_;
  const Memory&           mem_;
  const std::vector<Job>& jobs_;
  int                     rule_;
  Draw                    draw_;
  long                    now_ = 0;
  int                     jobs_count_;

  // job state
  std::vector<long> expanded_at_, dispatched_, filled_at_, started_, done_;
  std::vector<int>  beats_left_, store_of_, moves_, share_of_;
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

  int  decode_cycles(int job) const { return v_.escalate ? jobs_[job].first : jobs_[job].cycles[rule_]; }
  int  start_gap() const { return v_.start_gap >= 0 ? v_.start_gap : g_timing.start_gap; }
  int  stored(int job) const {
    for (size_t i = 0; i < store_.size(); i++)
      if (store_[i].a == jobs_[job].a && store_[i].e == jobs_[job].e) return static_cast<int>(i);
    return -1;
  }
  int  rows_cycles(int N) const { return v_.rows == 2 ? (N / 16 + 12 + 1) / 2 : N / v_.lanes + 12; }
  void read_llrs(int job);

  // The shared bytes are recovered again into the second job's buffer, 16 a cycle.
  long share_copy(int job) const { return g_timing.beat_to_fill + jobs_[job].N / 16; }
  int  remaining(int e) const;
  bool holds(int e, int job) const {
    for (const auto& s : eng_[e].slots)
      if (s.state != 0 && s.job == job && !s.dropped) return true;
    return false;
  }
  int  free_slots(int e) const {
    int count = 0;
    for (int s = 0; s < v_.slots; s++) count += eng_[e].slots[s].state == 0;
    return count;
  }
  bool idle(int e) const { return eng_[e].decoding < 0 && free_slots(e) == v_.slots; }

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
  const bool   first = v_.escalate && !en.retrying;
  const double full  = first && v_.tight ? job.first_full : job.full[rule_];
  const double spent = static_cast<double>(now_ - en.start);
  if (v_.tight) return static_cast<int>(std::max(0.0, full - spent) + 8);
  const double over  = 70.0 * job.N / 512;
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
  if (expand_next_ >= jobs_count_ || now_ < expand_at_) return;
  if (expand_next_ >= v_.window + retired_) return;
  expanded_at_[expand_next_++] = now_;
  expand_at_ = now_ + g_timing.expand_every;
}

// Largest N first, then expansion order, one a cycle while a buffer is free.
// A pick of latency L sees only jobs expanded L cycles or more before.
void Schedule::dispatch() {
  if (buffers_free_ == 0) return;
  int pick = -1;
  for (int j = 0; j < expand_next_; j++) {
    if (dispatched_[j] != kNever || expanded_at_[j] > now_ - v_.pick_latency) continue;
    if (pick < 0 || jobs_[j].N > jobs_[pick].N) {
      pick = j;
    } else if (v_.prefer_stored && jobs_[j].N == jobs_[pick].N && stored(pick) < 0 && stored(j) >= 0) {
      pick = j;
    }
  }
  if (pick < 0) return;
  if (v_.store) {
    int  hit      = stored(pick);
    int  victim   = -1;
    for (size_t i = 0; i < store_.size(); i++) {
      const StoreEntry& entry = store_[i];
      if (entry.users > 0 || entry.building) continue;
      if (victim < 0 || entry.used < store_[victim].used) victim = static_cast<int>(i);
    }

    // Without registered hit bits the lookup stays out of the decision, so
    // even a hit waits for a free entry.
    if (victim < 0 && !(v_.prefer_stored && hit >= 0)) return;
    if (hit < 0) {
      if (static_cast<int>(cons_queue_.size()) >= kConsDepth) return;
      StoreEntry& entry = store_[victim];
      entry.a        = jobs_[pick].a;
      entry.e        = jobs_[pick].e;
      entry.N        = jobs_[pick].N;
      entry.building = true;
      cons_queue_.push_back(victim);
      hit = victim;
      out_.constructions++;
    }
    store_[hit].used = now_;
    store_[hit].users++;
    store_of_[pick] = hit;
  }
  dispatched_[pick] = now_;
  buffers_free_--;
  pending_.push_back(pick);
  unbound_.push_back(pick);

  if (v_.share_read) {
    for (int j = 0; j < jobs_count_; j++) {
      if (j == pick || jobs_[j].candidate != jobs_[pick].candidate || jobs_[j].N != jobs_[pick].N) continue;
      if (dispatched_[j] == kNever || started_[j] != kNever || share_of_[j] >= 0) continue;
      share_of_[pick] = j;
      if (filled_at_[j] != kNever) filled_at_[pick] = std::max(filled_at_[j], now_) + share_copy(pick);
      return;
    }
  }
  read_llrs(pick);
}

// Bursts end at lines of the burst length, or at 4 KB for 64-beat bursts.
void Schedule::read_llrs(int job) {
  const Job&     geometry   = jobs_[job];
  const uint32_t first_beat = geometry.addr / 16;
  const uint32_t last_beat  = (geometry.addr + geometry.e - 1) / 16;
  const uint32_t line       = v_.burst == 16 ? 16 : 256;
  beats_left_[job]          = static_cast<int>(last_beat - first_beat + 1);
  uint32_t beat             = first_beat;
  for (int b = 0; beat <= last_beat; b++) {
    const uint32_t size = std::min({static_cast<uint32_t>(v_.burst), last_beat - beat + 1, line - beat % line});
    ar_queue_.push_back({job, static_cast<int>(size), 0});
    ar_valid_at_.push_back(now_ + v_.pick_latency + g_timing.request_to_ar + b);
    beat += size;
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
    if (--beats_left_[job] == 0) {
      filled_at_[job] = now_ + g_timing.beat_to_fill;
      for (int j = 0; j < jobs_count_; j++)
        if (share_of_[j] == job) filled_at_[j] = filled_at_[job] + share_copy(j);
    }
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
      if (cons_busy_ == 0) cons_busy_ = now_ + cons_cycles(entry.N);
      if (now_ >= cons_busy_) {
        entry.building = false;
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
        } else if (!store_[store_of_[op.job]].building && now_ >= replay_busy_) {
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
  for (int s = 0; s < v_.slots; s++) {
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
      // The retry keeps the slot and restarts after the start gap, which
      // counts as busy. The predicted rest starts again from here.
      if (v_.escalate && !en.retrying && jobs_[en.slots[en.decoding].job].retry) {
        en.retrying = true;
        en.start    = now_;
        en.end      = now_ + start_gap() + jobs_[en.slots[en.decoding].job].cycles[rule_];
        en.busy += en.end - en.start;
        out_.retries++;
        continue;
      }
      en.retrying     = false;
      Slot& slot      = en.slots[en.decoding];
      done_[slot.job] = now_;
      slot            = Slot{};
      en.decoding     = -1;
      en.next_start   = now_ + start_gap();
      while (retired_ < jobs_count_ && done_[retired_] != kNever) retired_++;
    }
  }
  for (int e = 0; e < kEngines; e++) {
    Engine& en = eng_[e];
    if (en.decoding >= 0 || now_ < en.next_start) continue;
    int pick = -1;
    for (int s = 0; s < v_.slots; s++) {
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
    if (v_.store) store_[store_of_[slot.job]].users--;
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
  int s = 0;
  while (eng_[best].slots[s].state != 0) s++;
  Slot& slot  = eng_[best].slots[s];
  slot        = Slot{};
  slot.job    = job;
  slot.state  = 1;
  slot.order  = bind_count_++;
  slot.ops_left = 2;
  const Job& geometry = jobs_[job];
  const int fill = v_.store ? rows_cycles(geometry.N) : cons_cycles(geometry.N);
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
    if (!idle(e) || eng_[other].decoding < 0 || remaining(other) <= v_.move_min) continue;
    for (int s = 0; s < v_.slots; s++) {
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
  const int cons = new_op(job, rows_cycles(geometry.N));
  const int read = new_op(job, geometry.N / v_.lanes + 4);
  int count = 0;
  for (int e = 0; e < kEngines; e++) {
    if (want[e] != job) continue;
    int s = 0;
    while (eng_[e].slots[s].state != 0) s++;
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
  for (int j = 0; j < jobs_count_ && all_out; j++) {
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
    } else if (free_slots(e) == v_.slots) {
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
  expanded_at_.assign(jobs_count_, kNever);
  dispatched_.assign(jobs_count_, kNever);
  filled_at_.assign(jobs_count_, kNever);
  started_.assign(jobs_count_, kNever);
  done_.assign(jobs_count_, kNever);
  beats_left_.assign(jobs_count_, 0);
  store_of_.assign(jobs_count_, -1);
  moves_.assign(jobs_count_, 0);
  share_of_.assign(jobs_count_, -1);
  store_.assign(v_.store_entries, StoreEntry{});
  buffers_free_ = v_.buffers;
  expand_at_    = g_timing.expand_first;

  for (now_ = 0; retired_ < jobs_count_; now_++) {
    if (now_ > 2000000) {
      std::fprintf(stderr, "schedule hung: %s\n", v_.name.c_str());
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
  for (int j = 0; j < jobs_count_; j++) {
    if (first == kNever || started_[j] < first) first = started_[j];
    last = std::max(last, done_[j]);
  }
  out_.span   = last - first;
  out_.jobs   = jobs_count_;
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

const char* const kMixName[2]    = {"test mix", "search mix"};
const char* const kMemoryName[2] = {"random latency 2 to 24", "fixed latency 150"};

// Estimated RTL work of each feature, in units of about a week of design and
// verification, used only to rank the features.
const double kFeatureWork[kFeatureCount] = {3, 3, 2, 3, 1, 2, 1, 1.5, 0.5, 1, 1, 2};

Outcome run_one(const Variant& v, const Memory& m, const std::vector<Job>& jobs, int rule, int seed, int order) {
  Schedule schedule(v, m, jobs, rule, static_cast<uint64_t>(seed) * 131 + order * 17 + (m.latency_min == 150) * 7);
  return schedule.run();
}

struct Beats {
  double beats = 0, bursts16 = 0, bursts64 = 0;
};

Beats beats_of(const Job& job) {
  Beats          b;
  const uint32_t first = job.addr / 16, last = (job.addr + job.e - 1) / 16;
  b.beats              = last - first + 1;
  for (int pass = 0; pass < 2; pass++) {
    const uint32_t most = pass ? 64 : 16, line = pass ? 256 : 16;
    for (uint32_t beat = first; beat <= last;) {
      beat += std::min({most, last - beat + 1, line - beat % line});
      (pass ? b.bursts64 : b.bursts16) += 1;
    }
  }
  return b;
}

// cycles a job of each feed resource over a mix
void feed_rates(FILE* f, const std::vector<std::vector<Job>>& sets) {
  double beats = 0, b16 = 0, b64 = 0, cons = 0, n16 = 0, n32 = 0, rows2 = 0, decode = 0, count = 0, keys = 0;
  for (const auto& jobs : sets) {
    std::vector<std::pair<int, int>> seen;
    for (const auto& job : jobs) {
      const Beats b = beats_of(job);
      beats += b.beats;
      b16 += b.bursts16;
      b64 += b.bursts64;
      cons += cons_cycles(job.N);
      n16 += job.N / 16.0;
      n32 += job.N / 32.0;
      rows2 += (job.N / 16 + 13) / 2;
      decode += job.cycles[0];
      count++;
      if (std::find(seen.begin(), seen.end(), std::make_pair(job.a, job.e)) == seen.end()) {
        seen.push_back({job.a, job.e});
        keys += cons_cycles(job.N);
      }
    }
  }
  for (double* x : {&beats, &b16, &b64, &cons, &n16, &n32, &rows2, &decode}) *x /= count;
  keys /= count;
  const double beat_time = beats / 0.7;
  auto lat150 = [&](double bursts) {
    return std::max(beat_time, bursts * (150 + 0.5 * (2 + beats / bursts / 0.7)) / kReadsInFlight);
  };
  std::fprintf(f, "| Resource | Cycles a job |\n|---|---|\n");
  std::fprintf(f, "| Mean decode, fast rule, two engines | %.1f (%.1f each) |\n", decode / 2, decode);
  std::fprintf(f, "| Construction, every job (release 1.0) | %.1f |\n", cons);
  std::fprintf(f, "| Construction, store, one a key | %.1f |\n", keys);
  std::fprintf(f, "| LLR reads at a 70%% beat rate (%.2f beats a job) | %.1f |\n", beats, beat_time);
  std::fprintf(f, "| LLR reads at latency 150, 16-beat bursts (%.2f a job), eight in flight | %.1f |\n", b16, lat150(b16));
  std::fprintf(f, "| LLR reads at latency 150, 64-beat bursts (%.2f a job), eight in flight | %.1f |\n", b64, lat150(b64));
  std::fprintf(f, "| Read-out, 16 LLRs a cycle (N/16 + 4) | %.1f |\n", n16 + 4);
  std::fprintf(f, "| Store rows, one a cycle (N/16 + 12) | %.1f |\n", n16 + 12);
  std::fprintf(f, "| Read-out, 32 LLRs a cycle (N/32 + 4) | %.1f |\n", n32 + 4);
  std::fprintf(f, "| Store rows, two a cycle ((N/16 + 12) / 2) | %.1f |\n", rows2);
}

struct Row {
  Variant              variant;
  int                  mix, rule, mem;
  std::vector<Outcome> o[2];  // by order, seed
};

struct Summary {
  double lowest = 1, mean = 0, worst[6] = {};
  int    under = 0, at_seed = 0, at_order = 0;
};

Summary summarize(const Row& row) {
  Summary   sum;
  const int seeds = static_cast<int>(row.o[0].size());
  for (int s = 0; s < seeds; s++)
    for (int order = 0; order < 2; order++) {
      const Outcome& o = row.o[order][s];
      sum.mean += o.lowest / (2 * seeds);
      sum.under += o.lowest < 0.92;
      for (int k = 0; k < 6; k++) sum.worst[k] = std::max(sum.worst[k], o.split[o.lowest_engine][k]);
      if (o.lowest < sum.lowest) {
        sum.lowest   = o.lowest;
        sum.at_seed  = s + 1;
        sum.at_order = order;
      }
    }
  return sum;
}

void print_table(FILE* f, const std::vector<Row>& rows, int mix, int mem, int seeds) {
  std::fprintf(f, "\n%s, %s, seeds 1 to %d in both orders: lowest-engine busy (lowest, mean, count under 92%% of "
                  "%d) and the largest share of each idle cause of the lowest engine over the runs.\n\n",
               kMixName[mix], kMemoryName[mem], seeds, 2 * seeds);
  std::fprintf(f, "| Variant | Rule | Lowest %% | Lowest at | Mean %% | Under 92 | Tail | Loading | Ready waiting | "
                  "No slot |\n|---|---|---|---|---|---|---|---|---|---|\n");
  for (const auto& row : rows) {
    if (row.mix != mix || row.mem != mem) continue;
    const Summary s = summarize(row);
    std::fprintf(f, "| %s | %s | %.1f | seed %d %s | %.1f | %d | %.1f | %.1f | %.1f | %.1f |\n",
                 row.variant.name.c_str(), row.rule ? "bitwise" : "fast", 100 * s.lowest, s.at_seed,
                 s.at_order ? "random" : "aggregation", 100 * s.mean, s.under, 100 * s.worst[kTail],
                 100 * s.worst[kFill], 100 * s.worst[kStart], 100 * s.worst[kFeed]);
  }
}

// lowest busy over both mixes at the random latency, fast rule
double both_lowest(const std::vector<Row>& rows, unsigned features) {
  double lowest = 2;
  for (const auto& row : rows)
    if (row.variant.features == features && row.variant.name.rfind("V", 0) != 0 && row.mem == 0 && row.rule == 0)
      lowest = std::min(lowest, summarize(row).lowest);
  return lowest;
}

double work_of(unsigned features) {
  double work = 0;
  for (int f = 0; f < kFeatureCount; f++)
    if (features & (1u << f)) work += kFeatureWork[f];
  return work;
}

// Feature sets run on both mixes: each feature alone, then the combinations.
std::vector<unsigned> feature_sets() {
  const unsigned base = kWindow64 | kFill32 | kGap1;
  std::vector<unsigned> sets = {0};
  for (int f = 0; f < kFeatureCount; f++) sets.push_back(1u << f);
  const unsigned combos[] = {
      kWindow64 | kFill32,
      kWindow64 | kGap1,
      kFill32 | kGap1,
      base,
      base | kBurst64,
      base | kTight,
      base | kPrefer,
      base | kStore8 | kPrefer,
      base | kBurst64 | kTight,
      base | kBurst64 | kTight | kPrefer,
      base | kBurst64 | kTight | kStore8 | kPrefer,
      base | kBurst64 | kTight | kStore16 | kPrefer,
      base | kBurst64 | kTight | kStore8 | kPrefer | kShare,
      base | kBurst64 | kTight | kStore8 | kPrefer | kSlot3,
      (base & ~kGap1) | kGap0 | kBurst64 | kTight | kStore8 | kPrefer,
      (base & ~kWindow64) | kPick1 | kBurst64 | kTight | kStore8 | kPrefer,
      base | kShare,
      base | kBurst64 | kShare,
      base | kBurst64 | kTight | kShare,
      kWindow64 | kFill32 | kGap0 | kBurst64 | kTight | kStore8 | kPrefer | kShare | kSlot3,
      kFill32 | kGap0 | kBurst64 | kShare,
      kWindow64 | kFill32 | kGap0 | kBurst64 | kShare,
      kWindow64 | kFill32 | kGap0 | kBurst64 | kTight | kShare,
      kWindow64 | kFill32 | kGap0 | kBurst64 | kTight | kStore8 | kShare,
      kWindow64 | kFill32 | kGap0 | kBurst64 | kTight | kStore8 | kPrefer | kShare,
      kFill32 | kGap1 | kBurst64 | kShare,
      kFill32 | kGap0 | kShare,
      kFill32 | kGap0 | kBurst64 | kShare | kStore8,
      kFill32 | kGap0 | kBurst64 | kShare | kTight,
      kFill32 | kGap0 | kBurst64 | kShare | kPrefer,
      kFill32 | kGap0 | kBurst64 | kShare | kStore8 | kPrefer,
      kFill32 | kGap0 | kBurst64 | kShare | kSlot3,
      kPick1 | kFill32 | kGap0 | kBurst64 | kShare,
      kPick1 | kFill32 | kGap0 | kBurst64 | kShare | kStore8,
      kFill32 | kGap1 | kBurst64 | kShare | kStore8,
      kFill32 | kGap0 | kShare | kStore8,
      kFill32 | kGap0 | kBurst64 | kStore8,
      kWindow64 | kFill32 | kGap1 | kBurst64 | kStore8 | kShare,
      kPick1 | kFill32 | kGap1 | kBurst64 | kStore8 | kShare,
  };
  for (unsigned c : combos) sets.push_back(c);
  return sets;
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
    else if (arg == "--threads" && i + 1 < argc) threads = std::min(3, std::max(1, std::atoi(argv[++i])));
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
    double fast = 0, bitwise = 0;
    calibrate(&fast, &bitwise);
    std::printf("schedule, N 512 K 164 list 8: fast %.0f, bitwise %.0f cycles; offset %+.0f to the measured 743\n",
                fast, bitwise, g_settings.fast_offset);
  }

  // sets[mix][seed * 2 + order]
  std::vector<std::vector<Job>> sets[2];
  for (int mix = 0; mix < 2; mix++) {
    sets[mix].resize(2 * seeds);
    parallel_for(2 * seeds, threads, [&](int i) {
      sets[mix][i] = make_jobs(static_cast<MixKind>(mix), i / 2 + 1, i % 2, mix == kTestMix);
    });
  }

  FILE* f = out_path.empty() ? stdout : std::fopen(out_path.c_str(), "w");
  if (!f) {
    std::perror(out_path.c_str());
    return 2;
  }

  // every variant, mix, rule, memory, seed and order
  const Memory*    memories[2] = {&kRandom, &kLat150};
  std::vector<Row> rows;
  auto run_rows = [&](size_t from) {
    parallel_for(static_cast<int>(rows.size() - from), threads, [&](int i) {
      Row& row = rows[from + i];
      for (int order = 0; order < 2; order++) {
        row.o[order].resize(seeds);
        for (int s = 0; s < seeds; s++)
          row.o[order][s] =
              run_one(row.variant, *memories[row.mem], sets[row.mix][2 * s + order], row.rule, s + 1, order);
      }
    });
  };
  auto add_features = [&](unsigned features) {
    for (int mix = 0; mix < 2; mix++)
      for (int m = 0; m < 2; m++) rows.push_back({feature_variant(features), mix, 0, m, {}});
  };
  const auto legacy = legacy_variants();
  for (size_t v = 0; v < legacy.size(); v++)
    for (int rule = 0; rule < (v == 0 ? 2 : 1); rule++)
      for (int m = 0; m < 2; m++) rows.push_back({legacy[v], kTestMix, rule, m, {}});
  const auto feature_list = feature_sets();
  for (unsigned features : feature_list) add_features(features);
  const unsigned built = kGap1 | kBurst64 | kStore8;
  if (std::find(feature_list.begin(), feature_list.end(), built) == feature_list.end()) add_features(built);
  run_rows(0);

  // The choice: the least work of the sets at 94% or more on both mixes, or
  // else, within 0.5 points of the best lowest figure, the fewest runs under
  // 92% and then the least work, because lowest figures closer than that
  // differ by the seeds' hits rather than by the feed.
  auto under_both = [&](unsigned features) {
    int under = 0;
    for (const auto& row : rows)
      if (row.variant.features == features && row.variant.name.rfind("V", 0) != 0 && row.mem == 0)
        under += summarize(row).under;
    return under;
  };
  double best = 0;
  for (unsigned features : feature_list) best = std::max(best, both_lowest(rows, features));
  const bool reached = best >= 0.94;
  unsigned   chosen  = 0;
  bool       any     = false;
  for (unsigned features : feature_list) {
    const double lowest = both_lowest(rows, features);
    if (reached ? lowest < 0.94 : lowest < best - 0.005) continue;
    const auto key = std::make_pair(reached ? 0 : under_both(features), work_of(features));
    if (!any || key < std::make_pair(reached ? 0 : under_both(chosen), work_of(chosen))) chosen = features;
    any = true;
  }
  const double chosen_lowest = both_lowest(rows, chosen);
  const double chosen_work   = work_of(chosen);
  const size_t left_from = rows.size();
  for (int k = 0; k < kFeatureCount; k++) {
    const unsigned without = chosen & ~(1u << k);
    if (without != chosen && std::find(feature_list.begin(), feature_list.end(), without) == feature_list.end())
      add_features(without);
  }
  run_rows(left_from);

  for (int mix = 0; mix < 2; mix++) {
    int hits = 0, dci = 0;
    double noise[3] = {}, count[3] = {};
    for (const auto& jobs : sets[mix])
      for (const auto& job : jobs) {
        dci += job.dci;
        hits += job.dci && job.hit;
        if (!job.dci) {
          noise[job.n_log - 7] += job.cycles[0];
          count[job.n_log - 7]++;
        }
      }
    std::fprintf(f, "%s%s: %zu jobs a set, %d of %d hidden DCIs decoded. Noise-only fast decode, mean cycles: "
                    "N 128 %.1f, N 256 %.1f, N 512 %.1f.\n\n",
                 mix ? "\n" : "", kMixName[mix], sets[mix][0].size(), hits, dci, noise[0] / count[0],
                 noise[1] / count[1], noise[2] / count[2]);
    feed_rates(f, sets[mix]);
    for (int m = 0; m < 2; m++) print_table(f, rows, mix, m, seeds);
  }

  // features ranked by what the choice loses without each
  auto mix_lowest = [&](unsigned features, int mix) {
    double lowest = 2;
    for (const auto& row : rows)
      if (row.variant.features == features && row.variant.name.rfind("V", 0) != 0 && row.mix == mix && row.mem == 0)
        lowest = std::min(lowest, summarize(row).lowest);
    return lowest;
  };
  std::fprintf(f, "\nChoice: %s, lowest %.1f%% over both mixes at random latency (test mix %.1f%%, search mix "
                  "%.1f%%), %s 94%%, %d runs of %d under 92%%, estimated work %.1f.\n",
               feature_variant(chosen).name.c_str(), 100 * chosen_lowest, 100 * mix_lowest(chosen, 0),
               100 * mix_lowest(chosen, 1), reached ? "at least" : "below", under_both(chosen), 4 * seeds, chosen_work);
  auto lowest_at = [&](unsigned features, int mix, int mem) {
    double lowest = 2;
    for (const auto& row : rows)
      if (row.variant.features == features && row.variant.name.rfind("V", 0) != 0 && row.mix == mix && row.mem == mem)
        lowest = std::min(lowest, summarize(row).lowest);
    return lowest;
  };
  std::fprintf(f, "\nBuilt: %s, lowest at random latency %.1f%% on the test mix and %.1f%% on the search mix, "
                  "at fixed latency 150 %.1f%% and %.1f%%.\n",
               feature_variant(built).name.c_str(), 100 * lowest_at(built, 0, 0), 100 * lowest_at(built, 1, 0),
               100 * lowest_at(built, 0, 1), 100 * lowest_at(built, 1, 1));
  std::fprintf(f, "\nFeatures, lowest busy at random latency: each alone on release 1.1 (test mix %.1f%%, search mix "
                  "%.1f%%), and the choice without it.\n\n| Feature | Work | Alone, test | Alone, search | "
                  "Without, test | Without, search | Loss | Loss a unit |\n|---|---|---|---|---|---|---|---|\n",
               100 * mix_lowest(0, 0), 100 * mix_lowest(0, 1));
  for (int k = 0; k < kFeatureCount; k++) {
    const unsigned bit = 1u << k;
    std::fprintf(f, "| %s | %.1f | %.1f | %.1f | ", kFeatureName[k], kFeatureWork[k], 100 * mix_lowest(bit, 0),
                 100 * mix_lowest(bit, 1));
    if (chosen & bit) {
      const unsigned without = chosen & ~bit;
      const double   loss    = chosen_lowest - both_lowest(rows, without);
      std::fprintf(f, "%.1f | %.1f | %+.1f | %+.2f |\n", 100 * mix_lowest(without, 0), 100 * mix_lowest(without, 1),
                   100 * loss, 100 * loss / kFeatureWork[k]);
    } else {
      std::fprintf(f, "not chosen | | | |\n");
    }
  }

  std::fprintf(f, "\nSeed 1, test mix, release 1.0 under the fast rule, lowest engine's idle split.\n\n");
  std::fprintf(f, "| Memory | Order | Busy %% | No slot | Loading | Ready waiting | Held | Tail | Other engine busy %% |"
                  "\n|---|---|---|---|---|---|---|---|---|\n");
  for (const auto& row : rows) {
    if (row.variant.name != "V0 release 1.0" || row.rule != 0) continue;
    for (int order = 0; order < 2; order++) {
      const Outcome& o = row.o[order][0];
      const int      e = o.lowest_engine;
      std::fprintf(f, "| %s | %s | %.1f | %.1f | %.1f | %.1f | %.1f | %.1f | %.1f |\n", kMemoryName[row.mem],
                   order ? "random" : "aggregation", 100 * o.lowest, 100 * o.split[e][kFeed],
                   100 * o.split[e][kFill], 100 * o.split[e][kStart], 100 * o.split[e][kHeld],
                   100 * o.split[e][kTail], 100 * o.busy[1 - e]);
    }
  }
  // =============================================================================
  // Adaptive list escalation on the built feed
  // =============================================================================

  std::vector<Row> escalation;
  for (int mix = 0; mix < 2; mix++)
    for (int m = 0; m < 2; m++)
      for (int on = 0; on < 2; on++) {
        Variant variant  = feature_variant(built);
        variant.escalate = on == 1;
        escalation.push_back({variant, mix, 0, m, {}});
      }
  parallel_for(static_cast<int>(escalation.size()), threads, [&](int i) {
    Row& row = escalation[i];
    for (int order = 0; order < 2; order++) {
      row.o[order].resize(seeds);
      for (int s = 0; s < seeds; s++)
        row.o[order][s] = run_one(row.variant, *memories[row.mem], sets[row.mix][2 * s + order], 0, s + 1, order);
    }
  });

  const int restart = feature_variant(built).start_gap;
  std::fprintf(f, "\nEscalation from list %d to list 8, fast rule, P3 limit. The first attempt is the reference "
                  "model's list-%d decode of the job's own bytes, timed on the list-%d node walk with the list-8 "
                  "offset. It is retried at list 8 when it stops where every path has failed and m is not above "
                  "the limit. The retry restarts %d cycle%s after the first attempt ends (the start gap of %s), "
                  "takes the job's list-8 decode time and counts as busy with the restart.\n\n",
               kStartList, kStartList, kStartList, restart, restart == 1 ? "" : "s",
               feature_variant(built).name.c_str());
  std::fprintf(f, "| Mix and jobs | Count | Hit at list %d | Ended by the limit | Retried | Final otherwise | Retried %% |\n"
                  "|---|---|---|---|---|---|---|\n",
               kStartList);
  const char* const kind_name[4] = {"noise-only candidate", "other size of a DCI candidate", "hiding a DCI",
                                    "every job"};
  for (int mix = 0; mix < 2; mix++) {
    int count[4] = {}, hit[4] = {}, limit[4] = {}, retried[4] = {};
    for (const auto& set : sets[mix]) {
      std::vector<bool> carries(set.size());
      for (const auto& job : set)
        if (job.dci) carries[job.candidate] = true;
      for (const auto& job : set) {
        const int kind = job.dci ? 2 : carries[job.candidate] ? 1 : 0;
        for (int k : {kind, 3}) {
          count[k]++;
          hit[k] += job.first_hit;
          limit[k] += job.first_limit;
          retried[k] += job.retry;
        }
      }
    }
    for (int k = 0; k < 4; k++) {
      if (count[k] == 0) continue;
      std::fprintf(f, "| %s, %s | %d | %d | %d | %d | %d | %.1f |\n", kMixName[mix], kind_name[k], count[k], hit[k],
                   limit[k], retried[k], count[k] - hit[k] - limit[k] - retried[k], 100.0 * retried[k] / count[k]);
    }
  }
  for (int mix = 0; mix < 2; mix++) {
    int dci = 0, decoded = 0;
    for (const auto& set : sets[mix])
      for (const auto& job : set) {
        dci += job.dci;
        decoded += job.dci && (job.first_hit || (job.retry && job.hit));
      }
    std::fprintf(f, "%s%s with escalation: %d of %d hidden DCIs decoded.\n", mix ? "" : "\n", kMixName[mix], decoded,
                 dci);
  }

  std::fprintf(f, "\nMean decode cycles by N, of jobs without a DCI of their own size (noise) and of jobs hiding one (DCI): list 8 alone, the first "
                  "attempt, and both attempts with the restart.\n\n| Mix | N | Noise, list 8 | Noise, first attempt | "
                  "Noise, both attempts | DCI, list 8 | DCI, both attempts |\n|---|---|---|---|---|---|---|\n");
  for (int mix = 0; mix < 2; mix++)
    for (int n = 0; n < 3; n++) {
      double list8[2] = {}, first = 0, both[2] = {}, count[2] = {};
      for (const auto& set : sets[mix])
        for (const auto& job : set) {
          if (job.n_log != 7 + n) continue;
          const int kind = job.dci;
          list8[kind] += job.cycles[0];
          both[kind] += job.first + (job.retry ? restart + job.cycles[0] : 0);
          count[kind]++;
          if (!job.dci) first += job.first;
        }
      std::fprintf(f, "| %s | %d | %.1f | %.1f | %.1f | %.1f | %.1f |\n", kMixName[mix], 128 << n,
                   list8[0] / count[0], first / count[0], both[0] / count[0], list8[1] / count[1],
                   both[1] / count[1]);
    }

  for (int m = 0; m < 2; m++) {
    std::fprintf(f, "\n%s, %s, seeds 1 to %d in both orders: lowest-engine busy with and without escalation "
                    "(lowest, mean, counts under the model's 94%% design bound and under 92%% of %d), retries a "
                    "run, and the largest share of each idle cause of the lowest engine.\n\n",
                 feature_variant(built).name.c_str(), kMemoryName[m], seeds, 2 * seeds);
    std::fprintf(f, "| Mix | Escalation | Lowest %% | Lowest at | Mean %% | Under 94 | Under 92 | Retries a run | "
                    "Tail | Loading | Ready waiting | No slot |\n|---|---|---|---|---|---|---|---|---|---|---|---|\n");
    for (const auto& row : escalation) {
      if (row.mem != m) continue;
      const Summary s = summarize(row);
      int    under94  = 0;
      double retries  = 0;
      for (int order = 0; order < 2; order++)
        for (const auto& o : row.o[order]) {
          under94 += o.lowest < 0.94;
          retries += o.retries / (2.0 * seeds);
        }
      std::fprintf(f, "| %s | %s | %.1f | seed %d %s | %.1f | %d | %d | %.1f | %.1f | %.1f | %.1f | %.1f |\n",
                   kMixName[row.mix], row.variant.escalate ? "from list 2" : "none", 100 * s.lowest, s.at_seed,
                   s.at_order ? "random" : "aggregation", 100 * s.mean, under94, s.under, retries,
                   100 * s.worst[kTail], 100 * s.worst[kFill], 100 * s.worst[kStart], 100 * s.worst[kFeed]);
    }
  }

  // A candidate failing both attempts runs both whole, early exit off.
  const FullDecodes large = full_decodes(32, kMeasuredLarge);
  const FullDecodes small = full_decodes(8, kMeasuredSmall);
  std::fprintf(f, "\nCandidate failing both attempts, N 512, K 164, list %d then list 8, early exit off, fast rule, "
                  "restart %d cycle%s. Each build's list-8 decode is the measured figure, and its list-%d attempt is "
                  "the node walk at that build's f/g elements with the same offset.\n\n",
               kStartList, restart, restart == 1 ? "" : "s", kStartList);
  std::fprintf(f, "| Build | Walk, list 8 | Walk, list %d | List 8 | List %d | Both attempts | Limit |\n"
                  "|---|---|---|---|---|---|---|\n",
               kStartList, kStartList);
  for (int b = 0; b < 2; b++) {
    const FullDecodes& d = b ? small : large;
    std::fprintf(f, "| %s | %.0f | %.0f | %.0f | %.0f | %.0f | %d |\n", b ? "small (P 8)" : "large (P 32)", d.walk8,
                 d.walk_start, d.list8, d.start, d.start + restart + d.list8, b ? 2200 : 1800);
  }

  if (f != stdout) std::fclose(f);
  return 0;
}
