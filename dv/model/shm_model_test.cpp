// =============================================================================
// shm_model_test.cpp
// Model checks against py3gpp and the paper
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <tuple>

#include "shm_jobs.h"
#include "shm_model.h"
#include "shm_pbch.h"
#include "shm_uci.h"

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

void test_round_trips(bool fast_dis) {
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
        job.fast_dis  = fast_dis;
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
  check(bad == 0, fast_dis ? "noiseless round trips, bitwise" : "noiseless round trips",
        std::to_string(total - bad) + "/" + std::to_string(total) + " decodes");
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

void test_bec_bound(bool fast_dis) {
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
    DecodeJob  job  = make_job(llr, A, rnti, 1, true);
    job.fast_dis    = fast_dis;
    const auto res  = decode(job);
    const auto tx   = dci_u(c, a, rnti);
    bool       wrong = false;
    for (int i = 0; i < N; ++i) wrong |= (c.role[i] == kInfo && res.u[i] != tx[i]);
    errors += wrong;
  }
  const double bler = static_cast<double>(errors) / frames;
  char         buf[128];
  std::snprintf(buf, sizeof buf, "N=%d K=%d p=%.1f block error %.4f (%d/%d) < bound %.4f", N, c.K, p, bler, errors,
                frames, bound);
  check(bound < 1.0 && bler < bound, fast_dis ? "BEC under sum of Z, bitwise" : "BEC block error under sum of Z",
        buf);
}

// =============================================================================
// UCI encoder against py3gpp and the 38.212 text
// =============================================================================

// e index read at each output place, by the clause's own procedure with NULL places
std::vector<int> triangle_order(int E) {
  int T = 0;
  while (T * (T + 1) / 2 < E) ++T;
  std::vector<std::vector<int>> v(T, std::vector<int>(T, -1));
  int                           k = 0;
  for (int i = 0; i < T; ++i)
    for (int j = 0; j < T - i; ++j, ++k) v[i][j] = k < E ? k : -1;
  std::vector<int> order;
  for (int j = 0; j < T; ++j)
    for (int i = 0; i < T - j; ++i)
      if (v[i][j] >= 0) order.push_back(v[i][j]);
  return order;
}

// a block with its parity bits leaves a zero register
bool uci_crc_clear(const std::vector<uint8_t>& block, int L) {
  const auto rest = uci_crc(block, L);
  return std::all_of(rest.begin(), rest.end(), [](uint8_t b) { return b == 0; });
}

