// =============================================================================
// shm_decode.cpp
// Fixed-point CRC-aided list decoder
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdlib>
#include <functional>
#include <stdexcept>

#include "shm_model.h"

namespace shm {

namespace {

constexpr int kMaxLog = 9;

int sat(int v) { return std::clamp(v, -kLlrMax, kLlrMax); }

int f_fixed(int a, int b) {
  const bool negative = (a < 0) != (b < 0);
  const int  mag      = std::min(std::abs(a), std::abs(b));
  return negative ? -mag : mag;
}

int g_fixed(int a, int b, int s) { return sat(s ? b - a : b + a); }

struct Path {
  std::array<std::vector<int16_t>, kMaxLog + 1> alpha;      // node LLRs per depth, depth 0 unused
  std::array<std::vector<uint8_t>, kMaxLog + 1> beta_left;  // left-child partial sums per depth
  std::vector<uint8_t>                          u;
  std::vector<uint8_t>                          c;          // decided bits of c, by index
  uint32_t                                      metric;
  uint32_t                                      crc;        // payload contribution to p_r at bit r
  uint8_t                                       mask;
};

struct Candidate {
  uint32_t metric;
  int      parent;
  int      bit;
  uint8_t  mask;
  uint32_t crc;
};

// CRC24C contribution of payload bit c_i (i < A_pad) to the parity bits
std::vector<uint32_t> crc_columns(int A_pad) {
  constexpr uint32_t poly = 0x1B2B117u;
  std::vector<uint32_t> reg(A_pad);
  uint32_t r = poly & 0xFFFFFFu;
  for (int i = A_pad - 1; i >= 0; --i) {
    reg[i] = r;
    const uint32_t top = (r >> 23) & 1u;
    r = (r << 1) & 0xFFFFFFu;
    if (top) r ^= poly & 0xFFFFFFu;
  }
  std::vector<uint32_t> col(A_pad);
  for (int i = 0; i < A_pad; ++i) {
    uint32_t p = 0;
    for (int b = 0; b < kCrcBits; ++b) p |= ((reg[i] >> (23 - b)) & 1u) << b;
    col[i] = p;
  }
  return col;
}

// walk from the previous leaf to leaf i and return its LLR
int leaf_llr(Path& p, const std::vector<int8_t>& channel, int n, int i) {
  int start;
  if (i == 0) {
    start = 0;
  } else {
    const int diff  = i ^ (i - 1);
    int       width = 0;
    while ((diff >> width) != 0) ++width;
    const int d = n - width;  // depth of the common ancestor

    const int M = 1 << (n - d - 1);
    auto&     child = p.alpha[d + 1];
    auto&     s     = p.beta_left[d + 1];
    for (int k = 0; k < M; ++k) {
      const int a = (d == 0) ? channel[k] : p.alpha[d][k];
      const int b = (d == 0) ? channel[k + M] : p.alpha[d][k + M];
      child[k]    = static_cast<int16_t>(g_fixed(a, b, s[k]));
    }
    start = d + 1;
  }

  for (int d = start; d < n; ++d) {
    const int M = 1 << (n - d - 1);
    auto&     child = p.alpha[d + 1];
    for (int k = 0; k < M; ++k) {
      const int a = (d == 0) ? channel[k] : p.alpha[d][k];
      const int b = (d == 0) ? channel[k + M] : p.alpha[d][k + M];
      child[k]    = static_cast<int16_t>(f_fixed(a, b));
    }
  }
  return p.alpha[n][0];
}

void commit_bit(Path& p, int n, int i, uint8_t bit) {
  p.u[i] = bit;
  std::vector<uint8_t> v{bit};
  int                  d   = n;
  int                  idx = i;
  while (d > 0 && (idx & 1)) {
    const auto&          left = p.beta_left[d];
    std::vector<uint8_t> parent(2 * v.size());
    for (size_t k = 0; k < v.size(); ++k) {
      parent[k]            = left[k] ^ v[k];
      parent[k + v.size()] = v[k];
    }
    v = std::move(parent);
    --d;
    idx >>= 1;
  }
  if (d > 0) p.beta_left[d] = std::move(v);
}

uint32_t penalty(int llr, int bit) {
  const int hard = (llr < 0) ? 1 : 0;
  return (bit != hard) ? static_cast<uint32_t>(std::abs(llr)) : 0u;
}

// Attempt summary from the finished result and the final path metrics. An
// attempt that stopped right after its last information bit has checked it.
void close_attempt(DecodeResult& res, Attempt& attempt, const Construction& c, const DecodeJob& job,
                   const std::vector<uint32_t>& metrics) {
  int last_info = -1;
  for (int i = 0; i < c.g.N; ++i)
    if (c.role[i] == kInfo) last_info = i;

  attempt.list       = res.list;
  attempt.early_exit = res.early_exit;
  attempt.stop_bit   = res.stop_bit;
  attempt.sorts      = res.sorts;
  attempt.checked    = 0;
  if (res.stop_bit >= last_info)
    for (uint32_t m : metrics) attempt.checked += job.metric_limit == 0 || m <= job.metric_limit;
  res.attempts.assign(1, attempt);
}

// =============================================================================
// Bitwise decoder
// =============================================================================

DecodeResult decode_bitwise(const std::vector<int8_t>& channel, const Construction& c,
                            const DecodeJob& job, int L, bool valid_first, std::vector<SortRecord>* trace) {
  const int N = c.g.N;
  const int n = c.g.n_log;
  if (L != 1 && L != 2 && L != 4 && L != 8) throw std::invalid_argument("decode: list size");
  if (static_cast<int>(channel.size()) != N) throw std::invalid_argument("decode: channel size");

  const auto cols = crc_columns(c.A_pad);

  // bit of c carried by each u index
  std::vector<int> carries(N, -1);
  {
    int k = 0;
    for (int v = 0; v < N; ++v)
      if (c.role[v] != kFrozen) carries[v] = c.pi[k++];
  }

  // expected parity offset per RNTI at parity bit r
  auto rnti_parity = [&](int t, int r) -> uint32_t {
    const uint32_t init = (c.crc_init >> r) & 1u;
    const uint32_t id   = (r >= 8) ? ((job.rnti[t] >> (23 - r)) & 1u) : 0u;
    return init ^ id;
  };

  std::vector<Path> paths(1);
  {
    Path& p = paths[0];
    for (int d = 1; d <= n; ++d) {
      p.alpha[d].assign(1 << (n - d), 0);
      p.beta_left[d].assign(1 << (n - d), 0);
    }
    p.u.assign(N, 0);
    p.c.assign(c.K, 0);
    p.metric = 0;
    p.crc    = 0;
    p.mask   = job.rnti_en & 0xF;
  }

  DecodeResult res{};
  res.early_exit = false;
  res.stop_bit   = N - 1;
  Attempt attempt;
  bool    exit_seen = false;

  for (int i = 0; i < N; ++i) {
    std::vector<int> llr(paths.size());
    for (size_t p = 0; p < paths.size(); ++p) llr[p] = leaf_llr(paths[p], channel, n, i);

    const int  src     = carries[i];
    const bool is_info = (c.role[i] == kInfo);

    // frozen and known-zero bits
    if (!is_info) {
      for (size_t p = 0; p < paths.size(); ++p) {
        paths[p].metric += penalty(llr[p], 0);
        commit_bit(paths[p], n, i, 0);
      }
      continue;
    }

    // candidates
    std::vector<Candidate> cand;
    cand.reserve(2 * paths.size());
    for (size_t p = 0; p < paths.size(); ++p) {
      for (int bit = 0; bit < 2; ++bit) {
        Candidate x;
        x.metric = paths[p].metric + penalty(llr[p], bit);
        x.parent = static_cast<int>(p);
        x.bit    = bit;
        x.mask   = paths[p].mask;
        x.crc    = paths[p].crc;
        if (src < c.A_pad) {
          if (bit) x.crc ^= cols[src];
        } else {
          const int r = src - c.A_pad;
          for (int t = 0; t < kRntis; ++t) {
            if (!((x.mask >> t) & 1u)) continue;
            const uint32_t expected = ((x.crc >> r) & 1u) ^ rnti_parity(t, r);
            if (expected != static_cast<uint32_t>(bit)) x.mask &= static_cast<uint8_t>(~(1u << t));
          }
        }
        cand.push_back(x);
      }
    }

    // rank by metric, parent slot, bit value
    std::stable_sort(cand.begin(), cand.end(), [valid_first](const Candidate& a, const Candidate& b) {
      if (valid_first && (a.mask != 0) != (b.mask != 0)) return a.mask != 0;
      if (a.metric != b.metric) return a.metric < b.metric;
      if (a.parent != b.parent) return a.parent < b.parent;
      return a.bit < b.bit;
    });
    const size_t keep = std::min<size_t>(L, cand.size());

    std::vector<Path> next;
    next.reserve(keep);
    for (size_t r = 0; r < keep; ++r) {
      Path q = paths[cand[r].parent];
      q.metric = cand[r].metric;
      q.mask   = cand[r].mask;
      q.crc    = cand[r].crc;
      q.c[src] = static_cast<uint8_t>(cand[r].bit);
      commit_bit(q, n, i, static_cast<uint8_t>(cand[r].bit));
      next.push_back(std::move(q));
    }
    paths = std::move(next);
    ++res.sorts;

    // survivor summary, traced with early exit disabled too
    bool     all_failed = true;
    uint32_t smallest   = UINT32_MAX;
    for (const auto& p : paths) {
      if (p.mask) all_failed = false;
      smallest = std::min(smallest, p.metric);
    }

    if (trace) {
      SortRecord rec;
      rec.bit  = i;
      rec.last = i;
      for (size_t r = 0; r < keep; ++r) {
        rec.parent.push_back(cand[r].parent);
        rec.value.push_back(static_cast<uint8_t>(cand[r].bit));
      }
      rec.smallest   = smallest;
      rec.all_failed = all_failed;
      trace->push_back(std::move(rec));
    }

    // early exit
    const bool over = job.metric_limit != 0 && smallest > job.metric_limit;
    if (!exit_seen && (all_failed || over)) {
      exit_seen          = true;
      attempt.all_failed = all_failed;
      attempt.over_limit = over;
    }
    if (!job.ee_dis && (all_failed || over)) {
      res.early_exit = true;
      res.stop_bit   = i;
      break;
    }
  }

  // selection
  int best = -1;
  for (size_t p = 0; p < paths.size(); ++p) {
    if (!paths[p].mask) continue;
    if (best < 0 || paths[p].metric < paths[best].metric) best = static_cast<int>(p);
  }

  const bool limit_ok = best >= 0 && (job.metric_limit == 0 || paths[best].metric <= job.metric_limit);
  res.hit      = !res.early_exit && best >= 0 && limit_ok;
  res.rnti_idx = 0;
  res.payload.assign(c.A, 0);

  int shown = best;
  if (shown < 0) {
    shown = 0;
    for (size_t p = 1; p < paths.size(); ++p)
      if (paths[p].metric < paths[shown].metric) shown = static_cast<int>(p);
  }
  const Path& sel = paths[shown];
  res.metric      = static_cast<uint16_t>(std::min<uint32_t>(sel.metric, 0xFFFF));
  res.u           = sel.u;
  if (res.hit) {
    while (!((sel.mask >> res.rnti_idx) & 1u)) ++res.rnti_idx;
    for (int a = 0; a < c.A; ++a) res.payload[a] = sel.c[a];
  }

  res.list = L;
  std::vector<uint32_t> metrics;
  for (const auto& p : paths) metrics.push_back(p.metric);
  close_attempt(res, attempt, c, job, metrics);
  return res;
}

// =============================================================================
// Fast decoder
// =============================================================================

struct FastPath {
  std::array<std::vector<int16_t>, kMaxLog + 1> alpha;  // node LLRs per depth, depth 0 unused
  std::array<std::vector<uint8_t>, kMaxLog + 1> beta;   // node code bits per depth, left half first
  std::vector<uint8_t>                          u;
  std::vector<uint8_t>                          c;
  uint32_t                                      metric;
  uint32_t                                      crc;
  uint8_t                                       mask;
};

// rank candidates by metric, parent slot, bit value or keep before flip
void rank(std::vector<Candidate>& cand, bool valid_first, int list) {
  std::stable_sort(cand.begin(), cand.end(), [valid_first](const Candidate& a, const Candidate& b) {
    if (valid_first && (a.mask != 0) != (b.mask != 0)) return a.mask != 0;
    if (a.metric != b.metric) return a.metric < b.metric;
    if (a.parent != b.parent) return a.parent < b.parent;
    return a.bit < b.bit;
  });
  cand.resize(std::min<size_t>(list, cand.size()));
}

class FastDecoder {
 public:
  FastDecoder(const std::vector<int8_t>& channel, const Construction& c, const DecodeJob& job, int list,
              bool valid_first, std::vector<SortRecord>* trace)
      : channel_(channel), c_(c), job_(job), valid_first_(valid_first), trace_(trace), n_(c.g.n_log),
        L_(list), cols_(crc_columns(c.A_pad)), carries_(c.g.N, -1) {
    int k = 0;
    for (int v = 0; v < c.g.N; ++v)
      if (c.role[v] != kFrozen) carries_[v] = c.pi[k++];

    for (int s = 1; s <= std::min(kNodeLog, n_); ++s) {
      types_[s].resize(c.g.N >> s);
      for (size_t j = 0; j < types_[s].size(); ++j) types_[s][j] = node_type(c, s, static_cast<int>(j));
    }
  }

