// =============================================================================
// shm_tests_fast.cpp
// Fast decoding against the model, both rules
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "shm_pbch.h"
#include "shm_test.h"

namespace shm_tb {

namespace {

constexpr int kPbchRing = 1;

const char* const kNodeNames[5] = {"none", "rate-0", "repetition", "rate-1", "SPC"};

// =============================================================================
// Tallies from the model
// =============================================================================

struct RuleTally {
  int decoded[2]  = {0, 0};   // by FAST_DIS
  int hits[2]     = {0, 0};
  int nodes[5]    = {};       // nodes decoded whole under the fast rule
  int split_jobs  = 0;        // fast jobs with a node other than rate-0

  void add(const shm::JobOutcome& outcome, bool fast_dis) {
    for (const auto& job : outcome.jobs) {
      if (!job.decoded) continue;
      decoded[fast_dis]++;
      hits[fast_dis] += job.result.hit;
      if (fast_dis) continue;
      for (int t = 0; t < 5; t++) nodes[t] += job.result.nodes[t];
      const int splits = job.result.nodes[shm::kNodeRep] + job.result.nodes[shm::kNodeRate1] +
                         job.result.nodes[shm::kNodeSpc];
      split_jobs += splits > 0;
    }
  }

  void print() const {
    std::printf("  model: %d decodes by the fast rule (%d hits), %d by the bitwise rule (%d hits)\n", decoded[0],
                hits[0], decoded[1], hits[1]);
    std::printf("  model: nodes decoded whole:");
    for (int t = 1; t < 5; t++) std::printf(" %s %d", kNodeNames[t], nodes[t]);
    std::printf(", %d decodes with a split node\n", split_jobs);
  }
};

const shm::JobOutcome* outcome_of(const Software& sw, uint8_t type, uint32_t cookie) {
  for (auto it = sw.done_jobs.rbegin(); it != sw.done_jobs.rend(); ++it)
    if (it->type == type && it->cpl.cookie == cookie) return &*it;
  return nullptr;
}

// Node type that decodes leaf `leaf` whole at list `list`, kNodeNone when the
// leaf is decided on its own. The walk stops at the largest such node.
int whole_node(const shm::Construction& cons, int leaf, int list) {
  for (int stage = shm::kNodeLog; stage >= 1; stage--) {
    const int type = shm::node_type(cons, stage, leaf >> stage);
    if (type == shm::kNodeRate0 || (list >= 2 && type != shm::kNodeNone)) return type;
  }
  return shm::kNodeNone;
}

// u index that carries bit c_r
int leaf_of(const shm::Construction& cons, int r) {
  const auto positions = shm::info_positions(cons);
  for (int k = 0; k < cons.K; k++)
    if (cons.pi[k] == r) return positions[k];
  return -1;
}

bool hit_at(const shm::JobOutcome& outcome, int cand, int size, const std::vector<uint8_t>* payload = nullptr,
            int rnti_idx = -1) {
  for (const auto& hit : outcome.hits) {
    if (hit.cand != cand || hit.size_idx != size) continue;
    if (payload && hit.payload != *payload) continue;
    if (rnti_idx >= 0 && hit.rnti_idx != rnti_idx) continue;
    return true;
  }
  return false;
}

// =============================================================================
// Random stimulus
// =============================================================================

// A DCI at full input scale with some signs wrong. The node LLRs then reach
// the saturation of g, where the metrics and survivors of the two rules part.
int add_full_scale_dci(SetBuilder& set, Rng& rng, int size, int rnti_idx, int e, int flip_pct, uint8_t mask) {
  const auto coded = shm::encode_dci(random_bits(rng, set.desc.size_a[size]), set.desc.rnti[rnti_idx], e);
  std::vector<uint8_t> llrs(e);
  for (int i = 0; i < e; i++) {
    const int magnitude = 24 + static_cast<int>(rng.below(8));
    llrs[i] = static_cast<uint8_t>(((coded[i] ^ rng.percent(flip_pct)) ? -magnitude : magnitude) & 0x3F);
  }
  return set.add_llrs(llrs, mask);
}

// A search set of random sizes, RNTIs, list size, early exit and limit, with
// FAST_DIS set on `bitwise_pct` percent of the sets.
shm::SearchDesc mixed_set(Bench& bench, Layout& layout, Rng& rng, int bitwise_pct, bool twin) {
  static const uint8_t kSizes[9] = {6, 11, 12, 20, 40, 57, 64, 100, 140};
  const shm::EePoint&  p2        = ee_point("p2");
  const shm::EePoint&  p3        = ee_point("p3");

  SetBuilder set(bench, layout, rng);
  const int sizes = 1 + static_cast<int>(rng.below(4));
  for (int s = 0; s < 4; s++) set.desc.size_a[s] = s < sizes ? kSizes[rng.below(9)] : 0;
  set_rntis(set.desc, rng, 1 + static_cast<int>(rng.below(4)));
  if (set.desc.rnti_en > 1 && rng.below(3) == 0)
    set.desc.rnti[1] = set.desc.rnti[0] ^ static_cast<uint16_t>(1u << rng.below(16));
  set.desc.list_code = twin ? 3 : static_cast<int>(rng.below(4));
  set.desc.ee_dis    = rng.below(4) == 0;
  set.desc.fast_dis  = rng.percent(bitwise_pct);
  const uint16_t limits[4] = {0, kMetricLimit, point_limit(p2, set.desc.fast_dis), 1500};
  set.desc.metric_limit    = twin ? 0 : limits[rng.below(4)];

  std::vector<int> enabled;
  for (int t = 0; t < 4; t++)
    if ((set.desc.rnti_en >> t) & 1) enabled.push_back(t);
  const int levels[4] = {108, 216, 432, 864};
  const int count     = 4 + static_cast<int>(rng.below(9));
  for (int c = 0; c < count; c++) {
    const int     size = static_cast<int>(rng.below(sizes));
    const int     k    = std::max<int>(set.desc.size_a[size], 12) + 24;
    int           e    = levels[rng.below(4)];
    if (e < k) e = 432;
    const uint8_t mask = static_cast<uint8_t>(rng.below(16) | (1u << size));
    const int     rnti = enabled[rng.below(static_cast<uint32_t>(enabled.size()))];
    const int kind = twin && c < 3 ? 0 : static_cast<int>(rng.below(twin ? 3 : 7));
    switch (kind) {
      case 0: add_full_scale_dci(set, rng, size, rnti, 512, 8 + rng.below(5), mask); break;
      case 1: set.add_dci_at(size, rnti, 864, p2, mask); break;
      case 2: set.add_noise_at(864, p2, mask); break;
      case 3: set.add_dci(size, rnti, e, -2.0 + rng.below(9), mask); break;
      case 4: set.add_dci(size, rnti, e, 99.0, mask); break;
      case 5: set.add_noise_at(e, p3, mask); break;
      default: set.add_noise(e, mask); break;
    }
  }
  return set.finish(static_cast<uint16_t>(2 + rng.below(15)));
}

shm::PbchDesc mixed_pbch(Bench& bench, Layout& layout, Rng& rng, int bitwise_pct) {
  const int     lmaxes[3] = {4, 8, 64};
  shm::PbchDesc desc;
  desc.cookie       = static_cast<uint32_t>(rng.next());
  desc.n_id         = static_cast<uint16_t>(rng.below(shm::kPbchCellMax + 1));
  desc.lmax         = static_cast<uint8_t>(lmaxes[rng.below(3)]);
  desc.list_code    = static_cast<int>(rng.below(4));
  desc.ee_dis       = rng.below(4) == 0;
  desc.fast_dis     = rng.percent(bitwise_pct);
  const uint16_t limits[3] = {0, static_cast<uint16_t>(rng.range(100, 2000)),
                              point_limit(ee_point("p2"), desc.fast_dis)};
  desc.metric_limit = limits[rng.below(3)];
  desc.llr_addr     = layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
  desc.result_addr  = layout.hits.take(2 * shm::kPbchBytes);

  auto a_bar = random_bits(rng, shm::kPbchA);
  if (desc.lmax != 64) a_bar[30] = a_bar[31] = 0;
  const auto coded = shm::pbch_encode(a_bar, desc.n_id, desc.lmax);
  Demod      demod(bench.mem);
  std::vector<uint8_t> llrs;
  switch (rng.below(3)) {
    case 0: llrs = demod.awgn(coded, -4.0, rng.next(), 4.0); break;
    case 1: llrs = demod.awgn(coded, -9.0 + rng.below(4), rng.next(), 8.0); break;
    default: llrs = demod.noise(shm::kPbchE, rng.next()); break;
  }
  demod.write(desc.llr_addr, llrs, rng.next() | 1);
  return desc;
}

}  // namespace

// =============================================================================
// Both rules mixed on search sets and PBCH
// =============================================================================

// Random sets and PBCH blocks under random backpressure, a random share of
// them with FAST_DIS set. The first set of each batch is posted again with
// FAST_DIS inverted, and the model must tell some of these pairs apart, or
// FAST_DIS would go unchecked.
SHM_TEST(fast_mixed, 12000000) {
  Rng rng(bench.seed + 8000);
  bench.mem.cfg = AxiMemConfig{60, 60, 60, 60, 70, 2, 60, 20, true, 32};
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 5);
  Layout layout;

