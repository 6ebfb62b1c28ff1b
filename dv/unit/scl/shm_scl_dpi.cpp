// =============================================================================
// shm_scl_dpi.cpp
// Frames and expected results for tb_scl
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <exception>
#include <fstream>
#include <map>
#include <sstream>
#include <string>

#include "../../model/shm_model.h"

namespace {

// =============================================================================
// Job store
// =============================================================================

enum FrameKind {
  kDciAwgn      = 0,
  kNoiseOnly    = 1,
  kAllPlus      = 2,
  kAllMinus     = 3,
  kNoiseless    = 4,
  kCrcWrongSign = 5,
};

struct JobState {
  shm::Construction             cons;
  shm::DecodeJob                job;
  std::vector<int8_t>           channel;
  std::vector<uint8_t>          payload;  // transmitted, empty for noise
  shm::DecodeResult             expected;
  shm::DecodeResult             valid_first;
  std::vector<shm::SortRecord>  trace;
  std::vector<uint8_t>          sc;       // SC decisions, list 1 only
  int                           cell_id = 0;
  bool                          lmax64  = false;
  bool                          pbch    = false;
};

std::map<int, JobState> g_jobs;
int                     g_next_id = 1;

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

std::vector<uint8_t> random_bits(uint64_t& state, int n) {
  std::vector<uint8_t> v(n);
  for (auto& b : v) b = (state = mix(state)) & 1u;
  return v;
}

// a CRC bit whose leaf LLR on the transmitted path has the wrong sign
bool crc_bit_wrong_signed(const JobState& s, uint16_t rnti) {
  const auto u    = shm::dci_u(s.cons, s.payload, rnti);
  const auto llr  = shm::genie_llr_fixed(s.channel, u);
  const auto pos  = shm::info_positions(s.cons);
  for (size_t k = 0; k < pos.size(); ++k) {
    if (s.cons.pi[k] < s.cons.A_pad) continue;
    const int i = pos[k];
    if (llr[i] != 0 && ((llr[i] < 0) != (u[i] != 0))) return true;
  }
  return false;
}

void make_frame(JobState& s, int kind, double snr_db, uint64_t seed, int tx_idx) {
  const int E    = static_cast<int>(s.job.llr_bytes.size());
  uint64_t  st   = seed;
  const auto rnti = s.job.rnti[tx_idx & 3];

  switch (kind) {
    case kNoiseOnly: {
      const auto bits = random_bits(st, E);
      s.job.llr_bytes = shm::bpsk_awgn_llr(bits, snr_db, mix(st), 4.0);
      break;
    }
    case kAllPlus:
      for (auto& b : s.job.llr_bytes) b = 31;
      break;
    case kAllMinus:
      for (auto& b : s.job.llr_bytes) b = static_cast<uint8_t>(-31 & 0x3F);
      break;
    case kNoiseless: {
      s.payload       = random_bits(st, s.job.A);
      const auto code = shm::encode_dci(s.payload, rnti, E);
      for (int e = 0; e < E; ++e) s.job.llr_bytes[e] = static_cast<uint8_t>((code[e] ? -20 : 20) & 0x3F);
      break;
    }
    default: {
      for (int attempt = 0; attempt < 1000; ++attempt) {
        s.payload       = random_bits(st, s.job.A);
        const auto code = shm::encode_dci(s.payload, rnti, E);
        s.job.llr_bytes = shm::bpsk_awgn_llr(code, snr_db, mix(st), 1.0);
        if (kind != kCrcWrongSign) break;
        s.channel = shm::rate_recover(s.job.llr_bytes.data(), E, s.cons.g);
        if (crc_bit_wrong_signed(s, rnti)) break;
        st = mix(st);
      }
      break;
    }
  }
  s.channel = shm::rate_recover(s.job.llr_bytes.data(), E, s.cons.g);
}

// =============================================================================
// PBCH payload, 38.212 clauses 7.1.1 and 7.1.2
// =============================================================================

constexpr int kPbchA = 32;
constexpr int kPbchE = 864;
constexpr int kPayloadPattern[kPbchA] = {16, 23, 18, 17, 8,  30, 10, 6,  24, 7,  0,  5,  3,  2,  1,  4,
                                         9,  11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31};

// position in a' of each a-bar_i
std::vector<int> pbch_positions() {
  std::vector<int> pos(kPbchA);
  int j_sfn = 0, j_ssb = 11, j_other = 14;
  for (int i = 0; i < kPbchA; ++i) {
    const bool sfn = (i >= 1 && i <= 6) || (i >= 24 && i <= 27);
    if (sfn)
      pos[i] = kPayloadPattern[j_sfn++];
    else if (i == 28)
      pos[i] = kPayloadPattern[10];
    else if (i >= 29)
      pos[i] = kPayloadPattern[j_ssb++];
    else
      pos[i] = kPayloadPattern[j_other++];
  }
  return pos;
}

// c(0) to c(n - 1) of 38.211 clause 5.2.1
std::vector<uint8_t> gold(uint32_t c_init, int n) {
  constexpr int kNc = 1600;
  std::vector<uint8_t> x1(kNc + n + 31, 0), x2(kNc + n + 31, 0);
  x1[0] = 1;
  for (int i = 0; i < 31; ++i) x2[i] = (c_init >> i) & 1u;
  for (int i = 0; i + 31 < kNc + n + 31; ++i) {
    x1[i + 31] = x1[i + 3] ^ x1[i];
    x2[i + 31] = x2[i + 3] ^ x2[i + 2] ^ x2[i + 1] ^ x2[i];
  }
  std::vector<uint8_t> c(n);
  for (int i = 0; i < n; ++i) c[i] = x1[i + kNc] ^ x2[i + kNc];
  return c;
}

// scrambling of a', its own inverse because v comes from unscrambled bits
std::vector<uint8_t> pbch_scramble(std::vector<uint8_t> a, int cell_id, bool lmax64) {
  const auto pos  = pbch_positions();
  const int  m    = lmax64 ? kPbchA - 6 : kPbchA - 3;
  const int  v    = 2 * a[pos[25]] + a[pos[26]];
  const auto c    = gold(static_cast<uint32_t>(cell_id), 3 * (kPbchA - 3) + kPbchA);
  int        j    = 0;
  for (int i = 0; i < kPbchA; ++i) {
    const bool fixed = i == pos[25] || i == pos[26] || i == pos[28] ||
                       (lmax64 && (i == pos[29] || i == pos[30] || i == pos[31]));
    if (!fixed) a[i] ^= c[j++ + v * m];
  }
  return a;
}

std::vector<uint8_t> pbch_unscramble(const std::vector<uint8_t>& scrambled, int cell_id, bool lmax64) {
  const auto           a   = pbch_scramble(scrambled, cell_id, lmax64);
  const auto           pos = pbch_positions();
  std::vector<uint8_t> a_bar(kPbchA);
  for (int i = 0; i < kPbchA; ++i) a_bar[i] = a[pos[i]];
  return a_bar;
}

// E coded bits of a PBCH block: CRC24C over the 32 bits alone, no RNTI
std::vector<uint8_t> pbch_encode(const shm::Construction& cons, const std::vector<uint8_t>& a_bar,
                                 int cell_id, bool lmax64) {
  const auto           pos = pbch_positions();
  std::vector<uint8_t> a(kPbchA);
  for (int i = 0; i < kPbchA; ++i) a[pos[i]] = a_bar[i];
  auto bits = pbch_scramble(a, cell_id, lmax64);

  uint32_t reg = 0;
  for (int i = 0; i < kPbchA + 24; ++i) {
    const uint32_t in  = (i < kPbchA) ? bits[i] : 0u;
    const uint32_t top = (reg >> 23) & 1u;
    reg                = ((reg << 1) | in) & 0xFFFFFFu;
    if (top) reg ^= 0xB2B117u;
  }
  for (int r = 0; r < 24; ++r) bits.push_back((reg >> (23 - r)) & 1u);

  const auto           info = shm::info_positions(cons);
  std::vector<uint8_t> u(cons.g.N, 0);
  for (int k = 0; k < cons.K; ++k) u[info[k]] = bits[cons.pi[k]];
  const auto x = shm::polar_transform(u);
  const auto J = shm::subblock_pattern(cons.g.N);
  std::vector<uint8_t> e(kPbchE);
  for (int k = 0; k < kPbchE; ++k) e[k] = x[J[k % cons.g.N]];
  return e;
}

shm::Construction pbch_construction() {
  auto c     = shm::construct(kPbchA, kPbchE);
  c.crc_init = 0;
  return c;
}

void pbch_job(JobState& s, int cell_id, bool lmax64, int list_log, int ee_dis, int metric_limit) {
  s.cons    = pbch_construction();
  s.cell_id = cell_id;
  s.lmax64  = lmax64;
  s.pbch    = true;
  s.job.A   = kPbchA;
  for (auto& r : s.job.rnti) r = 0;
  s.job.rnti_en      = 1;
  s.job.list         = 1 << list_log;
  s.job.ee_dis       = ee_dis != 0;
  s.job.metric_limit = static_cast<uint16_t>(metric_limit);
}

// expected results, traces and SC decisions of a job whose LLRs are set
void finish_job(JobState& s) {
  s.channel     = shm::rate_recover(s.job.llr_bytes.data(), static_cast<int>(s.job.llr_bytes.size()), s.cons.g);
  s.expected    = shm::decode_recovered(s.channel, s.cons, s.job, false, &s.trace);
  s.valid_first = shm::decode_recovered(s.channel, s.cons, s.job, true);
  if (s.job.list == 1) {
    std::vector<uint8_t> frozen(s.cons.g.N);
    for (int i = 0; i < s.cons.g.N; ++i) frozen[i] = s.cons.role[i] != shm::kInfo;
    s.sc = shm::arikan_sc_fixed(s.channel, frozen);
  }
}

int store(JobState&& s) {
  const int id = g_next_id++;
  g_jobs[id]   = std::move(s);
  return id;
}

JobState* find(int id) {
  auto it = g_jobs.find(id);
  return it == g_jobs.end() ? nullptr : &it->second;
}

}  // namespace

