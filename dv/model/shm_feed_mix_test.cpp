// =============================================================================
// shm_feed_mix_test.cpp
// Job mixes and decode times of the feed model
// =============================================================================

#include <algorithm>
#include <cmath>
#include <functional>

#include "shm_ee_settings.h"
#include "shm_feed.h"
#include "shm_model.h"

using namespace shm;

namespace feed {

Settings g_settings;

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// =============================================================================
// Engine cycles
// =============================================================================

// Same schedule as the early-exit study: 32 f/g elements per path, 20 cycles
// for start and selection.
constexpr int kElements = 32;

static std::vector<double> bitwise_at(const Construction& c) {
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

static int splits_of(int type, int M, int list) {
  switch (type) {
    case kNodeRep:   return 1;
    case kNodeRate1: return std::min(list - 1, M);
    case kNodeSpc:   return std::min(list, M) - 1;
    default:         return 0;
  }
}

static std::vector<double> fast_at(const Construction& c, int list, int elements = kElements) {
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
    const int step = (M / 2 + elements - 1) / elements;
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
static int predict_start(int n_log, int k) {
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
// Job mixes
// =============================================================================

void calibrate(double* fast, double* bitwise) {
  const Construction c = construct(140, 864);
  *fast                  = fast_at(c, 8).back();
  *bitwise               = bitwise_at(c).back();
  g_settings.fast_offset = 743 - *fast;
  g_settings.bit_offset  = g_settings.fast_offset;
}

// The offset holds what the walk leaves out (RAM latency, turnarounds), which
// does not depend on the list size, so the start list takes the list-8 offset.
FullDecodes full_decodes(int elements, double measured) {
  const Construction c = construct(140, 864);
  FullDecodes        full;
  full.walk8      = fast_at(c, 8, elements).back();
  full.walk_start = fast_at(c, kStartList, elements).back();
  full.list8      = measured;
  full.start      = full.walk_start + measured - full.walk8;
  return full;
}

namespace {

struct Candidate {
  int  e;
  int  dci_size;  // -1 for noise only
};

void decode_times(Job& job, const std::vector<uint8_t>& llrs, uint16_t rnti, bool bitwise) {
  const EePoint&       p3 = kEePoint[2];
  const Construction   c  = construct(job.a, job.e);
  job.N     = c.g.N;
  job.n_log = c.g.n_log;
  job.k     = c.K;
  for (int rule = 0; rule < (bitwise ? 2 : 1); rule++) {
    DecodeJob dj{};
    dj.llr_bytes    = llrs;
    dj.A            = job.a;
    dj.rnti[0]      = rnti;
    dj.rnti_en      = 1;
    dj.list         = 8;
    dj.ee_dis       = false;
    dj.fast_dis     = rule == 1;
    dj.metric_limit = rule ? p3.limit : p3.limit_fast;
    const auto   res    = decode(dj);
    const auto   at     = rule ? bitwise_at(c) : fast_at(c, 8);
    const double offset = rule ? g_settings.bit_offset : g_settings.fast_offset;
    const double extra  = res.stop_bit < c.g.N - 1 ? g_settings.exit_extra : 0;
    job.cycles[rule]    = static_cast<int>(std::lround(at[res.stop_bit] + offset + extra));
    job.full[rule]      = static_cast<int>(std::lround(at.back() + offset));
    if (rule == 0) job.hit = res.hit;
  }

  // First attempt of escalation on the same bytes, timed on the start list's
  // walk with the list-8 offset. It is retried only at a stop point where
  // every path has failed and m is not above the limit.
  {
    DecodeJob dj{};
    dj.llr_bytes    = llrs;
    dj.A            = job.a;
    dj.rnti[0]      = rnti;
    dj.rnti_en      = 1;
    dj.list         = kStartList;
    dj.ee_dis       = false;
    dj.metric_limit = p3.limit_fast;
    std::vector<SortRecord> trace;
    const auto   channel = rate_recover(llrs.data(), job.e, c.g);
    const auto   res     = decode_recovered(channel, c, dj, false, &trace);
    const auto   at      = fast_at(c, kStartList);
    const double extra   = res.stop_bit < c.g.N - 1 ? g_settings.exit_extra : 0;
    const bool   above   = res.early_exit && dj.metric_limit != 0 && trace.back().smallest > dj.metric_limit;
    job.first       = static_cast<int>(std::lround(at[res.stop_bit] + g_settings.fast_offset + extra));
    job.first_full  = static_cast<int>(std::lround(at.back() + g_settings.fast_offset));
    job.first_hit   = res.hit;
    job.first_limit = above;
    job.retry       = !res.hit && res.early_exit && trace.back().all_failed && !above;
  }
  if (!bitwise) {
    job.cycles[1] = job.cycles[0];
    job.full[1]   = job.full[0];
  }
  job.predict = predict_start(job.n_log, job.k);
}

}  // namespace

// Test mix: the busy test's set, a third each at E 108, 216 and 432, the
// fourth of every eight hiding a DCI at A 40, shuffled in order 1.
// Search mix: 48 candidates at aggregation levels 1 to 16 (E 108 per level),
// each tried at A 39 and A 60, six of them hiding a DCI.
// Either way the LLR bytes come from this program's own draws, so stopping
// points differ job by job from the testbench.
std::vector<Job> make_jobs(MixKind kind, int seed, int order, bool bitwise) {
  const EePoint& p3 = kEePoint[2];
  Draw           draw(static_cast<uint64_t>(seed) * 7919 + (kind == kTestMix ? 4100 : 4200) + order);

  std::vector<Candidate> cands;
  std::vector<int>       sizes;
  if (kind == kTestMix) {
    const int levels[3] = {108, 216, 432};
    for (int level = 0; level < 3; level++)
      for (int c = 0; c < 16; c++) cands.push_back({levels[level], c % 8 == 3 ? 0 : -1});
    sizes = {40};
  } else {
    const int levels[5] = {1, 2, 4, 8, 16};
    const int counts[5] = {12, 12, 12, 8, 4};
    for (int level = 0; level < 5; level++)
      for (int c = 0; c < counts[level]; c++) cands.push_back({108 * levels[level], -1});

    // six distinct candidates in level order, the first three drawn at size 0
    std::vector<int> index(cands.size());
    for (size_t i = 0; i < index.size(); i++) index[i] = static_cast<int>(i);
    for (int h = 0; h < 6; h++) {
      const int pick = h + static_cast<int>(draw.below(static_cast<uint32_t>(index.size() - h)));
      std::swap(index[h], index[pick]);
      cands[index[h]].dci_size = h < 3 ? 0 : 1;
    }
    sizes = {39, 60};
  }
  if (order == 1)
    for (size_t i = cands.size() - 1; i > 0; i--) std::swap(cands[i], cands[draw.below(static_cast<uint32_t>(i + 1))]);

  const uint16_t   rnti      = static_cast<uint16_t>(draw.next());
  uint32_t         next_addr = 0;
  std::vector<Job> jobs;
  for (size_t c = 0; c < cands.size(); c++) {
    const Candidate& cand = cands[c];

    // layout as the testbench's arena takes it
    const uint32_t offset = draw.below(16);
    next_addr             = ((next_addr + 15) / 16) * 16 + offset;
    const uint32_t addr   = next_addr;
    next_addr += cand.e + 16;

    std::vector<uint8_t> llrs;
    if (cand.dci_size >= 0) {
      std::vector<uint8_t> payload(sizes[cand.dci_size]);
      for (auto& bit : payload) bit = draw.next() & 1u;
      llrs = bpsk_awgn_llr(encode_dci(payload, rnti, cand.e), p3.snr_db, draw.next(), p3.scale);
    } else {
      llrs = noise_llr(cand.e, p3.snr_db, draw.next(), p3.scale);
    }

    for (size_t size = 0; size < sizes.size(); size++) {
      Job job{};
      job.a         = sizes[size];
      job.e         = cand.e;
      job.candidate = static_cast<int>(c);
      job.dci       = cand.dci_size == static_cast<int>(size);
      job.addr      = addr;
      decode_times(job, llrs, rnti, bitwise);
      jobs.push_back(job);
    }
  }
  return jobs;
}

}  // namespace feed
