// =============================================================================
// shm_model.cpp
// Construction, rate recovery, encoder and channels
// =============================================================================

#include "shm_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "shm_tables.h"

namespace shm {

namespace {

constexpr uint32_t kCrc24cPoly = 0x1B2B117u;  // D^24 + D^23 + D^21 + D^20 + D^17 + D^15 + D^13 + D^12 + D^8 + D^4 + D^2 + D + 1
constexpr uint32_t kCrcMask    = 0xFFFFFFu;

int ceil_log2(long x) {
  int c = 0;
  while ((1L << c) < x) ++c;
  return c;
}

// shift register of 38.212 clause 5.1, register bit 23 - r holds p_r
uint32_t crc24c_register(const std::vector<uint8_t>& bits) {
  uint32_t crc = 0;
  for (uint8_t b : bits) {
    const uint32_t top = (crc >> 23) & 1u;
    crc <<= 1;
    if (top != (b & 1u)) crc ^= kCrc24cPoly;
    crc &= kCrcMask;
  }
  return crc;
}

uint32_t register_to_parity(uint32_t reg) {
  uint32_t p = 0;
  for (int r = 0; r < kCrcBits; ++r) p |= ((reg >> (23 - r)) & 1u) << r;
  return p;
}

// splitmix64, so that channel draws do not depend on the C++ library
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed) {}
  uint64_t next() {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  double normal() {
    double u1 = uniform();
    while (u1 <= 0.0) u1 = uniform();
    const double u2 = uniform();
    return std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2);
  }
};

uint8_t llr_byte(int v) { return static_cast<uint8_t>(v & 0x3F); }

}  // namespace

// =============================================================================
// Geometry and construction
// =============================================================================

Geometry geometry(int K, int E, int n_log_max) {
  const int  ce = ceil_log2(E);
  const long half = (ce > 0) ? (1L << (ce - 1)) : 0;
  int n1 = ce;
  if (ce > 0 && 8L * E <= 9L * half && 16L * K < 9L * E) n1 = ce - 1;
  const int n2 = ceil_log2(8L * K);

  int n = std::min(std::min(n1, n2), n_log_max);
  n = std::max(n, 5);

  Geometry g;
  g.n_log = n;
  g.N     = 1 << n;
  if (E >= g.N)
    g.mode = RmMode::Repeat;
  else if (16L * K <= 7L * E)
    g.mode = RmMode::Puncture;
  else
    g.mode = RmMode::Shorten;
  return g;
}

std::vector<int> subblock_pattern(int N) {
  std::vector<int> j(N);
  const int        sub = N / 32;
  for (int n = 0; n < N; ++n) j[n] = kSubblock[(32 * n) / N] * sub + n % sub;
  return j;
}

static std::vector<int> input_interleaver(int K) {
  std::vector<int> pi;
  pi.reserve(K);
  for (int m = 0; m < kKMaxIl; ++m)
    if (kInterleaverMax[m] >= kKMaxIl - K) pi.push_back(kInterleaverMax[m] - (kKMaxIl - K));
  return pi;
}

Construction construct(int A, int E) {
  if (A < 1 || A > kAMax) throw std::invalid_argument("construct: A out of range");

  Construction c;
  c.A     = A;
  c.A_pad = std::max(A, kPadMin);
  c.K     = c.A_pad + kCrcBits;
  if (E < c.K) throw std::invalid_argument("construct: K above E");
  c.g = geometry(c.K, E);

  const int         N = c.g.N;
  const auto        J = subblock_pattern(N);
  std::vector<bool> pre_frozen(N, false);

  // pre-frozen set
  if (c.g.mode == RmMode::Puncture) {
    for (int n = 0; n < N - E; ++n) pre_frozen[J[n]] = true;
    const int extra = (4 * E >= 3 * N) ? (3 * N - 2 * E + 3) / 4 : (9 * N - 4 * E + 15) / 16;
    for (int n = 0; n < extra; ++n) pre_frozen[n] = true;
  } else if (c.g.mode == RmMode::Shorten) {
    for (int n = E; n < N; ++n) pre_frozen[J[n]] = true;
  }

  // K most reliable remaining positions
  std::vector<bool> info(N, false);
  int               taken = 0;
  for (int q = 1023; q >= 0 && taken < c.K; --q) {
    const int v = kReliability[q];
    if (v >= N || pre_frozen[v]) continue;
    info[v] = true;
    ++taken;
  }
  if (taken != c.K) throw std::logic_error("construct: too few positions");

  c.pi = input_interleaver(c.K);

  c.role.assign(N, kFrozen);
  int k = 0;
  for (int v = 0; v < N; ++v) {
    if (!info[v]) continue;
    const int src = c.pi[k++];
    c.role[v] = (src >= c.A && src < c.A_pad) ? kKnownZero : kInfo;
  }

  std::vector<uint8_t> ones(kCrcBits + c.A_pad, 0);
  std::fill(ones.begin(), ones.begin() + kCrcBits, 1);
  c.crc_init = register_to_parity(crc24c_register(ones));
  return c;
}

std::vector<int> info_positions(const Construction& c) {
  std::vector<int> pos;
  for (int v = 0; v < c.g.N; ++v)
    if (c.role[v] != kFrozen) pos.push_back(v);
  return pos;
}

// =============================================================================
// Rate recovery
// =============================================================================

int llr_in(uint8_t byte) {
  int v = byte & 0x3F;
  if (v & 0x20) v -= 64;
  return (v == -32) ? -31 : v;
}