  const int bitwise_pct = rng.range(20, 60);
  std::printf("  FAST_DIS set on %d%% of the descriptors\n", bitwise_pct);

  RuleTally tally;
  std::vector<std::pair<uint32_t, uint32_t>> twins;
  std::vector<std::pair<uint32_t, bool>>     sets, blocks;
  for (int batch = 0; batch < 3; batch++) {
    for (int s = 0; s < 3; s++) {
      const shm::SearchDesc desc = mixed_set(bench, layout, rng, bitwise_pct, s == 0);
      sw.post_search(desc, false);
      sets.push_back({desc.cookie, desc.fast_dis});
      if (s != 0) continue;
      shm::SearchDesc other = desc;
      other.cookie          = desc.cookie ^ 0x80000000u;
      other.fast_dis        = !desc.fast_dis;
      other.hit_addr        = layout.hits.take(shm::kHitBytes * (desc.hit_cap + 4u));
      sw.post_search(other, false);
      sets.push_back({other.cookie, other.fast_dis});
      twins.push_back({desc.cookie, other.cookie});
    }
    for (int b = 0; b < 4; b++) {
      const shm::PbchDesc desc = mixed_pbch(bench, layout, rng, bitwise_pct);
      sw.post(kPbchRing, desc.bytes(), false);
      blocks.push_back({desc.cookie, desc.fast_dis});
    }
    sw.doorbell(0);
    sw.doorbell(kPbchRing);
    sw.run_until_done(4000000, 64);
  }

