// =============================================================================
// shm_float.cpp
// Floating-point list decoder and SC references
// =============================================================================

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "shm_model.h"

namespace shm {

namespace {

// =============================================================================
// Floating-point list decoder
// =============================================================================

double f_min_sum(double a, double b) {
  const bool   negative = (a < 0) != (b < 0);
  const double mag      = std::min(std::fabs(a), std::fabs(b));
  return negative ? -mag : mag;
}

double f_exact(double a, double b) {
  return f_min_sum(a, b) + std::log1p(std::exp(-std::fabs(a + b))) -
         std::log1p(std::exp(-std::fabs(a - b)));
}

double g_float(double a, double b, int s) { return s ? b - a : b + a; }

double penalty(double llr, int bit, bool exact) {
  if (exact) return std::log1p(std::exp(bit ? llr : -llr));
  const int hard = (llr < 0) ? 1 : 0;
  return (bit != hard) ? std::fabs(llr) : 0.0;
}

struct FloatPath {
  std::vector<std::vector<double>>  alpha;
  std::vector<std::vector<uint8_t>> beta_left;
  std::vector<uint8_t>              u;
  double                            metric;
};

double float_leaf(FloatPath& p, const std::vector<double>& channel, int n, int i, bool exact) {
  auto node = [&](int d, int k) { return d == 0 ? channel[k] : p.alpha[d][k]; };
  int  start = 0;
  if (i > 0) {
    const int diff  = i ^ (i - 1);
    int       width = 0;
    while ((diff >> width) != 0) ++width;
    const int d = n - width;
    const int M = 1 << (n - d - 1);
    for (int k = 0; k < M; ++k) p.alpha[d + 1][k] = g_float(node(d, k), node(d, k + M), p.beta_left[d + 1][k]);
    start = d + 1;
  }
  for (int d = start; d < n; ++d) {
    const int M = 1 << (n - d - 1);
    for (int k = 0; k < M; ++k)
      p.alpha[d + 1][k] = exact ? f_exact(node(d, k), node(d, k + M)) : f_min_sum(node(d, k), node(d, k + M));
  }
  return p.alpha[n][0];
}

void float_commit(FloatPath& p, int n, int i, uint8_t bit) {
  p.u[i] = bit;
  std::vector<uint8_t> v{bit};
  int                  d   = n;
  int                  idx = i;
  while (d > 0 && (idx & 1)) {
    std::vector<uint8_t> parent(2 * v.size());
    for (size_t k = 0; k < v.size(); ++k) {
      parent[k]            = p.beta_left[d][k] ^ v[k];
      parent[k + v.size()] = v[k];
    }
    v = std::move(parent);
    --d;
    idx >>= 1;
  }
  if (d > 0) p.beta_left[d] = std::move(v);
}

// =============================================================================
// Likelihood-ratio recursion
// =============================================================================

using Lr = long double;

// LR of u_i given the channel LRs y and the decisions u_0..u_(i-1)
Lr lr_recursive(const std::vector<Lr>& y, const std::vector<uint8_t>& u, int i) {
  const size_t M = y.size();
  if (M == 1) return y[0];

  std::vector<Lr> y_even(M / 2), y_odd(M / 2);
  for (size_t k = 0; k < M / 2; ++k) {
    y_even[k] = y[2 * k];
    y_odd[k]  = y[2 * k + 1];
  }

  const int            j = i / 2;
  std::vector<uint8_t> u_sum(j), u_odd(j);
  for (int m = 0; m < j; ++m) {
    u_sum[m] = u[2 * m] ^ u[2 * m + 1];
    u_odd[m] = u[2 * m + 1];
  }

  const Lr a = lr_recursive(y_even, u_sum, j);
  const Lr b = lr_recursive(y_odd, u_odd, j);
  if ((i & 1) == 0) return (a * b + 1) / (a + b);
  return (u[i - 1] ? 1 / a : a) * b;
}

// same recursion on 8-bit LLRs with the fixed-point f and g
int llr_recursive_fixed(const std::vector<int>& y, const std::vector<uint8_t>& u, int i) {
  const size_t M = y.size();
  if (M == 1) return y[0];

  std::vector<int> y_even(M / 2), y_odd(M / 2);
  for (size_t k = 0; k < M / 2; ++k) {
    y_even[k] = y[2 * k];
    y_odd[k]  = y[2 * k + 1];
  }

  const int            j = i / 2;
  std::vector<uint8_t> u_sum(j), u_odd(j);
  for (int m = 0; m < j; ++m) {
    u_sum[m] = u[2 * m] ^ u[2 * m + 1];
    u_odd[m] = u[2 * m + 1];
  }

  const int a = llr_recursive_fixed(y_even, u_sum, j);
  const int b = llr_recursive_fixed(y_odd, u_odd, j);
  if ((i & 1) == 0) {
    const bool negative = (a < 0) != (b < 0);
    const int  mag      = std::min(std::abs(a), std::abs(b));
    return negative ? -mag : mag;
  }
  return std::clamp(u[i - 1] ? b - a : b + a, -kLlrMax, kLlrMax);
}

void bhattacharyya_node(double z, int depth, int n, int index, std::vector<double>& out) {
  if (depth == n) {
    out[index] = z;
    return;
  }
  bhattacharyya_node(2 * z - z * z, depth + 1, n, 2 * index, out);
  bhattacharyya_node(z * z, depth + 1, n, 2 * index + 1, out);
}

}  // namespace

// =============================================================================
// Public entry points
// =============================================================================

FloatResult decode_float(const std::vector<double>& channel, const Construction& c,
                         const uint16_t rnti[kRntis], uint8_t rnti_en, int list, bool exact) {
  const int N = c.g.N;
  const int n = c.g.n_log;
  if (static_cast<int>(channel.size()) != N) throw std::invalid_argument("decode_float: channel size");
  if (list != 1 && list != 2 && list != 4 && list != 8) throw std::invalid_argument("decode_float: list size");

  std::vector<FloatPath> paths(1);
  paths[0].alpha.resize(n + 1);
  paths[0].beta_left.resize(n + 1);
  for (int d = 1; d <= n; ++d) {
    paths[0].alpha[d].assign(1 << (n - d), 0.0);
    paths[0].beta_left[d].assign(1 << (n - d), 0);
  }
  paths[0].u.assign(N, 0);
  paths[0].metric = 0.0;

  struct Cand {
    double metric;
    int    parent;
    int    bit;
  };

  for (int i = 0; i < N; ++i) {
    std::vector<double> llr(paths.size());
    for (size_t p = 0; p < paths.size(); ++p) llr[p] = float_leaf(paths[p], channel, n, i, exact);

    if (c.role[i] != kInfo) {
      for (size_t p = 0; p < paths.size(); ++p) {
        paths[p].metric += penalty(llr[p], 0, exact);
        float_commit(paths[p], n, i, 0);
      }
      continue;
    }

    std::vector<Cand> cand;
    for (size_t p = 0; p < paths.size(); ++p)
      for (int bit = 0; bit < 2; ++bit)
        cand.push_back({paths[p].metric + penalty(llr[p], bit, exact), static_cast<int>(p), bit});
    std::stable_sort(cand.begin(), cand.end(), [](const Cand& a, const Cand& b) {
      if (a.metric != b.metric) return a.metric < b.metric;
      if (a.parent != b.parent) return a.parent < b.parent;
      return a.bit < b.bit;
    });

    std::vector<FloatPath> next;
    for (size_t r = 0; r < std::min<size_t>(list, cand.size()); ++r) {
      FloatPath q = paths[cand[r].parent];
      q.metric    = cand[r].metric;
      float_commit(q, n, i, static_cast<uint8_t>(cand[r].bit));
      next.push_back(std::move(q));
    }
    paths = std::move(next);
  }

  // CRC on the final list, best metric first
  std::vector<int> order(paths.size());
  for (size_t p = 0; p < paths.size(); ++p) order[p] = static_cast<int>(p);
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return paths[a].metric < paths[b].metric; });

  const auto pos = info_positions(c);

  FloatResult res{};
  res.hit      = false;
  res.rnti_idx = 0;
  int chosen   = order[0];
  for (int p : order) {
    std::vector<uint8_t> bits(c.K);
    for (int k = 0; k < c.K; ++k) bits[c.pi[k]] = paths[p].u[pos[k]];
    const std::vector<uint8_t> a(bits.begin(), bits.begin() + c.A_pad);
    for (int t = 0; t < kRntis && !res.hit; ++t) {
      if (!((rnti_en >> t) & 1u)) continue;
      const auto parity = crc24c_dci(a, rnti[t]);
      if (std::equal(parity.begin(), parity.end(), bits.begin() + c.A_pad)) {
        res.hit      = true;
        res.rnti_idx = t;
      }
    }
    if (res.hit) {
      chosen = p;
      break;
    }
  }

  res.u = paths[chosen].u;
  res.c.assign(c.K, 0);
  for (int k = 0; k < c.K; ++k) res.c[c.pi[k]] = res.u[pos[k]];
  res.payload.assign(res.c.begin(), res.c.begin() + c.A);
  return res;
}

