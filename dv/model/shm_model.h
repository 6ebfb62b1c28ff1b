// =============================================================================
// shm_model.h
// Polar construction, decoders and channel generators
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace shm {

// =============================================================================
// Constants
// =============================================================================

constexpr int kNLogMaxDecode = 9;
constexpr int kLlrMax        = 127;
constexpr int kInLlrMax      = 31;
constexpr int kCrcBits       = 24;
constexpr int kPadMin        = 12;
constexpr int kRntis         = 4;
constexpr int kAMax          = 140;
constexpr int kKMaxIl        = 164;

enum Role : uint8_t { kFrozen = 0, kInfo = 1, kKnownZero = 2 };

// =============================================================================
// Construction and rate recovery
// =============================================================================

enum class RmMode { Repeat, Puncture, Shorten };

struct Geometry {
  int    n_log;
  int    N;
  RmMode mode;
};

Geometry geometry(int K, int E, int n_log_max = kNLogMaxDecode);

struct Construction {
  Geometry             g;
  int                  A, A_pad, K;
  std::vector<uint8_t> role;      // N entries, Role
  std::vector<int>     pi;        // K entries, c'_k = c_pi[k]
  uint32_t             crc_init;  // bit r: contribution of the 24 leading ones to p_r
};

Construction construct(int A, int E);

// input byte to LLR: bits 5:0 two's complement, -32 read as -31
int llr_in(uint8_t byte);

// N channel LLRs in code-bit order
std::vector<int8_t> rate_recover(const uint8_t* llr_bytes, int E, const Geometry& g);

// sub-block interleaver pattern J(n) for length N
std::vector<int> subblock_pattern(int N);

// information positions in increasing index order (roles 1 and 2)
std::vector<int> info_positions(const Construction& c);

// =============================================================================
// Fixed-point list decoder
// =============================================================================

struct DecodeJob {
  std::vector<uint8_t> llr_bytes;  // E bytes
  int                  A;
  uint16_t             rnti[kRntis];
  uint8_t              rnti_en;
  int                  list;
  bool                 ee_dis;
  uint16_t             metric_limit;
  bool                 fast_dis   = false;  // decode by the bitwise rule
  int                  start_list = 0;      // list of the first attempt, 0 for none
};

// One attempt of a job. The first test at which the early-exit rule holds is
// tracked also when EE_DIS lets the attempt run on.
struct Attempt {
  int  list       = 0;
  bool early_exit = false;
  int  stop_bit   = 0;
  int  sorts      = 0;
  int  checked    = 0;      // paths past the last information bit and within the limit, failed or not
  bool all_failed = false;  // every path failed at the first test at which early exit holds
  bool over_limit = false;  // m above the metric limit at that test
};

struct DecodeResult {
  bool                 hit;
  int                  rnti_idx;
  std::vector<uint8_t> payload;     // A bits, a_i
  uint16_t             metric;      // absolute metric of the selected path, or of the best path on a miss
  bool                 early_exit;
  std::vector<uint8_t> u;           // N decisions of the selected or best path
  int                  stop_bit;    // u index after which the decode ended, N - 1 when it ran to the end
  int                  nodes[5] = {};  // nodes decoded whole, by node type
  int                  sorts    = 0;   // sorts at information bits and node splits
  int                  list     = 0;   // list size of the attempt that produced the result
  std::vector<Attempt> attempts;       // one, or two when the first was retried
};

// With a start list below the list size, the job is decoded first at the
// start list. That attempt is retried once at the list size when, at the
// first test at which early exit holds, every path has failed and m is not
// above the metric limit. The result is that of the last attempt.
DecodeResult decode(const DecodeJob& job);

// One sort at an information bit, or one split of a node decoded whole: the
// survivors in rank order, which become path slots 0, 1, ... of the next step.
// A split gives the node's first leaf as bit and 0 for keep, 1 for flip as
// value. The last split of a node gives smallest and all_failed after the
// node's bits are applied to the CRC state, as the early-exit test sees them.
struct SortRecord {
  int                  bit;         // u index, first leaf of a node
  int                  last;        // last u index of the sort or of the node
  std::vector<int>     parent;      // parent slot per rank
  std::vector<uint8_t> value;       // bit value, or keep 0 and flip 1, per rank
  uint32_t             smallest;    // smallest survivor metric, failed paths included
  bool                 all_failed;  // no survivor has an RNTI left
};

// Same decoder on rate-recovered channel LLRs, as an engine slot holds them.
// valid_first ranks unfailed candidates ahead of failed ones, where the
// specification ranks both alike. It only serves to classify mismatches.
// When trace is given, every sort is appended to it; the result is unchanged.
// A retried job appends the sorts of both attempts, attempts[0].sorts of them
// first.
DecodeResult decode_recovered(const std::vector<int8_t>& channel, const Construction& c,
                              const DecodeJob& job, bool valid_first = false,
                              std::vector<SortRecord>* trace = nullptr);

// =============================================================================
// Nodes decoded whole
// =============================================================================

// node types, as shm_node_e
enum NodeType : int { kNodeNone = 0, kNodeRate0 = 1, kNodeRep = 2, kNodeRate1 = 3, kNodeSpc = 4 };

constexpr int kNodeLog = 4;  // largest node decoded whole, 16 leaves

// Type of the node of 2^stage leaves starting at leaf index << stage, stage 1
// to 9, from its roles alone with known-zero taken as frozen.
int node_type(const Construction& c, int stage, int index);

// The 15 node types of role row `row` (leaves 16 row to 16 row + 15), node j at
// bits 3j + 2 to 3j: j 0 to 7 the pairs, 8 to 11 the nodes of four, 12 and 13
// the nodes of eight, 14 the node of sixteen.
uint64_t node_row(const Construction& c, int row);

// A path as it enters a node decoded whole
struct NodePath {
  std::vector<int> llr;     // the node's M LLRs, M = 2 to 16
  uint32_t         metric;
  uint8_t          mask;    // RNTI mask, ranks alike unless valid_first
};

// A path as it leaves the node
struct NodeSurvivor {
  int                  ancestor;  // index of the entering path it descends from
  std::vector<uint8_t> x;         // node value
  uint32_t             metric;
};

// number of splits of a node of M leaves at list L
int node_splits(int type, int M, int list);

// The steps of one node, survivors in slot order. Every split is appended to
// trace with bit = first; smallest and all_failed use the entering masks.
std::vector<NodeSurvivor> decode_node(int type, const std::vector<NodePath>& paths, int list, int first = 0,
                                      std::vector<SortRecord>* trace = nullptr, bool valid_first = false);

// =============================================================================
// Encoder and channels
// =============================================================================

// 24 parity bits p_0..p_23 of CRC24C over 24 ones followed by a', RNTI applied
std::vector<uint8_t> crc24c_dci(const std::vector<uint8_t>& a_pad, uint16_t rnti);

// c = a' followed by the masked parity bits, K entries
std::vector<uint8_t> dci_bits(const std::vector<uint8_t>& a, uint16_t rnti);

// x = u F^{xn}, no bit reversal
std::vector<uint8_t> polar_transform(const std::vector<uint8_t>& u);

std::vector<uint8_t> encode_dci(const std::vector<uint8_t>& a, uint16_t rnti, int E);

// channel LLRs 2y / sigma^2 of BPSK at Es/N0 = snr_db
std::vector<double> bpsk_awgn(const std::vector<uint8_t>& bits, double snr_db, uint64_t seed);

// the same draws as 6-bit LLR bytes, round(scale * LLR) clipped to [-31, 31], positive favours 0
std::vector<uint8_t> bpsk_awgn_llr(const std::vector<uint8_t>& bits, double snr_db, uint64_t seed,
                                   double scale);

// LLR bytes of a noise-only candidate, the channel's noise alone with nothing sent,
// round(scale * 2n / sigma^2) clipped to [-31, 31] with n of variance sigma^2 = 1 / (2 Es/N0)
std::vector<uint8_t> noise_llr(int e, double snr_db, uint64_t seed, double scale);

// erased 0, else +/-31
std::vector<uint8_t> bec_llr(const std::vector<uint8_t>& bits, double erasure_p, uint64_t seed);

// =============================================================================
// Floating-point references
// =============================================================================

struct FloatResult {
  bool                 hit;
  int                  rnti_idx;
  std::vector<uint8_t> payload;  // A bits
  std::vector<uint8_t> c;        // K decoded bits of the selected path, deinterleaved
  std::vector<uint8_t> u;        // N decisions of the selected path
};

// CRC-aided list decoder on double LLRs (code-bit order), list 1, 2, 4 or 8.
// exact selects the exact f and log-domain penalties, otherwise min-sum and |l|.
// Paths are ranked by metric, and the CRC is checked on the final list only.
FloatResult decode_float(const std::vector<double>& channel, const Construction& c,
                         const uint16_t rnti[kRntis], uint8_t rnti_en, int list, bool exact);

// SC decision function with the likelihood-ratio recursion, decide 0 when LR >= 1.
// frozen[i] != 0 forces u_i = 0. Channel LLRs in code-bit order.
std::vector<uint8_t> arikan_sc(const std::vector<double>& channel, const std::vector<uint8_t>& frozen);

// same recursion with the min-sum f and saturated 8-bit g of the fixed-point rules
std::vector<uint8_t> arikan_sc_fixed(const std::vector<int8_t>& channel,
                                     const std::vector<uint8_t>& frozen);

// fixed-point leaf LLR of every u_i given the true u_0..u_(i-1)
std::vector<int> genie_llr_fixed(const std::vector<int8_t>& channel, const std::vector<uint8_t>& u);

// u of a DCI as transmitted, N entries
std::vector<uint8_t> dci_u(const Construction& c, const std::vector<uint8_t>& a, uint16_t rnti);

// erasure-channel Bhattacharyya parameters Z_i per u index, tree of x = u F^{xn}
std::vector<double> bhattacharyya_bec(int n_log, double erasure_p);

}  // namespace shm
