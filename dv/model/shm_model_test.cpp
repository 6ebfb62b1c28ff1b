// =============================================================================
// shm_model_test.cpp
// Model checks against py3gpp and the paper
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>

#include "shm_model.h"

using namespace shm;

namespace {

int g_failures = 0;

void check(bool ok, const char* name, const std::string& detail) {
  std::printf("%-34s %s  %s\n", name, ok ? "ok  " : "FAIL", detail.c_str());
  if (!ok) ++g_failures;
}

std::vector<uint8_t> parse_bits(const std::string& s) {
  std::vector<uint8_t> v(s.size());
  for (size_t i = 0; i < s.size(); ++i) v[i] = static_cast<uint8_t>(s[i] - '0');
  return v;
}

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

DecodeJob make_job(const std::vector<uint8_t>& llr, int A, uint16_t rnti, int list, bool ee_dis) {
  DecodeJob job{};
  job.llr_bytes = llr;
  job.A         = A;
  job.rnti[0]   = rnti;
  job.rnti_en   = 1;
  job.list      = list;
  job.ee_dis    = ee_dis;
  return job;
}

std::vector<uint8_t> frozen_mask(const Construction& c) {
  std::vector<uint8_t> m(c.g.N);
  for (int i = 0; i < c.g.N; ++i) m[i] = (c.role[i] != kInfo);
  return m;
}

// =============================================================================
// Encoder against py3gpp
// =============================================================================

void test_encoder(const std::string& dir) {
  std::ifstream in(dir + "/dci_al8_al16.txt");
  if (!in) {
    check(false, "encoder vs py3gpp", "vector file missing");
    return;
  }
  int         total = 0, bad = 0;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    int                A, rnti, E;
    std::string        payload, coded;
    ss >> A >> rnti >> E >> payload >> coded;
    const auto mine = encode_dci(parse_bits(payload), static_cast<uint16_t>(rnti), E);
    ++total;
    if (mine != parse_bits(coded)) ++bad;
  }
  check(total > 0 && bad == 0, "encoder vs py3gpp", std::to_string(total - bad) + "/" + std::to_string(total) + " vectors equal");
}

// =============================================================================
// Float list-1 min-sum against py3gpp
// =============================================================================

void test_float_sc(const std::string& dir) {
  std::ifstream in(dir + "/sc_min_sum.txt");
  if (!in) {
    check(false, "float SC vs py3gpp", "vector file missing");
    return;
  }
  int         total = 0, bad = 0, errors = 0;
  std::string head, values;
  while (std::getline(in, head)) {
    if (head.empty() || head[0] == '#') continue;
    std::getline(in, values);
    std::istringstream hs(head), vs(values);
    int                A, E, rnti;
    std::string        decoded;
    hs >> A >> E >> rnti >> decoded;

    const Construction  c = construct(A, E);
    std::vector<double> ch(c.g.N);
    for (auto& v : ch) vs >> v;

    const uint16_t rntis[kRntis] = {static_cast<uint16_t>(rnti), 0, 0, 0};
    const auto     res           = decode_float(ch, c, rntis, 1, 1, false);
    ++total;
    if (res.c != parse_bits(decoded)) ++bad;
    if (!res.hit) ++errors;
  }
  check(total == 200 && bad == 0, "float SC vs py3gpp",
        std::to_string(total - bad) + "/" + std::to_string(total) + " frames equal, " + std::to_string(errors) +
            " frames in error");
}

// =============================================================================
// SC decision function at list 1
// =============================================================================

const int kSizes[][2] = {{12, 864},  {40, 864},  {140, 1728}, {20, 50},  {1, 40},   {64, 100},
                         {33, 120},  {57, 200},  {100, 180},  {12, 37},  {80, 110},  {140, 8192},
                         {39, 300},  {99, 140},  {5, 513},    {140, 200}, {70, 96},  {30, 60}};

