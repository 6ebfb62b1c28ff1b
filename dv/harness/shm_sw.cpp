// =============================================================================
// shm_sw.cpp
// Driver software, demodulator and modulator models
// =============================================================================

#include "shm_sw.h"

#include <algorithm>
#include <cstdio>

#include "shm_model.h"
#include "shm_pbch.h"

namespace shm_tb {

// =============================================================================
// Demodulator and modulator
// =============================================================================

void Demod::write(uint32_t addr, const std::vector<uint8_t>& llrs, uint64_t seed) {
  Rng rng(seed ^ 0x5EED5EEDull);
  for (size_t i = 0; i < llrs.size(); i++) {
    uint8_t byte = llrs[i] & 0x3F;
    if (seed) byte |= static_cast<uint8_t>(rng.below(4) << 6);
    mem_.write8(addr + static_cast<uint32_t>(i), byte);
  }
}

std::vector<uint8_t> Demod::awgn(const std::vector<uint8_t>& coded, double snr_db, uint64_t seed,
                                 double scale) const {
  return shm::bpsk_awgn_llr(coded, snr_db, seed, scale);
}

std::vector<uint8_t> Demod::erasure(const std::vector<uint8_t>& coded, double p, uint64_t seed) const {
  return shm::bec_llr(coded, p, seed);
}

std::vector<uint8_t> Demod::noise(int e, uint64_t seed) const {
  return shm::noise_llr(e, 0.0, seed, 4.0);
}

std::vector<uint8_t> Modulator::read(uint32_t addr, int e) const {
  std::vector<uint8_t> bits(e);
  for (int i = 0; i < e; i++) bits[i] = (mem_.read8(addr + i / 8) >> (i % 8)) & 1;
  return bits;
}

// =============================================================================
// Set-up
// =============================================================================

Software::Software(Bench& bench) : model(bench), bench_(bench) {}

Software::~Software() {
  if (records_checked)
    std::printf("  %d completion records and %d hit records compared with the model\n", records_checked,
                hits_checked);
}

void Software::configure(const RingPlan plan[shm::kRings], uint32_t cpl_base_, int cpl_log_,
                         bool enable_block) {
  cpl_base = cpl_base_;
  cpl_log  = cpl_log_;
  // base and size writes are ignored while a ring is enabled
  bench_.wr(reg::kCplCtrl, 0);
  for (int r = 0; r < shm::kRings; r++) bench_.wr(reg::ring(r, reg::kRingCtrl), 0);
  bench_.wr(reg::kCplBase, cpl_base);
  bench_.wr(reg::kCplSize, cpl_log);
  cpl_cons = static_cast<uint16_t>(bench_.rd(reg::kCplProd));
  bench_.wr(reg::kCplCons, cpl_cons);
  bench_.wr(reg::kCplCtrl, 1);
  for (int r = 0; r < shm::kRings; r++) {
    rings[r] = plan[r];
    bench_.wr(reg::ring(r, reg::kRingBase), plan[r].base);
    bench_.wr(reg::ring(r, reg::kRingSize), plan[r].size_log);
    prod[r]      = static_cast<uint16_t>(bench_.rd(reg::ring(r, reg::kRingCons)));
    completed[r] = prod[r];
    rung[r]      = prod[r];
    bench_.wr(reg::ring(r, reg::kRingProd), prod[r]);
    bench_.wr(reg::ring(r, reg::kRingCtrl), (plan[r].enable ? 1u : 0u) | (uint32_t(plan[r].prio & 3) << 4));
  }
  for (int e = 0; e < bench_.engines; e++) {
    engine_jobs_base[e]  = bench_.rd(reg::eng(e, reg::kEngJobs));
    engine_early_base[e] = bench_.rd(reg::eng(e, reg::kEngEarly));
  }
  b_done_base_ = bench_.mem.b_done[3];
  writes_base_ = bench_.mem.writes.size();
  reads_base_  = bench_.mem.reads.size();
  if (enable_block) bench_.wr(reg::kCtrl, 1);
}

uint16_t Software::post(int ring, const std::array<uint8_t, shm::kDescBytes>& desc, bool ring_bell) {
  const uint16_t index = prod[ring];
  const uint32_t addr  = rings[ring].base + shm::kDescBytes * (index & ((1u << rings[ring].size_log) - 1));
  bench_.mem.write_block(addr, desc.data(), desc.size());

  Pending job;
  job.desc_addr = addr;
  job.outcome   = model.run(ring, index, addr);
  job.post_cycle = bench_.cycle;
  if (job.outcome.type == shm::kDescPbch && !job.outcome.data.empty()) {
    bench_.mem.fill(job.outcome.data_addr, 0xA5, shm::kPbchBytes);
    result_regions_.push_back({job.outcome.data_addr, job.outcome.data_addr + shm::kPbchBytes});
  }
  if (job.outcome.type == shm::kDescUci && !job.outcome.data.empty()) {
    const uint32_t end = job.outcome.data_addr + static_cast<uint32_t>(job.outcome.data.size());
    coded_regions_.push_back({job.outcome.data_addr & ~15u, (end + 15u) & ~15u});
  }
  if (job.outcome.type == shm::kDescSearch && !job.outcome.desc_err &&
      job.outcome.cpl.status != shm::kStParamErr) {
    const uint32_t records = job.outcome.hit_cap + 2u;
    bench_.mem.fill(job.outcome.hit_addr, 0xA5, shm::kHitBytes * (records > 80 ? 80 : records));
    hit_regions_.push_back({job.outcome.hit_addr, job.outcome.hit_addr + shm::kHitBytes * job.outcome.hit_cap});
    const shm::SearchDesc set = shm::SearchDesc::parse(desc.data());
    table_regions_.push_back({set.cand_addr, set.cand_addr + shm::kCandBytes * set.cand_count});
  }
  if (job.outcome.type == shm::kDescFence && ring == 3 && !job.outcome.desc_err) {
    job.fence = true;
    for (int r = 0; r < 3; r++) job.fence_prod[r] = rung[r];
  }
  expected_decoded += job.outcome.decoded;
  expected_early += job.outcome.early;
  for (const auto& expanded : job.outcome.jobs) llr_errors += expanded.llr_err;
  pending_[ring].push_back(job);

  prod[ring]++;
  if (ring_bell) doorbell(ring);
  return index;
}

uint16_t Software::post_search(const shm::SearchDesc& desc, bool ring_bell) {
  return post(0, desc.bytes(), ring_bell);
}

void Software::doorbell(int ring) {
  bench_.wr(reg::ring(ring, reg::kRingProd), prod[ring]);
  rung[ring] = prod[ring];
}

bool Software::done() const {
  for (const auto& queue : pending_)
    if (!queue.empty()) return false;
  return true;
}

int Software::outstanding() const {
  int count = 0;
  for (const auto& queue : pending_) count += static_cast<int>(queue.size());
  return count;
}

// =============================================================================
// Completion checks
// =============================================================================

void Software::check_hits(const Pending& job, uint32_t rec_addr) {
  const auto& out = job.outcome;
  std::string stimulus = "search set cookie " + hex32(out.cpl.cookie) + " hit buffer " + hex32(out.hit_addr);

  for (size_t h = 0; h < out.hits.size(); h++) {
    if (!out.hit_write_ok[h]) continue;
    const uint32_t addr     = out.hit_addr + shm::kHitBytes * static_cast<uint32_t>(h);
    const auto     expected = out.hits[h].bytes();
    hits_checked++;
    uint8_t        seen[shm::kHitBytes];
    bench_.mem.read_block(addr, seen, sizeof seen);
    if (std::equal(expected.begin(), expected.end(), seen)) continue;
    std::string e_text = out.hits[h].str() + " bytes", s_text = "bytes";
    char byte[4];
    for (int i = 0; i < shm::kHitBytes; i++) {
      std::snprintf(byte, sizeof byte, " %02x", expected[i]);
      e_text += byte;
      std::snprintf(byte, sizeof byte, " %02x", seen[i]);
      s_text += byte;
    }
    bench_.fail("hit record " + std::to_string(h), stimulus, e_text, s_text);
  }

  // nothing written past the last expected record
  const uint32_t records = out.hit_cap + 2u > 80 ? 80 : out.hit_cap + 2u;
  for (uint32_t h = static_cast<uint32_t>(out.hits.size()); h < records; h++) {
    for (int i = 0; i < shm::kHitBytes; i++) {
      const uint8_t value = bench_.mem.read8(out.hit_addr + shm::kHitBytes * h + i);
      if (value != 0xA5) {
        bench_.fail("hit buffer written past the expected records", stimulus,
                    std::to_string(out.hits.size()) + " records", "record " + std::to_string(h) + " written");
        h = records;
        break;
      }
    }
  }

  // every hit write answered before the completion record was sent
  uint64_t cpl_aw = 0;
  for (auto it = bench_.mem.writes.rbegin(); it != bench_.mem.writes.rend(); ++it) {
    if (it->addr == rec_addr) {
      cpl_aw = it->aw_cycle;
      break;
    }
  }
  const uint32_t lo = out.hit_addr;
  const uint32_t hi = out.hit_addr + shm::kHitBytes * (out.hit_cap + 2u);
  for (const auto& write : bench_.mem.writes) {
    if (write.addr < lo || write.addr >= hi || write.aw_cycle >= cpl_aw) continue;
    if (write.b_cycle == 0 || write.b_cycle >= cpl_aw) {
      bench_.fail("completion before hit write response", stimulus,
                  "hit write at " + hex32(write.addr) + " answered before cycle " + std::to_string(cpl_aw),
                  write.b_cycle ? "answered at " + std::to_string(write.b_cycle) : "not answered");
      break;
    }
  }
}

void Software::check_record(const shm::CplRecord& rec, uint32_t rec_addr) {
  const int ring = rec.ring;
  if (pending_[ring].empty()) {
    bench_.fail("unexpected completion", "", "no open job on ring " + std::to_string(ring), rec.str());
    return;
  }
  Pending job = pending_[ring].front();
  pending_[ring].pop_front();

  shm::CplRecord expected = job.outcome.cpl;
  expected.phase          = shm::cpl_phase(cpl_cons, cpl_log);
  if (job.abortable && check_aborted(job, expected, rec, rec_addr)) {
    completed[ring]++;
    done_jobs.push_back(job.outcome);
    return;
  }
  const auto e_bytes      = expected.bytes();
  const auto s_bytes      = rec.bytes();
  uint8_t    raw[shm::kCplBytes];
  bench_.mem.read_block(rec_addr, raw, sizeof raw);
  const bool equal = std::equal(e_bytes.begin(), e_bytes.end(), raw);
  records_checked++;
  (void)s_bytes;
  if (!equal) {
    char stimulus[128];
    std::snprintf(stimulus, sizeof stimulus, "ring %d descriptor %u type 0x%02x at %s", ring,
                  job.outcome.cpl.index, job.outcome.type, hex32(job.desc_addr).c_str());
    bench_.fail("completion record " + std::to_string(cpl_total), stimulus, expected.str(), rec.str());
  }

  if (job.fence) {
    for (int r = 0; r < 3; r++) {
      if (static_cast<int16_t>(completed[r] - job.fence_prod[r]) < 0) {
        bench_.fail("FENCE completed early", "FENCE on ring 3 index " + std::to_string(rec.index),
                    "ring " + std::to_string(r) + " completed to " + std::to_string(job.fence_prod[r]),
                    "completed to " + std::to_string(completed[r]));
      }
    }
  }
  const bool searched = ring == 0 && job.outcome.type == shm::kDescSearch && !job.outcome.desc_err &&
                        job.outcome.cpl.status != shm::kStParamErr;
  if (searched && equal) check_hits(job, rec_addr);
  if (job.outcome.type == shm::kDescPbch && equal && expected.status == shm::kStOk) {
    uint8_t result[shm::kPbchBytes];
    bench_.mem.read_block(job.outcome.data_addr, result, sizeof result);
    if (!std::equal(job.outcome.data.begin(), job.outcome.data.end(), result)) {
      bench_.fail("PBCH result record", "PBCH descriptor " + std::to_string(rec.index) + " result at " +
                  hex32(job.outcome.data_addr),
                  shm::PbchRecord::parse(job.outcome.data.data()).str(), shm::PbchRecord::parse(result).str());
    }
  }

  if (job.outcome.desc_err && auto_restart) {
    const uint32_t stat = bench_.rd(reg::ring(ring, reg::kRingStat));
    bench_.check_eq("RING_STAT.STOPPED after DESC_ERR", 1, stat & 1, "descriptor read error on ring " + std::to_string(ring));
    bench_.wr(reg::ring(ring, reg::kRingStat), 1);
  }
  completed[ring]++;
  done_jobs.push_back(job.outcome);
}

// =============================================================================
// Ring abort
// =============================================================================

void Software::abort_started(int ring, uint64_t cycle) {
  for (auto& job : pending_[ring]) {
    if (job.abortable || static_cast<int16_t>(job.outcome.cpl.index - rung[ring]) >= 0) continue;
    job.abortable   = true;
    job.abort_cycle = cycle;
  }
}

// Returns true when the record was handled here: ABORTED, or refused by the abort rules.
bool Software::check_aborted(const Pending& job, const shm::CplRecord& expected, const shm::CplRecord& rec,
                             uint32_t rec_addr) {
  uint64_t cpl_aw = 0;
  for (auto it = bench_.mem.writes.rbegin(); it != bench_.mem.writes.rend(); ++it) {
    if (it->id == 3 && it->addr == rec_addr) {
      cpl_aw = it->aw_cycle;
      break;
    }
  }
  bool requested = false;
  for (size_t i = reads_base_; i < bench_.mem.reads.size(); i++) {
    const ReadLog& read = bench_.mem.reads[i];
    const uint32_t lo   = read.addr & ~15u;
    requested |= read.id == 0 && read.ar_cycle >= job.post_cycle && read.ar_cycle < job.abort_cycle &&
                 job.desc_addr >= lo && job.desc_addr < lo + 16u * read.beats;
  }

  char stimulus[160];
  std::snprintf(stimulus, sizeof stimulus, "ring %d descriptor %u type 0x%02x, ABORT at cycle %llu, read %s",
                expected.ring, expected.index, job.outcome.type, static_cast<unsigned long long>(job.abort_cycle),
                requested ? "requested" : "not requested");
  const std::string why = shm::check_abort_record(expected, rec, requested, cpl_aw < job.abort_cycle);
  if (!why.empty()) {
    bench_.fail("completion record under abort: " + why, stimulus, expected.str(), rec.str());
    return true;
  }
  if (rec.status != shm::kStAborted) return false;
  records_checked++;
  aborted_records++;

  // data written before the abort is the model's
  const auto& out = job.outcome;
  uint32_t    lo = 0, hi = 0;
  if (out.type == shm::kDescSearch && !out.desc_err && out.cpl.status != shm::kStParamErr) {
    lo = out.hit_addr;
    hi = out.hit_addr + shm::kHitBytes * (out.hit_cap + 2u);
    const uint32_t records = out.hit_cap + 2u > 80 ? 80 : out.hit_cap + 2u;
    for (uint32_t h = 0; h < records; h++) {
      uint8_t seen[shm::kHitBytes];
      bench_.mem.read_block(out.hit_addr + shm::kHitBytes * h, seen, sizeof seen);
      if (std::all_of(seen, seen + shm::kHitBytes, [](uint8_t b) { return b == 0xA5; })) continue;
      if (h < out.hits.size() && !out.hit_write_ok[h]) continue;
      if (h < out.hits.size() && std::equal(seen, seen + shm::kHitBytes, out.hits[h].bytes().begin())) continue;
      bench_.fail("hit record of an aborted set", stimulus,
                  h < out.hits.size() ? out.hits[h].str() + " or untouched" : "untouched",
                  "record " + std::to_string(h) + " differs");
      break;
    }
  } else if (!out.data.empty()) {
    lo = out.data_addr;
    hi = out.data_addr + static_cast<uint32_t>(out.data.size());
    if (out.type == shm::kDescPbch) {
      uint8_t seen[shm::kPbchBytes];
      bench_.mem.read_block(lo, seen, sizeof seen);
      const bool untouched = std::all_of(seen, seen + shm::kPbchBytes, [](uint8_t b) { return b == 0xA5; });
      if (!untouched && !std::equal(out.data.begin(), out.data.end(), seen))
        bench_.fail("PBCH result of an aborted job", stimulus, "untouched or the model's record",
                    shm::PbchRecord::parse(seen).str());
    }
  }
  if (hi > lo) aborted_jobs_.push_back({lo, hi, cpl_aw, stimulus});
  return true;
}

int Software::service() {
  const uint16_t prod_now = static_cast<uint16_t>(bench_.rd(reg::kCplProd));
  const uint16_t fresh    = static_cast<uint16_t>(prod_now - cpl_cons);
  if (fresh == 0) return 0;
  if (fresh > (1u << cpl_log)) {
    bench_.fail("CPL_PROD ahead of the ring", "", "at most " + std::to_string(1u << cpl_log) + " new",
                std::to_string(fresh) + " new");
  }
  if (bench_.mem.b_done[3] - b_done_base_ < cpl_total + fresh) {
    bench_.fail("CPL_PROD before the record's write response", "", std::to_string(bench_.mem.b_done[3] - b_done_base_) +
                " responses", "CPL_PROD implies " + std::to_string(cpl_total + fresh));
  }
  for (uint16_t i = 0; i < fresh; i++) {
    const uint32_t addr = cpl_base + shm::kCplBytes * (cpl_cons & ((1u << cpl_log) - 1));
    uint8_t raw[shm::kCplBytes];
    bench_.mem.read_block(addr, raw, sizeof raw);
    const shm::CplRecord rec = shm::CplRecord::parse(raw);
    seen.push_back(rec);
    check_record(rec, addr);
    cpl_total++;
    cpl_cons++;
  }
  if (consume_delay) bench_.step(consume_delay);
  auto write = bench_.lite.write(reg::kCplCons, cpl_cons);
  bench_.wait_op(write, "CPL_CONS");
  cons_log.push_back({write->accept_cycle, cpl_cons});
  return fresh;
}

void Software::run_until_done(uint64_t max_cycles, int service_period) {
  const uint64_t end = bench_.cycle + max_cycles;
  while (!done()) {
    if (bench_.cycle >= end) {
      std::string open;
      for (int r = 0; r < shm::kRings; r++)
        if (!pending_[r].empty())
          open += " ring " + std::to_string(r) + ": " + std::to_string(pending_[r].size());
      throw Hang("jobs not completed:" + open);
    }
    bench_.step(service_period);
    service();
  }
}

void Software::check_end() {
  // every write lands in a hit buffer or the completion ring
  for (size_t i = writes_base_; i < bench_.mem.writes.size(); i++) {
    const WriteLog& write = bench_.mem.writes[i];
    bool inside = false;
    if (write.id == 0) {
      for (const auto& region : hit_regions_)
        inside |= write.addr >= region.first && write.addr + 16u * write.beats <= region.second;
    } else if (write.id == 1 || write.id == 2) {
      for (const auto& region : write.id == 1 ? result_regions_ : coded_regions_)
        inside |= write.addr >= region.first && (write.addr & ~15u) + 16u * write.beats <= region.second;
    } else if (write.id == 3) {
      inside = write.addr >= cpl_base && write.addr + 16u * write.beats <= cpl_base + (shm::kCplBytes << cpl_log);
    }
    if (!inside) {
      bench_.fail("write outside its target", "", "ID 0 into a hit buffer or ID 3 into the completion ring",
                  "ID " + std::to_string(write.id) + " at " + hex32(write.addr) + ", " +
                      std::to_string(write.beats) + " beats");
      break;
    }
  }

  // no data of an aborted job after its ABORTED record
  for (const auto& job : aborted_jobs_) {
    for (size_t i = writes_base_; i < bench_.mem.writes.size(); i++) {
      const WriteLog& write = bench_.mem.writes[i];
      if (write.id > 2 || write.aw_cycle <= job.cpl_aw) continue;
      if (write.addr >= job.hi || write.addr + 16u * write.beats <= job.lo) continue;
      bench_.fail("write after the ABORTED record", job.what,
                  "nothing written after cycle " + std::to_string(job.cpl_aw),
                  "ID " + std::to_string(write.id) + " at " + hex32(write.addr) + " in cycle " +
                      std::to_string(write.aw_cycle));
      break;
    }
  }

  // each read client on its own ID
  auto within = [](uint32_t lo, uint32_t hi, const std::vector<std::pair<uint32_t, uint32_t>>& regions) {
    for (const auto& region : regions)
      if (lo >= (region.first & ~15u) && hi <= ((region.second + 15u) & ~15u)) return true;
    return false;
  };
  std::vector<std::pair<uint32_t, uint32_t>> ring_regions;
  for (const auto& ring : rings) ring_regions.push_back({ring.base, ring.base + (shm::kDescBytes << ring.size_log)});
  for (size_t i = reads_base_; i < bench_.mem.reads.size(); i++) {
    const ReadLog& read = bench_.mem.reads[i];
    const uint32_t lo = read.addr & ~15u, hi = lo + 16u * read.beats;
    const bool in_ring  = within(lo, hi, ring_regions);
    const bool in_table = within(lo, hi, table_regions_);
    const bool ok = read.id == 0 ? in_ring : read.id == 1 ? in_table : !in_ring && !in_table;
    if (!ok) {
      bench_.fail("read on the wrong ID or outside its source", "",
                  "ID 0 descriptors, ID 1 candidate tables, ID 2 LLRs, ID 3 UCI payloads",
                  "ID " + std::to_string(read.id) + " at " + hex32(read.addr) + ", " + std::to_string(read.beats) + " beats");
      break;
    }
  }

  bench_.step(100);
  bench_.check_eq("STATUS.IDLE once every job has completed", 1, bench_.rd(reg::kStatus) & 1, "end of test");

  if (!check_engines || llr_errors) return;
  uint32_t jobs = 0, early = 0;
  for (int e = 0; e < bench_.engines; e++) {
    jobs += bench_.rd(reg::eng(e, reg::kEngJobs)) - engine_jobs_base[e];
    early += bench_.rd(reg::eng(e, reg::kEngEarly)) - engine_early_base[e];
  }
  bench_.check_eq("ENG_JOBS summed over engines", expected_decoded, jobs, "jobs of this test");
  bench_.check_eq("ENG_EARLY summed over engines", expected_early, early, "jobs of this test");
}

}  // namespace shm_tb