void test_uci(const std::string& dir) {
  std::printf("UCI: py3gpp 0.6.0 covers CRC6, CRC11, the transform at N = 2^nmax and repetition. Puncturing,\n"
              "     shortening, parity-check bits, segmentation and the coded-bit interleaver are checked\n"
              "     against the 38.212 text only.\n");

  // stages py3gpp has
  std::ifstream in(dir + "/uci_stages.txt");
  int           crcs = 0, crc_bad = 0, jobs = 0, job_bad = 0, at_max = 0, selects = 0, select_bad = 0;
  std::string   line;
  while (in && std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    std::string        kind;
    ss >> kind;
    if (kind == "crc") {
      int         L;
      std::string block, parity;
      ss >> L >> block >> parity;
      ++crcs;
      crc_bad += uci_crc(parse_bits(block), L) != parse_bits(parity);
    } else if (kind == "job") {
      int         A, E, n;
      std::string payload, code_word, selected;
      ss >> A >> E >> n >> payload >> code_word >> selected;
      ++jobs;
      at_max += n == 10;
      UciParams p;
      if (!uci_params(A, E, p) || p.C != 1 || p.n_pc != 0 || p.g.n_log != n || p.g.mode != RmMode::Repeat) {
        ++job_bad;
        continue;
      }
      const auto trace = uci_trace(parse_bits(payload), E);
      job_bad += trace.blocks[0].d != parse_bits(code_word) || trace.blocks[0].e != parse_bits(selected);
    } else if (kind == "select") {
      int         E;
      std::string code_word, selected;
      ss >> E >> code_word >> selected;
      ++selects;
      select_bad += bit_select(parse_bits(code_word), E, RmMode::Repeat) != parse_bits(selected);
    }
  }
  check(crcs > 0 && crc_bad == 0, "UCI CRC6/CRC11 vs py3gpp",
        std::to_string(crcs - crc_bad) + "/" + std::to_string(crcs) + " blocks equal");
  check(jobs > 0 && at_max > 0 && job_bad == 0, "UCI transform+repetition vs py3gpp",
        std::to_string(jobs - job_bad) + "/" + std::to_string(jobs) + " jobs equal, " + std::to_string(at_max) +
            " at N = 1,024");
  check(selects > 0 && select_bad == 0, "UCI bit selection vs py3gpp",
        std::to_string(selects - select_bad) + "/" + std::to_string(selects) + " code words equal");

  // coded-bit interleaver: clause procedure with NULL places, and the store's banks
  int ilv_bad = 0;
  for (int E = 1; E <= 8192; E += (E < 300 ? 1 : 37)) {
    std::vector<uint8_t> e(E), expected;
    Draw                 d(static_cast<uint64_t>(E));
    for (auto& b : e) b = d.next() & 1u;
    for (int k : triangle_order(E)) expected.push_back(e[k]);
    ilv_bad += coded_bit_interleave(e) != expected;
  }
  // the store: bit (row, column) in bank (row + column) mod 32 at address 4 row + column / 32
  auto store_fill = [](int E, int& T, int& bank30, int& fullest, int& top_address) {
    T = 0;
    while (T * (T + 1) / 2 < E) ++T;
    int fill[32] = {};
    top_address  = 0;
    for (int k = 0, row = 0; row < T; ++row)
      for (int column = 0; column < T - row; ++column, ++k)
        if (k < E) {
          ++fill[(row + column) % 32];
          top_address = std::max(top_address, 4 * row + column / 32);
        }
    bank30  = fill[30];
    fullest = *std::max_element(fill, fill + 32);
  };
  int t_full, bank30_full, fullest_full, top_full, t_max, bank30_max, fullest_max, top_max;
  store_fill(8128, t_full, bank30_full, fullest_full, top_full);
  store_fill(kEMax, t_max, bank30_max, fullest_max, top_max);
  check(ilv_bad == 0 && t_full == 127 && bank30_full == 316 && fullest_max <= 512 && top_max < 512,
        "UCI coded-bit interleaver",
        std::to_string(ilv_bad) + " mismatches, E 8128 has T 127 and 316 bits in bank 30, E 8192 has T " +
            std::to_string(t_max) + ", fullest bank " + std::to_string(fullest_max) + " bits, top address " +
            std::to_string(top_max));

  // every accepted descriptor has K + n_PC free positions; the largest K of each geometry decides
  std::map<std::tuple<int, int, int>, std::array<int, 3>> widest;
  int                                                      accepted = 0;
  for (int A = kUciAMin; A <= kUciAMax; ++A)
    for (int E = 1; E <= kEMax; ++E) {
      UciParams p;
      if (!uci_params(A, E, p)) continue;
      ++accepted;
      auto& w = widest[{p.g.n_log, p.E_r, static_cast<int>(p.g.mode)}];
      if (p.K + p.n_pc > w[0] + w[1]) w = {p.K, p.n_pc, p.n_pc_wm};
    }
  int short_codes = 0;
  for (const auto& [key, w] : widest) {
    try {
      uci_code(w[0], std::get<1>(key), w[1], w[2]);
    } catch (const std::exception&) {
      if (short_codes++ < 5)
        std::printf("  too few free positions: N=%d E_r=%d K=%d n_PC=%d\n", 1 << std::get<0>(key), std::get<1>(key),
                    w[0], w[1]);
    }
  }
  check(short_codes == 0, "UCI construction has room",
        std::to_string(accepted) + " accepted (A, E), " + std::to_string(widest.size()) + " geometries, " +
            std::to_string(short_codes) + " short");

  // segmentation, CRC, n_PC^wm and PARAM_ERR boundaries
  struct Boundary {
    int A, E, C, n_pc_wm;
    bool ok;
  };
  const Boundary boundaries[] = {
      {19, 100, 1, 0, true},    {20, 100, 1, 0, true},      {359, 1088, 1, 0, true}, {360, 1087, 1, 0, true},
      {360, 1088, 2, 0, true},  {1012, 1087, 1, 0, true},   {1013, 1100, 2, 0, true}, {1706, 8192, 2, 0, true},
      {12, 21, 1, 0, true},     {12, 20, 1, 0, false},      {20, 31, 1, 0, true},     {20, 30, 1, 0, false},
      {12, 207, 1, 0, true},    {12, 208, 1, 1, true},      {11, 100, 1, 0, false},   {1707, 8192, 1, 0, false},
      {100, 0, 1, 0, false},    {100, 8193, 1, 0, false},   {1013, 1035, 2, 0, false}, {1013, 1036, 2, 0, true},
      {1012, 1022, 1, 0, false}, {1012, 1023, 1, 0, true},  {1706, 1727, 2, 0, false}, {1706, 1728, 2, 0, true}};
  int bound_bad = 0;
  for (const auto& b : boundaries) {
    UciParams  p;
    const bool ok = uci_params(b.A, b.E, p);
    if (ok != b.ok || (ok && (p.C != b.C || p.n_pc_wm != b.n_pc_wm))) {
      std::printf("  boundary A=%d E=%d: accepted %d C=%d n_PC^wm=%d\n", b.A, b.E, ok, p.C, p.n_pc_wm);
      ++bound_bad;
    }
  }
  check(bound_bad == 0, "UCI segmentation and limits", std::to_string(bound_bad) + " boundaries wrong");

  // blocks carry the payload and pass their CRC; parity checks follow the register; round trip
  Draw d(23);
  int  trips = 0, trip_bad = 0, pc_jobs = 0, pc_bad = 0, two_blocks = 0, malformed = 0;
  for (int trial = 0; trial < 600; ++trial) {
    int A = trial < 160 ? kUciAMin + trial % 8 : d.range(kUciAMin, kUciAMax);
    int E = d.range(1, kEMax);
    if (trial % 3 == 0) E = d.range(1, 1200);
    UciParams p;
    if (!uci_params(A, E, p)) continue;
    const auto a     = random_bits(d, A);
    const auto trace = uci_trace(a, E);
    bool       bad   = static_cast<int>(trace.g.size()) != E || (p.C == 2 && E % 2 && trace.g[E - 1]);

    std::vector<uint8_t> joined;
    for (const auto& block : trace.blocks) {
      bad |= static_cast<int>(block.c.size()) != p.K || !uci_crc_clear(block.c, p.L);
      joined.insert(joined.end(), block.c.begin(), block.c.end() - p.L);
    }
    const std::vector<uint8_t> filler(p.A_pad - A, 0);
    bad |= !std::equal(filler.begin(), filler.end(), joined.begin()) ||
           !std::equal(a.begin(), a.end(), joined.begin() + filler.size());
    two_blocks += p.C == 2;

    // u_n of a parity check is the XOR of earlier information bits at indices n mod 5
    const auto& block0 = trace.blocks[0];
    if (p.n_pc) {
      ++pc_jobs;
      std::vector<uint8_t> role(p.g.N, 0);
      for (int v : block0.code.info) role[v] = 1;
      for (int v : block0.code.pc) role[v] = 2;
      bool pc_ok = static_cast<int>(block0.code.pc.size()) == p.n_pc && static_cast<int>(block0.code.info.size()) == p.K;
      for (int v : block0.code.pc) {
        uint8_t sum = 0;
        for (int m = v % 5; m < v; m += 5) sum ^= role[m] == 1 ? block0.u[m] : 0;
        pc_ok &= sum == block0.u[v];
      }
      for (int v = 0; v < p.g.N; ++v) pc_ok &= role[v] != 0 || block0.u[v] == 0;
      pc_bad += !pc_ok;
    }

    // noiseless SC decode after undoing the coded-bit interleaver, on a share of the draws
    // because the reference recursion is slow at N = 1,024
    for (size_t r = 0; r < trace.blocks.size() && (trial < 160 || trial % 12 == 0); ++r) {
      const auto&      block = trace.blocks[r];
      const auto           order = triangle_order(p.E_r);
      std::vector<uint8_t> llr(p.E_r);
      for (int k = 0; k < p.E_r; ++k) {
        const uint8_t bit = trace.g[r * p.E_r + k];
        llr[order[k]]     = static_cast<uint8_t>((bit ? -31 : 31) & 0x3F);
      }
      const auto           channel = rate_recover(llr.data(), p.E_r, block.code.g);
      std::vector<uint8_t> frozen(p.g.N, 1);
      for (int v : block.code.info) frozen[v] = 0;
      for (int v : block.code.pc) frozen[v] = 0;
      const auto           u = arikan_sc_fixed(channel, frozen);
      std::vector<uint8_t> c;
      for (int v : block.code.info) c.push_back(u[v]);
      ++trips;
      if (u != block.u || c != block.c || !uci_crc_clear(c, p.L)) {
        if (trip_bad < 5) std::printf("  round trip A=%d E=%d block %zu differs\n", A, E, r);
        ++trip_bad;
      }
    }
    if (bad) {
      if (malformed < 5) std::printf("  blocks of A=%d E=%d malformed\n", A, E);
      ++malformed;
    }
  }
  check(malformed == 0 && two_blocks > 0, "UCI blocks, CRC and concatenation",
        std::to_string(two_blocks) + " two-block jobs among the draws, " + std::to_string(malformed) + " malformed");
  check(pc_jobs > 0 && pc_bad == 0, "UCI parity-check bits",
        std::to_string(pc_jobs - pc_bad) + "/" + std::to_string(pc_jobs) + " jobs follow the register");
  check(trips > 0 && trip_bad == 0, "UCI noiseless SC round trips",
        std::to_string(trips - trip_bad) + "/" + std::to_string(trips) + " blocks");

  // job outcomes from a descriptor, with the last payload byte or the last output byte failing
  struct FlatMemory : MemoryView {
    std::vector<uint8_t> bytes     = std::vector<uint8_t>(0x4000, 0);
    uint32_t             bad_read  = 0xFFFFFFFF;
    uint32_t             bad_write = 0xFFFFFFFF;

    uint8_t read8(uint32_t addr) const override { return bytes.at(addr); }
    bool    read_fails(uint32_t addr, uint32_t len) const override { return addr <= bad_read && bad_read < addr + len; }
    bool    write_fails(uint32_t addr, uint32_t len) const override {
      return addr <= bad_write && bad_write < addr + len;
    }
  };
  constexpr uint32_t kPayloadAt = 0x103;
  constexpr uint32_t kOutputAt  = 0x2005;

  FlatMemory mem;
  const auto payload = random_bits(d, kUciAMax);
  for (int i = 0; i < kUciAMax; ++i) mem.bytes[kPayloadAt + i / 8] |= payload[i] << (i % 8);
  mem.bytes[kPayloadAt + kUciAMax / 8] |= 0xC0;

  UciDesc desc;
  desc.payload_addr = kPayloadAt;
  desc.out_addr     = kOutputAt;
  int outcome_bad   = 0;
  for (int A : {11, 12, 19, 20, 1012, 1013, 1706, 1707}) {
    for (int E : {0, 1, 100, 1088, 8191, 8192, 8193}) {
      desc.a = A;
      desc.e = E;
      UciParams                  p;
      const bool                 ok = uci_params(A, E, p);
      const std::vector<uint8_t> a(payload.begin(), payload.begin() + std::min(A, kUciAMax));
      const auto                 expected = ok ? pack_bits(uci_encode(a, E)) : std::vector<uint8_t>();

      for (int fault = 0; fault < 3; ++fault) {
        mem.bad_read        = fault == 1 ? kPayloadAt + (A + 7) / 8 - 1 : 0xFFFFFFFF;
        mem.bad_write       = fault == 2 ? kOutputAt + (E + 7) / 8 - 1 : 0xFFFFFFFF;
        const auto    out   = run_uci(desc.bytes().data(), mem);
        const uint8_t want  = !ok ? kStParamErr : fault == 1 ? kStReadErr : fault == 2 ? kStWriteErr : kStOk;
        const bool    wrote = ok && fault != 1;
        outcome_bad += out.cpl.status != want || out.cpl.count != 0 || out.cpl.skipped != 0 ||
                       out.cpl.fail_idx != kNoFail || out.data != (wrote ? expected : std::vector<uint8_t>()) ||
                       (wrote && out.data_addr != kOutputAt);
      }
    }
  }
  check(outcome_bad == 0, "UCI job outcomes", std::to_string(outcome_bad) + " wrong of 168");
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
  int  found  = 0;
  int  lost   = 0;
  int  frames = 0;
  for (int f = 0; f < 400000 && found < count; ++f) {
    ++frames;
    const int  A    = d.range(12, 111);
    const int  E    = (f % 2) ? 864 : d.range(200, 499);
    const auto a    = random_bits(d, A);
    const auto rnti = static_cast<uint16_t>(d.next());
    const auto code = encode_dci(a, rnti, E);
    const double snr = -3.0 + d.range(0, 299) / 100.0;
    DecodeJob    job  = make_job(bpsk_awgn_llr(code, snr, d.next(), 1.0), A, rnti, (f % 3 == 0) ? 4 : 2, false);
    job.fast_dis      = true;

    const auto c     = construct(A, E);
    const auto ch    = rate_recover(job.llr_bytes.data(), E, c.g);
    const auto spec  = decode_recovered(ch, c, job);
    const auto first = decode_recovered(ch, c, job, true);
    const bool spec_ok  = spec.hit && spec.payload == a;
    const bool first_ok = first.hit && first.payload == a;
    if (spec_ok == first_ok) continue;
    lost += !spec_ok;

    std::fprintf(out, "%d %d %d %d ", A, E, job.list, rnti);
    for (auto b : a) std::fputc('0' + b, out);
    std::fputc(' ', out);
    for (auto b : job.llr_bytes) std::fprintf(out, "%02x", b);
    std::fputc('\n', out);
    ++found;
  }
  std::fclose(out);
  std::printf("rank cases: %d of %d frames differ, %d lost and %d gained by the specified ranking\n",
              found, frames, lost, found - lost);
  check(found == count, "rank cases", std::to_string(found) + " frames written to " + path);
  return 0;
}

// =============================================================================
// PBCH against py3gpp
// =============================================================================

struct PbchFrame {
  std::string          set;
  double               snr  = 0;
  int                  lmax = 8;
  int                  n_id = 0;
  std::vector<uint8_t> a_bar;
  int                  crc_pass = -1;
  std::string          decoded;
  std::string          fields;
  std::vector<uint8_t> coded;
  std::vector<uint8_t> llr;
};

std::vector<PbchFrame> read_pbch_frames(const std::string& path) {
  std::vector<PbchFrame> frames;
  std::ifstream          in(path);
  std::string            line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    PbchFrame          f;
    std::string        a_bar, verdict, coded, hex;
    ss >> f.set >> f.snr >> f.lmax >> f.n_id >> a_bar >> verdict >> f.decoded >> f.fields >> coded >> hex;
    f.a_bar    = parse_bits(a_bar);
    f.coded    = parse_bits(coded);
    f.crc_pass = verdict == "-" ? -1 : std::atoi(verdict.c_str());
    for (size_t i = 0; i + 1 < hex.size(); i += 2)
      f.llr.push_back(static_cast<uint8_t>(std::stoi(hex.substr(i, 2), nullptr, 16)));
    frames.push_back(f);
  }
  return frames;
}

std::string bit_string(const std::vector<uint8_t>& bits, size_t count) {
  std::string s;
  for (size_t i = 0; i < count && i < bits.size(); ++i) s += static_cast<char>('0' + bits[i]);
  return s;
}