void test_sc_decisions() {
  Draw d(7);
  int  frames = 0, bad_fixed = 0, bad_bec = 0, compared_bec = 0;
  long agree = 0, total_bits = 0;

  for (int round = 0; round < 6; ++round) {
    for (const auto& s : kSizes) {
      const int A = s[0], E = s[1];
      const auto a    = random_bits(d, A);
      const auto rnti = static_cast<uint16_t>(d.next());
      const auto code = encode_dci(a, rnti, E);
      const auto c    = construct(A, E);
      const auto fz   = frozen_mask(c);

      // AWGN, exact fixed-point recursion
      const double snr  = -2.0 + 0.5 * round;
      const auto   llr  = bpsk_awgn_llr(code, snr, d.next(), 0.5);
      const auto   ch   = rate_recover(llr.data(), E, c.g);
      const auto   res  = decode(make_job(llr, A, rnti, 1, true));
      const auto   ref  = arikan_sc_fixed(ch, fz);
      ++frames;
      if (res.u != ref) ++bad_fixed;

      // AWGN, likelihood ratios
      std::vector<double> ch_d(ch.begin(), ch.end());
      for (auto& v : ch_d) v *= 0.25;
      const auto lr = arikan_sc(ch_d, fz);
      for (int i = 0; i < c.g.N; ++i) agree += (lr[i] == res.u[i]);
      total_bits += c.g.N;

      // erasure channel, exact until the first wrong decision
      const auto bec  = bec_llr(code, 0.3 + 0.05 * round, d.next());
      const auto chb  = rate_recover(bec.data(), E, c.g);
      const auto resb = decode(make_job(bec, A, rnti, 1, true));
      std::vector<double> chb_d(chb.begin(), chb.end());
      for (auto& v : chb_d) v *= 0.04;
      const auto lrb  = arikan_sc(chb_d, fz);
      const auto tx   = dci_u(c, a, rnti);
      for (int i = 0; i < c.g.N; ++i) {
        ++compared_bec;
        if (lrb[i] != resb.u[i]) {
          ++bad_bec;
          break;
        }
        if (resb.u[i] != tx[i]) break;
      }
    }
  }
  check(bad_fixed == 0, "list-1 vs SC recursion, fixed",
        std::to_string(frames - bad_fixed) + "/" + std::to_string(frames) + " frames equal on every bit");
  check(bad_bec == 0, "list-1 vs SC LR recursion, BEC",
        std::to_string(frames - bad_bec) + "/" + std::to_string(frames) + " frames, " + std::to_string(compared_bec) +
            " decisions equal");
  char buf[96];
  std::snprintf(buf, sizeof buf, "%.4f of %ld decisions agree (min-sum against exact)",
                static_cast<double>(agree) / total_bits, total_bits);
  check(agree > 0.95 * total_bits, "list-1 vs SC LR recursion, AWGN", buf);
}

// =============================================================================
// Noiseless round trips
// =============================================================================

void test_round_trips() {
  Draw d(11);
  int  total = 0, bad = 0;
  for (int A = 1; A <= 140; A += 3) {
    for (int pick = 0; pick < 6; ++pick) {
      const int K = std::max(A, 12) + 24;
      int       E;
      switch (pick) {
        case 0:  E = K; break;
        case 1:  E = K + d.range(0, 16); break;
        case 2:  E = (16 * K) / 7 + d.range(-2, 2); break;
        case 3:  E = d.range(K, 600); break;
        case 4:  E = 864; break;
        default: E = d.range(1000, 8192); break;
      }
      E = std::clamp(E, K, 8192);

      const auto a    = random_bits(d, A);
      const auto rnti = static_cast<uint16_t>(d.next());
      const auto code = encode_dci(a, rnti, E);
      std::vector<uint8_t> llr(E);
      const int mag = (pick & 1) ? 31 : 1 + (pick % 5);
      for (int e = 0; e < E; ++e) llr[e] = static_cast<uint8_t>((code[e] ? -mag : mag) & 0x3F);

      for (int list = 1; list <= 8; list *= 2) {
        DecodeJob job = make_job(llr, A, 0, list, (pick % 3) == 0);
        const int slot = d.range(0, 3);
        for (int t = 0; t < kRntis; ++t) job.rnti[t] = static_cast<uint16_t>(rnti ^ (1 + t));
        job.rnti[slot] = rnti;
        job.rnti_en    = 0xF;
        const auto res = decode(job);
        ++total;
        if (!res.hit || res.payload != a || res.rnti_idx != slot || res.metric != 0 || res.early_exit) {
          if (bad < 5)
            std::printf("  round trip A=%d E=%d list=%d hit=%d rnti=%d metric=%d\n", A, E, list, res.hit, res.rnti_idx,
                        res.metric);
          ++bad;
        }
      }
    }
  }
  check(bad == 0, "noiseless round trips", std::to_string(total - bad) + "/" + std::to_string(total) + " decodes");
}

// =============================================================================
// Early exit changes no result
// =============================================================================