// =============================================================================
// DPI entry points
// =============================================================================

extern "C" {

// returns the job id, or 0 when A and E do not form a job
int scl_job_create(int a, int e, int list_log, int rnti_en, int rnti01, int rnti23, int ee_dis,
                   int metric_limit, int kind, int snr_centi_db, int seed, int tx_idx) {
  JobState s;
  try {
    s.cons = shm::construct(a, e);
  } catch (const std::exception&) {
    return 0;
  }
  s.job.llr_bytes.assign(e, 0);
  s.job.A            = a;
  s.job.rnti[0]      = static_cast<uint16_t>(rnti01 & 0xFFFF);
  s.job.rnti[1]      = static_cast<uint16_t>((rnti01 >> 16) & 0xFFFF);
  s.job.rnti[2]      = static_cast<uint16_t>(rnti23 & 0xFFFF);
  s.job.rnti[3]      = static_cast<uint16_t>((rnti23 >> 16) & 0xFFFF);
  s.job.rnti_en      = static_cast<uint8_t>(rnti_en & 0xF);
  s.job.list         = 1 << list_log;
  s.job.ee_dis       = ee_dis != 0;
  s.job.metric_limit = static_cast<uint16_t>(metric_limit);

  make_frame(s, kind, snr_centi_db / 100.0, mix(static_cast<uint64_t>(seed) * 7919u + 17u), tx_idx);
  finish_job(s);
  return store(std::move(s));
}

// frame number index of a case file written by shm_model_test --rank-cases, 0 when absent
int scl_job_from_case(const char* path, int index, int ee_dis, int metric_limit) {
  std::ifstream in(path);
  std::string   line;
  int           seen = 0;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    if (seen++ != index) continue;

    std::istringstream ss(line);
    int                a, e, list, rnti;
    std::string        payload, hex;
    ss >> a >> e >> list >> rnti >> payload >> hex;
    if (!ss || static_cast<int>(hex.size()) != 2 * e || static_cast<int>(payload.size()) != a) return 0;

    JobState s;
    s.cons = shm::construct(a, e);
    s.job.llr_bytes.resize(e);
    for (int k = 0; k < e; ++k) s.job.llr_bytes[k] = static_cast<uint8_t>(std::stoi(hex.substr(2 * k, 2), nullptr, 16));
    s.payload.resize(a);
    for (int k = 0; k < a; ++k) s.payload[k] = static_cast<uint8_t>(payload[k] - '0');
    s.job.A            = a;
    s.job.rnti[0]      = static_cast<uint16_t>(rnti);
    s.job.rnti[1]      = s.job.rnti[2] = s.job.rnti[3] = 0;
    s.job.rnti_en      = 1;
    s.job.list         = list;
    s.job.ee_dis       = ee_dis != 0;
    s.job.metric_limit = static_cast<uint16_t>(metric_limit);
    finish_job(s);
    return store(std::move(s));
  }
  return 0;
}

