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
  shm::Construction    cons;
  shm::DecodeJob       job;
  std::vector<int8_t>  channel;
  std::vector<uint8_t> payload;  // transmitted, empty for noise
  shm::DecodeResult    expected;
  shm::DecodeResult    valid_first;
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
  s.expected    = shm::decode_recovered(s.channel, s.cons, s.job);
  s.valid_first = shm::decode_recovered(s.channel, s.cons, s.job, true);

  const int id = g_next_id++;
  g_jobs[id]   = std::move(s);
  return id;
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
    s.channel          = shm::rate_recover(s.job.llr_bytes.data(), e, s.cons.g);
    s.expected         = shm::decode_recovered(s.channel, s.cons, s.job);
    s.valid_first      = shm::decode_recovered(s.channel, s.cons, s.job, true);

    const int id = g_next_id++;
    g_jobs[id]   = std::move(s);
    return id;
  }
  return 0;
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
