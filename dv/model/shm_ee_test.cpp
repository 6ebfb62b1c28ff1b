// =============================================================================
// shm_ee_test.cpp
// Early-exit study, accuracy sweep and early-exit checks
// =============================================================================

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <set>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "shm_ee_settings.h"
#include "shm_model.h"

namespace shm {

int run_ee_study(int frames, int threads);
int run_accuracy(int frames, int threads, const std::string& settings_h, const std::string& settings_rst,
                 const std::string& known_path);
int test_early_exit();

namespace {

// =============================================================================
// Helpers
// =============================================================================

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

struct Draw {
  uint64_t state;
  explicit Draw(uint64_t seed) : state(seed) {}
  uint64_t next() { return state = mix(state); }
  int      range(int lo, int hi) { return lo + static_cast<int>(next() % static_cast<uint64_t>(hi - lo + 1)); }
};

std::vector<uint8_t> random_bits(Draw& d, int n) {
  std::vector<uint8_t> v(n);
  for (auto& b : v) b = d.next() & 1u;
  return v;
}

int report(bool ok, const char* name, const std::string& detail) {
  std::printf("%-34s %s  %s\n", name, ok ? "ok  " : "FAIL", detail.c_str());
  return ok ? 0 : 1;
}

void parallel_for(int count, int threads, const std::function<void(int)>& body) {
  std::atomic<int>         next{0};
  std::vector<std::thread> pool;
  for (int t = 0; t < std::max(1, threads); ++t)
    pool.emplace_back([&] {
      for (int i = next++; i < count; i = next++) body(i);
    });
  for (auto& worker : pool) worker.join();
}

constexpr int kLists = 4;

constexpr int      kSegments = 16;
constexpr uint32_t kNever    = UINT32_MAX;

// =============================================================================
// A decode seen through its sorts
// =============================================================================

// Full decode with early exit disabled and no limit, so that every rule can be
// replayed on the smallest metric after each sort.
struct Run {
  bool                  hit;
  bool                  correct;
  int                   rnti_idx;
  uint32_t              metric;
  std::vector<uint8_t>  payload;
  std::vector<int>      bit;
  std::vector<int>      last;       // u index after which an exit at the sort ends the decode
  std::vector<uint32_t> smallest;
  int                   fail_sort;  // first sort after which every path has failed, -1 when none
};

Run observe(const std::vector<uint8_t>& llr, const Construction& c, const uint16_t rnti[kRntis], uint8_t rnti_en,
            int list, const std::vector<uint8_t>* sent, bool fast_dis = false) {
  DecodeJob job{};
  job.llr_bytes = llr;
  job.A         = c.A;
  for (int t = 0; t < kRntis; ++t) job.rnti[t] = rnti[t];
  job.rnti_en = rnti_en;
  job.list     = list;
  job.ee_dis   = true;
  job.fast_dis = fast_dis;

  std::vector<SortRecord> trace;
  const auto ch  = rate_recover(llr.data(), static_cast<int>(llr.size()), c.g);
  const auto res = decode_recovered(ch, c, job, false, &trace);

  Run run;
  run.hit       = res.hit;
  run.correct   = res.hit && sent && res.payload == *sent && res.rnti_idx == 0;
  run.rnti_idx  = res.rnti_idx;
  run.metric    = res.metric;
  run.payload   = res.payload;
  run.fail_sort = -1;
  for (size_t k = 0; k < trace.size(); ++k) {
    run.bit.push_back(trace[k].bit);
    run.last.push_back(trace[k].last);
    run.smallest.push_back(trace[k].smallest);
    if (trace[k].all_failed && run.fail_sort < 0) run.fail_sort = static_cast<int>(k);
  }
  return run;
}

Run observe(const std::vector<uint8_t>& llr, const Construction& c, uint16_t rnti, int list,
            const std::vector<uint8_t>* sent, bool fast_dis = false) {
  const uint16_t rn[kRntis] = {rnti, 0, 0, 0};
  return observe(llr, c, rn, 1, list, sent, fast_dis);
}

// first sort after which the smallest metric is above the single limit, -1
// when never
int over_sort(const Run& run, uint32_t limit) {
  if (limit == 0) return -1;
  for (size_t k = 0; k < run.smallest.size(); ++k)
    if (run.smallest[k] > limit) return static_cast<int>(k);
  return -1;
}

// Experimental shaped limit of the study, not an engine rule: the limit at bit
// i is (limit x shape[i >> (n - 4)]) >> 8, in 16 segments.
uint32_t shaped_limit(uint32_t limit, const uint16_t* shape, int n, int bit) {
  return (limit * shape[bit >> (n - 4)]) >> 8;
}

int over_shaped_sort(const Run& run, const uint16_t* shape, int n, uint32_t limit) {
  if (limit == 0) return -1;
  for (size_t k = 0; k < run.smallest.size(); ++k)
    if (run.smallest[k] > shaped_limit(limit, shape, n, run.bit[k])) return static_cast<int>(k);
  return -1;
}

// lowest non-zero limit that keeps the run's hit, kNever when none does
uint32_t limit_needed(const Run& run, const uint16_t* shape, int n) {
  uint64_t need = std::max<uint32_t>(1, run.metric);
  for (size_t k = 0; k < run.smallest.size(); ++k) {
    const uint64_t s = shape[run.bit[k] >> (n - 4)];
    const uint64_t m = run.smallest[k];
    if (s == 0) {
      if (m) return kNever;
      continue;
    }
    need = std::max(need, (256 * m + s - 1) / s);
  }
  return need > 0xFFFF ? kNever : static_cast<uint32_t>(need);
}

// first sort at which the smallest metric grew by more than growth over the
// last window sorts, -1 when never
int window_sort(const Run& run, int window, uint32_t growth) {
  for (size_t k = 0; k < run.smallest.size(); ++k) {
    const uint32_t base = (k >= static_cast<size_t>(window)) ? run.smallest[k - window] : 0;
    if (run.smallest[k] - base > growth) return static_cast<int>(k);
  }
  return -1;
}

uint32_t window_needed(const Run& run, int window) {
  uint32_t need = 0;
  for (size_t k = 0; k < run.smallest.size(); ++k) {
    const uint32_t base = (k >= static_cast<size_t>(window)) ? run.smallest[k - window] : 0;
    need                = std::max(need, run.smallest[k] - base);
  }
  return need;
}

// growth of the smallest metric since the first sort
Run growth_of(const Run& run) {
  Run g = run;
  if (run.smallest.empty()) return g;
  const uint32_t base = run.smallest[0];
  for (auto& m : g.smallest) m -= base;
  g.metric = run.metric - base;
  return g;
}

int first_of(int a, int b) {
  if (a < 0) return b;
  if (b < 0) return a;
  return std::min(a, b);
}

// =============================================================================
// Engine cycle estimate
// =============================================================================

// Cycles from start to the end of the sort at each u index in the large build
// (32 f/g elements per path): one cycle per 32 node outputs above the leaf
// pair, one per leaf pair, four per sort, one partial-sum turnaround per pair
// holding an information bit, and 20 for start and selection.
struct CycleModel {
  std::vector<double> at;
  double              full;
};

constexpr int kElements = 32;

CycleModel bitwise_cycles(const Construction& c) {
  const int     n         = c.g.n_log;
  const int     N         = c.g.N;
  CycleModel    model;
  model.at.resize(N);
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
    model.at[i] = t;
  }
  model.full = t;
  return model;
}

// The fast rule's walk on the same schedule. A node decoded whole takes one
// cycle for its sums, two for the positions of a rate-1 or SPC node, four per
// split and one partial-sum turnaround when it holds an information bit. Every
// leaf of the node ends with it.
CycleModel fast_cycles(const Construction& c, int list) {
  const int  n = c.g.n_log;
  CycleModel model;
  model.at.resize(c.g.N);
  double t = 20;

  std::function<void(int, int)> walk = [&](int stage, int index) {
    const int M     = 1 << stage;
    const int first = index * M;
    if (stage <= kNodeLog) {
      const int  type  = node_type(c, stage, index);
      const bool whole = type == kNodeRate0 || (list > 1 && type != kNodeNone);
      if (whole) {
        t += (type == kNodeRate1 || type == kNodeSpc) ? 2 : 1;
        t += 4 * node_splits(type, M, list);
        if (type != kNodeRate0) t += 1;
        for (int i = first; i < first + M; ++i) model.at[i] = t;
        return;
      }
    }
    if (stage == 1) {
      t += 1;
      for (int i = first; i < first + 2; ++i) {
        if (c.role[i] == kInfo) t += 4;
        if (i == first + 1 && (c.role[i] == kInfo || c.role[i - 1] == kInfo)) t += 1;
        model.at[i] = t;
      }
      return;
    }
    const int step = (M / 2 + kElements - 1) / kElements;
    t += step;
    walk(stage - 1, 2 * index);
    t += step;
    walk(stage - 1, 2 * index + 1);
  };
  walk(n, 0);
  model.full = t;
  return model;
}

CycleModel cycle_model(const Construction& c, int list, bool fast_dis) {
  return fast_dis ? bitwise_cycles(c) : fast_cycles(c, list);
}

// stop position as fractions of the bits and of the cycles
struct Stop {
  double bits   = 0;
  double cycles = 0;
  int    count  = 0;
  int    exits  = 0;
  void   add(const Run& run, int sort, const CycleModel& model) {
    const int N = static_cast<int>(model.at.size());
    ++count;
    if (sort < 0) {
      bits += 1.0;
      cycles += 1.0;
      return;
    }
    ++exits;
    bits += (run.last[sort] + 1.0) / N;
    cycles += model.at[run.last[sort]] / model.full;
  }
  void   merge(const Stop& other) {
    bits += other.bits;
    cycles += other.cycles;
    count += other.count;
    exits += other.exits;
  }
  double mean_bits() const { return count ? bits / count : 1.0; }
  double mean_cycles() const { return count ? cycles / count : 1.0; }
};

// =============================================================================
// Frames at an operating point
// =============================================================================

struct Config {
  const char* point;
  double      snr_db;
  double      scale;
  int         A, E, list;
  bool        primary;  // the sizes of the noise-only figures
};

struct Observed {
  Construction     c;
  std::vector<Run> signal;
  std::vector<Run> noise;
};

Observed observe_config(const Config& cfg, int frames, int noise_frames, int threads, uint64_t seed) {
  Observed obs{construct(cfg.A, cfg.E), {}, {}};
  obs.signal.resize(frames);
  obs.noise.resize(noise_frames);
  parallel_for(frames + noise_frames, threads, [&](int f) {
    Draw d(mix(seed + static_cast<uint64_t>(f)));
    if (f < frames) {
      const auto a    = random_bits(d, cfg.A);
      const auto rnti = static_cast<uint16_t>(d.next());
      const auto llr  = bpsk_awgn_llr(encode_dci(a, rnti, cfg.E), cfg.snr_db, d.next(), cfg.scale);
      obs.signal[f]   = observe(llr, obs.c, rnti, cfg.list, &a);
    } else {
      const auto rnti       = static_cast<uint16_t>(d.next());
      const auto llr        = noise_llr(cfg.E, cfg.snr_db, d.next(), cfg.scale);
      obs.noise[f - frames] = observe(llr, obs.c, rnti, cfg.list, nullptr);
    }
  });
  return obs;
}

// per-segment envelope of the smallest metric over correct decodes, scaled to
// 256 at the largest final metric; -1 where no correct decode has a sort
std::vector<int> normalized_envelope(const Observed& obs, uint32_t* top) {
  const int             n = obs.c.g.n_log;
  std::vector<uint32_t> env(kSegments, 0);
  std::vector<bool>     seen(kSegments, false);
  uint32_t              last = 0;
  for (const auto& run : obs.signal) {
    if (!run.correct) continue;
    last = std::max(last, run.metric);
    for (size_t k = 0; k < run.smallest.size(); ++k) {
      const int s = run.bit[k] >> (n - 4);
      env[s]      = std::max(env[s], run.smallest[k]);
      seen[s]     = true;
    }
  }
  *top = last;
  std::vector<int> out(kSegments, -1);
  if (last == 0) return out;
  for (int s = 0; s < kSegments; ++s)
    if (seen[s]) out[s] = static_cast<int>(std::min<uint64_t>(256, (256ull * env[s] + last - 1) / last));
  return out;
}

// lowest non-decreasing row ending in 256 above the pooled envelopes; a
// segment without a sort takes the next value, so that a higher-rate code is
// not cut where no studied code has an information bit
std::vector<uint16_t> shape_row(const std::vector<int>& pooled) {
  std::vector<uint16_t> row(kSegments, 256);
  int                   next = 256;
  for (int s = kSegments - 1; s >= 0; --s) {
    if (pooled[s] >= 0) next = pooled[s];
    row[s] = static_cast<uint16_t>(next);
  }
  for (int s = 1; s < kSegments; ++s) row[s] = std::max(row[s], row[s - 1]);
  row[kSegments - 1] = 256;
  return row;
}

}  // namespace

