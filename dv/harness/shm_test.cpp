// =============================================================================
// shm_test.cpp
// Test registry and stimulus helpers
// =============================================================================

#include "shm_test.h"

#include <cstdio>

namespace shm_tb {

std::vector<TestEntry>& registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

void report_figure(const std::string& name, double value, const std::string& target, bool met) {
  std::printf("  FIGURE %-44s %10.1f  target %-12s %s\n", name.c_str(), value, target.c_str(),
              met ? "met" : "MISS");
}

// =============================================================================
// Stimulus
// =============================================================================

std::vector<uint8_t> random_bits(Rng& rng, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.below(2));
  return bits;
}

std::vector<uint8_t> clean_llrs(const std::vector<uint8_t>& coded) {
  std::vector<uint8_t> llrs(coded.size());
  for (size_t i = 0; i < coded.size(); i++) llrs[i] = coded[i] ? 0x21 : 0x1F;
  return llrs;
}

SetBuilder::SetBuilder(Bench& bench, Layout& layout, Rng& rng)
    : bench_(bench), layout_(layout), rng_(rng), demod_(bench.mem) {
  desc.cookie     = static_cast<uint32_t>(rng.next());
  desc.list_code  = 3;
  desc.rnti_en    = 1;
  desc.rnti[0]    = static_cast<uint16_t>(rng.next());
  desc.size_a[0]  = 40;
}

int SetBuilder::add_llrs(const std::vector<uint8_t>& llrs, uint8_t mask, int offset) {
  if (offset < 0) offset = static_cast<int>(rng_.below(16));
  const uint32_t addr = layout_.llrs.take(static_cast<uint32_t>(llrs.size()) + 16, 16, offset);
  demod_.write(addr, llrs, rng_.next() | 1);
  return add_at(addr, static_cast<int>(llrs.size()), mask);
}

int SetBuilder::add_at(uint32_t llr_addr, int e, uint8_t mask) {
  shm::Candidate cand;
  cand.llr_addr = llr_addr;
  cand.e        = static_cast<uint16_t>(e);
  cand.mask     = mask;
  cands.push_back(cand);
  last_llr_addr = llr_addr;
  return static_cast<int>(cands.size()) - 1;
}

int SetBuilder::add_dci(int size, int rnti_idx, int e, double snr_db, uint8_t mask) {
  const int  a       = desc.size_a[size];
  const auto payload = random_bits(rng_, a);
  const auto coded   = shm::encode_dci(payload, desc.rnti[rnti_idx], e);
  const auto llrs    = snr_db > 90 ? clean_llrs(coded) : demod_.awgn(coded, snr_db, rng_.next(), 2.0);
  const int  cand    = add_llrs(llrs, mask);
  hidden.push_back({cand, size, rnti_idx, payload});
  return cand;
}

int SetBuilder::add_noise(int e, uint8_t mask) {
  return add_llrs(demod_.noise(e, rng_.next()), mask);
}

shm::SearchDesc SetBuilder::finish(uint16_t hit_cap) {
  desc.cand_count = static_cast<int>(cands.size());
  desc.cand_addr  = layout_.tables.take(shm::kCandBytes * static_cast<uint32_t>(cands.size() + 1));
  for (size_t c = 0; c < cands.size(); c++) {
    const auto raw = cands[c].bytes();
    bench_.mem.write_block(desc.cand_addr + shm::kCandBytes * static_cast<uint32_t>(c), raw.data(), raw.size());
  }
  desc.hit_cap  = hit_cap;
  desc.hit_addr = layout_.hits.take(shm::kHitBytes * (hit_cap + 4u));
  return desc;
}

// =============================================================================
// Set-up and runs
// =============================================================================

void standard_setup(Bench& bench, Software& sw, int ring_log, int cpl_log, const int prio[4]) {
  RingPlan plan[shm::kRings];
  for (int r = 0; r < shm::kRings; r++) {
    plan[r].base     = kRingArea + 0x10000u * r;
    plan[r].size_log = ring_log;
    plan[r].prio     = prio ? prio[r] : 0;
  }
  (void)bench;
  sw.configure(plan, kCplArea, cpl_log);
}

shm::JobOutcome run_set(Bench& bench, Software& sw, const shm::SearchDesc& desc, uint64_t max_cycles) {
  (void)bench;
  sw.post_search(desc);
  sw.run_until_done(max_cycles);
  return sw.done_jobs.back();
}

void check_hidden_found(Bench& bench, const shm::JobOutcome& outcome,
                        const std::vector<HiddenDci>& hidden) {
  for (const auto& dci : hidden) {
    bool found = false;
    for (const auto& hit : outcome.hits) {
      if (hit.cand == dci.cand && hit.size_idx == dci.size && hit.rnti_idx == dci.rnti_idx &&
          hit.payload == dci.payload)
        found = true;
    }
    if (!found) {
      bench.fail("hidden DCI not found by the model",
                 "candidate " + std::to_string(dci.cand) + " size " + std::to_string(dci.size),
                 "hit with RNTI index " + std::to_string(dci.rnti_idx), "no matching hit");
    }
  }
}

}  // namespace shm_tb