// memory of one PBCH job with failing ranges, for the descriptor checks
class PbchMemory : public MemoryView {
 public:
  std::vector<uint8_t> llr;
  uint32_t             llr_addr   = 0x1003;
  bool                 read_err   = false;
  bool                 write_err  = false;
  uint8_t read8(uint32_t addr) const override {
    return addr >= llr_addr && addr < llr_addr + llr.size() ? llr[addr - llr_addr] : 0;
  }
  bool read_fails(uint32_t, uint32_t) const override { return read_err; }
  bool write_fails(uint32_t, uint32_t) const override { return write_err; }
};

void test_pbch_jobs(const PbchFrame& frame) {
  PbchMemory mem;
  mem.llr = frame.llr;
  PbchDesc desc;
  desc.cookie      = 0x5EB0C4;
  desc.llr_addr    = mem.llr_addr;
  desc.n_id        = static_cast<uint16_t>(frame.n_id);
  desc.lmax        = static_cast<uint8_t>(frame.lmax);
  desc.result_addr = 0x8000;
  int bad = 0;

  // descriptor round trip and field checks
  const auto raw = desc.bytes();
  const auto back = PbchDesc::parse(raw.data());
  bad += back.bytes() != raw;
  for (int variant = 0; variant < 5; ++variant) {
    PbchDesc wrong = desc;
    switch (variant) {
      case 0: wrong.e = kPbchE - 1; break;
      case 1: wrong.n_id = kPbchCellMax + 1; break;
      case 2: wrong.lmax = 16; break;
      case 3: wrong.result_addr += 8; break;
      default: wrong.e = 0; break;
    }
    const auto out = run_pbch(wrong.bytes().data(), mem);
    bad += out.cpl.status != kStParamErr || !out.data.empty() || out.decoded != 0;
  }

  // hit, read error, write error
  const auto good = run_pbch(raw.data(), mem);
  bad += good.cpl.status != kStOk || good.cpl.count != 1 || good.data.size() != kPbchBytes ||
         good.data_addr != desc.result_addr || good.cpl.fail_idx != kNoFail || good.cpl.skipped != 0;
  bad += PbchRecord::parse(good.data.data()).a_bar != frame.a_bar;
  mem.read_err    = true;
  const auto read = run_pbch(raw.data(), mem);
  bad += read.cpl.status != kStReadErr || !read.data.empty() || read.cpl.count != 0;
  mem.read_err     = false;
  mem.write_err    = true;
  const auto write = run_pbch(raw.data(), mem);
  bad += write.cpl.status != kStWriteErr || write.cpl.count != 1;

  // record layout of single timing bits
  PbchRecord rec;
  rec.hit      = true;
  rec.metric   = 0x1234;
  rec.a_bar[24] = 1;
  rec.a_bar[29] = 1;
  rec.a_bar[0]  = 1;
  const auto bytes = rec.bytes();
  const uint32_t w1 = bytes[4] | (bytes[5] << 8) | (bytes[6] << 16) | (uint32_t(bytes[7]) << 24);
  bad += bytes[0] != 1 || w1 != (0x12340000u | 0x100u | 0x80u | 0x8u);
  rec.hit = false;
  rec.early_exit = true;
  const auto missed = rec.bytes();
  bad += missed[5] != 0x02 || missed[0] != 0 || missed[6] != 0 || missed[4] != 0;

  check(bad == 0, "PBCH descriptor, errors and record", std::to_string(bad) + " mismatches");
}

void test_pbch(const std::string& dir) {
  const auto frames = read_pbch_frames(dir + "/pbch_frames.txt");
  if (frames.empty()) {
    check(false, "PBCH vs py3gpp", "pbch_frames.txt missing or empty");
    return;
  }

  // encoder
  int coded_bad = 0;
  for (const auto& f : frames) coded_bad += pbch_encode(f.a_bar, f.n_id, f.lmax) != f.coded;
  check(coded_bad == 0, "PBCH encoder vs nrBCH",
        std::to_string(frames.size() - coded_bad) + "/" + std::to_string(frames.size()) + " frames equal");

  // high SNR at every list size
  int high = 0, high_bad = 0;
  bool seen_v[4] = {}, seen_hrf[2] = {}, seen_lmax[3] = {}, seen_extra = false;
  for (const auto& f : frames) {
    if (f.set != "high") continue;
    ++high;
    for (int list = 1; list <= 8; list *= 2) {
      const auto dec = pbch_decode(f.llr, f.n_id, f.lmax, list, false, 0);
      if (!dec.record.hit || dec.record.a_bar != f.a_bar) {
        if (high_bad < 4)
          std::printf("  PBCH lmax %d N_ID %d list %d: sent %s decoded %s hit %d\n", f.lmax, f.n_id, list,
                      bit_string(f.a_bar, 32).c_str(), bit_string(dec.record.a_bar, 32).c_str(), dec.record.hit);
        ++high_bad;
      }
    }
    seen_v[2 * f.a_bar[25] + f.a_bar[26]] = true;
    seen_hrf[f.a_bar[28]]                 = true;
    seen_lmax[f.lmax == 4 ? 0 : f.lmax == 8 ? 1 : 2] = true;
    seen_extra |= f.a_bar[29] || f.a_bar[30] || f.a_bar[31];
  }
  const bool covered = seen_v[0] && seen_v[1] && seen_v[2] && seen_v[3] && seen_hrf[0] && seen_hrf[1] &&
                       seen_lmax[0] && seen_lmax[1] && seen_lmax[2] && seen_extra;
  check(high > 0 && high_bad == 0 && covered, "PBCH high SNR, lists 1 to 8",
        std::to_string(4 * high - high_bad) + "/" + std::to_string(4 * high) +
            " decodes equal to a-bar as sent, v 0 to 3, both half frames, L_max 4, 8, 64" +
            (covered ? "" : " (coverage incomplete)"));

  // low SNR against nrBCHDecode, which is an SC min-sum decoder
  int low = 0, low_bad = 0, passes = 0, fields_checked = 0, list8_hits = 0, list8_bad = 0;
  for (const auto& f : frames) {
    if (f.set != "low") continue;
    ++low;
    const auto dec  = pbch_decode(f.llr, f.n_id, f.lmax, 1, true, 0);
    bool       same = bit_string(dec.a_scrambled, 32) == f.decoded && dec.record.hit == (f.crc_pass == 1);
    if (same && f.crc_pass == 1 && f.lmax != 64) {
      same = bit_string(dec.record.a_bar, 29) == f.fields;
      ++fields_checked;
    }
    passes += f.crc_pass == 1;
    if (!same) {
      if (low_bad < 4)
        std::printf("  PBCH low SNR %.2f dB: nrBCHDecode crc %d a' %s, model hit %d a' %s\n", f.snr, f.crc_pass,
                    f.decoded.c_str(), dec.record.hit, bit_string(dec.a_scrambled, 32).c_str());
      ++low_bad;
    }
    const auto wide = pbch_decode(f.llr, f.n_id, f.lmax, 8, false, 0);
    list8_hits += wide.record.hit;
    list8_bad += wide.record.hit && wide.record.a_bar != f.a_bar;
  }
  check(low > 0 && low_bad == 0, "PBCH list 1 vs nrBCHDecode",
        std::to_string(low - low_bad) + "/" + std::to_string(low) +
            " frames agree on a', CRC verdict and, for " + std::to_string(fields_checked) +
            " passing L_max 4 or 8 frames, a-bar_0..28; " + std::to_string(passes) + " CRC passes");
  check(list8_bad == 0 && list8_hits >= passes, "PBCH list 8 at low SNR",
        std::to_string(list8_hits) + " hits, " + std::to_string(list8_bad) + " with a wrong a-bar, against " +
            std::to_string(passes) + " SC passes");

  for (const auto& f : frames)
    if (f.set == "high") {
      test_pbch_jobs(f);
      break;
    }
}

// =============================================================================
// Abort acceptance rules
// =============================================================================

void test_abort_rules() {
  std::vector<AbortJob> jobs(3);
  for (int i = 0; i < 3; ++i) {
    jobs[i].model.ring         = 1;
    jobs[i].model.index        = static_cast<uint16_t>(40 + i);
    jobs[i].model.cookie       = 0xC00C1E00u + i;
    jobs[i].model.cookie_valid = true;
    jobs[i].model.count        = 1;
    jobs[i].requested          = i < 2;
  }
  auto seen_of = [](const CplRecord& r0, const CplRecord& r1, const CplRecord& r2, bool first_before) {
    return std::vector<AbortSeen>{{r0, first_before}, {r1, false}, {r2, false}};
  };
  const CplRecord own[3]     = {jobs[0].model, jobs[1].model, jobs[2].model};
  const CplRecord valid[3]   = {aborted_record(own[0], true), aborted_record(own[1], true), aborted_record(own[2], true)};
  const CplRecord invalid[3] = {aborted_record(own[0], false), aborted_record(own[1], false),
                                aborted_record(own[2], false)};
  CplRecord counted = valid[1];
  counted.count     = 1;

  // allowed
  int bad = 0;
  bad += !check_abort_ring(jobs, seen_of(own[0], valid[1], invalid[2], true)).empty();
  bad += !check_abort_ring(jobs, seen_of(own[0], own[1], invalid[2], false)).empty();
  bad += !check_abort_ring(jobs, seen_of(invalid[0], invalid[1], invalid[2], false)).empty();

  // refused: an unread descriptor with its cookie or its own record, an ABORTED record
  // written before the abort, ring order, a missing record, a count on ABORTED
  bad += check_abort_ring(jobs, seen_of(own[0], own[1], valid[2], false)).empty();
  bad += check_abort_ring(jobs, seen_of(own[0], own[1], own[2], false)).empty();
  bad += check_abort_ring(jobs, seen_of(valid[0], own[1], invalid[2], true)).empty();
  bad += check_abort_ring(jobs, seen_of(own[1], own[0], invalid[2], false)).empty();
  bad += check_abort_ring(jobs, {{own[0], false}, {own[1], false}}).empty();
  bad += check_abort_ring(jobs, seen_of(own[0], counted, invalid[2], false)).empty();
  check(bad == 0, "abort acceptance rules", std::to_string(9 - bad) + "/9 ring outcomes judged correctly");
}