  for (const auto& [cookie, fast_dis] : sets)
    if (const auto* outcome = outcome_of(sw, shm::kDescSearch, cookie)) tally.add(*outcome, fast_dis);
  for (const auto& [cookie, fast_dis] : blocks)
    if (const auto* outcome = outcome_of(sw, shm::kDescPbch, cookie)) tally.add(*outcome, fast_dis);
  tally.print();

  int apart = 0;
  for (const auto& [first, second] : twins) {
    const auto* a = outcome_of(sw, shm::kDescSearch, first);
    const auto* b = outcome_of(sw, shm::kDescSearch, second);
    if (!a || !b) continue;
    bool same = a->hits.size() == b->hits.size();
    for (size_t h = 0; same && h < a->hits.size(); h++) same = a->hits[h].bytes() == b->hits[h].bytes();
    apart += !same;
  }
  std::printf("  model: %d of %zu sets decoded by both rules give different hit records\n", apart, twins.size());

  if (!tally.decoded[0] || !tally.decoded[1])
    bench.fail("stimulus", "random share of FAST_DIS", "decodes by both rules",
               std::to_string(tally.decoded[0]) + " fast, " + std::to_string(tally.decoded[1]) + " bitwise");
  for (int t = 1; t < 5; t++)
    if (!tally.nodes[t])
      bench.fail("stimulus", "fast decodes of the mixed sets", std::string("a ") + kNodeNames[t] + " node",
                 "none in the model");
  if (!apart)
    bench.fail("stimulus", "sets decoded by both rules", "hit records that differ between the rules",
               "identical records, so FAST_DIS is not observed");
  sw.check_end();
}

// =============================================================================
// DCI sizes 11 and 8 on one candidate
// =============================================================================

// Both sizes pad to A' 12, so K and the frozen set are equal, while the
// known-zero bits and the node types differ. Every candidate tries every size,
// so that jobs of the two sizes alternate on equal E. An 11-bit DCI with a
// non-zero bit among a8 to a10 must be found at size 11 in either size order
// and never at size 8. An 8-bit DCI is found at size 8, and at size 11 only
// as itself with a8 to a10 zero, which is an 11-bit DCI of equal bits c.
SHM_TEST(fast_f1, 6000000) {
  Rng rng(bench.seed + 8100);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;

  const std::vector<std::vector<uint8_t>> orders = {{11, 8}, {8, 11}, {8, 12, 1, 11}};
  const int lists[3] = {0, 1, 3};
  int sets = 0, noisy_found = 0, noisy = 0;
  for (const auto& order : orders) {
    const int used   = static_cast<int>(order.size());
    const int size11 = static_cast<int>(std::find(order.begin(), order.end(), 11) - order.begin());
    const int size8  = static_cast<int>(std::find(order.begin(), order.end(), 8) - order.begin());
    for (int fast_dis = 0; fast_dis < 2; fast_dis++) {
      for (int list_code : lists) {
        SetBuilder set(bench, layout, rng);
        for (int s = 0; s < 4; s++) set.desc.size_a[s] = s < used ? order[s] : 0;
        set_rntis(set.desc, rng, 2);
        set.desc.list_code = list_code;
        set.desc.fast_dis  = fast_dis;
        const uint8_t mask = static_cast<uint8_t>((1u << used) - 1);

        struct Dci {
          int                  cand;
          int                  size;
          bool                 clean;
          int                  rnti_idx;
          std::vector<uint8_t> payload;
        };
        std::vector<Dci> dcis;
        for (int round = 0; round < 2; round++) {
          for (int size : {size11, size8}) {
            const int  rnti_idx = static_cast<int>(rng.below(2));
            const bool clean    = round == 0;
            auto       payload  = random_bits(rng, set.desc.size_a[size]);
            if (size == size11) payload[8 + rng.below(3)] = 1;
            const auto coded = shm::encode_dci(payload, set.desc.rnti[rnti_idx], 108);
            const auto llrs  = clean ? clean_llrs(coded) : Demod(bench.mem).awgn(coded, 3.0, rng.next(), 2.0);
            dcis.push_back({set.add_llrs(llrs, mask), size, clean, rnti_idx, payload});
          }
          set.add_noise(108, mask);
        }
        const auto outcome = run_set(bench, sw, set.finish(32));
        sets++;

        const std::string where = std::string(fast_dis ? "bitwise" : "fast") + " rule, list " +
                                  std::to_string(1 << list_code) + ", sizes";
        std::string stimulus = where;
        for (int s = 0; s < used; s++) stimulus += " " + std::to_string(order[s]);
        for (const auto& dci : dcis) {
          const std::string what = stimulus + ", candidate " + std::to_string(dci.cand) + " hiding an " +
                                   std::to_string(set.desc.size_a[dci.size]) + "-bit DCI";
          if (!dci.clean) {
            noisy++;
            noisy_found += hit_at(outcome, dci.cand, dci.size, &dci.payload, dci.rnti_idx);
          } else if (!hit_at(outcome, dci.cand, dci.size, &dci.payload, dci.rnti_idx)) {
            bench.fail("noiseless DCI at its own size", what, "a hit with its payload and RNTI", "none in the model");
          }
          if (dci.size == size11 && hit_at(outcome, dci.cand, size8))
            bench.fail("11-bit DCI reported at size 8", what, "no hit at size 8", "a hit in the model");
          if (dci.size == size8 && dci.clean) {
            auto extended = dci.payload;
            extended.resize(11, 0);
            for (const auto& hit : outcome.hits)
              if (hit.cand == dci.cand && hit.size_idx == size11 && hit.payload != extended)
                bench.fail("8-bit DCI reported at size 11", what, "its own bits with a8 to a10 zero, or no hit",
                           hit.str());
          }
        }
      }
    }
  }
  std::printf("  %d sets, %d of %d DCIs at 3 dB found at their own size\n", sets, noisy_found, noisy);
  sw.check_end();
}