std::vector<int8_t> rate_recover(const uint8_t* llr_bytes, int E, const Geometry& g) {
  const int        N = g.N;
  std::vector<int> w(N, 0);

  switch (g.mode) {
    case RmMode::Repeat:
      for (int e = 0; e < E; ++e) {
        const int m = e % N;
        w[m]        = std::clamp(w[m] + llr_in(llr_bytes[e]), -kLlrMax, kLlrMax);
      }
      break;
    case RmMode::Puncture:
      for (int e = 0; e < E; ++e) w[N - E + e] = llr_in(llr_bytes[e]);
      break;
    case RmMode::Shorten:
      for (int e = 0; e < E; ++e) w[e] = llr_in(llr_bytes[e]);
      for (int m = E; m < N; ++m) w[m] = kLlrMax;
      break;
  }

  const auto          J = subblock_pattern(N);
  std::vector<int8_t> channel(N);
  for (int m = 0; m < N; ++m) channel[J[m]] = static_cast<int8_t>(w[m]);
  return channel;
}

// =============================================================================
// Encoder
// =============================================================================

std::vector<uint8_t> crc24c_dci(const std::vector<uint8_t>& a_pad, uint16_t rnti) {
  std::vector<uint8_t> seq(kCrcBits, 1);
  seq.insert(seq.end(), a_pad.begin(), a_pad.end());
  uint32_t reg = crc24c_register(seq) ^ rnti;

  std::vector<uint8_t> p(kCrcBits);
  for (int r = 0; r < kCrcBits; ++r) p[r] = (reg >> (23 - r)) & 1u;
  return p;
}

std::vector<uint8_t> dci_bits(const std::vector<uint8_t>& a, uint16_t rnti) {
  std::vector<uint8_t> c(a.begin(), a.end());
  c.resize(std::max<size_t>(a.size(), kPadMin), 0);
  const auto p = crc24c_dci(c, rnti);
  c.insert(c.end(), p.begin(), p.end());
  return c;
}

std::vector<uint8_t> polar_transform(const std::vector<uint8_t>& u) {
  std::vector<uint8_t> x(u);
  const size_t         N = x.size();
  for (size_t half = 1; half < N; half <<= 1)
    for (size_t base = 0; base < N; base += 2 * half)
      for (size_t i = base; i < base + half; ++i) x[i] ^= x[i + half];
  return x;
}

std::vector<uint8_t> dci_u(const Construction& c, const std::vector<uint8_t>& a, uint16_t rnti) {
  const auto           bits = dci_bits(a, rnti);
  const auto           pos  = info_positions(c);
  std::vector<uint8_t> u(c.g.N, 0);
  for (int k = 0; k < c.K; ++k) u[pos[k]] = bits[c.pi[k]];
  return u;
}

std::vector<uint8_t> encode_dci(const std::vector<uint8_t>& a, uint16_t rnti, int E) {
  const Construction cons = construct(static_cast<int>(a.size()), E);
  const int          N    = cons.g.N;

  const auto x = polar_transform(dci_u(cons, a, rnti));
  const auto J = subblock_pattern(N);

  std::vector<uint8_t> y(N);
  for (int n = 0; n < N; ++n) y[n] = x[J[n]];

  std::vector<uint8_t> e(E);
  for (int k = 0; k < E; ++k) {
    switch (cons.g.mode) {
      case RmMode::Repeat:   e[k] = y[k % N]; break;
      case RmMode::Puncture: e[k] = y[k + N - E]; break;
      case RmMode::Shorten:  e[k] = y[k]; break;
    }
  }
  return e;
}

// =============================================================================
// Channels
// =============================================================================

std::vector<double> bpsk_awgn(const std::vector<uint8_t>& bits, double snr_db, uint64_t seed) {
  Rng          rng(seed);
  const double sigma2 = 1.0 / (2.0 * std::pow(10.0, snr_db / 10.0));
  const double sigma  = std::sqrt(sigma2);

  std::vector<double> out(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) {
    const double y = (bits[i] ? -1.0 : 1.0) + sigma * rng.normal();
    out[i]         = 2.0 * y / sigma2;
  }
  return out;
}

namespace {

std::vector<uint8_t> llr_bytes_of(const std::vector<double>& llr, double scale) {
  std::vector<uint8_t> out(llr.size());
  for (size_t i = 0; i < llr.size(); ++i) {
    const double q = std::clamp(std::round(scale * llr[i]), -31.0, 31.0);
    out[i]         = llr_byte(static_cast<int>(q));
  }
  return out;
}

}  // namespace

std::vector<uint8_t> bpsk_awgn_llr(const std::vector<uint8_t>& bits, double snr_db, uint64_t seed,
                                   double scale) {
  return llr_bytes_of(bpsk_awgn(bits, snr_db, seed), scale);
}

std::vector<uint8_t> noise_llr(int e, double snr_db, uint64_t seed, double scale) {
  Rng          rng(seed);
  const double sigma2 = 1.0 / (2.0 * std::pow(10.0, snr_db / 10.0));
  const double sigma  = std::sqrt(sigma2);

  std::vector<double> llr(e);
  for (auto& value : llr) value = 2.0 * sigma * rng.normal() / sigma2;
  return llr_bytes_of(llr, scale);
}

std::vector<uint8_t> bec_llr(const std::vector<uint8_t>& bits, double erasure_p, uint64_t seed) {
  Rng                  rng(seed);
  std::vector<uint8_t> out(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) {
    if (rng.uniform() < erasure_p)
      out[i] = 0;
    else
      out[i] = llr_byte(bits[i] ? -kInLlrMax : kInLlrMax);
  }
  return out;
}

}  // namespace shm