// =============================================================================
// Fast rule, independent reference
// =============================================================================

int ref_type(const Construction& c, int stage, int index) {
  const int   M = 1 << stage;
  std::string roles;
  for (int j = 0; j < M; ++j) roles += c.role[index * M + j] == kInfo ? 'I' : 'F';
  if (roles == std::string(M, 'F')) return 1;
  if (roles == std::string(M - 1, 'F') + "I") return 2;
  if (roles == std::string(M, 'I')) return 3;
  if (M >= 4 && roles == "F" + std::string(M - 1, 'I')) return 4;
  return 0;
}

// Straight reading of the fast rule: node LLRs recomputed from the channel and
// the path's decisions, node values held as whole words and their penalties
// summed afresh, parity checked by a full CRC over the decided payload bits.
class FastReference {
 public:
  FastReference(const std::vector<int8_t>& channel, const Construction& c, const DecodeJob& job)
      : ch_(channel), c_(c), job_(job), n_(c.g.n_log), L_(job.list), carried_(c.g.N, -1) {
    const auto pos = info_positions(c);
    for (int k = 0; k < c.K; ++k) carried_[pos[k]] = c.pi[k];
  }

  DecodeResult run() {
    Path start;
    start.u.assign(c_.g.N, 0);
    start.bits.assign(c_.K, 0);
    start.mask = job_.rnti_en & 0xF;
    paths_     = {start};
    res_       = DecodeResult{};
    res_.stop_bit = c_.g.N - 1;
    walk(n_, 0);

    int best = -1;
    for (size_t p = 0; p < paths_.size(); ++p)
      if (paths_[p].mask && (best < 0 || paths_[p].metric < paths_[best].metric)) best = static_cast<int>(p);
    res_.hit = !res_.early_exit && best >= 0 &&
               (job_.metric_limit == 0 || paths_[best].metric <= job_.metric_limit);
    int shown = best;
    if (shown < 0) {
      shown = 0;
      for (size_t p = 1; p < paths_.size(); ++p)
        if (paths_[p].metric < paths_[shown].metric) shown = static_cast<int>(p);
    }
    res_.metric = static_cast<uint16_t>(std::min<uint32_t>(paths_[shown].metric, 0xFFFF));
    res_.u      = paths_[shown].u;
    res_.payload.assign(c_.A, 0);
    if (res_.hit) {
      while (!((paths_[shown].mask >> res_.rnti_idx) & 1u)) ++res_.rnti_idx;
      for (int a = 0; a < c_.A; ++a) res_.payload[a] = paths_[shown].bits[a];
    }
    return res_;
  }

  bool frozen_set_ = false;  // a node gave a frozen bit the value 1

 private:
  struct Path {
    std::vector<uint8_t> u;
    std::vector<uint8_t> bits;
    uint32_t             metric = 0;
    uint8_t              mask   = 0;
  };
  struct Entry {
    int      parent;
    int      flip;
    uint32_t metric;
    uint32_t x;
  };

  const std::vector<int8_t>& ch_;
  const Construction&        c_;
  const DecodeJob&           job_;
  const int                  n_;
  const int                  L_;
  std::vector<int>           carried_;
  std::vector<Path>          paths_;
  DecodeResult               res_;
  bool                       stopped_ = false;

  static int sat(int v) { return v > 127 ? 127 : v < -127 ? -127 : v; }

  std::vector<int> llrs(const Path& p, int stage, int index) const {
    if (stage == n_) return std::vector<int>(ch_.begin(), ch_.end());
    const auto       up = llrs(p, stage + 1, index / 2);
    const int        M  = 1 << stage;
    std::vector<int> out(M);
    if (index % 2 == 0) {
      for (int i = 0; i < M; ++i) {
        const int m = std::min(std::abs(up[i]), std::abs(up[i + M]));
        out[i]      = ((up[i] < 0) != (up[i + M] < 0)) ? -m : m;
      }
    } else {
      const std::vector<uint8_t> left(p.u.begin() + (index - 1) * M, p.u.begin() + index * M);
      const auto                 x = polar_transform(left);
      for (int i = 0; i < M; ++i) out[i] = sat(up[i + M] + (x[i] ? -up[i] : up[i]));
    }
    return out;
  }

  void apply(Path& p, int i, int bit) const {
    const int src = carried_[i];
    if (src < c_.A_pad) {
      p.bits[src] = static_cast<uint8_t>(bit);
      return;
    }
    const int                  r = src - c_.A_pad;
    const std::vector<uint8_t> payload(p.bits.begin(), p.bits.begin() + c_.A_pad);
    for (int t = 0; t < kRntis; ++t)
      if (((p.mask >> t) & 1u) && crc24c_dci(payload, job_.rnti[t])[r] != bit) p.mask &= ~(1u << t);
    p.bits[src] = static_cast<uint8_t>(bit);
  }

  void exit_test(int stop) {
    bool     failed   = true;
    uint32_t smallest = UINT32_MAX;
    for (const auto& p : paths_) {
      failed   = failed && !p.mask;
      smallest = std::min(smallest, p.metric);
    }
    if (!job_.ee_dis && (failed || (job_.metric_limit && smallest > job_.metric_limit))) {
      stopped_        = true;
      res_.early_exit = true;
      res_.stop_bit   = stop;
    }
  }

  static void order(std::vector<Entry>& list, size_t keep) {
    std::sort(list.begin(), list.end(), [](const Entry& a, const Entry& b) {
      return std::tie(a.metric, a.parent, a.flip) < std::tie(b.metric, b.parent, b.flip);
    });
    if (list.size() > keep) list.resize(keep);
  }

  void walk(int stage, int index) {
    if (stopped_) return;
    if (stage >= 1 && stage <= 4) {
      const int type = ref_type(c_, stage, index);
      if (type == 1 || (L_ > 1 && type >= 2)) {
        node(stage, index, type);
        return;
      }
    }
    if (stage == 0) {
      leaf(index);
      return;
    }
    walk(stage - 1, 2 * index);
    walk(stage - 1, 2 * index + 1);
  }

  void leaf(int i) {
    std::vector<int> llr;
    for (const auto& p : paths_) llr.push_back(llrs(p, 0, i)[0]);
    if (c_.role[i] != kInfo) {
      for (size_t p = 0; p < paths_.size(); ++p) paths_[p].metric += llr[p] < 0 ? -llr[p] : 0;
      return;
    }
    std::vector<Entry> list;
    for (size_t p = 0; p < paths_.size(); ++p)
      for (int bit = 0; bit < 2; ++bit)
        list.push_back({static_cast<int>(p), bit,
                        paths_[p].metric + ((bit != (llr[p] < 0)) ? static_cast<uint32_t>(std::abs(llr[p])) : 0u),
                        0});
    order(list, L_);
    std::vector<Path> next;
    for (const auto& e : list) {
      Path q   = paths_[e.parent];
      q.metric = e.metric;
      q.u[i]   = static_cast<uint8_t>(e.flip);
      apply(q, i, e.flip);
      next.push_back(q);
    }
    paths_ = next;
    ++res_.sorts;
    exit_test(i);
  }

  void node(int stage, int index, int type) {
    const int M     = 1 << stage;
    const int first = index * M;

    // entering paths: LLRs, hard decisions, positions by reliability
    std::vector<std::vector<int>> a(paths_.size());
    std::vector<uint32_t>         hard(paths_.size(), 0);
    std::vector<std::vector<int>> q(paths_.size());
    for (size_t p = 0; p < paths_.size(); ++p) {
      a[p] = llrs(paths_[p], stage, index);
      for (int j = 0; j < M; ++j) {
        if (a[p][j] < 0) hard[p] |= 1u << j;
        q[p].push_back(j);
      }
      std::sort(q[p].begin(), q[p].end(), [&](int x, int y) {
        return std::make_pair(std::abs(a[p][x]), x) < std::make_pair(std::abs(a[p][y]), y);
      });
    }
    auto cost = [&](int p, uint32_t x) {
      uint32_t sum = 0;
      for (int j = 0; j < M; ++j)
        if (((x ^ hard[p]) >> j) & 1u) sum += static_cast<uint32_t>(std::abs(a[p][j]));
      return paths_[p].metric + sum;
    };

    // live entries carry their entering path as parent
    std::vector<Entry> live;
    for (size_t p = 0; p < paths_.size(); ++p) {
      uint32_t x = hard[p];
      if (type == 1 || type == 2) x = 0;
      if (type == 4 && (__builtin_popcount(hard[p]) & 1)) x ^= 1u << q[p][0];
      live.push_back({static_cast<int>(p), 0, cost(static_cast<int>(p), x), x});
    }

    auto split = [&](auto flipped) {
      std::vector<Entry> list;
      for (size_t s = 0; s < live.size(); ++s)
        for (int f = 0; f < 2; ++f) {
          const uint32_t x = f ? flipped(live[s]) : live[s].x;
          list.push_back({static_cast<int>(s), f, cost(live[s].parent, x), x});
        }
      order(list, std::min<size_t>(L_, 2 * live.size()));
      std::vector<Entry> next;
      for (const auto& e : list) next.push_back({live[e.parent].parent, 0, e.metric, e.x});
      live = next;
      ++res_.sorts;
    };

    const uint32_t all = (1u << M) - 1;
    if (type == 2) split([&](const Entry&) { return all; });
    if (type == 3)
      for (int t = 1; t <= std::min(L_ - 1, M); ++t)
        split([&](const Entry& e) { return e.x ^ (1u << q[e.parent][t - 1]); });
    if (type == 4)
      for (int t = 2; t <= std::min(L_, M); ++t)
        split([&](const Entry& e) { return e.x ^ (1u << q[e.parent][0]) ^ (1u << q[e.parent][t - 1]); });

    std::vector<Path> next;
    for (const auto& e : live) {
      Path                 p = paths_[e.parent];
      std::vector<uint8_t> x(M);
      for (int j = 0; j < M; ++j) x[j] = (e.x >> j) & 1u;
      const auto u = polar_transform(x);
      p.metric     = e.metric;
      for (int j = 0; j < M; ++j) {
        p.u[first + j] = u[j];
        if (c_.role[first + j] == kInfo) apply(p, first + j, u[j]);
        else if (u[j]) frozen_set_ = true;
      }
      next.push_back(p);
    }
    paths_ = next;
    ++res_.nodes[type];
    if (type != 1) exit_test(first + M - 1);
  }
};