// PBCH block with a random a-bar, noise-only when snr_centi_db is below -2000
int scl_pbch_create(int cell_id, int lmax64, int list_log, int ee_dis, int metric_limit, int snr_centi_db,
                    int seed) {
  JobState s;
  pbch_job(s, cell_id, lmax64 != 0, list_log, ee_dis, metric_limit);
  uint64_t st = mix(static_cast<uint64_t>(seed) * 104729u + 3u);
  s.payload   = random_bits(st, kPbchA);
  const auto code = snr_centi_db < -2000 ? random_bits(st, kPbchE) : pbch_encode(s.cons, s.payload, cell_id, lmax64 != 0);
  s.job.llr_bytes = shm::bpsk_awgn_llr(code, snr_centi_db < -2000 ? 0.0 : snr_centi_db / 100.0, mix(st), 1.0);
  if (snr_centi_db < -2000) s.payload.clear();
  finish_job(s);
  if (s.expected.hit) s.expected.payload = pbch_unscramble(s.expected.payload, cell_id, lmax64 != 0);
  return store(std::move(s));
}

// PBCH block of a case file written by gen_pbch_cases.py, 0 when absent or
// when the local encoder does not give the same code bits
int scl_pbch_from_case(const char* path, int index, int list_log) {
  std::ifstream in(path);
  std::string   line;
  int           seen = 0;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    if (seen++ != index) continue;

    std::istringstream ss(line);
    int                cell_id, lmax;
    std::string        a_bar, code;
    ss >> cell_id >> lmax >> a_bar >> code;
    if (!ss || a_bar.size() != kPbchA || code.size() != kPbchE) return 0;

    JobState s;
    pbch_job(s, cell_id, lmax == 64, list_log, 1, 0);
    s.payload.resize(kPbchA);
    for (int i = 0; i < kPbchA; ++i) s.payload[i] = static_cast<uint8_t>(a_bar[i] - '0');
    std::vector<uint8_t> bits(kPbchE);
    for (int e = 0; e < kPbchE; ++e) bits[e] = static_cast<uint8_t>(code[e] - '0');
    if (pbch_encode(s.cons, s.payload, cell_id, lmax == 64) != bits) return 0;

    s.job.llr_bytes.resize(kPbchE);
    for (int e = 0; e < kPbchE; ++e) s.job.llr_bytes[e] = static_cast<uint8_t>((bits[e] ? -12 : 12) & 0x3F);
    finish_job(s);
    if (s.expected.hit) s.expected.payload = pbch_unscramble(s.expected.payload, cell_id, lmax == 64);
    return store(std::move(s));
  }
  return 0;
}