// =============================================================================
// Construction reuse across sizes of equal A'
// =============================================================================

namespace {

// Whether the job's record would change if it were decoded with the
// construction of size `other_a`, which has the same K, E and N. A
// construction store keyed without A would do that.
bool other_size_differs(const Bench& bench, const shm::SearchDesc& desc, const shm::ExpandedJob& job, int other_a) {
  shm::DecodeJob decode;
  decode.llr_bytes.resize(job.e);
  bench.mem.read_block(job.llr_addr, decode.llr_bytes.data(), decode.llr_bytes.size());
  decode.A = other_a;
  for (int t = 0; t < shm::kRntis; t++) decode.rnti[t] = desc.rnti[t];
  decode.rnti_en      = desc.rnti_en;
  decode.list         = 1 << desc.list_code;
  decode.ee_dis       = desc.ee_dis;
  decode.metric_limit = desc.metric_limit;
  decode.fast_dis     = desc.fast_dis;

  const shm::Construction  other   = shm::construct(other_a, job.e);
  const auto               channel = shm::rate_recover(decode.llr_bytes.data(), job.e, other.g);
  const shm::DecodeResult  wrong   = shm::decode_recovered(channel, other, decode);
  const shm::DecodeResult& right   = job.result;
  if (wrong.hit != right.hit) return true;
  if (!right.hit) return false;
  if (wrong.rnti_idx != right.rnti_idx || wrong.metric != right.metric) return true;
  const size_t shared = std::min(wrong.payload.size(), right.payload.size());
  if (!std::equal(right.payload.begin(), right.payload.begin() + shared, wrong.payload.begin())) return true;
  return std::any_of(wrong.payload.begin() + shared, wrong.payload.end(), [](uint8_t bit) { return bit != 0; });
}

// an 11-bit DCI carries a 1 among a8 to a10, so that it differs from every 8-bit DCI
std::vector<uint8_t> reuse_payload(Rng& rng, int a) {
  auto payload = random_bits(rng, a);
  if (a == 11) payload[8 + rng.below(3)] = 1;
  return payload;
}

}  // namespace