bool same_result(const DecodeResult& x, const DecodeResult& y) {
  bool same = x.hit == y.hit && x.rnti_idx == y.rnti_idx && x.payload == y.payload && x.metric == y.metric &&
              x.early_exit == y.early_exit && x.stop_bit == y.stop_bit && x.u == y.u && x.sorts == y.sorts;
  for (int t = 0; t < 5; ++t) same = same && x.nodes[t] == y.nodes[t];
  return same;
}

// LLR bytes of one of several kinds: AWGN, small values with many zeros, all
// at the largest magnitude with random or equal signs
std::vector<uint8_t> mixed_llr(Draw& d, const std::vector<uint8_t>& code, int kind) {
  const int            E = static_cast<int>(code.size());
  std::vector<uint8_t> llr(E);
  switch (kind) {
    case 0:  return bpsk_awgn_llr(code, -4.0 + 0.25 * d.range(0, 40), d.next(), 1.0 + d.range(0, 7));
    case 1:
      for (auto& v : llr) v = static_cast<uint8_t>(d.range(-3, 3) & 0x3F);
      return llr;
    case 2:
      for (auto& v : llr) v = static_cast<uint8_t>((d.next() & 1 ? -31 : 31) & 0x3F);
      return llr;
    case 3:  return std::vector<uint8_t>(E, 31);
    case 4:  return std::vector<uint8_t>(E, static_cast<uint8_t>(-31 & 0x3F));
    default:
      for (int e = 0; e < E; ++e) {
        const int mag = d.range(0, 3) ? 31 : d.range(0, 31);
        llr[e]        = static_cast<uint8_t>(((code[e] ^ (d.range(0, 9) == 0)) ? -mag : mag) & 0x3F);
      }
      return llr;
  }
}

void test_fast_reference() {
  Draw d(0xFA57);
  int  total = 0, bad = 0, hits = 0, exits = 0, frozen = 0;
  for (int trial = 0; trial < 432; ++trial) {
    const auto& s    = kSizes[trial % (sizeof kSizes / sizeof kSizes[0])];
    const int   A    = s[0], E = s[1] > 2000 ? 1100 : s[1];
    const int   list = 1 << ((trial / 18) % 4);
    const auto  a    = random_bits(d, A);
    const auto  rnti = static_cast<uint16_t>(d.next());
    const auto  code = encode_dci(a, rnti, E);
    const auto  llr  = mixed_llr(d, code, trial % 6);

    DecodeJob job  = make_job(llr, A, 0, list, d.range(0, 2) == 0);
    const int slot = d.range(0, 3);
    for (int t = 0; t < kRntis; ++t) job.rnti[t] = static_cast<uint16_t>(d.next());
    job.rnti[slot]   = rnti;
    job.rnti_en      = static_cast<uint8_t>(d.range(1, 15) | (1 << slot));
    job.metric_limit = static_cast<uint16_t>(d.range(0, 2) ? d.range(1, 3000) : 0);

    const auto    c   = construct(A, E);
    const auto    ch  = rate_recover(llr.data(), E, c.g);
    const auto    res = decode_recovered(ch, c, job);
    FastReference ref(ch, c, job);
    const auto    want = ref.run();
    ++total;
    hits += res.hit;
    exits += res.early_exit;
    frozen += ref.frozen_set_;
    if (!same_result(res, want)) {
      if (bad < 5)
        std::printf("  fast rule A=%d E=%d list=%d hit %d/%d metric %d/%d stop %d/%d sorts %d/%d\n", A, E, list,
                    res.hit, want.hit, res.metric, want.metric, res.stop_bit, want.stop_bit, res.sorts, want.sorts);
      ++bad;
    }
  }
  check(bad == 0 && frozen == 0, "fast rule vs reading of the rule",
        std::to_string(total - bad) + "/" + std::to_string(total) + " decodes equal, lists 1 to 8, " +
            std::to_string(hits) + " hits, " + std::to_string(exits) + " early exits");
}

// =============================================================================
// Fast rule, list 1 against the SC decision function
// =============================================================================

void test_fast_sc() {
  Draw d(0x5C1);
  int  frames = 0, bad = 0, zeros = 0;
  for (int round = 0; round < 6; ++round) {
    for (const auto& s : kSizes) {
      const int  A    = s[0], E = s[1];
      const auto a    = random_bits(d, A);
      const auto rnti = static_cast<uint16_t>(d.next());
      const auto c    = construct(A, E);
      const auto llr  = mixed_llr(d, encode_dci(a, rnti, E), round);
      const auto ch   = rate_recover(llr.data(), E, c.g);
      const auto res  = decode(make_job(llr, A, rnti, 1, true));
      zeros += static_cast<int>(std::count(ch.begin(), ch.end(), 0));
      ++frames;
      if (res.u != arikan_sc_fixed(ch, frozen_mask(c)) || res.nodes[kNodeRate0] == 0) ++bad;
    }
  }
  check(bad == 0, "fast list-1 vs SC recursion, fixed",
        std::to_string(frames - bad) + "/" + std::to_string(frames) + " frames equal on every bit, " +
            std::to_string(zeros) + " zero LLRs, all +31 and all -31 among them");
}

// =============================================================================
// FAST_DIS keeps the bitwise decoder
// =============================================================================

// FNV-1a over every field of the bitwise decode of fixed noisy frames, with
// the sorts of each decode
struct Digest {
  uint64_t h = 0xCBF29CE484222325ull;
  void     add(uint64_t v) {
    for (int b = 0; b < 8; ++b) {
      h ^= (v >> (8 * b)) & 0xFF;
      h *= 0x100000001B3ull;
    }
  }
};

std::array<uint64_t, 4> bitwise_digests(int* frames, int* hits, int* exits) {
  const int sizes[][2] = {{12, 864}, {40, 864}, {140, 864}, {20, 50}, {1, 40},  {64, 100},
                          {33, 120}, {57, 200}, {100, 180}, {80, 110}, {140, 200}, {40, 108}};
  std::array<uint64_t, 4> out{};
  *frames = *hits = *exits = 0;
  for (int li = 0; li < 4; ++li) {
    Digest dg;
    Draw   d(0xB17 + li);
    for (int f = 0; f < 48; ++f) {
      const auto& s    = sizes[f % 12];
      const int   A    = s[0], E = s[1];
      const auto  a    = random_bits(d, A);
      const auto  rnti = static_cast<uint16_t>(d.next());
      const auto  code = (f % 5 == 4) ? random_bits(d, E) : encode_dci(a, rnti, E);
      const auto  llr  = bpsk_awgn_llr(code, -6.0 + 0.25 * d.range(0, 40), d.next(), 1.0 + d.range(0, 7));
      DecodeJob   job{};
      job.llr_bytes = llr;
      job.A         = A;
      const int slot = d.range(0, 3);
      for (int t = 0; t < kRntis; ++t) job.rnti[t] = static_cast<uint16_t>(d.next());
      job.rnti[slot]   = rnti;
      job.rnti_en      = static_cast<uint8_t>(d.range(1, 15) | (1 << slot));
      job.list         = 1 << li;
      job.ee_dis       = d.range(0, 2) == 0;
      job.metric_limit = static_cast<uint16_t>(d.range(0, 2) ? d.range(1, 3000) : 0);
      job.fast_dis     = true;
      const auto              c  = construct(A, E);
      const auto              ch = rate_recover(llr.data(), E, c.g);
      std::vector<SortRecord> trace;
      const auto              res = decode_recovered(ch, c, job, false, &trace);
      dg.add(res.hit);
      dg.add(static_cast<uint64_t>(res.rnti_idx));
      for (auto b : res.payload) dg.add(b);
      dg.add(res.metric);
      dg.add(res.early_exit);
      dg.add(static_cast<uint64_t>(res.stop_bit));
      for (auto b : res.u) dg.add(b);
      for (const auto& r : trace) {
        dg.add(static_cast<uint64_t>(r.bit));
        for (auto p : r.parent) dg.add(static_cast<uint64_t>(p));
        for (auto v : r.value) dg.add(v);
        dg.add(r.smallest);
        dg.add(r.all_failed);
      }
      ++*frames;
      *hits += res.hit;
      *exits += res.early_exit;
    }
    out[li] = dg.h;
  }
  return out;
}

void test_bitwise_kept() {
  // recorded from the bitwise decoder before the fast rule was added
  const std::array<uint64_t, 4> recorded = {0x1D617016B66E40F3ull, 0x2C96CA9AC121A785ull, 0x886CE2A6960ED433ull,
                                            0xE9C31289831E4B78ull};
  int        frames, hits, exits;
  const auto got = bitwise_digests(&frames, &hits, &exits);
  int        bad = 0;
  for (int li = 0; li < 4; ++li) bad += got[li] != recorded[li];
  check(bad == 0 && frames == 192 && hits == 95 && exits == 70, "FAST_DIS gives the bitwise decode",
        std::to_string(4 - bad) + "/4 list sizes equal on hit, payload, metric, u, stop and every sort, " +
            std::to_string(frames) + " frames, " + std::to_string(hits) + " hits, " + std::to_string(exits) +
            " early exits");

  // descriptor bit
  SearchDesc search;
  search.fast_dis = true;
  PbchDesc pbch;
  pbch.fast_dis    = true;
  const auto sb    = search.bytes();
  const auto pb    = pbch.bytes();
  const bool wired = (sb[13] & 0x20) && (pb[13] & 0x20) && SearchDesc::parse(sb.data()).fast_dis &&
                     PbchDesc::parse(pb.data()).fast_dis && !SearchDesc::parse(SearchDesc{}.bytes().data()).fast_dis &&
                     !PbchDesc::parse(PbchDesc{}.bytes().data()).fast_dis;
  check(wired, "FAST_DIS at word 3 bit 13", wired ? "search and PBCH descriptors" : "bit not encoded or parsed");
}