  DecodeResult run();

 private:
  const std::vector<int8_t>&                 channel_;
  const Construction&                        c_;
  const DecodeJob&                           job_;
  const bool                                 valid_first_;
  std::vector<SortRecord>*                   trace_;
  const int                                  n_;
  const int                                  L_;
  const std::vector<uint32_t>                cols_;
  std::vector<int>                           carries_;
  std::array<std::vector<int>, kNodeLog + 1> types_;

  std::vector<FastPath> paths_;
  DecodeResult          res_{};
  Attempt               attempt_;
  bool                  stopped_   = false;
  bool                  exit_seen_ = false;

  int llr(const FastPath& p, int d, int j) const { return d == 0 ? channel_[j] : p.alpha[d][j]; }

  bool whole(int type) const {
    if (type == kNodeRate0) return true;
    return L_ > 1 && (type == kNodeRep || type == kNodeRate1 || type == kNodeSpc);
  }

  uint32_t rnti_parity(int t, int r) const {
    const uint32_t init = (c_.crc_init >> r) & 1u;
    const uint32_t id   = (r >= 8) ? ((job_.rnti[t] >> (23 - r)) & 1u) : 0u;
    return init ^ id;
  }

  void apply_bit(uint32_t& crc, uint8_t& mask, int src, int bit) const {
    if (src < c_.A_pad) {
      if (bit) crc ^= cols_[src];
      return;
    }
    const int r = src - c_.A_pad;
    for (int t = 0; t < kRntis; ++t) {
      if (!((mask >> t) & 1u)) continue;
      const uint32_t expected = ((crc >> r) & 1u) ^ rnti_parity(t, r);
      if (expected != static_cast<uint32_t>(bit)) mask &= static_cast<uint8_t>(~(1u << t));
    }
  }