// =============================================================================
// Study
// =============================================================================

int run_ee_study(int frames, int threads) {
  const int noise_frames = std::max(1, frames / 4);
  struct Size {
    int n, A, E;
  };
  // P1 and P2 use the accuracy code at N 512 and the largest E of each
  // smaller N; P3 uses the sizes of the sustained-rate mix
  const Size low[]   = {{7, 40, 144}, {7, 50, 144}, {8, 40, 288}, {8, 100, 288}, {9, 40, 864}, {9, 140, 864}};
  const Size high[]  = {{7, 40, 108}, {7, 60, 108}, {8, 40, 216}, {8, 100, 216}, {9, 40, 432}, {9, 140, 432}};
  const int  lists[] = {8, 4, 2, 1};

  std::vector<Config> configs;
  for (int p = 0; p < kEePoints; ++p) {
    const auto& pt = kEePoint[p];
    for (const auto& sz : (p < 2) ? low : high)
      for (int list : lists) configs.push_back({pt.name, pt.snr_db, pt.scale, sz.A, sz.E, list, sz.A == 40});
  }

  std::printf("early-exit study, fast rule: %d frames with a DCI and %d noise-only frames per row, lists 8, 4, 2 "
              "and 1, seeds fixed\n\n",
              frames, noise_frames);

  enum Rule { kCrc, kFlat, kFlatCrc, kOwn, kOwnCrc, kWindow, kWindowCrc, kGrow, kGrowCrc, kRules };
  const char* rule_name[kRules] = {"CRC exit alone",
                                   "single limit",
                                   "single limit, CRC exit",
                                   "shape fitted to the row",
                                   "shape fitted to the row, CRC exit",
                                   "window growth",
                                   "window growth, CRC exit",
                                   "growth since first sort",
                                   "growth since first sort, CRC exit"};
  std::printf("%-3s %4s %4s %4s %4s %7s | %5s %5s %5s | %5s | %2s %5s %5s | %5s %5s | %5s %5s %5s %5s %5s\n", "pt",
              "N", "A", "E", "list", "decoded", "flat", "bits", "cyc", "own", "W", "G", "cyc", "grow", "cyc", "crc",
              "+flat", "+own", "+win", "+grow");
  Stop summary[2][kEePoints][kRules];
  for (size_t i = 0; i < configs.size(); ++i) {
    const auto&    cfg = configs[i];
    const Observed o   = observe_config(cfg, frames, noise_frames, threads, 0x5EED0000ull + 7919ull * i);
    const int      n   = o.c.g.n_log;
    const auto     cm  = cycle_model(o.c, cfg.list, false);

    // lowest settings that keep every correct decode
    const int        windows[3] = {4, 8, 16};
    int              correct    = 0;
    uint32_t         flat = 1, grow[3] = {0, 0, 0};
    std::vector<Run> gsig;
    for (const auto& run : o.signal) {
      if (!run.correct) continue;
      ++correct;
      flat = std::max(flat, run.metric);
      for (int w = 0; w < 3; ++w) grow[w] = std::max(grow[w], window_needed(run, windows[w]));
      gsig.push_back(growth_of(run));
    }
    uint32_t   gtop;
    const auto grow_row = shape_row(normalized_envelope(Observed{o.c, gsig, {}}, &gtop));
    uint32_t   gshape   = 1;
    for (const auto& run : gsig) gshape = std::max(gshape, limit_needed(run, grow_row.data(), n));
    const bool usable = correct > 0;

    // the row's own envelope, the earliest that any shape can stop these frames
    std::vector<uint32_t> own(kSegments, 0);
    for (const auto& run : o.signal)
      if (run.correct)
        for (size_t k = 0; k < run.smallest.size(); ++k)
          own[run.bit[k] >> (n - 4)] = std::max(own[run.bit[k] >> (n - 4)], run.smallest[k]);
    for (int seg = 1; seg < kSegments; ++seg) own[seg] = std::max(own[seg], own[seg - 1]);

    // best window by its own stops
    int best = 0;
    {
      Stop win[3];
      for (const auto& run : o.noise)
        for (int w = 0; w < 3; ++w) win[w].add(run, usable ? window_sort(run, windows[w], grow[w]) : -1, cm);
      for (int w = 1; w < 3; ++w)
        if (win[w].mean_cycles() < win[best].mean_cycles()) best = w;
    }

    Stop stop[kRules];
    for (const auto& run : o.noise) {
      const Run g  = growth_of(run);
      const int f  = usable ? over_sort(run, flat) : -1;
      const int gr = (usable && gshape != kNever) ? over_shaped_sort(g, grow_row.data(), n, gshape) : -1;
      const int wi = usable ? window_sort(run, windows[best], grow[best]) : -1;
      const int cr = run.fail_sort;
      int       ow = -1;
      for (size_t k = 0; usable && ow < 0 && k < run.smallest.size(); ++k)
        if (run.smallest[k] > own[run.bit[k] >> (n - 4)]) ow = static_cast<int>(k);
      const int at[kRules] = {cr, f, first_of(f, cr), ow, first_of(ow, cr), wi, first_of(wi, cr), gr, first_of(gr, cr)};
      for (int r = 0; r < kRules; ++r) stop[r].add(run, at[r], cm);
    }

    std::printf("%-3s %4d %4d %4d %4d %7d | %5u %5.1f %5.1f | %5.1f | %2d %5u %5.1f | %5u %5.1f | "
                "%5.1f %5.1f %5.1f %5.1f %5.1f\n",
                cfg.point, o.c.g.N, cfg.A, cfg.E, cfg.list, correct, usable ? flat : 0,
                100 * stop[kFlat].mean_bits(), 100 * stop[kFlat].mean_cycles(), 100 * stop[kOwn].mean_cycles(),
                windows[best], grow[best], 100 * stop[kWindow].mean_cycles(), usable ? gshape : 0,
                100 * stop[kGrow].mean_cycles(), 100 * stop[kCrc].mean_cycles(), 100 * stop[kFlatCrc].mean_cycles(),
                100 * stop[kOwnCrc].mean_cycles(), 100 * stop[kWindowCrc].mean_cycles(),
                100 * stop[kGrowCrc].mean_cycles());

    // the sizes of the noise-only measurement: E 864 at P1 and P2, the mix at P3
    const int p = cfg.point[1] - '1';
    if ((cfg.list == 8 || cfg.list == 2) && cfg.primary && (p == 2 || cfg.E == 864))
      for (int r = 0; r < kRules; ++r) summary[cfg.list == 8 ? 0 : 1][p][r].merge(stop[r]);
  }

  for (int li = 0; li < 2; ++li) {
    std::printf("\nnoise-only stop, mean %% of bits / %% of engine cycles, list %d, A 40, N 512 at P1 and P2, "
                "N 128, 256 and 512 at P3:\n%-34s",
                li ? 2 : 8, "rule");
    for (int p = 0; p < kEePoints; ++p) std::printf(" %13s", kEePoint[p].name);
    std::printf("\n");
    for (int r = 0; r < kRules; ++r) {
      std::printf("%-34s", rule_name[r]);
      for (int p = 0; p < kEePoints; ++p)
        std::printf("   %5.1f/%5.1f", 100 * summary[li][p][r].mean_bits(), 100 * summary[li][p][r].mean_cycles());
      std::printf("\n");
    }
  }
  std::printf("\nIn the rows, flat is the lowest single limit that keeps every correct decode of the row,\n"
              "then the mean stop of its noise-only frames in %% of bits and of engine cycles (large-build\n"
              "estimate). own is the row's own segment envelope (the earliest that any shape can stop these\n"
              "frames), W and G the best window of sorts and its growth limit, grow the shaped limit on the\n"
              "growth since the first sort, crc the exit when every path has failed, and + a rule with the\n"
              "CRC exit. Limits are fitted to the same frames. A frame that does not stop counts as 100%%,\n"
              "and a row without a correct decode has no limit (0).\n");

  // best rule with the CRC exit at P1, list 8, against the 70% target
  int best = kCrc;
  for (int r : {kFlatCrc, kOwnCrc, kWindowCrc, kGrowCrc})
    if (summary[0][0][r].mean_cycles() < summary[0][0][best].mean_cycles()) best = r;
  const double best_p1 = 100 * summary[0][0][best].mean_cycles();
  std::printf("\nbest rule at %s, list 8: %s, %.1f%% of engine cycles (target 70%%, %s)\n", kEePoint[0].name,
              rule_name[best], best_p1, best_p1 <= 70.0 ? "met" : "missed");
  return 0;
}