std::vector<uint8_t> arikan_sc(const std::vector<double>& channel, const std::vector<uint8_t>& frozen) {
  const size_t    N = channel.size();
  std::vector<Lr> y(N);
  for (size_t k = 0; k < N; ++k) y[k] = std::exp(static_cast<Lr>(channel[k]));

  std::vector<uint8_t> u;
  u.reserve(N);
  for (size_t i = 0; i < N; ++i) {
    if (frozen[i]) {
      u.push_back(0);
      continue;
    }
    const Lr lr = lr_recursive(y, u, static_cast<int>(i));
    u.push_back(lr >= 1 ? 0 : 1);
  }
  return u;
}

std::vector<uint8_t> arikan_sc_fixed(const std::vector<int8_t>& channel,
                                     const std::vector<uint8_t>& frozen) {
  const size_t         N = channel.size();
  std::vector<int>     y(channel.begin(), channel.end());
  std::vector<uint8_t> u;
  u.reserve(N);
  for (size_t i = 0; i < N; ++i) {
    if (frozen[i]) {
      u.push_back(0);
      continue;
    }
    const int llr = llr_recursive_fixed(y, u, static_cast<int>(i));
    u.push_back(llr >= 0 ? 0 : 1);
  }
  return u;
}

std::vector<double> bhattacharyya_bec(int n_log, double erasure_p) {
  std::vector<double> z(static_cast<size_t>(1) << n_log);
  bhattacharyya_node(erasure_p, 0, n_log, 0, z);
  return z;
}

}  // namespace shm