void test_early_exit_neutral() {
  Draw d(13);
  int  total = 0, bad = 0, exits = 0;
  for (int trial = 0; trial < 400; ++trial) {
    const auto& s    = kSizes[trial % (sizeof kSizes / sizeof kSizes[0])];
    const int   A    = s[0], E = s[1];
    const auto  a    = random_bits(d, A);
    const auto  rnti = static_cast<uint16_t>(d.next());
    std::vector<uint8_t> llr;
    if (trial % 2) {
      llr = bpsk_awgn_llr(encode_dci(a, rnti, E), -1.0 + (trial % 7), d.next(), 0.5);
    } else {
      llr.resize(E);
      for (auto& v : llr) v = static_cast<uint8_t>(d.range(-31, 31) & 0x3F);
    }
    DecodeJob job    = make_job(llr, A, rnti, 1 << (trial % 4), false);
    job.metric_limit = static_cast<uint16_t>((trial % 3) ? d.range(1, 400) : 0);
    const auto early = decode(job);
    job.ee_dis       = true;
    const auto full  = decode(job);
    ++total;
    exits += early.early_exit;
    const bool same = early.hit == full.hit && (!full.hit || (early.payload == full.payload &&
                                                              early.rnti_idx == full.rnti_idx &&
                                                              early.metric == full.metric));
    if (!same || full.early_exit) ++bad;
  }
  check(bad == 0, "early exit changes no result",
        std::to_string(total - bad) + "/" + std::to_string(total) + " jobs, " + std::to_string(exits) + " early exits");
}

// =============================================================================
// Erasure-channel bound of Proposition 2
// =============================================================================

void test_bec_bound() {
  const int    N = 128;
  const int    E = N;
  const double p = 0.5;
  const auto   z = bhattacharyya_bec(7, p);

  int    A     = 1;
  double bound = 0.0;
  for (int a = 1; a <= 140; ++a) {
    const int K = std::max(a, 12) + 24;
    if (K > E) break;
    const auto c   = construct(a, E);
    double     sum = 0.0;
    for (int i = 0; i < N; ++i)
      if (c.role[i] == kInfo) sum += z[i];
    if (sum < 0.5) {
      A     = a;
      bound = sum;
    }
  }

  const auto c      = construct(A, E);
  Draw       d(17);
  const int  frames = 20000;
  int        errors = 0;
  for (int f = 0; f < frames; ++f) {
    const auto a    = random_bits(d, A);
    const auto rnti = static_cast<uint16_t>(d.next());
    const auto code = encode_dci(a, rnti, E);
    const auto llr  = bec_llr(code, p, d.next());
    const auto res  = decode(make_job(llr, A, rnti, 1, true));
    const auto tx   = dci_u(c, a, rnti);
    bool       wrong = false;
    for (int i = 0; i < N; ++i) wrong |= (c.role[i] == kInfo && res.u[i] != tx[i]);
    errors += wrong;
  }
  const double bler = static_cast<double>(errors) / frames;
  char         buf[128];
  std::snprintf(buf, sizeof buf, "N=%d K=%d p=%.1f block error %.4f (%d/%d) < bound %.4f", N, c.K, p, bler, errors,
                frames, bound);
  check(bound < 1.0 && bler < bound, "BEC block error under sum of Z", buf);
}

// =============================================================================
// Fixed point against float at list 8
// =============================================================================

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