// =============================================================================
// Accuracy against the floating-point decoder
// =============================================================================

namespace {

struct Frame {
  std::vector<uint8_t> a;
  uint16_t             rnti;
  std::vector<uint8_t> code;
  uint64_t             noise_seed;
};

Frame make_frame(int A, int E, double snr_db, int f, uint64_t salt) {
  Draw d(mix(salt ^ (static_cast<uint64_t>(std::llround(snr_db * 100) + 100000) << 24) ^ static_cast<uint64_t>(f)));
  Frame fr;
  fr.a          = random_bits(d, A);
  fr.rnti       = static_cast<uint16_t>(d.next());
  fr.code       = encode_dci(fr.a, fr.rnti, E);
  fr.noise_seed = d.next();
  return fr;
}

std::vector<double> float_recover(const std::vector<double>& llr, const Geometry& g) {
  std::vector<double> w(g.N, 0.0);
  for (size_t e = 0; e < llr.size(); ++e) w[e % g.N] += llr[e];
  const auto          J = subblock_pattern(g.N);
  std::vector<double> ch(g.N);
  for (int m = 0; m < g.N; ++m) ch[J[m]] = w[m];
  return ch;
}

// log-linear interpolation of the first crossing of target, NaN when none
double snr_at(const std::vector<double>& snr, const std::vector<double>& bler, double target) {
  for (size_t i = 1; i < snr.size(); ++i) {
    if (bler[i - 1] >= target && bler[i] < target) {
      const double lo = std::log(std::max(bler[i - 1], 1e-9));
      const double hi = std::log(std::max(bler[i], 1e-9));
      return snr[i - 1] + (snr[i] - snr[i - 1]) * (lo - std::log(target)) / (lo - hi);
    }
  }
  return NAN;
}

// the two rules, bitwise first as in the settings
constexpr int kRuleCount                = 2;
const char*   kRuleName[kRuleCount]     = {"bitwise", "fast"};
const char*   kRuleSuffix[kRuleCount]   = {"", "-fast"};
bool          rule_fast_dis(int rule) { return rule == 0; }

struct Setting {
  std::string name;
  double      snr_db;
  double      scale;
  uint32_t    limit[kRuleCount];
};

struct Curve {
  std::vector<double> bler;
};

Curve sweep_float(const Construction& c, int E, const std::vector<double>& grid, int frames, int threads,
                  uint64_t salt) {
  Curve curve;
  for (double snr : grid) {
    std::atomic<int> errors{0};
    parallel_for(frames, threads, [&](int f) {
      const Frame    fr         = make_frame(c.A, E, snr, f, salt);
      const uint16_t rn[kRntis] = {fr.rnti, 0, 0, 0};
      const auto     ch         = float_recover(bpsk_awgn(fr.code, snr, fr.noise_seed), c.g);
      const auto     res        = decode_float(ch, c, rn, 1, 8, true);
      if (!(res.hit && res.payload == fr.a)) ++errors;
    });
    curve.bler.push_back(static_cast<double>(errors) / frames);
  }
  return curve;
}

// Both rules on the same frames at list 8, early exit off without a setting
// and on at each rule's limit with one
struct CurvePair {
  Curve rule[kRuleCount];
  long  frames          = 0;
  long  record_differs  = 0;  // hit, or a hit's RNTI, payload or metric
  long  outcome_differs = 0;  // found by one rule only
};

CurvePair sweep_fixed(const Construction& c, int E, const std::vector<double>& grid, int frames, int threads,
                      const Setting* setting, uint64_t salt) {
  CurvePair pair;
  for (double snr : grid) {
    std::atomic<int>  errors[kRuleCount] = {{0}, {0}};
    std::atomic<long> records{0}, outcomes{0};
    parallel_for(frames, threads, [&](int f) {
      const Frame  fr = make_frame(c.A, E, snr, f, salt);
      DecodeResult res[kRuleCount];
      bool         ok[kRuleCount];
      for (int rule = 0; rule < kRuleCount; ++rule) {
        DecodeJob job{};
        job.llr_bytes    = bpsk_awgn_llr(fr.code, snr, fr.noise_seed, setting ? setting->scale : 8.0);
        job.A            = c.A;
        job.rnti[0]      = fr.rnti;
        job.rnti_en      = 1;
        job.list         = 8;
        job.ee_dis       = setting == nullptr;
        job.metric_limit = static_cast<uint16_t>(setting ? setting->limit[rule] : 0);
        job.fast_dis     = rule_fast_dis(rule);
        res[rule]        = decode(job);
        ok[rule]         = res[rule].hit && res[rule].payload == fr.a && res[rule].rnti_idx == 0;
        if (!ok[rule]) ++errors[rule];
      }
      const auto& x = res[0];
      const auto& y = res[1];
      records += x.hit != y.hit ||
                 (x.hit && (x.rnti_idx != y.rnti_idx || x.payload != y.payload || x.metric != y.metric));
      outcomes += ok[0] != ok[1];
    });
    for (int rule = 0; rule < kRuleCount; ++rule)
      pair.rule[rule].bler.push_back(static_cast<double>(errors[rule]) / frames);
    pair.frames += frames;
    pair.record_differs += records;
    pair.outcome_differs += outcomes;
  }
  return pair;
}

// =============================================================================
// Adaptive list escalation
// =============================================================================

// The frames of sweep_fixed at list 8 under the fast rule, first decoded at
// the start list, with early exit off without a setting and on at its limit
struct EscalationCurve {
  Curve               curve;
  std::vector<double> retried;     // share of frames with a second attempt
  long                wrong = 0;   // hits with a wrong payload or RNTI
  long                final = 0;   // misses whose first attempt ended above the limit
};

EscalationCurve sweep_escalation(const Construction& c, int E, const std::vector<double>& grid, int frames,
                                 int threads, const Setting* setting, int start, uint64_t salt) {
  EscalationCurve out;
  for (double snr : grid) {
    std::atomic<int>  errors{0}, retries{0};
    std::atomic<long> wrong{0}, final{0};
    parallel_for(frames, threads, [&](int f) {
      const Frame fr = make_frame(c.A, E, snr, f, salt);
      DecodeJob   job{};
      job.llr_bytes    = bpsk_awgn_llr(fr.code, snr, fr.noise_seed, setting ? setting->scale : 8.0);
      job.A            = c.A;
      job.rnti[0]      = fr.rnti;
      job.rnti_en      = 1;
      job.list         = 8;
      job.start_list   = start;
      job.ee_dis       = setting == nullptr;
      job.metric_limit = static_cast<uint16_t>(setting ? setting->limit[1] : 0);
      const auto res   = decode(job);
      const bool ok    = res.hit && res.payload == fr.a && res.rnti_idx == 0;
      if (!ok) ++errors;
      if (res.hit && !ok) ++wrong;
      if (res.attempts.size() == 2) ++retries;
      if (!ok && res.attempts.size() == 1 && res.attempts[0].over_limit) ++final;
    });
    out.curve.bler.push_back(static_cast<double>(errors) / frames);
    out.retried.push_back(static_cast<double>(retries) / frames);
    out.wrong += wrong;
    out.final += final;
  }
  return out;
}

// value of a per-Es/N0 figure at snr_db, linear between grid points
double value_at(const std::vector<double>& grid, const std::vector<double>& value, double snr_db) {
  if (!std::isfinite(snr_db)) return NAN;
  for (size_t i = 1; i < grid.size(); ++i)
    if (snr_db >= grid[i - 1] && snr_db <= grid[i])
      return value[i - 1] + (value[i] - value[i - 1]) * (snr_db - grid[i - 1]) / (grid[i] - grid[i - 1]);
  return NAN;
}

// Noise-only candidates at list 8 under the fast rule, decoded with EE_DIS
// set, which gives the same records and retries. An attempt stopped by the
// CRC exit then still counts the paths whose CRC it would have checked. The
// ranking does not look at the CRC, so each checked path passes for one RNTI
// with probability 2^-24.
struct NoiseChecks {
  double retried = 0;  // share of candidates with a second attempt
  double checked = 0;  // mean checked paths per candidate over both attempts
  long   hits    = 0;
  int    count   = 0;
};

NoiseChecks noise_checks(int A, int E, const Setting& point, const Setting* setting, int start, int rntis,
                         int count, int threads, uint64_t salt) {
  std::vector<int> checked(count), retried(count), hits(count);
  parallel_for(count, threads, [&](int f) {
    Draw      d(mix(salt ^ 0xE5C0E5C0ull ^ static_cast<uint64_t>(f)));
    DecodeJob job{};
    job.llr_bytes = noise_llr(E, point.snr_db, d.next(), point.scale);
    job.A         = A;
    for (int t = 0; t < kRntis; ++t) job.rnti[t] = static_cast<uint16_t>(d.next());
    job.rnti_en      = static_cast<uint8_t>((1 << rntis) - 1);
    job.list         = 8;
    job.start_list   = start;
    job.ee_dis       = true;
    job.metric_limit = static_cast<uint16_t>(setting ? setting->limit[1] : 0);
    const auto res   = decode(job);
    for (const auto& attempt : res.attempts) checked[f] += attempt.checked;
    retried[f] = res.attempts.size() == 2;
    hits[f]    = res.hit;
  });
  NoiseChecks out;
  out.count = count;
  for (int f = 0; f < count; ++f) {
    out.checked += checked[f];
    out.retried += retried[f];
    out.hits += hits[f];
  }
  out.checked /= count;
  out.retried /= count;
  return out;
}

// DCI sizes of the settings search; a size joins an E only where K <= E
const int kSettingSizes[] = {12, 20, 40, 64, 100, 140};
const int kSettingLists[] = {8, 4, 2, 1};

struct Shape {
  int A, E;
};

std::vector<Shape> setting_shapes(const std::vector<int>& sizes_e) {
  std::vector<Shape> out;
  for (int E : sizes_e)
    for (int A : kSettingSizes)
      if (std::max(A, 12) + 24 <= E) out.push_back({A, E});
  return out;
}

// lowest limit at one point that keeps every DCI that the decoder finds
// without a limit, at every list size and size, then a decode of those frames
// at it with early exit on
struct PointResult {
  uint32_t           limit = 0;
  int                shapes = 0;
  int                frames = 0;   // per size and list
  long               found  = 0;   // over sizes and lists
  long               lost   = 0;
  uint32_t           list_limit[kLists]{};
  Shape              binding[kLists]{};
  double             noise      = 0;  // noise-only decode time against the full, engine estimate
  double             noise_bits = 0;
};

PointResult settle_point(const Setting& pt, const std::vector<int>& sizes_e, int frames, int threads, uint64_t salt,
                         bool fast_dis) {
  PointResult out;
  const auto  shapes = setting_shapes(sizes_e);
  out.shapes         = static_cast<int>(shapes.size());
  out.frames         = frames;

  // frames found without a limit: list, shape index, frame
  std::vector<std::pair<int, int>> found[kLists];
  for (int li = 0; li < kLists; ++li) {
    for (size_t si = 0; si < shapes.size(); ++si) {
      const auto&           sh = shapes[si];
      const auto            c  = construct(sh.A, sh.E);
      std::vector<uint32_t> metric(frames, kNever);
      parallel_for(frames, threads, [&](int f) {
        const Frame fr  = make_frame(sh.A, sh.E, pt.snr_db, f, salt + si);
        const auto  llr = bpsk_awgn_llr(fr.code, pt.snr_db, fr.noise_seed, pt.scale);
        const Run   run = observe(llr, c, fr.rnti, kSettingLists[li], &fr.a, fast_dis);
        if (run.correct) metric[f] = run.metric;
      });
      for (int f = 0; f < frames; ++f) {
        if (metric[f] == kNever) continue;
        found[li].push_back({static_cast<int>(si), f});
        const uint32_t need = std::max<uint32_t>(1, metric[f]);
        if (need > out.list_limit[li]) {
          out.list_limit[li] = need;
          out.binding[li]    = sh;
        }
      }
    }
    out.found += static_cast<long>(found[li].size());
    out.limit = std::max(out.limit, out.list_limit[li]);
  }
  if (out.limit > 0xFFFF) {
    out.limit = kNever;
    return out;
  }

  // the found frames again at the setting
  for (int li = 0; li < kLists; ++li) {
    std::atomic<long> lost{0};
    parallel_for(static_cast<int>(found[li].size()), threads, [&](int r) {
      const auto& key = found[li][r];
      const auto& sh  = shapes[key.first];
      const Frame fr  = make_frame(sh.A, sh.E, pt.snr_db, key.second, salt + key.first);
      DecodeJob   job{};
      job.llr_bytes    = bpsk_awgn_llr(fr.code, pt.snr_db, fr.noise_seed, pt.scale);
      job.A            = sh.A;
      job.rnti[0]      = fr.rnti;
      job.rnti_en      = 1;
      job.list         = kSettingLists[li];
      job.metric_limit = static_cast<uint16_t>(out.limit);
      job.fast_dis     = fast_dis;
      const auto res   = decode(job);
      if (!(res.hit && res.payload == fr.a && res.rnti_idx == 0)) ++lost;
    });
    out.lost += lost;
  }

  // noise-only candidates at the setting, list 8, A 40, the point's E
  const int noise_frames = std::max(1, frames / 4);
  double    cycles = 0, bits = 0;
  for (size_t ei = 0; ei < sizes_e.size(); ++ei) {
    const auto          c  = construct(40, sizes_e[ei]);
    const auto          cm = cycle_model(c, 8, fast_dis);
    std::vector<double> part(noise_frames), part_bits(noise_frames);
    parallel_for(noise_frames, threads, [&](int f) {
      Draw      d(mix(salt ^ 0xA0A0ull ^ (static_cast<uint64_t>(ei) << 32) ^ static_cast<uint64_t>(f)));
      DecodeJob job{};
      job.llr_bytes    = noise_llr(sizes_e[ei], pt.snr_db, d.next(), pt.scale);
      job.A            = 40;
      job.rnti[0]      = static_cast<uint16_t>(d.next());
      job.rnti_en      = 1;
      job.list         = 8;
      job.metric_limit = static_cast<uint16_t>(out.limit);
      job.fast_dis     = fast_dis;
      const auto res   = decode(job);
      part[f]          = res.early_exit ? cm.at[res.stop_bit] / cm.full : 1.0;
      part_bits[f]     = (res.stop_bit + 1.0) / c.g.N;
    });
    for (int f = 0; f < noise_frames; ++f) {
      cycles += part[f];
      bits += part_bits[f];
    }
  }
  out.noise      = cycles / (noise_frames * sizes_e.size());
  out.noise_bits = bits / (noise_frames * sizes_e.size());
  return out;
}

std::string join_e(const std::vector<int>& sizes_e) {
  std::string s;
  for (size_t i = 0; i < sizes_e.size(); ++i) s += (i ? ", " : "") + std::to_string(sizes_e[i]);
  return s;
}

// point results per rule
using PointRules = std::array<PointResult, kRuleCount>;

bool write_settings(const std::vector<Setting>& pts, const std::vector<PointRules>& res,
                    const std::vector<int>* point_e, const std::string& path_h, const std::string& path_rst) {
  std::FILE* h = std::fopen(path_h.c_str(), "w");
  if (!h) return false;
  std::fprintf(h,
               "// =============================================================================\n"
               "// shm_ee_settings.h\n"
               "// Early-exit settings per operating point, generated\n"
               "// =============================================================================\n"
               "// Generated by make accuracy (shm_model_test --accuracy). Do not edit.\n"
               "\n"
               "#pragma once\n"
               "\n"
               "#include <cstdint>\n"
               "\n"
               "namespace shm {\n"
               "\n"
               "struct EePoint {\n"
               "  const char* name;\n"
               "  double      snr_db;\n"
               "  double      scale;\n"
               "  uint16_t    limit;       // bitwise rule\n"
               "  uint16_t    limit_fast;  // fast rule\n"
               "};\n"
               "\n"
               "constexpr int     kEePoints = %d;\n"
               "constexpr EePoint kEePoint[kEePoints] = {\n",
               static_cast<int>(pts.size()));
  for (size_t p = 0; p < pts.size(); ++p)
    std::fprintf(h, "    {\"%s\", %6.2f, %.1f, %5u, %5u},\n", pts[p].name.c_str(), pts[p].snr_db, pts[p].scale,
                 res[p][0].limit, res[p][1].limit);
  std::fprintf(h, "};\n\n}  // namespace shm\n");
  std::fclose(h);

  std::FILE* r = std::fopen(path_rst.c_str(), "w");
  if (!r) return false;
  const char* rule = "===== ========== ========= ============= ====== ========== ======== ========== ========\n";
  std::fprintf(r, ".. Generated by make accuracy (shm_model_test --accuracy). Do not edit.\n\n");
  std::fprintf(r, "%s", rule);
  std::fprintf(r, "Point Es/N0 (dB) LLR scale E             Sizes  DCIs found Bitwise  DCIs found Fast\n");
  std::fprintf(r, "                                                bitwise    limit    fast       limit\n");
  std::fprintf(r, "%s", rule);
  for (size_t p = 0; p < pts.size(); ++p) {
    const std::string name = "P" + std::to_string(p + 1);
    std::fprintf(r, "%-5s %-10.2f %-9.1f %-13s %-6d %-10ld %-8u %-10ld %u\n", name.c_str(), pts[p].snr_db,
                 pts[p].scale, join_e(point_e[p]).c_str(), res[p][0].shapes, res[p][0].found, res[p][0].limit,
                 res[p][1].found, res[p][1].limit);
  }
  std::fprintf(r, "%s", rule);
  std::fclose(r);
  return true;
}

// names of the accuracy checks listed as known failures
std::set<std::string> read_known(const std::string& path) {
  std::set<std::string> known;
  std::ifstream         in(path);
  std::string           line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream words(line);
    std::string        name;
    words >> name;
    if (name.rfind("accuracy-", 0) == 0) known.insert(name);
  }
  return known;
}

}  // namespace