  template <class Slot>
  void take(const std::vector<Slot>& from);
  void test_exit(int stop_bit, bool traced);

  void walk(int d, int index);
  void leaf(int i);
  void node(int d, int index, int type);
};

// New path list from the entries' parent slots. The last entry of a parent
// takes its path by move.
template <class Slot>
void FastDecoder::take(const std::vector<Slot>& from) {
  std::vector<int> last(paths_.size(), -1);
  for (size_t r = 0; r < from.size(); ++r) last[from[r].parent] = static_cast<int>(r);

  std::vector<FastPath> next;
  next.reserve(from.size());
  for (size_t r = 0; r < from.size(); ++r) {
    FastPath& parent = paths_[from[r].parent];
    if (last[from[r].parent] == static_cast<int>(r)) next.push_back(std::move(parent));
    else next.push_back(parent);
    next.back().metric = from[r].metric;
  }
  paths_ = std::move(next);
}

// survivor summary into the last trace record, then the early-exit test
void FastDecoder::test_exit(int stop_bit, bool traced) {
  bool     all_failed = true;
  uint32_t smallest   = UINT32_MAX;
  for (const auto& p : paths_) {
    if (p.mask) all_failed = false;
    smallest = std::min(smallest, p.metric);
  }
  if (trace_ && traced) {
    trace_->back().smallest   = smallest;
    trace_->back().all_failed = all_failed;
  }
  const bool over = job_.metric_limit != 0 && smallest > job_.metric_limit;
  if (!exit_seen_ && (all_failed || over)) {
    exit_seen_          = true;
    attempt_.all_failed = all_failed;
    attempt_.over_limit = over;
  }
  if (!job_.ee_dis && (all_failed || over)) {
    res_.early_exit = true;
    res_.stop_bit   = stop_bit;
    stopped_        = true;
  }
}

void FastDecoder::walk(int d, int index) {
  const int s = n_ - d;
  if (s >= 1 && s <= kNodeLog && whole(types_[s][index])) {
    node(d, index, types_[s][index]);
    return;
  }
  if (s == 0) {
    leaf(index);
    return;
  }

  // left child
  const int half = 1 << (s - 1);
  for (auto& p : paths_) {
    auto& child = p.alpha[d + 1];
    for (int k = 0; k < half; ++k) child[k] = static_cast<int16_t>(f_fixed(llr(p, d, k), llr(p, d, k + half)));
  }
  walk(d + 1, 2 * index);
  if (stopped_) return;

  // right child
  for (auto& p : paths_) {
    auto&       child = p.alpha[d + 1];
    auto&       sums  = p.beta[d];
    const auto& left  = p.beta[d + 1];
    for (int k = 0; k < half; ++k) {
      sums[k]  = left[k];
      child[k] = static_cast<int16_t>(g_fixed(llr(p, d, k), llr(p, d, k + half), sums[k]));
    }
  }
  walk(d + 1, 2 * index + 1);
  if (stopped_) return;

  // partial sums
  for (auto& p : paths_) {
    auto&       sums  = p.beta[d];
    const auto& right = p.beta[d + 1];
    for (int k = 0; k < half; ++k) {
      sums[k] ^= right[k];
      sums[k + half] = right[k];
    }
  }
}

void FastDecoder::leaf(int i) {
  if (c_.role[i] != kInfo) {
    for (auto& p : paths_) {
      p.metric += penalty(p.alpha[n_][0], 0);
      p.u[i]        = 0;
      p.beta[n_][0] = 0;
    }
    return;
  }

  const int              src = carries_[i];
  std::vector<Candidate> cand;
  cand.reserve(2 * paths_.size());
  for (size_t p = 0; p < paths_.size(); ++p) {
    for (int bit = 0; bit < 2; ++bit) {
      Candidate x;
      x.metric = paths_[p].metric + penalty(paths_[p].alpha[n_][0], bit);
      x.parent = static_cast<int>(p);
      x.bit    = bit;
      x.mask   = paths_[p].mask;
      x.crc    = paths_[p].crc;
      apply_bit(x.crc, x.mask, src, bit);
      cand.push_back(x);
    }
  }
  rank(cand, valid_first_, L_);
  take(cand);
  ++res_.sorts;

  for (size_t r = 0; r < paths_.size(); ++r) {
    const auto bit        = static_cast<uint8_t>(cand[r].bit);
    paths_[r].mask        = cand[r].mask;
    paths_[r].crc         = cand[r].crc;
    paths_[r].c[src]      = bit;
    paths_[r].u[i]        = bit;
    paths_[r].beta[n_][0] = bit;
  }

  if (trace_) {
    SortRecord rec;
    rec.bit  = i;
    rec.last = i;
    for (const auto& x : cand) {
      rec.parent.push_back(x.parent);
      rec.value.push_back(static_cast<uint8_t>(x.bit));
    }
    trace_->push_back(std::move(rec));
  }
  test_exit(i, true);
}

void FastDecoder::node(int d, int index, int type) {
  const int M     = 1 << (n_ - d);
  const int first = index * M;

  std::vector<NodePath> entry(paths_.size());
  for (size_t p = 0; p < paths_.size(); ++p) {
    entry[p].llr.resize(M);
    for (int j = 0; j < M; ++j) entry[p].llr[j] = llr(paths_[p], d, j);
    entry[p].metric = paths_[p].metric;
    entry[p].mask   = paths_[p].mask;
  }
  const size_t traced = trace_ ? trace_->size() : 0;
  const auto   out    = decode_node(type, entry, L_, first, trace_, valid_first_);
  if (trace_) res_.sorts += static_cast<int>(trace_->size() - traced);
  else res_.sorts += node_splits(type, M, L_);
  ++res_.nodes[type];

  struct Slot {
    int      parent;
    uint32_t metric;
  };
  std::vector<Slot> from(out.size());
  for (size_t r = 0; r < out.size(); ++r) from[r] = {out[r].ancestor, out[r].metric};
  take(from);

  // node bits, then the CRC state in index order
  for (size_t r = 0; r < out.size(); ++r) {
    FastPath&                          p = paths_[r];
    std::array<uint8_t, 1 << kNodeLog> u{};
    std::copy(out[r].x.begin(), out[r].x.end(), u.begin());
    for (int half = 1; half < M; half <<= 1)
      for (int base = 0; base < M; base += 2 * half)
        for (int k = base; k < base + half; ++k) u[k] ^= u[k + half];

    for (int j = 0; j < M; ++j) {
      const int i  = first + j;
      p.u[i]       = u[j];
      p.beta[d][j] = out[r].x[j];
      if (c_.role[i] != kInfo) {
        if (u[j]) throw std::logic_error("decode: frozen bit set by a node");
        continue;
      }
      p.c[carries_[i]] = u[j];
      apply_bit(p.crc, p.mask, carries_[i], u[j]);
    }
  }

  if (type != kNodeRate0) test_exit(first + M - 1, trace_ != nullptr);
}

DecodeResult FastDecoder::run() {
  const int N = c_.g.N;

  paths_.resize(1);
  {
    FastPath& p = paths_[0];
    for (int d = 0; d <= n_; ++d) {
      if (d > 0) p.alpha[d].assign(1 << (n_ - d), 0);
      p.beta[d].assign(1 << (n_ - d), 0);
    }
    p.u.assign(N, 0);
    p.c.assign(c_.K, 0);
    p.metric = 0;
    p.crc    = 0;
    p.mask   = job_.rnti_en & 0xF;
  }

  res_.early_exit = false;
  res_.stop_bit   = N - 1;
  walk(0, 0);

  // selection
  int best = -1;
  for (size_t p = 0; p < paths_.size(); ++p) {
    if (!paths_[p].mask) continue;
    if (best < 0 || paths_[p].metric < paths_[best].metric) best = static_cast<int>(p);
  }

  const bool limit_ok = best >= 0 && (job_.metric_limit == 0 || paths_[best].metric <= job_.metric_limit);
  res_.hit      = !res_.early_exit && best >= 0 && limit_ok;
  res_.rnti_idx = 0;
  res_.payload.assign(c_.A, 0);

  int shown = best;
  if (shown < 0) {
    shown = 0;
    for (size_t p = 1; p < paths_.size(); ++p)
      if (paths_[p].metric < paths_[shown].metric) shown = static_cast<int>(p);
  }
  const FastPath& sel = paths_[shown];
  res_.metric         = static_cast<uint16_t>(std::min<uint32_t>(sel.metric, 0xFFFF));
  res_.u              = sel.u;
  if (res_.hit) {
    while (!((sel.mask >> res_.rnti_idx) & 1u)) ++res_.rnti_idx;
    for (int a = 0; a < c_.A; ++a) res_.payload[a] = sel.c[a];
  }

  res_.list = L_;
  std::vector<uint32_t> metrics;
  for (const auto& p : paths_) metrics.push_back(p.metric);
  close_attempt(res_, attempt_, c_, job_, metrics);
  return res_;
}

}  // namespace

// =============================================================================
// Nodes decoded whole
// =============================================================================

int node_splits(int type, int M, int list) {
  switch (type) {
    case kNodeRep:   return 1;
    case kNodeRate1: return std::min(list - 1, M);
    case kNodeSpc:   return std::min(list, M) - 1;
    default:         return 0;
  }
}

std::vector<NodeSurvivor> decode_node(int type, const std::vector<NodePath>& paths, int list, int first,
                                      std::vector<SortRecord>* trace, bool valid_first) {
  if (paths.empty()) throw std::invalid_argument("decode_node: no path");
  const int M = static_cast<int>(paths[0].llr.size());
  if (M < 2 || M > (1 << kNodeLog) || (M & (M - 1))) throw std::invalid_argument("decode_node: size");
  if (type == kNodeSpc && M < 4) throw std::invalid_argument("decode_node: SPC size");

  // hard decisions and least reliable positions of the entering paths
  const size_t                  entering = paths.size();
  std::vector<std::vector<int>> order(entering);
  std::vector<std::vector<uint8_t>> hard(entering);
  for (size_t p = 0; p < entering; ++p) {
    const auto& a = paths[p].llr;
    if (static_cast<int>(a.size()) != M) throw std::invalid_argument("decode_node: sizes differ");
    hard[p].resize(M);
    order[p].resize(M);
    for (int j = 0; j < M; ++j) {
      hard[p][j]  = a[j] < 0 ? 1 : 0;
      order[p][j] = j;
    }
    std::stable_sort(order[p].begin(), order[p].end(),
                     [&a](int x, int y) { return std::abs(a[x]) < std::abs(a[y]); });
  }
  auto mag = [&](int p, int j) { return static_cast<uint32_t>(std::abs(paths[p].llr[j])); };

  std::vector<NodeSurvivor> live(entering);
  for (size_t p = 0; p < entering; ++p) {
    live[p].ancestor = static_cast<int>(p);
    live[p].x        = hard[p];
    live[p].metric   = paths[p].metric;
  }

  // one split: keep at the path's metric, flip at flip_metric
  auto split = [&](const std::vector<uint32_t>& flip_metric, const std::function<void(NodeSurvivor&)>& flip) {
    std::vector<Candidate> cand;
    cand.reserve(2 * live.size());
    for (size_t p = 0; p < live.size(); ++p) {
      for (int f = 0; f < 2; ++f) {
        Candidate x;
        x.metric = f ? flip_metric[p] : live[p].metric;
        x.parent = static_cast<int>(p);
        x.bit    = f;
        x.mask   = paths[live[p].ancestor].mask;
        x.crc    = 0;
        cand.push_back(x);
      }
    }
    rank(cand, valid_first, list);

    std::vector<NodeSurvivor> next;
    next.reserve(cand.size());
    for (const auto& x : cand) {
      next.push_back(live[x.parent]);
      next.back().metric = x.metric;
      if (x.bit) flip(next.back());
    }
    live = std::move(next);

    if (trace) {
      SortRecord rec;
      rec.bit        = first;
      rec.last       = first + M - 1;
      rec.smallest   = UINT32_MAX;
      rec.all_failed = true;
      for (const auto& x : cand) {
        rec.parent.push_back(x.parent);
        rec.value.push_back(static_cast<uint8_t>(x.bit));
        rec.smallest = std::min(rec.smallest, x.metric);
        if (x.mask) rec.all_failed = false;
      }
      trace->push_back(std::move(rec));
    }
  };

  std::vector<uint32_t> flip_metric;
  switch (type) {
    case kNodeRate0:
      for (auto& s : live) {
        for (int j = 0; j < M; ++j)
          if (s.x[j]) s.metric += mag(s.ancestor, j);
        std::fill(s.x.begin(), s.x.end(), 0);
      }
      break;

    case kNodeRep:
      for (auto& s : live) {
        uint32_t zeros = 0, ones = 0;
        for (int j = 0; j < M; ++j) (s.x[j] ? zeros : ones) += mag(s.ancestor, j);
        flip_metric.push_back(s.metric + ones);
        s.metric += zeros;
        std::fill(s.x.begin(), s.x.end(), 0);
      }
      split(flip_metric, [](NodeSurvivor& s) { std::fill(s.x.begin(), s.x.end(), 1); });
      break;

    case kNodeRate1:
      for (int t = 1; t <= node_splits(type, M, list); ++t) {
        flip_metric.clear();
        for (const auto& s : live) flip_metric.push_back(s.metric + mag(s.ancestor, order[s.ancestor][t - 1]));
        split(flip_metric, [&](NodeSurvivor& s) { s.x[order[s.ancestor][t - 1]] ^= 1u; });
      }
      break;

    case kNodeSpc:
      for (auto& s : live) {
        int parity = 0;
        for (int j = 0; j < M; ++j) parity ^= s.x[j];
        if (parity) {
          s.x[order[s.ancestor][0]] ^= 1u;
          s.metric += mag(s.ancestor, order[s.ancestor][0]);
        }
      }
      for (int t = 2; t <= std::min(list, M); ++t) {
        flip_metric.clear();
        for (const auto& s : live) {
          const int      least = order[s.ancestor][0];
          const int      next  = order[s.ancestor][t - 1];
          const bool     kept  = s.x[least] == hard[s.ancestor][least];
          const uint32_t cost  = mag(s.ancestor, next) + (kept ? mag(s.ancestor, least) : 0u);
          flip_metric.push_back(s.metric + cost - (kept ? 0u : mag(s.ancestor, least)));
        }
        split(flip_metric, [&](NodeSurvivor& s) {
          s.x[order[s.ancestor][0]] ^= 1u;
          s.x[order[s.ancestor][t - 1]] ^= 1u;
        });
      }
      break;

    default:
      throw std::invalid_argument("decode_node: type");
  }
  return live;
}

// =============================================================================
// Node types
// =============================================================================

int node_type(const Construction& c, int stage, int index) {
  if (stage < 1 || stage > kNLogMaxDecode) throw std::invalid_argument("node_type: stage");
  const int M     = 1 << stage;
  const int first = index * M;
  if (index < 0 || first + M > c.g.N) throw std::invalid_argument("node_type: index");

  int  info = 0;
  bool last_info = false, first_frozen = false;
  for (int j = 0; j < M; ++j) {
    const int role = c.role[first + j];
    if (role != kInfo && role != kFrozen && role != kKnownZero) return kNodeNone;
    const bool is_info = role == kInfo;
    info += is_info;
    if (j == 0) first_frozen = !is_info;
    if (j == M - 1) last_info = is_info;
  }
  if (info == 0) return kNodeRate0;
  if (info == 1 && last_info) return kNodeRep;
  if (info == M) return kNodeRate1;
  if (stage >= 2 && first_frozen && info == M - 1) return kNodeSpc;
  return kNodeNone;
}

uint64_t node_row(const Construction& c, int row) {
  uint64_t out = 0;
  for (int j = 0; j < 15; ++j) {
    int stage, index;
    if (j < 8) {
      stage = 1, index = 8 * row + j;
    } else if (j < 12) {
      stage = 2, index = 4 * row + (j - 8);
    } else if (j < 14) {
      stage = 3, index = 2 * row + (j - 12);
    } else {
      stage = 4, index = row;
    }
    out |= static_cast<uint64_t>(node_type(c, stage, index)) << (3 * j);
  }
  return out;
}

// =============================================================================
// Decoder
// =============================================================================

namespace {

DecodeResult decode_attempt(const std::vector<int8_t>& channel, const Construction& c, const DecodeJob& job,
                            int list, bool valid_first, std::vector<SortRecord>* trace) {
  if (job.fast_dis) return decode_bitwise(channel, c, job, list, valid_first, trace);

  if (list != 1 && list != 2 && list != 4 && list != 8) throw std::invalid_argument("decode: list size");
  if (static_cast<int>(channel.size()) != c.g.N) throw std::invalid_argument("decode: channel size");
  FastDecoder decoder(channel, c, job, list, valid_first, trace);
  return decoder.run();
}

}  // namespace

DecodeResult decode_recovered(const std::vector<int8_t>& channel, const Construction& c,
                              const DecodeJob& job, bool valid_first,
                              std::vector<SortRecord>* trace) {
  const int start = job.start_list;
  if (job.list != 1 && job.list != 2 && job.list != 4 && job.list != 8) throw std::invalid_argument("decode: list size");
  if (start != 0 && start != 1 && start != 2 && start != 4 && start != 8)
    throw std::invalid_argument("decode: start list");
  if (start == 0 || start >= job.list) return decode_attempt(channel, c, job, job.list, valid_first, trace);

  // first attempt, final unless its CRC failed within the limit
  DecodeResult first = decode_attempt(channel, c, job, start, valid_first, trace);
  const Attempt tried = first.attempts.front();
  if (!tried.all_failed || tried.over_limit) return first;

  DecodeResult last = decode_attempt(channel, c, job, job.list, valid_first, trace);
  last.attempts.insert(last.attempts.begin(), tried);
  return last;
}

std::vector<int> genie_llr_fixed(const std::vector<int8_t>& channel, const std::vector<uint8_t>& u) {
  const int N = static_cast<int>(channel.size());
  int       n = 0;
  while ((1 << n) < N) ++n;

  Path p;
  for (int d = 1; d <= n; ++d) {
    p.alpha[d].assign(1 << (n - d), 0);
    p.beta_left[d].assign(1 << (n - d), 0);
  }
  p.u.assign(N, 0);

  std::vector<int> llr(N);
  for (int i = 0; i < N; ++i) {
    llr[i] = leaf_llr(p, channel, n, i);
    commit_bit(p, n, i, u[i]);
  }
  return llr;
}

DecodeResult decode(const DecodeJob& job) {
  const int          E    = static_cast<int>(job.llr_bytes.size());
  const Construction cons = construct(job.A, E);
  const auto         ch   = rate_recover(job.llr_bytes.data(), E, cons.g);
  return decode_recovered(ch, cons, job);
}

}  // namespace shm