// Sizes 11 and 8 on every candidate, so that jobs of equal K, E and N but
// different A follow each other. Candidates at E 108 come back after E 216
// and E 432, whose sizes fill and overturn the four store entries. The model
// must show that a construction reused across A would change some record in
// each direction, or the test cannot see the fault.
SHM_TEST(fast_reuse_f1, 8000000) {
  Rng rng(bench.seed + 8300);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;

  const std::vector<std::vector<int>> orders = {{11, 8}, {8, 11}};
  int sets = 0, jobs = 0, exposed[2] = {0, 0};   // by A of the job: 11, then 8
  for (int fast_dis = 0; fast_dis < 2; fast_dis++) {
    for (const auto& order : orders) {
      for (int hidden_a : {11, 8}) {
        SetBuilder set(bench, layout, rng);
        set.desc.size_a[0] = static_cast<uint8_t>(order[0]);
        set.desc.size_a[1] = static_cast<uint8_t>(order[1]);
        set_rntis(set.desc, rng, 2);
        set.desc.list_code = (sets % 2) ? 1 : 3;
        set.desc.fast_dis  = fast_dis;
        const int hidden   = order[0] == hidden_a ? 0 : 1;
        const int other    = 1 - hidden;
        Demod     demod(bench.mem);

        // a DCI of size index `size` at E, noiseless when snr_db is above 90
        auto add = [&](int size, int e, double snr_db) {
          const int  rnti_idx = static_cast<int>(rng.below(2));
          const auto payload  = reuse_payload(rng, set.desc.size_a[size]);
          const auto coded    = shm::encode_dci(payload, set.desc.rnti[rnti_idx], e);
          const auto llrs     = snr_db > 90 ? clean_llrs(coded) : demod.awgn(coded, snr_db, rng.next(), 2.0);
          const int  cand     = set.add_llrs(llrs, 0x3);
          if (snr_db > 90) set.hidden.push_back({cand, size, rnti_idx, payload});
        };

        add(hidden, 108, 99.0);
        add(hidden, 108, 3.0 + rng.below(3));
        add(hidden, 108, 3.0 + rng.below(3));
        set.add_noise(108, 0x3);
        add(other, 108, 4.0);
        add(hidden, 216, 99.0);
        set.add_noise(216, 0x3);
        set.add_noise(432, 0x3);
        add(hidden, 432, 4.0);
        add(hidden, 108, 99.0);
        add(hidden, 108, 3.0 + rng.below(3));
        set.add_noise(108, 0x3);
        add(other, 108, 99.0);

        const auto outcome = run_set(bench, sw, set.finish(40));
        check_hidden_found(bench, outcome, set.hidden);
        sets++;
        for (const auto& job : outcome.jobs) {
          if (!job.decoded) continue;
          jobs++;
          const int other_a = job.a == 11 ? 8 : 11;
          exposed[job.a == 11 ? 0 : 1] += other_size_differs(bench, set.desc, job, other_a);
        }
      }
    }
  }

  // the PBCH construction has the K, E and N of a DCI of A 32 at E 864, but no leading ones in its CRC
  SetBuilder set(bench, layout, rng);
  set.desc.size_a[0] = 32;
  set_rntis(set.desc, rng, 1);
  for (int c = 0; c < 6; c++) {
    if (c % 2) set.add_noise(864, 0x1);
    else set.add_dci(0, 0, 864, c == 2 ? 2.0 : 99.0, 0x1);
  }
  set.hidden.erase(set.hidden.begin() + 1);
  const shm::SearchDesc desc = set.finish(8);
  if (shm::construct(32, 864).K != 56 || shm::construct(32, 864).g.N != 512)
    bench.fail("stimulus", "DCI of A 32 at E 864", "K 56 and N 512 as PBCH", "another geometry");
  for (int p = 0; p < 3; p++) {
    shm::PbchDesc block;
    block.cookie      = static_cast<uint32_t>(rng.next());
    block.n_id        = static_cast<uint16_t>(rng.below(shm::kPbchCellMax + 1));
    block.llr_addr    = layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
    block.result_addr = layout.hits.take(2 * shm::kPbchBytes);
    auto a_bar        = random_bits(rng, shm::kPbchA);
    a_bar[30] = a_bar[31] = 0;
    Demod(bench.mem).write(block.llr_addr, clean_llrs(shm::pbch_encode(a_bar, block.n_id, block.lmax)),
                           rng.next() | 1);
    sw.post(kPbchRing, block.bytes(), false);
  }
  sw.post_search(desc, false);
  sw.doorbell(kPbchRing);
  sw.doorbell(0);
  sw.run_until_done(2000000, 32);
  if (const auto* outcome = outcome_of(sw, shm::kDescSearch, desc.cookie)) check_hidden_found(bench, *outcome, set.hidden);

  std::printf("  %d sets, %d decodes of A 11 and 8; the model changes %d records of A 11 under the A 8"
              " construction and %d of A 8 under the A 11 construction\n",
              sets, jobs, exposed[0], exposed[1]);
  if (!exposed[0] || !exposed[1])
    bench.fail("stimulus", "sizes 11 and 8 at equal E", "records that a construction of the other A changes",
               std::to_string(exposed[0]) + " of A 11, " + std::to_string(exposed[1]) + " of A 8");
  sw.check_end();
}

// =============================================================================
// Corner cases and invariants by the fast rule
// =============================================================================