int run_accuracy(int frames, int threads, const std::string& settings_h, const std::string& settings_rst,
                 const std::string& known_path) {
  int  failures = 0;
  int  known_misses = 0;
  auto known        = known_path.empty() ? std::set<std::string>{} : read_known(known_path);
  if (!known_path.empty() && !std::ifstream(known_path)) {
    report(false, "known-failure list read", known_path);
    return 1;
  }

  // a listed miss is reported and does not fail the run
  auto judge_named = [&](bool ok, const std::string& id, const char* name, const std::string& detail) {
    const bool listed = known.count(id) != 0;
    std::printf("%-34s %s  %s: %s\n", name, ok ? "ok  " : listed ? "KNOWN" : "FAIL", id.c_str(), detail.c_str());
    if (ok && listed) std::printf("%-34s %s  %s passes and is still listed as a known failure\n", "", "note", id.c_str());
    if (!ok && listed) ++known_misses;
    if (!ok && !listed) ++failures;
  };

  struct Code {
    int                 A, E;
    std::vector<double> grid;
  };
  std::vector<Code> codes = {{40, 864, {}}, {140, 864, {}}};
  for (int step = 0; step <= 10; ++step) codes[0].grid.push_back(-11.5 + 0.25 * step);
  for (int step = 0; step <= 10; ++step) codes[1].grid.push_back(-8.0 + 0.25 * step);
  std::printf("accuracy: N 512, E 864, list 8, 6-bit LLRs, %d frames per Es/N0 and curve, %d threads, "
              "bitwise and fast rules\n",
              frames, threads);

  std::vector<Setting>     pts        = {{"p1", 0, 8.0, {0, 0}}, {"p2", 0, 8.0, {0, 0}}, {"p3", 6.0, 2.0, {0, 0}}};
  const std::vector<int>   point_e[3] = {{864}, {864}, {108, 216, 432}};
  std::vector<PointRules>  res(pts.size());

  // P3 does not depend on the curves, so it is settled first
  auto settle = [&](size_t p) {
    for (int rule : {1, 0}) {
      auto& r = res[p][rule];
      r       = settle_point(pts[p], point_e[p], frames, threads, 0xB0B0 + 16 * p, rule_fast_dis(rule));
      pts[p].limit[rule] = r.limit;
      std::printf("%s %s: %.2f dB, scale %.1f, E %s, %d sizes, %ld DCIs found without a limit, limit %u "
                  "(list 8/4/2/1 need %u/%u/%u/%u, highest at A %d E %d / A %d E %d / A %d E %d / A %d E %d)\n",
                  pts[p].name.c_str(), kRuleName[rule], pts[p].snr_db, pts[p].scale, join_e(point_e[p]).c_str(),
                  r.shapes, r.found, r.limit, r.list_limit[0], r.list_limit[1], r.list_limit[2], r.list_limit[3],
                  r.binding[0].A, r.binding[0].E, r.binding[1].A, r.binding[1].E, r.binding[2].A, r.binding[2].E,
                  r.binding[3].A, r.binding[3].E);
      char buf[160];
      std::snprintf(buf, sizeof buf, "%ld of %ld found DCIs lost at limit %u with early exit on", r.lost, r.found,
                    r.limit);
      judge_named(r.limit != kNever && r.lost == 0, "accuracy-" + pts[p].name + "-detection" + kRuleSuffix[rule],
                  "setting costs no detection", buf);
    }
  };
  std::printf("\nsettings: DCI sizes A 12, 20, 40, 64, 100 and 140 where K <= E, lists 8, 4, 2 and 1, "
              "%d frames per size and list\n",
              frames);
  settle(2);

  // no-limit curves define P1, by the bitwise rule as in release 1.0
  std::vector<Curve>     floats;
  std::vector<CurvePair> fixed;
  for (size_t k = 0; k < codes.size(); ++k) {
    const auto c = construct(codes[k].A, codes[k].E);
    floats.push_back(sweep_float(c, codes[k].E, codes[k].grid, frames, threads, 0xACC0 + k));
    fixed.push_back(sweep_fixed(c, codes[k].E, codes[k].grid, frames, threads, nullptr, 0xACC0 + k));
  }
  const double p1      = std::round(snr_at(codes[0].grid, fixed[0].rule[0].bler, 0.01) * 100) / 100;
  const double p1_fast = std::round(snr_at(codes[0].grid, fixed[0].rule[1].bler, 0.01) * 100) / 100;
  if (!std::isfinite(p1)) {
    report(false, "P1 found", "the no-limit curve of K 64 does not cross 1% block error");
    return 1;
  }
  std::printf("P1 %.2f dB from the bitwise no-limit curve of K 64 (fast rule: 1%% at %.2f dB)\n", p1, p1_fast);
  pts[0].snr_db = p1;
  pts[1].snr_db = p1 + 3.0;
  settle(0);
  settle(1);

  std::printf("\nnoise-only decode time at each setting, list 8, A 40, %d frames per E, large-build estimate "
              "of each rule's own engine schedule\n",
              std::max(1, frames / 4));
  for (size_t p = 0; p < pts.size(); ++p)
    for (int rule : {1, 0})
      std::printf("  %s %-7s limit %5u: %5.1f%% of engine cycles, %5.1f%% of bits (target 70%%)\n",
                  pts[p].name.c_str(), kRuleName[rule], res[p][rule].limit, 100 * res[p][rule].noise,
                  100 * res[p][rule].noise_bits);
  for (const auto& code : codes) {
    const auto c = construct(code.A, code.E);
    std::printf("  full decode, A %d E %d list 8: bitwise %.0f cycles, fast %.0f cycles (%.1f%%)\n", code.A, code.E,
                cycle_model(c, 8, true).full, cycle_model(c, 8, false).full,
                100 * cycle_model(c, 8, false).full / cycle_model(c, 8, true).full);
  }

  // curves at each setting, early exit on, at the point's LLR scale
  std::vector<std::vector<CurvePair>> limited(codes.size());
  for (size_t k = 0; k < codes.size(); ++k) {
    const auto c = construct(codes[k].A, codes[k].E);
    for (size_t p = 0; p < pts.size(); ++p)
      limited[k].push_back(sweep_fixed(c, codes[k].E, codes[k].grid, frames, threads, &pts[p], 0xACC0 + k));
  }

  for (size_t k = 0; k < codes.size(); ++k) {
    const int K = codes[k].A + 24;
    std::printf("\nK %d (A %d), block error rate, bitwise (b) and fast (f)\n%8s %8s %8s %8s", K, codes[k].A,
                "Es/N0 dB", "float", "off b", "off f");
    for (const auto& pt : pts) std::printf(" %8s %8s", (pt.name + " b").c_str(), (pt.name + " f").c_str());
    std::printf("\n");
    for (size_t i = 0; i < codes[k].grid.size(); ++i) {
      std::printf("%8.2f %8.4f %8.4f %8.4f", codes[k].grid[i], floats[k].bler[i], fixed[k].rule[0].bler[i],
                  fixed[k].rule[1].bler[i]);
      for (size_t p = 0; p < pts.size(); ++p)
        std::printf(" %8.4f %8.4f", limited[k][p].rule[0].bler[i], limited[k][p].rule[1].bler[i]);
      std::printf("\n");
    }

    auto differ = [&](const CurvePair& pair, const std::string& what) {
      std::printf("  %-22s hit records differ between the rules in %6ld of %ld frames (%.2f%%), "
                  "correct decodes in %ld (%.2f%%)\n",
                  what.c_str(), pair.record_differs, pair.frames, 100.0 * pair.record_differs / pair.frames,
                  pair.outcome_differs, 100.0 * pair.outcome_differs / pair.frames);
    };
    differ(fixed[k], "early exit off:");
    for (size_t p = 0; p < pts.size(); ++p) differ(limited[k][p], pts[p].name + " limits:");

    const double float_db = snr_at(codes[k].grid, floats[k].bler, 0.01);
    auto         judge    = [&](const Curve& curve, const std::string& what, const std::string& tag) {
      const double db = snr_at(codes[k].grid, curve.bler, 0.01);
      char         buf[200];
      if (std::isfinite(db))
        std::snprintf(buf, sizeof buf, "K %d %s: 1%% at %.2f dB, float %.2f dB, gap %.2f dB (target 0.3)", K,
                      what.c_str(), db, float_db, db - float_db);
      else
        std::snprintf(buf, sizeof buf, "K %d %s: 1%% not reached from %.2f to %.2f dB (lowest %.4f), float %.2f dB",
                      K, what.c_str(), codes[k].grid.front(), codes[k].grid.back(),
                      *std::min_element(curve.bler.begin(), curve.bler.end()), float_db);
      judge_named(std::isfinite(db) && std::isfinite(float_db) && db - float_db <= 0.3,
                  "accuracy-k" + std::to_string(K) + "-" + tag, "within 0.3 dB of float", buf);
    };
    for (int rule : {0, 1}) {
      const std::string rule_name = kRuleName[rule];
      judge(fixed[k].rule[rule], "fixed " + rule_name + ", early exit off", std::string("off") + kRuleSuffix[rule]);
      for (size_t p = 0; p < pts.size(); ++p)
        judge(limited[k][p].rule[rule],
              "fixed " + rule_name + ", " + pts[p].name + " limit " + std::to_string(pts[p].limit[rule]),
              pts[p].name + kRuleSuffix[rule]);
    }
  }

  // adaptive list escalation: list 8 from start lists 1 and 2, fast rule, the frames above
  constexpr int  kEscSettings = 3;
  const int      starts[]     = {1, 2};
  const Setting* esc_set[]    = {nullptr, &pts[0], &pts[1]};
  const char*    esc_name[]   = {"off", "p1", "p2"};
  std::printf("\nadaptive list escalation, fast rule, list 8 from start lists 1 and 2, early exit off and at the "
              "P1 and P2 limits, the frames of the curves above\n");
  for (size_t k = 0; k < codes.size(); ++k) {
    const auto c = construct(codes[k].A, codes[k].E);
    const int  K = codes[k].A + 24;
    std::vector<EscalationCurve> esc;
    for (int start : starts)
      for (int e = 0; e < kEscSettings; ++e)
        esc.push_back(sweep_escalation(c, codes[k].E, codes[k].grid, frames, threads, esc_set[e], start, 0xACC0 + k));

    std::printf("\nK %d (A %d), block error rate (e) and share of frames retried (r), start list s\n%8s %8s", K,
                codes[k].A, "Es/N0 dB", "float");
    for (int start : starts)
      for (int e = 0; e < kEscSettings; ++e)
        std::printf(" %9s %6s", ("s" + std::to_string(start) + " " + esc_name[e] + " e").c_str(), "r");
    std::printf("\n");
    for (size_t i = 0; i < codes[k].grid.size(); ++i) {
      std::printf("%8.2f %8.4f", codes[k].grid[i], floats[k].bler[i]);
      for (const auto& curve : esc) std::printf(" %9.4f %6.4f", curve.curve.bler[i], curve.retried[i]);
      std::printf("\n");
    }

    const double float_db = snr_at(codes[k].grid, floats[k].bler, 0.01);
    for (size_t s = 0; s < esc.size(); ++s) {
      const int         start = starts[s / kEscSettings];
      const int         e     = static_cast<int>(s % kEscSettings);
      const Curve&      plain = e == 0 ? fixed[k].rule[1] : limited[k][e - 1].rule[1];
      const double      db    = snr_at(codes[k].grid, esc[s].curve.bler, 0.01);
      const double      base  = snr_at(codes[k].grid, plain.bler, 0.01);
      const std::string what  = std::string("start list ") + std::to_string(start) + ", " +
                               (e == 0 ? std::string("early exit off")
                                       : std::string(esc_name[e]) + " limit " + std::to_string(esc_set[e]->limit[1]));
      // A first attempt that ends above the limit is final, so the curve can rise again past 1%.
      double above = 0;
      for (size_t i = 0; i < codes[k].grid.size(); ++i)
        if (codes[k].grid[i] >= float_db + 0.3) above = std::max(above, esc[s].curve.bler[i]);

      char buf[360];
      if (std::isfinite(db))
        std::snprintf(buf, sizeof buf,
                      "K %d fast %s: 1%% at %.2f dB, float %.2f dB, gap %.2f dB (target 0.3), at most %.2f%% from "
                      "float + 0.3 dB on, %+.2f dB against list 8 alone, %.1f%% of frames retried there, %ld wrong hits, %ld misses "
                      "final above the limit",
                      K, what.c_str(), db, float_db, db - float_db, 100 * above, db - base,
                      100 * value_at(codes[k].grid, esc[s].retried, db), esc[s].wrong, esc[s].final);
      else
        std::snprintf(buf, sizeof buf,
                      "K %d fast %s: 1%% not reached from %.2f to %.2f dB (lowest %.4f), float %.2f dB, %ld misses "
                      "final above the limit",
                      K, what.c_str(), codes[k].grid.front(), codes[k].grid.back(),
                      *std::min_element(esc[s].curve.bler.begin(), esc[s].curve.bler.end()), float_db, esc[s].final);
      judge_named(std::isfinite(db) && std::isfinite(float_db) && db - float_db <= 0.3 && above < 0.01,
                  "accuracy-k" + std::to_string(K) + "-start" + std::to_string(start) + "-" + esc_name[e] + "-fast",
                  "within 0.3 dB, stays under 1%", buf);
    }
  }

  // noise-only candidates: checked paths over both attempts and the false alarms they imply
  const int noise_count = std::max(1, frames / 4);
  std::printf("\nnoise-only candidates with escalation, fast rule, list 8, E 864, %d candidates per row, at the "
              "Es/N0 and LLR scale of P1\n(no limit and P1 limit) and P2 (P2 limit). Checked paths are those past "
              "the last information bit and within the limit,\nover both attempts, counted with EE_DIS set (same "
              "records and retries), and a false alarm is expected with\nprobability checked paths x RNTIs x 2^-24 "
              "per candidate.\n",
              noise_count);
  std::printf("%-6s %-8s %-6s %-6s %9s %14s %18s %14s\n", "K", "setting", "start", "RNTIs", "retried",
              "checked paths", "false alarms", "hits measured");
  for (const auto& code : codes) {
    for (int e = 0; e < kEscSettings; ++e) {
      for (int start : {0, 1, 2}) {
        for (int rntis : {1, 4}) {
          const Setting&    point = e == 2 ? pts[1] : pts[0];
          const NoiseChecks nc    = noise_checks(code.A, code.E, point, esc_set[e], start, rntis, noise_count,
                                                 threads, 0xE5C0ull + 16 * code.A + e);
          std::printf("%-6d %-8s %-6s %-6d %8.1f%% %14.2f %18.3g %8ld of %d\n", code.A + 24, esc_name[e],
                      start ? std::to_string(start).c_str() : "none", rntis, 100 * nc.retried, nc.checked,
                      nc.checked * rntis * std::ldexp(1.0, -24), nc.hits, nc.count);
        }
      }
    }
  }

  if (!settings_h.empty()) {
    const bool ok = write_settings(pts, res, point_e, settings_h, settings_rst);
    failures += report(ok, "settings written", settings_h + ", " + settings_rst);
  }
  std::printf("accuracy: %d known misses listed in %s\n", known_misses,
              known_path.empty() ? "no list" : known_path.c_str());
  return failures;
}