// the same frame with other early-exit settings, 0 when the job is unknown
int scl_job_clone(int id, int ee_dis, int metric_limit) {
  auto* s = find(id);
  if (!s) return 0;
  JobState c;
  c.cons             = s->cons;
  c.job              = s->job;
  c.payload          = s->payload;
  c.cell_id          = s->cell_id;
  c.lmax64           = s->lmax64;
  c.pbch             = s->pbch;
  c.job.ee_dis       = ee_dis != 0;
  c.job.metric_limit = static_cast<uint16_t>(metric_limit);
  finish_job(c);
  if (c.pbch && c.expected.hit) c.expected.payload = pbch_unscramble(c.expected.payload, c.cell_id, c.lmax64);
  return store(std::move(c));
}

int scl_cell_id(int id) { auto* s = find(id); return s ? s->cell_id : -1; }
int scl_lmax64(int id) { auto* s = find(id); return s ? s->lmax64 : -1; }

// the transmitted a-bar, for PBCH case frames
int scl_tx_payload(int id, int i) {
  auto* s = find(id);
  return (s && i < static_cast<int>(s->payload.size())) ? s->payload[i] : -1;
}

// model sorts and, at list 1, the SC decisions
int scl_trace_count(int id) { auto* s = find(id); return s ? static_cast<int>(s->trace.size()) : -1; }
int scl_trace_bit(int id, int k) { auto* s = find(id); return s ? s->trace.at(k).bit : -1; }
int scl_trace_width(int id, int k) {
  auto* s = find(id);
  return s ? static_cast<int>(s->trace.at(k).parent.size()) : -1;
}
int scl_trace_parent(int id, int k, int r) { auto* s = find(id); return s ? s->trace.at(k).parent.at(r) : -1; }
int scl_trace_value(int id, int k, int r) { auto* s = find(id); return s ? s->trace.at(k).value.at(r) : -1; }
int scl_trace_smallest(int id, int k) {
  auto* s = find(id);
  return s ? static_cast<int>(s->trace.at(k).smallest) : -1;
}
int scl_trace_all_failed(int id, int k) { auto* s = find(id); return s ? s->trace.at(k).all_failed : -1; }