// =============================================================================
// Adaptive list escalation
// =============================================================================

// One digest per rule over every field and sort of 192 decodes: lists 1 to 8,
// DCIs and noise from -4 to 6 dB and the other LLR kinds, up to four RNTIs,
// EE_DIS and limits drawn. adjust sets the job's start list.
std::array<uint64_t, 2> release_digests(const std::function<void(DecodeJob&)>& adjust, int* frames, int* hits,
                                        int* exits) {
  const int sizes[][2] = {{12, 864}, {40, 864}, {140, 864}, {20, 50},  {1, 40},    {64, 100},
                          {33, 120}, {57, 200}, {100, 180}, {80, 110}, {140, 200}, {40, 108}};
  std::array<uint64_t, 2> out{};
  *frames = *hits = *exits = 0;
  for (int rule = 0; rule < 2; ++rule) {
    Digest dg;
    Draw   d(0xE5C0 + rule);
    for (int f = 0; f < 192; ++f) {
      const auto& s    = sizes[f % 12];
      const int   A    = s[0], E = s[1];
      const auto  a    = random_bits(d, A);
      const auto  rnti = static_cast<uint16_t>(d.next());
      const auto  code = (f % 5 == 4) ? random_bits(d, E) : encode_dci(a, rnti, E);
      const auto  llr  = mixed_llr(d, code, f % 6);

      DecodeJob job  = make_job(llr, A, 0, 1 << ((f / 12) % 4), d.range(0, 2) == 0);
      const int slot = d.range(0, 3);
      for (int t = 0; t < kRntis; ++t) job.rnti[t] = static_cast<uint16_t>(d.next());
      job.rnti[slot]   = rnti;
      job.rnti_en      = static_cast<uint8_t>(d.range(1, 15) | (1 << slot));
      job.metric_limit = static_cast<uint16_t>(d.range(0, 2) ? d.range(1, 3000) : 0);
      job.fast_dis     = rule == 0;
      adjust(job);

      const auto              c  = construct(A, E);
      const auto              ch = rate_recover(llr.data(), E, c.g);
      std::vector<SortRecord> trace;
      const auto              res = decode_recovered(ch, c, job, false, &trace);
      dg.add(res.hit);
      dg.add(static_cast<uint64_t>(res.rnti_idx));
      for (auto b : res.payload) dg.add(b);
      dg.add(res.metric);
      dg.add(res.early_exit);
      dg.add(static_cast<uint64_t>(res.stop_bit));
      for (auto b : res.u) dg.add(b);
      for (int t = 0; t < 5; ++t) dg.add(static_cast<uint64_t>(res.nodes[t]));
      dg.add(static_cast<uint64_t>(res.sorts));
      for (const auto& r : trace) {
        dg.add(static_cast<uint64_t>(r.bit));
        dg.add(static_cast<uint64_t>(r.last));
        for (auto p : r.parent) dg.add(static_cast<uint64_t>(p));
        for (auto v : r.value) dg.add(v);
        dg.add(r.smallest);
        dg.add(r.all_failed);
      }
      ++*frames;
      *hits += res.hit;
      *exits += res.early_exit;
    }
    out[rule] = dg.h;
  }
  return out;
}

void test_escalation_off() {
  // recorded from the model before escalation was added
  const std::array<uint64_t, 2> recorded = {0xD576BCA2C7D198F7ull, 0xC4138EC5E5BD3ED4ull};

  int  frames = 0, hits = 0, exits = 0, bad = 0;
  bool single = true;
  const std::function<void(DecodeJob&)> starts[] = {
      [](DecodeJob&) {},
      [](DecodeJob& job) { job.start_list = 0; },
      [](DecodeJob& job) { job.start_list = job.list; },
      [](DecodeJob& job) { job.start_list = 8; },
  };
  for (const auto& start : starts) {
    const auto got = release_digests(start, &frames, &hits, &exits);
    if (got != recorded) {
      std::printf("  digests 0x%016llXull 0x%016llXull\n", static_cast<unsigned long long>(got[0]),
                  static_cast<unsigned long long>(got[1]));
      ++bad;
    }
  }

  // one attempt at the list size
  Draw d(0xE5C9);
  for (int f = 0; f < 48; ++f) {
    const int  A = 40, E = 864;
    const auto a    = random_bits(d, A);
    const auto code = (f % 2) ? random_bits(d, E) : encode_dci(a, 0x1234, E);
    for (int list = 1; list <= 8; list *= 2) {
      DecodeJob job  = make_job(mixed_llr(d, code, f % 6), A, 0x1234, list, f % 3 == 0);
      job.start_list = (f % 4 == 0) ? list : 8;
      const auto res = decode(job);
      single         = single && res.list == list && res.attempts.size() == 1 && res.attempts[0].list == list;
    }
  }
  check(bad == 0 && single, "no escalation equals release 1.1",
        std::to_string(4 - bad) + "/4 digests of " + std::to_string(frames) +
            " decodes each (both rules, lists 1 to 8, start list none, 0, L and 8), " + std::to_string(hits) +
            " hits, " + std::to_string(exits) + " early exits; " + (single ? "192/192" : "not all") +
            " jobs in one attempt at L");
}

// A job drawn for the escalation checks, with its rate-recovered LLRs
struct EscalationCase {
  Construction         c;
  std::vector<int8_t>  channel;
  std::vector<uint8_t> a;
  DecodeJob            job;
};

// DCIs near their list-8 threshold and noise, lists 2 to 8 with every smaller
// start list, up to four RNTIs and limits near the list-L metric or drawn
EscalationCase escalation_case(Draw& d, int trial) {
  const auto& s    = kSizes[trial % (sizeof kSizes / sizeof kSizes[0])];
  const int   A    = s[0], E = std::min(s[1], 1728);
  const auto  a    = random_bits(d, A);
  const auto  rnti = static_cast<uint16_t>(d.next());
  const bool  dci  = d.range(0, 3) != 0;
  const auto  code = dci ? encode_dci(a, rnti, E) : random_bits(d, E);
  const int    K    = std::max(A, 12) + 24;
  const double rate = 10.0 * std::log10(static_cast<double>(K) / E);
  const auto   llr  = bpsk_awgn_llr(code, rate - 1.0 + 0.25 * d.range(0, 16), d.next(), 1.0 + d.range(0, 7));

  EscalationCase out{construct(A, E), {}, a, make_job(llr, A, 0, 2 << d.range(0, 2), d.range(0, 1) == 0)};
  out.channel    = rate_recover(llr.data(), E, out.c.g);
  const int slot = d.range(0, 3);
  for (int t = 0; t < kRntis; ++t) out.job.rnti[t] = static_cast<uint16_t>(d.next());
  out.job.rnti[slot] = rnti;
  out.job.rnti_en    = static_cast<uint8_t>((d.range(0, 1) ? d.range(1, 15) : 0) | (1 << slot));
  out.job.fast_dis   = d.range(0, 2) == 0;
  out.job.start_list = 1 << d.range(0, 2);
  while (out.job.start_list >= out.job.list) out.job.start_list >>= 1;

  DecodeJob full  = out.job;
  full.start_list = 0;
  full.ee_dis     = true;
  const int metric = decode_recovered(out.channel, out.c, full).metric;

  // a start-list attempt whose best unfailed path lies above its smallest metric
  std::vector<SortRecord> trace;
  full.list        = out.job.start_list;
  const auto first = decode_recovered(out.channel, out.c, full, false, &trace);
  const bool split = first.hit && trace.back().smallest < first.metric;

  switch (d.range(0, 4)) {
    case 0:  out.job.metric_limit = 0; break;
    case 1:  out.job.metric_limit = static_cast<uint16_t>(metric + d.range(0, 40)); break;
    case 2:  out.job.metric_limit = static_cast<uint16_t>(std::max(1, metric - d.range(0, 40))); break;
    case 3:  out.job.metric_limit = static_cast<uint16_t>(split ? trace.back().smallest : d.range(1, 3000)); break;
    default: out.job.metric_limit = static_cast<uint16_t>(d.range(1, 3000)); break;
  }
  return out;
}

// the test points of a trace: every sort at a leaf and the last split of a node
std::vector<size_t> test_points(const std::vector<SortRecord>& trace) {
  std::vector<size_t> out;
  for (size_t k = 0; k < trace.size(); ++k)
    if (k + 1 == trace.size() || trace[k + 1].bit != trace[k].bit) out.push_back(k);
  return out;
}

bool same_attempt(const Attempt& x, const Attempt& y) {
  return x.list == y.list && x.early_exit == y.early_exit && x.stop_bit == y.stop_bit && x.sorts == y.sorts &&
         x.checked == y.checked && x.all_failed == y.all_failed && x.over_limit == y.over_limit;
}

bool same_sorts(const std::vector<SortRecord>& x, const std::vector<SortRecord>& y) {
  if (x.size() != y.size()) return false;
  for (size_t k = 0; k < x.size(); ++k)
    if (x[k].bit != y[k].bit || x[k].last != y[k].last || x[k].parent != y[k].parent || x[k].value != y[k].value ||
        x[k].smallest != y[k].smallest || x[k].all_failed != y[k].all_failed)
      return false;
  return true;
}