int run_accuracy(int frames) {
  const int    A = 40, E = 864;
  const double scale = 8.0;
  const auto   c     = construct(A, E);
  std::printf("accuracy: N=%d K=%d E=%d list 8, %d frames per point, 6-bit LLR scale %.2f\n", c.g.N, c.K, E, frames, scale);
  std::printf("%8s %12s %12s\n", "Es/N0 dB", "fixed BLER", "float BLER");

  std::vector<double> snrs, bl_fixed, bl_float;
  for (double snr = -12.0; snr <= -8.99; snr += 0.25) {
    Draw d(static_cast<uint64_t>(1000 + snr * 10));
    int  err_fixed = 0, err_float = 0;
    for (int f = 0; f < frames; ++f) {
      const auto   a      = random_bits(d, A);
      const auto   rnti   = static_cast<uint16_t>(d.next());
      const auto   code   = encode_dci(a, rnti, E);
      const uint64_t seed = d.next();

      // same noise for both decoders
      const auto q = bpsk_awgn_llr(code, snr, seed, scale);
      const auto r = decode(make_job(q, A, rnti, 8, false));
      err_fixed += !(r.hit && r.payload == a);

      const uint16_t rn[kRntis] = {rnti, 0, 0, 0};
      const auto     ch         = float_recover(bpsk_awgn(code, snr, seed), c.g);
      const auto     fr         = decode_float(ch, c, rn, 1, 8, true);
      err_float += !(fr.hit && fr.payload == a);
    }
    snrs.push_back(snr);
    bl_fixed.push_back(static_cast<double>(err_fixed) / frames);
    bl_float.push_back(static_cast<double>(err_float) / frames);
    std::printf("%8.2f %12.4f %12.4f\n", snr, bl_fixed.back(), bl_float.back());
  }

  const double fixed_db = snr_at(snrs, bl_fixed, 0.01);
  const double float_db = snr_at(snrs, bl_float, 0.01);
  char         buf[128];
  std::snprintf(buf, sizeof buf, "1%% BLER at %.2f dB fixed, %.2f dB float, gap %.2f dB", fixed_db, float_db,
                fixed_db - float_db);
  check(std::isfinite(fixed_db) && std::isfinite(float_db) && fixed_db - float_db <= 0.3,
        "fixed list 8 within 0.3 dB of float", buf);
  return 0;
}

// =============================================================================
// Frames that the two ranking rules decode differently
// =============================================================================

// Writes frames whose list-2 or list-4 result changes when failed candidates
// are ranked last, as engine test inputs.
int write_rank_cases(const std::string& path, int count) {
  std::FILE* out = std::fopen(path.c_str(), "w");
  if (!out) {
    check(false, "rank cases", "cannot write " + path);
    return 1;
  }
  std::fprintf(out, "# Written by shm_model_test --rank-cases. One frame per line:\n");
  std::fprintf(out, "# A E list RNTI payload-bits LLR-bytes-in-hex\n");

  Draw d(5);
  int  found = 0;
  for (int f = 0; f < 400000 && found < count; ++f) {
    const int  A    = d.range(12, 111);
    const int  E    = (f % 2) ? 864 : d.range(200, 499);
    const auto a    = random_bits(d, A);
    const auto rnti = static_cast<uint16_t>(d.next());
    const auto code = encode_dci(a, rnti, E);
    const double snr = -3.0 + d.range(0, 299) / 100.0;
    DecodeJob    job  = make_job(bpsk_awgn_llr(code, snr, d.next(), 1.0), A, rnti, (f % 3 == 0) ? 4 : 2, false);

    const auto c     = construct(A, E);
    const auto ch    = rate_recover(job.llr_bytes.data(), E, c.g);
    const auto spec  = decode_recovered(ch, c, job);
    const auto first = decode_recovered(ch, c, job, true);
    if ((spec.hit && spec.payload == a) == (first.hit && first.payload == a)) continue;

    std::fprintf(out, "%d %d %d %d ", A, E, job.list, rnti);
    for (auto b : a) std::fputc('0' + b, out);
    std::fputc(' ', out);
    for (auto b : job.llr_bytes) std::fprintf(out, "%02x", b);
    std::fputc('\n', out);
    ++found;
  }
  std::fclose(out);
  check(found == count, "rank cases", std::to_string(found) + " frames written to " + path);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string dir;
  std::string rank_path;
  bool        accuracy = false;
  int         frames   = 3000;
  int         cases    = 3;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--vectors") && i + 1 < argc) dir = argv[++i];
    else if (!std::strcmp(argv[i], "--accuracy")) accuracy = true;
    else if (!std::strcmp(argv[i], "--frames") && i + 1 < argc) frames = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--rank-cases") && i + 2 < argc) {
      rank_path = argv[++i];
      cases     = std::atoi(argv[++i]);
    }
  }

  if (!rank_path.empty()) {
    write_rank_cases(rank_path, cases);
  } else if (accuracy) {
    run_accuracy(frames);
  } else {
    if (dir.empty()) {
      check(false, "vector folder", "no --vectors given");
    } else {
      test_encoder(dir);
      test_float_sc(dir);
    }
    test_sc_decisions();
    test_round_trips();
    test_early_exit_neutral();
    test_bec_bound();
  }

  std::printf("%s\n", g_failures ? ("FAIL " + std::to_string(g_failures) + " checks").c_str() : "PASS");
  return g_failures ? 1 : 0;
}
