// =============================================================================
// shm_decode.cpp
// Fixed-point CRC-aided list decoder
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdlib>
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

}  // namespace

// =============================================================================
// Decoder
// =============================================================================

DecodeResult decode_recovered(const std::vector<int8_t>& channel, const Construction& c,
                              const DecodeJob& job, bool valid_first,
                              std::vector<SortRecord>* trace) {
  const int N = c.g.N;
  const int n = c.g.n_log;
  const int L = job.list;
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

    // survivor summary, traced with early exit disabled too
    bool     all_failed = true;
    uint32_t smallest   = UINT32_MAX;
    for (const auto& p : paths) {
      if (p.mask) all_failed = false;
      smallest = std::min(smallest, p.metric);
    }

    if (trace) {
      SortRecord rec;
      rec.bit = i;
      for (size_t r = 0; r < keep; ++r) {
        rec.parent.push_back(cand[r].parent);
        rec.value.push_back(static_cast<uint8_t>(cand[r].bit));
      }
      rec.smallest   = smallest;
      rec.all_failed = all_failed;
      trace->push_back(std::move(rec));
    }

    // early exit
    if (!job.ee_dis && (all_failed || (job.metric_limit != 0 && smallest > job.metric_limit))) {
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
  return res;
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