// limit at bit index i of the job, the single metric limit at every bit
int scl_limit_at(int id, int) {
  auto* s = find(id);
  return s ? static_cast<int>(s->job.metric_limit) : -1;
}
int scl_sc_decision(int id, int i) {
  auto* s = find(id);
  return (s && i < static_cast<int>(s->sc.size())) ? s->sc[i] : -1;
}

void scl_job_release(int id) { g_jobs.erase(id); }

int scl_a(int id) { auto* s = find(id); return s ? s->job.A : -1; }
int scl_e(int id) { auto* s = find(id); return s ? static_cast<int>(s->job.llr_bytes.size()) : -1; }
int scl_list(int id) { auto* s = find(id); return s ? s->job.list : -1; }
int scl_rnti(int id, int t) { auto* s = find(id); return s ? s->job.rnti[t & 3] : -1; }

int scl_n_log(int id) { auto* s = find(id); return s ? s->cons.g.n_log : -1; }
int scl_mode(int id) {
  auto* s = find(id);
  if (!s) return -1;
  return s->cons.g.mode == shm::RmMode::Repeat ? 0 : s->cons.g.mode == shm::RmMode::Puncture ? 1 : 2;
}
int scl_k(int id) { auto* s = find(id); return s ? s->cons.K : -1; }
int scl_crc_init(int id) { auto* s = find(id); return s ? static_cast<int>(s->cons.crc_init) : -1; }
int scl_role(int id, int i) { auto* s = find(id); return s ? s->cons.role.at(i) : -1; }
int scl_pi(int id, int k) { auto* s = find(id); return (s && k < s->cons.K) ? s->cons.pi[k] : 0; }
int scl_llr(int id, int i) { auto* s = find(id); return s ? s->channel.at(i) : 0; }

int scl_exp_hit(int id) { auto* s = find(id); return s ? s->expected.hit : -1; }
int scl_exp_early(int id) { auto* s = find(id); return s ? s->expected.early_exit : -1; }
int scl_exp_rnti_idx(int id) { auto* s = find(id); return s ? s->expected.rnti_idx : -1; }
int scl_exp_metric(int id) { auto* s = find(id); return s ? s->expected.metric : -1; }
int scl_exp_stop_bit(int id) { auto* s = find(id); return s ? s->expected.stop_bit : -1; }
int scl_exp_payload(int id, int i) { auto* s = find(id); return s ? s->expected.payload.at(i) : -1; }

// result under validity-first ranking, for classifying mismatches
int scl_alt_hit(int id) { auto* s = find(id); return s ? s->valid_first.hit : -1; }
int scl_alt_metric(int id) { auto* s = find(id); return s ? s->valid_first.metric : -1; }
int scl_alt_payload(int id, int i) { auto* s = find(id); return s ? s->valid_first.payload.at(i) : -1; }

// the hit is the transmitted DCI
int scl_exp_correct(int id) {
  auto* s = find(id);
  return (s && s->expected.hit && s->expected.payload == s->payload) ? 1 : 0;
}

int scl_alt_correct(int id) {
  auto* s = find(id);
  return (s && s->valid_first.hit && s->valid_first.payload == s->payload) ? 1 : 0;
}

int scl_llr_byte(int id, int e) { auto* s = find(id); return s ? s->job.llr_bytes.at(e) : 0; }

}