// Escalated decodes against plain decodes at the start list and at the list
// size, with the retry decided afresh from the sorts of a start-list decode
// that runs to the end.
void test_escalation_rule() {
  Draw d(0xE5CA);
  int  total = 0, rule_bad = 0, kept_bad = 0, retry_bad = 0, retries = 0, predicted = 0;
  int  kept_hits = 0, retry_hits = 0, over = 0, unfailed_miss = 0, late_over = 0;
  for (int trial = 0; trial < 720; ++trial) {
    const auto  ec  = escalation_case(d, trial);
    const auto& job = ec.job;
    const int   S = job.start_list, L = job.list;

    std::vector<SortRecord> esc_trace, first_trace, last_trace, run_trace;
    const auto esc = decode_recovered(ec.channel, ec.c, job, false, &esc_trace);

    DecodeJob plain  = job;
    plain.start_list = 0;
    plain.list       = S;
    const auto first = decode_recovered(ec.channel, ec.c, plain, false, &first_trace);
    plain.ee_dis     = true;
    decode_recovered(ec.channel, ec.c, plain, false, &run_trace);
    plain.list       = L;
    plain.ee_dis     = job.ee_dis;
    const auto last  = decode_recovered(ec.channel, ec.c, plain, false, &last_trace);

    // replay: the first test at which early exit holds
    bool want_retry = false, held = false;
    for (size_t k : test_points(run_trace)) {
      const bool above = job.metric_limit != 0 && run_trace[k].smallest > job.metric_limit;
      if (!run_trace[k].all_failed && !above) continue;
      held       = true;
      want_retry = run_trace[k].all_failed && !above;
      over += above;
      if (want_retry && job.metric_limit != 0 && run_trace.back().smallest > job.metric_limit) ++late_over;
      break;
    }
    unfailed_miss += !held && !first.hit;

    ++total;
    predicted += want_retry;
    retries += esc.attempts.size() == 2;
    rule_bad += esc.attempts.size() != (want_retry ? 2u : 1u);

    if (!want_retry) {
      kept_bad += !(same_result(esc, first) && esc.list == S && esc.attempts.size() == 1 &&
                    same_attempt(esc.attempts[0], first.attempts[0]) && same_sorts(esc_trace, first_trace));
      kept_hits += esc.hit;
    } else {
      auto both = first_trace;
      both.insert(both.end(), last_trace.begin(), last_trace.end());
      retry_bad += !(same_result(esc, last) && esc.list == L && esc.attempts.size() == 2 &&
                     same_attempt(esc.attempts[0], first.attempts[0]) &&
                     same_attempt(esc.attempts[1], last.attempts[0]) && same_sorts(esc_trace, both) &&
                     esc.attempts[0].sorts == static_cast<int>(first_trace.size()));
      retry_hits += esc.hit;
    }
  }
  check(rule_bad == 0 && retries == predicted && retries > 0, "escalation retry count",
        std::to_string(retries) + " retries in " + std::to_string(total) + " jobs, " + std::to_string(predicted) +
            " by a replay of the start-list sorts, none with more than two attempts, " + std::to_string(over) +
            " first attempts over the limit, " + std::to_string(late_over) +
            " retried whose m crossed the limit only after every path failed");
  check(kept_bad == 0 && kept_hits > 0, "first attempt kept at start list",
        std::to_string(total - retries - kept_bad) + "/" + std::to_string(total - retries) +
            " equal to a start-list decode with its list in the result, " + std::to_string(kept_hits) + " hits, " +
            std::to_string(unfailed_miss) + " misses with an unfailed path kept");
  check(retry_bad == 0 && retry_hits > 0, "retry equals a list-L decode",
        std::to_string(retries - retry_bad) + "/" + std::to_string(retries) +
            " equal to a list-L decode, sorts of both attempts traced, " + std::to_string(retry_hits) +
            " hits at the retry");
}

// EE_DIS pairs of the same jobs: the same records, retries and attempt lists
void test_escalation_ee_dis() {
  Draw d(0xE5CB);
  int  total = 0, bad = 0, over_final = 0, over_run_on = 0, retried = 0, hits = 0;
  for (int trial = 0; trial < 720; ++trial) {
    auto ec          = escalation_case(d, trial);
    ec.job.ee_dis    = false;
    const auto early = decode_recovered(ec.channel, ec.c, ec.job);

    std::vector<SortRecord> trace;
    ec.job.ee_dis     = true;
    const auto  late  = decode_recovered(ec.channel, ec.c, ec.job, false, &trace);
    const auto& first = late.attempts[0];
    ++total;

    bool same = early.hit == late.hit && early.rnti_idx == late.rnti_idx && early.payload == late.payload &&
                (!early.hit || early.metric == late.metric) && early.list == late.list &&
                early.attempts.size() == late.attempts.size() && !late.early_exit;
    for (size_t t = 0; same && t < early.attempts.size(); ++t)
      same = early.attempts[t].list == late.attempts[t].list &&
             early.attempts[t].all_failed == late.attempts[t].all_failed &&
             early.attempts[t].over_limit == late.attempts[t].over_limit;
    bad += !same;

    // first attempts over the limit are final also when EE_DIS lets them run to the end
    if (first.over_limit) {
      ++over_final;
      if (late.attempts.size() != 1 || late.list != ec.job.start_list) ++bad;
      const size_t end = static_cast<size_t>(first.sorts);
      if (end > 0 && trace[end - 1].all_failed) ++over_run_on;
    }
    retried += late.attempts.size() == 2;
    hits += late.hit;
  }
  check(bad == 0 && over_run_on > 0, "EE_DIS changes no escalated result",
        std::to_string(total - bad) + "/" + std::to_string(total) + " EE_DIS pairs equal in record, list and retry, " +
            std::to_string(retried) + " retried, " + std::to_string(hits) + " hits, " + std::to_string(over_final) +
            " first attempts over the limit kept final, " + std::to_string(over_run_on) +
            " of them failing every path by the end under EE_DIS");
}

// A first attempt at list 1 decides every bit by the SC decision function,
// the fast rule included: its sorts are read from the trace of both attempts.
void test_escalation_sc() {
  Draw d(0xE5CC);
  int  frames = 0, bad = 0, retried = 0;
  for (int trial = 0; trial < 216; ++trial) {
    auto ec           = escalation_case(d, trial);
    ec.job.start_list = 1;
    ec.job.ee_dis     = true;
    ec.job.fast_dis   = trial % 2 == 1;

    std::vector<SortRecord> trace;
    const auto  res   = decode_recovered(ec.channel, ec.c, ec.job, false, &trace);
    const auto  sc    = arikan_sc_fixed(ec.channel, frozen_mask(ec.c));
    const auto& first = res.attempts[0];
    ++frames;
    retried += res.attempts.size() == 2;

    const int info = static_cast<int>(std::count(ec.c.role.begin(), ec.c.role.end(), kInfo));
    bool      ok   = first.list == 1 && first.sorts == info;
    for (int k = 0; ok && k < first.sorts; ++k)
      ok = trace[k].bit == trace[k].last && trace[k].value.size() == 1 && trace[k].value[0] == sc[trace[k].bit];
    if (res.attempts.size() == 1) ok = ok && res.u == sc;
    bad += !ok;
  }
  check(bad == 0 && retried > 0 && retried < frames, "list-1 attempts vs SC recursion",
        std::to_string(frames - bad) + "/" + std::to_string(frames) + " first attempts equal on every bit, both rules, " +
            std::to_string(retried) + " retried at lists 2 to 8");
}

// =============================================================================
// Node walk at N 512, K 164
// =============================================================================

void test_node_counts() {
  const int  A = 140, E = 864;
  const auto c = construct(A, E);
  Draw       d(0x164);
  const auto a    = random_bits(d, A);
  const auto rnti = static_cast<uint16_t>(d.next());
  const auto code = encode_dci(a, rnti, E);
  std::vector<uint8_t> llr(E);
  for (int e = 0; e < E; ++e) llr[e] = static_cast<uint8_t>((code[e] ? -31 : 31) & 0x3F);

  DecodeJob  job  = make_job(llr, A, rnti, 8, true);
  const auto fast = decode(job);
  job.fast_dis    = true;
  const auto bits = decode(job);

  const auto    ch = rate_recover(llr.data(), E, c.g);
  job.fast_dis     = false;
  FastReference ref(ch, c, job);
  const auto    want = ref.run();

  char buf[200];
  std::snprintf(buf, sizeof buf, "N %d K %d list 8: rate-0 %d, repetition %d, rate-1 %d, SPC %d, %d sorts (bitwise %d)",
                c.g.N, c.K, fast.nodes[1], fast.nodes[2], fast.nodes[3], fast.nodes[4], fast.sorts, bits.sorts);
  check(same_result(fast, want) && fast.hit && bits.sorts == c.K, "node walk counts", buf);
}

// =============================================================================
// Nodes with several live paths
// =============================================================================