// =============================================================================
// Early-exit rule against a replay of the full decode
// =============================================================================

int test_early_exit() {
  const int sizes[][2] = {{40, 864}, {40, 432}, {40, 216}, {40, 108}, {140, 864}, {12, 60},
                          {64, 100}, {100, 180}, {20, 50}, {57, 200}, {1, 40},   {140, 1728}};

  Draw d(0xEE);
  int  total = 0, invariance_bad = 0, rule_bad = 0, exits = 0, over = 0, hits = 0;
  int  by_limit[3] = {0, 0, 0};
  for (int trial = 0; trial < 480; ++trial) {
    const auto& sz       = sizes[trial % 12];
    const int   A        = sz[0];
    const int   E        = sz[1];
    const int   list     = 1 << ((trial / 12) % 4);
    const bool  fast_dis = (trial / 48) % 2 == 1;
    const auto  c        = construct(A, E);
    const auto  a        = random_bits(d, A);
    const auto  rnti     = static_cast<uint16_t>(d.next());
    const int   kind     = d.range(0, 3);
    std::vector<uint8_t> llr;
    if (kind == 0) {
      llr = bpsk_awgn_llr(random_bits(d, E), d.range(-10, 6), d.next(), 1.0 + d.range(0, 7));
    } else {
      llr = bpsk_awgn_llr(encode_dci(a, rnti, E), d.range(-12, 8), d.next(), 1.0 + d.range(0, 7));
    }
    const Run full = observe(llr, c, rnti, list, &a, fast_dis);

    uint32_t limit;
    switch (trial % 8) {
      case 0:  limit = 0; break;
      case 1:  limit = 1; break;
      case 2:  limit = 65535; break;
      case 3:  limit = full.metric + static_cast<uint32_t>(d.range(0, 2)); break;
      case 4:  limit = full.metric > 2 ? full.metric - static_cast<uint32_t>(d.range(1, 2)) : 1; break;
      default: limit = static_cast<uint32_t>(d.range(1, 4000)); break;
    }
    if (limit <= 1 || limit == 65535) ++by_limit[limit == 0 ? 0 : limit == 1 ? 1 : 2];

    DecodeJob job{};
    job.llr_bytes    = llr;
    job.A            = A;
    job.rnti[0]      = rnti;
    job.rnti_en      = 1;
    job.list         = list;
    job.metric_limit = static_cast<uint16_t>(limit);
    job.fast_dis     = fast_dis;
    job.ee_dis       = false;
    const auto early = decode(job);
    job.ee_dis       = true;
    const auto late  = decode(job);
    ++total;

    // EE_DIS changes no hit, RNTI, payload or hit metric
    const bool same = early.hit == late.hit && early.rnti_idx == late.rnti_idx && early.payload == late.payload &&
                      (!early.hit || early.metric == late.metric);
    invariance_bad += !same || late.early_exit || late.stop_bit != c.g.N - 1;

    // replay of the single limit on the full decode's sorts
    const int  over_at  = over_sort(full, limit);
    const int  stop_at  = first_of(over_at, full.fail_sort);
    const bool want_hit = full.hit && stop_at < 0 && (limit == 0 || full.metric <= limit);
    const bool rule_ok  = early.hit == want_hit && late.hit == want_hit && early.early_exit == (stop_at >= 0) &&
                         early.stop_bit == (stop_at >= 0 ? full.last[stop_at] : c.g.N - 1) &&
                         (!want_hit || (early.metric == full.metric && early.payload == full.payload &&
                                        early.rnti_idx == full.rnti_idx));
    rule_bad += !rule_ok;
    exits += early.early_exit;
    over += over_at >= 0;
    hits += early.hit;
  }

  // clean DCIs with one wrong-sign LLR, kept at every list size at limit 34
  struct Clean {
    int A, E, byte, magnitude;
  };
  const Clean clean[] = {{81, 864, 352, 12}, {140, 864, 352, 12}, {72, 216, 0, 30}};
  int         clean_total = 0, clean_bad = 0;
  for (const auto& cl : clean) {
    const auto a    = random_bits(d, cl.A);
    const auto rnti = static_cast<uint16_t>(d.next());
    const auto code = encode_dci(a, rnti, cl.E);
    std::vector<uint8_t> llr(cl.E);
    for (int e = 0; e < cl.E; ++e) llr[e] = static_cast<uint8_t>((code[e] ? -31 : 31) & 0x3F);
    llr[cl.byte] = static_cast<uint8_t>((code[cl.byte] ? cl.magnitude : -cl.magnitude) & 0x3F);
    for (int list : {1, 2, 4, 8}) {
      for (bool ee_dis : {false, true}) {
        DecodeJob job{};
        job.llr_bytes    = llr;
        job.A            = cl.A;
        job.rnti[0]      = rnti;
        job.rnti_en      = 1;
        job.list         = list;
        job.ee_dis       = ee_dis;
        job.metric_limit = 34;
        const auto res   = decode(job);
        ++clean_total;
        clean_bad += !(res.hit && res.payload == a && res.rnti_idx == 0 && res.metric <= 34 && !res.early_exit);
      }
    }
  }

  int failures = 0;
  failures += report(clean_bad == 0, "one wrong LLR kept at limit 34",
                     std::to_string(clean_total - clean_bad) + "/" + std::to_string(clean_total) +
                         " decodes, A 81 and 140 at E 864, A 72 at E 216, lists 1 to 8, EE_DIS 0 and 1");
  failures += report(invariance_bad == 0, "EE_DIS changes no result",
                     std::to_string(total - invariance_bad) + "/" + std::to_string(total) +
                         " jobs, lists 1 to 8, N 64 to 512, both rules, " + std::to_string(hits) + " hits, " +
                         std::to_string(exits) + " early exits");
  failures += report(rule_bad == 0, "early exit follows the single limit",
                     std::to_string(total - rule_bad) + "/" + std::to_string(total) + " jobs replayed, " +
                         std::to_string(over) + " over the limit, limits 0/1/65,535 drawn " +
                         std::to_string(by_limit[0]) + "/" + std::to_string(by_limit[1]) + "/" +
                         std::to_string(by_limit[2]) + " times");
  return failures;
}

}  // namespace shm