namespace {

// Repetition combining at saturation and all-maximum LLRs at every list size,
// with early exit off so that every normalization is reached.
void corner_saturation(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  int decodes = 0;
  for (int list_code = 0; list_code < 4; list_code++) {
    SetBuilder set(bench, layout, rng);
    set.desc.size_a[0] = 140;
    set.desc.size_a[1] = 40;
    set.desc.list_code = list_code;
    set.desc.ee_dis    = true;
    set.desc.fast_dis  = false;

    // large LLRs of mixed sign, so the order of saturating additions matters
    for (int e : {8192, 4096, 2000}) {
      const auto coded = shm::encode_dci(random_bits(rng, 140), set.desc.rnti[0], e);
      std::vector<uint8_t> llrs(e);
      for (int i = 0; i < e; i++) {
        const int value = 20 + static_cast<int>(rng.below(12));
        llrs[i]         = static_cast<uint8_t>(((coded[i] ^ rng.percent(30)) ? -value : value) & 0x3F);
      }
      set.add_llrs(llrs, 0x3);
    }

    // All-maximum LLRs at E = N 512 for A 40 and saturated by repetition at 8,192.
    for (int e : {512, 8192})
      for (int value : {31, -31, -32}) set.add_llrs(std::vector<uint8_t>(e, static_cast<uint8_t>(value & 0x3F)), 0x2);

    // codewords at full magnitude, clean and with a quarter of the signs wrong
    for (int e : {512, 8192}) {
      set.add_dci(1, 0, e, 99.0, 0x2);
      const auto coded = shm::encode_dci(random_bits(rng, 40), set.desc.rnti[0], e);
      auto       llrs  = clean_llrs(coded);
      for (auto& llr : llrs)
        if (rng.percent(25)) llr = llr == 0x1F ? 0x20 : 0x1F;
      set.add_llrs(llrs, 0x2);
    }
    const auto outcome = run_set(bench, sw, set.finish(24));
    check_hidden_found(bench, outcome, set.hidden);
    decodes += outcome.decoded;
  }
  std::printf("  saturation: %d decodes at every list size\n", decodes);
}

// Two RNTIs that differ exactly in parity bits carried inside nodes decoded
// whole, so that the RNTI masks split only when the node's bits are applied.
void corner_rnti_split(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  struct Geometry {
    int a, e;
  };
  const Geometry geometries[5] = {{40, 108}, {40, 216}, {64, 432}, {100, 216}, {140, 432}};
  int            cases = 0, types[5] = {};
  for (int list_code = 1; list_code < 4; list_code++) {
    for (const auto& geometry : geometries) {
      const shm::Construction cons = shm::construct(geometry.a, geometry.e);
      std::vector<int>        inside;
      for (int j = 0; j < 16; j++) {
        const int type = whole_node(cons, leaf_of(cons, cons.A_pad + 8 + j), 1 << list_code);
        if (type != shm::kNodeNone && type != shm::kNodeRate0) inside.push_back(j);
      }
      if (inside.empty()) continue;
      const int j = inside[rng.below(static_cast<uint32_t>(inside.size()))];
      types[whole_node(cons, leaf_of(cons, cons.A_pad + 8 + j), 1 << list_code)]++;

      SetBuilder set(bench, layout, rng);
      set.desc.size_a[0] = static_cast<uint8_t>(geometry.a);
      set.desc.list_code = list_code;
      set.desc.fast_dis  = false;
      set.desc.rnti_en   = 0x3;
      set.desc.rnti[1]   = set.desc.rnti[0] ^ static_cast<uint16_t>(1u << (15 - j));
      for (int rnti_idx = 0; rnti_idx < 2; rnti_idx++) {
        set.add_dci(0, rnti_idx, geometry.e, 99.0, 0x1);
        set.add_dci(0, rnti_idx, geometry.e, 2.0, 0x1);
        set.hidden.pop_back();
      }
      set.add_noise(geometry.e, 0x1);
      const auto outcome = run_set(bench, sw, set.finish(8));
      check_hidden_found(bench, outcome, set.hidden);
      cases++;
    }
  }
  std::printf("  RNTI split: %d sets, the differing parity bit in a repetition node %d, rate-1 %d, SPC %d\n",
              cases, types[shm::kNodeRep], types[shm::kNodeRate1], types[shm::kNodeSpc]);
  if (!cases)
    bench.fail("stimulus", "RNTIs differing on a parity bit", "a parity bit inside a split node", "none found");
}

// A noise-only candidate whose every path fails beside a hit, at lists 2 and 4
void corner_kill_beside_hit(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  for (int list_code : {1, 2}) {
    uint32_t busy_before[2] = {};
    for (int e = 0; e < bench.engines; e++) busy_before[e] = bench.rd(reg::eng(e, reg::kEngBusy));

    SetBuilder set(bench, layout, rng);
    set.desc.list_code = list_code;
    set.desc.fast_dis  = false;
    set.add_noise(864, 0x1);
    set.add_dci(0, 0, 864, 99.0, 0x1);
    const auto outcome = run_set(bench, sw, set.finish(2));

    const std::string where = "list " + std::to_string(1 << list_code);
    if (outcome.jobs.size() != 2 || !outcome.jobs[0].result.early_exit || outcome.jobs[0].result.hit ||
        !outcome.jobs[1].result.hit)
      bench.fail("stimulus", where, "an early exit with every path failed and a hit", "other results in the model");
    if (bench.engines == 2)
      for (int e = 0; e < 2; e++)
        if (bench.rd(reg::eng(e, reg::kEngBusy)) == busy_before[e])
          bench.fail("both engines decoding", where, "ENG_BUSY advanced on both", "engine " + std::to_string(e) + " idle");
  }
}

// Noiseless round trips at every list size across the switch between
// puncturing and shortening and at K near E, where rate-1 and SPC nodes abound.
void corner_round_trips(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  const uint8_t sizes[4] = {12, 40, 76, 140};
  int           modes[3] = {0, 0, 0};
  for (int list_code = 0; list_code < 4; list_code++) {
    SetBuilder set(bench, layout, rng);
    for (int s = 0; s < 4; s++) set.desc.size_a[s] = sizes[s];
    set_rntis(set.desc, rng, 2);
    set.desc.list_code = list_code;
    set.desc.fast_dis  = false;
    for (int s = 0; s < 4; s++) {
      const int k        = sizes[s] + 24;
      const int switch_e = (16 * k) / 7;
      for (int e : {switch_e - 1, switch_e, switch_e + 1, k, k + 1, k + 3}) {
        modes[static_cast<int>(shm::geometry(k, e).mode)]++;
        set.add_dci(s, static_cast<int>(rng.below(2)), e, 99.0, static_cast<uint8_t>(1u << s));
      }
    }
    const auto outcome = run_set(bench, sw, set.finish(32));
    check_hidden_found(bench, outcome, set.hidden);
  }
  std::printf("  round trips: repetition %d, puncturing %d, shortening %d candidates\n", modes[0], modes[1],
              modes[2]);
  if (!modes[1] || !modes[2])
    bench.fail("rate-matching mode coverage", "switch points and K near E", "puncturing and shortening",
               "a mode missing");
}

// List-1 decisions against the SC decision function, with zero LLRs, inputs
// at full scale and sums saturated by repetition among the frames.
void corner_list1_sc(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  const uint8_t sizes[4] = {12, 40, 64, 100};
  int           frames = 0, hits = 0, zeros = 0, saturated = 0;
  for (int round = 0; round < 2; round++) {
    SetBuilder set(bench, layout, rng);
    for (int s = 0; s < 4; s++) set.desc.size_a[s] = sizes[s];
    set_rntis(set.desc, rng, 2);
    set.desc.list_code = 0;
    set.desc.ee_dis    = true;
    set.desc.fast_dis  = false;
    Demod demod(bench.mem);
    for (int c = 0; c < 12; c++) {
      const int size    = static_cast<int>(rng.below(4));
      const int k       = sizes[size] + 24;
      const int e       = c % 3 == 2 ? 1024 + static_cast<int>(rng.below(3000)) : k + static_cast<int>(rng.below(500));
      const auto coded  = shm::encode_dci(random_bits(rng, sizes[size]), set.desc.rnti[rng.below(2)], e);
      auto       llrs   = demod.awgn(coded, -2.0 + rng.below(6), rng.next(), 2.0);
      const int  zero   = static_cast<int>(rng.below(40));
      const int  full   = static_cast<int>(rng.below(40));
      for (int i = 0; i < e; i++) {
        if (rng.percent(zero)) llrs[i] = 0;
        else if (rng.percent(full)) llrs[i] = (coded[i] ^ rng.percent(15)) ? (rng.below(2) ? 0x20 : 0x21) : 0x1F;
      }
      set.add_llrs(llrs, static_cast<uint8_t>(1u << size));
    }
    for (int value : {0, 31, -32}) set.add_llrs(std::vector<uint8_t>(300, static_cast<uint8_t>(value & 0x3F)), 0xF);
    const auto outcome = run_set(bench, sw, set.finish(48));

    for (const auto& job : outcome.jobs) {
      if (!job.decoded) continue;
      std::vector<uint8_t> llrs(job.e);
      bench.mem.read_block(job.llr_addr, llrs.data(), llrs.size());
      const shm::Construction cons    = shm::construct(job.a, job.e);
      const auto              channel = shm::rate_recover(llrs.data(), job.e, cons.g);
      zeros += static_cast<int>(std::count(channel.begin(), channel.end(), 0));
      saturated += static_cast<int>(std::count_if(channel.begin(), channel.end(),
                                                   [](int8_t v) { return v == 127 || v == -127; }));

      const ScPrediction sc = sc_predict(llrs, job.a, set.desc.rnti, set.desc.rnti_en);
      frames++;
      hits += sc.hit;
      const std::string stimulus = "candidate " + std::to_string(job.cand) + " A " + std::to_string(job.a) +
                                   " E " + std::to_string(job.e);
      if (job.result.u != sc.u)
        bench.fail("list-1 decisions against the SC decision function", stimulus, "the SC decisions",
                   "other decisions in the model");
      const bool agree = sc.hit == job.result.hit &&
                         (!sc.hit || (sc.rnti_idx == job.result.rnti_idx && sc.payload == job.result.payload));
      if (!agree)
        bench.fail("list-1 result against the SC decision function", stimulus,
                   std::string("SC ") + (sc.hit ? "hit" : "miss"), std::string("model ") + (job.result.hit ? "hit" : "miss"));
    }
  }
  std::printf("  list 1: %d frames, %d SC hits, %d zero and %d saturated channel LLRs\n", frames, hits, zeros,
              saturated);
  if (!zeros || !saturated)
    bench.fail("stimulus", "list-1 frames", "zero and saturated channel LLRs", "one kind missing");
}

// erasure channel at list 1 against the Bhattacharyya bound
void corner_erasure(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  const int e     = 128;
  double    bound = 0;
  const int a     = erasure_size(e, &bound);
  if (!a) {
    bench.fail("erasure bound", "N = E = 128", "an A with the bound below 1", "none");
    return;
  }
  SetBuilder set(bench, layout, rng);
  set.desc.size_a[0] = static_cast<uint8_t>(a);
  set.desc.list_code = 0;
  set.desc.fast_dis  = false;
  Demod demod(bench.mem);
  for (int c = 0; c < 48; c++) {
    const auto payload = random_bits(rng, a);
    set.add_llrs(demod.erasure(shm::encode_dci(payload, set.desc.rnti[0], e), 0.5, rng.next()), 1);
    set.hidden.push_back({c, 0, 0, payload});
  }
  const auto outcome = run_set(bench, sw, set.finish(56));
  int        errors  = 0;
  for (const auto& dci : set.hidden) errors += !hit_at(outcome, dci.cand, 0, &dci.payload);
  const double bler = static_cast<double>(errors) / static_cast<double>(set.hidden.size());
  std::printf("  erasure: N %d A %d, block error %.4f over %zu frames, bound %.4f\n", e, a, bler,
              set.hidden.size(), bound);
  if (!(bler < bound))
    bench.fail("erasure block error", "BEC 0.5, list 1, fast rule, N = E = 128, A " + std::to_string(a),
               "below " + std::to_string(bound), std::to_string(bler));
}

// Short and long decodes of both rules on three rings with the maintenance
// ring between them, under backpressure. Software checks that every
// descriptor completes once and each ring in order.
void corner_ring_order(Bench& bench, Software& sw, Layout& layout, Rng& rng) {
  const shm::EePoint& p3 = ee_point("p3");
  bench.mem.cfg          = AxiMemConfig{50, 50, 50, 50, 60, 2, 80, 20, true, 16};
  for (int round = 0; round < 3; round++) {
    for (int d = 0; d < 10; d++) {
      switch (rng.below(4)) {
        case 0: {
          SetBuilder set(bench, layout, rng);
          set.desc.fast_dis     = rng.below(3) == 0;
          set.desc.metric_limit = point_limit(p3, set.desc.fast_dis);
          for (int c = 0; c < 3; c++) set.add_noise_at(108 << rng.below(3), p3, 0x1);
          if (rng.below(2)) set.add_dci(0, 0, 432, 99.0, 0x1);
          sw.post_search(set.finish(4), false);
          break;
        }
        case 1: {
          shm::PbchDesc desc;
          desc.cookie      = static_cast<uint32_t>(rng.next());
          desc.n_id        = static_cast<uint16_t>(rng.below(shm::kPbchCellMax + 1));
          desc.list_code   = static_cast<int>(rng.below(4));
          desc.fast_dis    = rng.below(3) == 0;
          desc.llr_addr    = layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
          desc.result_addr = layout.hits.take(2 * shm::kPbchBytes);
          Demod(bench.mem).write(desc.llr_addr, Demod(bench.mem).noise(shm::kPbchE, rng.next()), rng.next() | 1);
          sw.post(kPbchRing, desc.bytes(), false);
          break;
        }
        default:
          sw.post(3, shm::simple_desc(rng.below(2) ? shm::kDescNop : shm::kDescFence, static_cast<uint32_t>(d)),
                  false);
          break;
      }
      if (sw.outstanding() >= 6 || d == 9) {
        for (int r = 0; r < shm::kRings; r++)
          if (sw.rung[r] != sw.prod[r]) sw.doorbell(r);
        sw.run_until_done(2000000, 32);
      }
    }
  }
  bench.mem.cfg = AxiMemConfig{};
}

}  // namespace

SHM_TEST(fast_corners, 30000000) {
  Rng rng(bench.seed + 8200);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 3, 4);
  Layout layout;

  corner_saturation(bench, sw, layout, rng);
  corner_rnti_split(bench, sw, layout, rng);
  corner_kill_beside_hit(bench, sw, layout, rng);
  corner_round_trips(bench, sw, layout, rng);
  corner_list1_sc(bench, sw, layout, rng);
  corner_erasure(bench, sw, layout, rng);
  corner_ring_order(bench, sw, layout, rng);
  sw.check_end();
}

}  // namespace shm_tb