// Brute force over the node's values: every survivor is a value its ancestor
// can reach, at the ancestor's metric plus the value's penalty, no two
// survivors are equal, and their metrics are the smallest of all reachable
// values. Reachable values differ from the hard decision in the positions
// that the splits may flip.
bool node_consistent(int type, const std::vector<NodePath>& in, int list, const std::vector<NodeSurvivor>& out,
                     std::string* why) {
  const int             M = static_cast<int>(in[0].llr.size());
  std::vector<uint32_t> reachable_metrics;
  std::vector<std::vector<std::pair<uint32_t, uint32_t>>> reachable(in.size());  // value, metric
  for (size_t p = 0; p < in.size(); ++p) {
    const auto& a = in[p].llr;
    uint32_t    h = 0;
    std::vector<int> q(M);
    for (int j = 0; j < M; ++j) {
      q[j] = j;
      if (a[j] < 0) h |= 1u << j;
    }
    std::sort(q.begin(), q.end(), [&](int x, int y) {
      return std::make_pair(std::abs(a[x]), x) < std::make_pair(std::abs(a[y]), y);
    });
    uint32_t free = 0;
    int      reach = type == kNodeRate1 ? std::min(list - 1, M) : std::min(list, M);
    for (int t = 0; t < reach; ++t) free |= 1u << q[t];
    for (uint32_t x = 0; x < (1u << M); ++x) {
      bool ok = false;
      if (type == kNodeRep) ok = x == 0 || x == (1u << M) - 1;
      if (type == kNodeRate1) ok = ((x ^ h) & ~free) == 0;
      if (type == kNodeSpc) ok = ((x ^ h) & ~free) == 0 && !(__builtin_popcount(x) & 1);
      if (!ok) continue;
      uint32_t metric = in[p].metric;
      for (int j = 0; j < M; ++j)
        if (((x ^ h) >> j) & 1u) metric += static_cast<uint32_t>(std::abs(a[j]));
      reachable[p].push_back({x, metric});
      reachable_metrics.push_back(metric);
    }
  }
  std::sort(reachable_metrics.begin(), reachable_metrics.end());

  std::vector<uint32_t> seen_metrics;
  std::set<std::pair<int, uint32_t>> seen;
  for (const auto& s : out) {
    uint32_t x = 0;
    for (int j = 0; j < M; ++j) x |= static_cast<uint32_t>(s.x[j]) << j;
    const auto& r     = reachable[s.ancestor];
    const bool  found = std::find(r.begin(), r.end(), std::make_pair(x, s.metric)) != r.end();
    if (!found) {
      *why = "survivor value or metric not reachable from its ancestor";
      return false;
    }
    if (!seen.insert({s.ancestor, x}).second) {
      *why = "two survivors hold the same value";
      return false;
    }
    seen_metrics.push_back(s.metric);
  }
  std::sort(seen_metrics.begin(), seen_metrics.end());
  const size_t count = std::min<size_t>(list, reachable_metrics.size());
  if (seen_metrics != std::vector<uint32_t>(reachable_metrics.begin(), reachable_metrics.begin() + count)) {
    *why = "survivor metrics are not the smallest reachable";
    return false;
  }
  return true;
}

std::vector<NodeSurvivor> survivors_of(std::initializer_list<std::tuple<int, std::vector<uint8_t>, uint32_t>> list) {
  std::vector<NodeSurvivor> out;
  for (const auto& [ancestor, x, metric] : list) out.push_back({ancestor, x, metric});
  return out;
}

bool same_survivors(const std::vector<NodeSurvivor>& x, const std::vector<NodeSurvivor>& y) {
  if (x.size() != y.size()) return false;
  for (size_t r = 0; r < x.size(); ++r)
    if (x[r].ancestor != y[r].ancestor || x[r].x != y[r].x || x[r].metric != y[r].metric) return false;
  return true;
}

void test_node_paths() {
  int         total = 0, bad = 0;
  std::string why;

  // rate-1 node of four with two live paths whose least reliable positions differ
  const std::vector<NodePath> f5 = {{{10, 20, 30, 40}, 0, 1}, {{40, 5, 50, 60}, 12, 1}};
  for (int list : {2, 4, 8}) {
    const auto out = decode_node(kNodeRate1, f5, list);
    ++total;
    if (!node_consistent(kNodeRate1, f5, list, out, &why)) {
      std::printf("  rate-1 list %d: %s\n", list, why.c_str());
      ++bad;
    }
  }
  const auto want4 = survivors_of({{0, {0, 0, 0, 0}, 0}, {0, {1, 0, 0, 0}, 10}, {1, {0, 0, 0, 0}, 12},
                                   {1, {0, 1, 0, 0}, 17}});
  ++total;
  bad += !same_survivors(decode_node(kNodeRate1, f5, 4), want4);

  // SPC node of odd parity whose least reliable positions tie
  const std::vector<NodePath> spc = {{{5, -5, 5, 9}, 0, 1}, {{-7, 7, 7, -7, 3, 3, -3, 20}, 4, 1}};
  const std::vector<NodePath> spc4 = {spc[0]};
  const auto want_spc = survivors_of({{0, {1, 1, 0, 0}, 5}, {0, {0, 1, 1, 0}, 5}, {0, {0, 0, 0, 0}, 5},
                                      {0, {0, 1, 0, 1}, 9}});
  ++total;
  bad += !same_survivors(decode_node(kNodeSpc, spc4, 4), want_spc);
  for (int list : {2, 4, 8}) {
    const std::vector<NodePath> eight = {spc[1], {{-7, 7, 7, -7, 3, 3, -3, 20}, 4, 1}};
    for (const auto& in : {spc4, eight}) {
      const auto out = decode_node(kNodeSpc, in, list);
      ++total;
      if (!node_consistent(kNodeSpc, in, list, out, &why)) {
        std::printf("  SPC list %d: %s\n", list, why.c_str());
        ++bad;
      }
    }
  }

  // rate-0 pair of -100 and -100 costs the unsaturated sum
  const std::vector<NodePath> pair = {{{-100, -100}, 3, 1}};
  ++total;
  bad += !same_survivors(decode_node(kNodeRate0, pair, 8), survivors_of({{0, {0, 0}, 203}}));

  // random nodes, ties and zeros included
  Draw d(0x40DE);
  for (int trial = 0; trial < 600; ++trial) {
    const int type = 2 + trial % 3;
    const int M    = 1 << d.range(type == kNodeSpc ? 2 : 1, 4);
    const int list = 1 << d.range(1, 3);
    std::vector<NodePath> in(d.range(1, list));
    for (auto& p : in) {
      p.llr.resize(M);
      for (auto& v : p.llr) v = d.range(0, 1) ? d.range(-127, 127) : d.range(-4, 4);
      p.metric = static_cast<uint32_t>(d.range(0, 60));
      p.mask   = 1;
    }
    const auto out = decode_node(type, in, list);
    ++total;
    if (!node_consistent(type, in, list, out, &why)) {
      if (bad < 5) std::printf("  node type %d M %d list %d: %s\n", type, M, list, why.c_str());
      ++bad;
    }
  }
  check(bad == 0, "nodes with several live paths",
        std::to_string(total - bad) + "/" + std::to_string(total) +
            " nodes brute-forced, rate-1 with differing positions and SPC with tied magnitudes at lists 2 to 8");
}

// =============================================================================
// Node types of the role rows
// =============================================================================

void test_node_rows() {
  int total = 0, bad = 0, typed[5] = {};
  for (const auto& s : kSizes) {
    const auto c = construct(s[0], s[1]);
    for (int row = 0; row < c.g.N / 16; ++row) {
      const uint64_t got = node_row(c, row);
      for (int j = 0; j < 15; ++j) {
        const int stage = j < 8 ? 1 : j < 12 ? 2 : j < 14 ? 3 : 4;
        const int first = j < 8 ? 0 : j < 12 ? 8 : j < 14 ? 12 : 14;
        const int index = (16 >> stage) * row + (j - first);
        const int want  = ref_type(c, stage, index);
        ++total;
        ++typed[want];
        bad += static_cast<int>((got >> (3 * j)) & 7u) != want || node_type(c, stage, index) != want;
      }
      bad += (got >> 45) != 0;
    }
  }
  check(bad == 0, "node types of the role rows",
        std::to_string(total - bad) + "/" + std::to_string(total) + " nodes, " + std::to_string(typed[1]) +
            " rate-0, " + std::to_string(typed[2]) + " repetition, " + std::to_string(typed[3]) + " rate-1, " +
            std::to_string(typed[4]) + " SPC");
}

}  // namespace

// early-exit study, accuracy sweep and early-exit checks
namespace shm {
int run_ee_study(int frames, int threads);
int run_accuracy(int frames, int threads, const std::string& settings_h, const std::string& settings_rst,
                 const std::string& known_path);
int test_early_exit();
}  // namespace shm

int main(int argc, char** argv) {
  // long runs report each line as it is printed
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  std::string dir;
  std::string rank_path;
  std::string settings_h;
  std::string settings_rst;
  std::string known_path;
  bool        accuracy = false;
  bool        study    = false;
  int         frames   = 3000;
  int         threads  = 2;
  int         cases    = 3;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--vectors") && i + 1 < argc) dir = argv[++i];
    else if (!std::strcmp(argv[i], "--accuracy")) accuracy = true;
    else if (!std::strcmp(argv[i], "--ee-study")) study = true;
    else if (!std::strcmp(argv[i], "--frames") && i + 1 < argc) frames = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--threads") && i + 1 < argc) threads = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--settings") && i + 2 < argc) {
      settings_h   = argv[++i];
      settings_rst = argv[++i];
    }
    else if (!std::strcmp(argv[i], "--known") && i + 1 < argc) known_path = argv[++i];
    else if (!std::strcmp(argv[i], "--rank-cases") && i + 2 < argc) {
      rank_path = argv[++i];
      cases     = std::atoi(argv[++i]);
    }
  }

  if (!rank_path.empty()) {
    write_rank_cases(rank_path, cases);
  } else if (study) {
    return shm::run_ee_study(frames, threads);
  } else if (accuracy) {
    g_failures += shm::run_accuracy(frames, threads, settings_h, settings_rst, known_path);
  } else {
    if (dir.empty()) {
      check(false, "vector folder", "no --vectors given");
    } else {
      test_encoder(dir);
      test_float_sc(dir);
      test_pbch(dir);
      test_abort_rules();
    }
    test_uci(dir);
    test_sc_decisions();
    test_round_trips(false);
    test_round_trips(true);
    test_early_exit_neutral();
    g_failures += shm::test_early_exit();
    test_bec_bound(false);
    test_bec_bound(true);
    test_fast_sc();
    test_fast_reference();
    test_bitwise_kept();
    test_escalation_off();
    test_escalation_rule();
    test_escalation_ee_dis();
    test_escalation_sc();
    test_node_rows();
    test_node_paths();
    test_node_counts();
  }

  std::printf("%s\n", g_failures ? ("FAIL " + std::to_string(g_failures) + " checks").c_str() : "PASS");
  return g_failures ? 1 : 0;
}
