// =============================================================================
// shm_test.cpp
// Test registry and stimulus helpers
// =============================================================================

#include "shm_test.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <stdexcept>
#include <tuple>

namespace shm_tb {

std::vector<TestEntry>& registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

// =============================================================================
// Figures
// =============================================================================

namespace {
Bench* figure_bench = nullptr;
}  // namespace

FigureScope::FigureScope(Bench& bench) { figure_bench = &bench; }
FigureScope::~FigureScope() { figure_bench = nullptr; }

void report_figure(const std::string& name, double value, const std::string& target, bool met) {
  const bool info = !target.empty() && target.front() == '(';
  std::printf("  FIGURE %-44s %10.1f  target %-12s %s\n", name.c_str(), value, target.c_str(),
              met ? "met" : "MISS");
  if (met || info) return;
  char seen[32];
  std::snprintf(seen, sizeof seen, "%.1f", value);
  if (!figure_bench) throw std::runtime_error("figure " + name + " missed its target outside a test");
  // Bench::fail goes quiet after twelve failures, and the miss must still show.
  if (figure_bench->errors >= 12) std::printf("  FAIL figure misses its target: %s\n", name.c_str());
  figure_bench->fail("figure misses its target: " + name, "", target, seen);
}

// =============================================================================
// Early-exit operating points
// =============================================================================

const shm::EePoint& ee_point(const std::string& name) {
  for (const auto& point : shm::kEePoint)
    if (name == point.name) return point;
  throw std::runtime_error("no early-exit setting named " + name);
}

std::vector<uint8_t> noise_at(Rng& rng, int e, const shm::EePoint& point) {
  return shm::noise_llr(e, point.snr_db, rng.next(), point.scale);
}

uint16_t point_limit(const shm::EePoint& point, bool fast_dis) { return fast_dis ? point.limit : point.limit_fast; }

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

int SetBuilder::add_dci_at(int size, int rnti_idx, int e, const shm::EePoint& point, uint8_t mask) {
  const auto payload = random_bits(rng_, desc.size_a[size]);
  const auto coded   = shm::encode_dci(payload, desc.rnti[rnti_idx], e);
  const int  cand    = add_llrs(demod_.awgn(coded, point.snr_db, rng_.next(), point.scale), mask);
  hidden.push_back({cand, size, rnti_idx, payload});
  return cand;
}

int SetBuilder::add_noise_at(int e, const shm::EePoint& point, uint8_t mask) {
  return add_llrs(noise_at(rng_, e, point), mask);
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

void set_rntis(shm::SearchDesc& desc, Rng& rng, int count) {
  desc.rnti_en = static_cast<uint8_t>((1u << count) - 1);
  for (int t = 0; t < 4; t++) {
    desc.rnti[t] = static_cast<uint16_t>(rng.next());
    for (int u = 0; u < t; u++)
      if (desc.rnti[u] == desc.rnti[t]) desc.rnti[t] ^= 0x0101;
  }
}

// =============================================================================
// LLR reads
// =============================================================================

std::vector<LlrJob> llr_jobs(const shm::JobOutcome& set, bool floor) {
  int failing = -1;
  for (size_t i = 0; i < set.jobs.size() && failing < 0; i++)
    if (set.jobs[i].llr_err) failing = static_cast<int>(i);

  std::vector<LlrJob> jobs;
  for (size_t i = 0; i < set.jobs.size(); i++) {
    const shm::ExpandedJob& job = set.jobs[i];
    if (job.skipped || job.dup_of >= 0) continue;
    const shm::Geometry geometry = shm::geometry(std::max(job.a, shm::kPadMin) + shm::kCrcBits, job.e);
    LlrJob entry;
    entry.addr    = job.llr_addr;
    entry.e       = job.e;
    entry.n       = geometry.N;
    entry.mode    = static_cast<int>(geometry.mode);
    entry.cand    = job.cand;
    entry.must    = floor && (failing < 0 || static_cast<int>(i) <= failing);
    entry.failing = floor && static_cast<int>(i) == failing;
    jobs.push_back(entry);
  }
  return jobs;
}

namespace {

struct ShareClass {
  uint32_t lo      = 0;   // first beat
  uint32_t hi      = 0;   // beat after the last
  int      jobs    = 0;
  int      cand    = -1;
  bool     must    = false;
  bool     failing = false;
};

std::string class_text(const ShareClass& cls) {
  return (cls.cand < 0 ? std::string("PBCH") : "candidate " + std::to_string(cls.cand)) + " at " + hex32(cls.lo) +
         ", " + std::to_string((cls.hi - cls.lo) / 16) + " beats";
}

}  // namespace

LlrReads check_llr_reads(Bench& bench, const std::vector<LlrJob>& jobs, size_t from, const std::string& what) {
  using Key = std::tuple<int, uint32_t, int, int, int>;
  std::map<Key, ShareClass> classes;
  for (const LlrJob& job : jobs) {
    ShareClass& cls = classes[{job.ring, job.addr, job.e, job.n, job.mode}];
    if (!cls.jobs) cls.cand = job.cand;
    cls.lo = job.addr & ~15u;
    cls.hi = (job.addr + job.e + 15u) & ~15u;
    cls.jobs++;
    cls.must |= job.must;
    cls.failing |= job.failing;
  }

  // beats and first bursts seen inside the ranges
  std::map<uint32_t, int> beats, firsts;
  for (const auto& entry : classes) firsts[entry.second.lo] = 0;
  auto inside = [&](uint32_t beat) {
    for (const auto& entry : classes)
      if (beat >= entry.second.lo && beat < entry.second.hi) return true;
    return false;
  };
  for (size_t i = from; i < bench.mem.reads.size(); i++) {
    const ReadLog& read = bench.mem.reads[i];
    if (read.id != 2) continue;
    const uint32_t first = read.addr & ~15u;
    if (firsts.count(first)) firsts[first]++;
    for (int b = 0; b < read.beats; b++)
      if (inside(first + 16u * b)) beats[first + 16u * b]++;
  }

  LlrReads count;
  count.classes = static_cast<int>(classes.size());
  std::map<uint32_t, std::pair<int, int>> bounds;   // first beat: reads at least, at most
  for (const auto& entry : classes) {
    const ShareClass& cls = entry.second;
    count.jobs += cls.jobs;
    bounds[cls.lo].first += cls.must;
    bounds[cls.lo].second += cls.jobs;
  }
  for (const auto& [lo, range] : bounds) {
    const int seen = firsts[lo];
    count.reads += seen;
    if (seen < range.first || seen > range.second)
      bench.fail("LLR reads starting at " + hex32(lo), what,
                 std::to_string(range.first) + " to " + std::to_string(range.second) +
                     ", one for each class of equal address, E, N and mode up to one for each job",
                 std::to_string(seen));
  }

  // Every beat against the classes that cover it. A range that stands alone
  // is read whole by each read that starts on it, the failing one apart.
  std::set<std::pair<uint32_t, uint32_t>> checked;
  for (const auto& entry : classes) {
    const ShareClass& cls = entry.second;
    if (!checked.insert({cls.lo, cls.hi}).second) continue;
    bool alone = true;
    for (const auto& other : classes) {
      const ShareClass& peer = other.second;
      if (&peer == &cls || (peer.lo == cls.lo && peer.hi == cls.hi)) continue;
      alone &= peer.hi <= cls.lo || peer.lo >= cls.hi;
    }
    bool failing = false;
    for (const auto& other : classes)
      failing |= other.second.failing && other.second.lo == cls.lo && other.second.hi == cls.hi;

    for (uint32_t beat = cls.lo; beat < cls.hi; beat += 16) {
      int low = 0, high = 0;
      for (const auto& other : classes) {
        const ShareClass& peer = other.second;
        if (beat < peer.lo || beat >= peer.hi) continue;
        high += peer.jobs;
        low += peer.must && (!peer.failing || beat == peer.lo);
      }
      const int seen = beats.count(beat) ? beats[beat] : 0;
      if (alone) {
        const int reads = firsts[cls.lo];
        if (failing ? seen <= reads : seen == reads) continue;
        bench.fail("LLR beat " + hex32(beat) + " of " + class_text(cls), what,
                   std::string(failing ? "at most " : "") + std::to_string(reads) + ", the reads starting on " +
                       hex32(cls.lo),
                   std::to_string(seen));
        break;
      }
      if (seen >= low && seen <= high) continue;
      bench.fail("LLR beat " + hex32(beat) + " of " + class_text(cls), what,
                 std::to_string(low) + " to " + std::to_string(high) + " reads of the classes over it",
                 std::to_string(seen));
      break;
    }
  }
  return count;
}

// =============================================================================
// Independent references
// =============================================================================

ScPrediction sc_predict(const std::vector<uint8_t>& llrs, int a, const uint16_t rnti[4], uint8_t rnti_en,
                        bool* exact_agrees) {
  const shm::Construction cons    = shm::construct(a, static_cast<int>(llrs.size()));
  const auto              channel = shm::rate_recover(llrs.data(), static_cast<int>(llrs.size()), cons.g);
  std::vector<uint8_t>    frozen(cons.g.N);
  for (int i = 0; i < cons.g.N; i++) frozen[i] = cons.role[i] != shm::kInfo;

  ScPrediction out;
  out.u = shm::arikan_sc_fixed(channel, frozen);
  if (exact_agrees) {
    std::vector<double> soft(channel.begin(), channel.end());
    *exact_agrees = shm::arikan_sc(soft, frozen) == out.u;
  }

  const auto           positions = shm::info_positions(cons);
  std::vector<uint8_t> c(cons.K);
  for (int k = 0; k < cons.K; k++) c[cons.pi[k]] = out.u[positions[k]];
  std::vector<uint8_t> a_pad(c.begin(), c.begin() + cons.A_pad);
  for (int t = 0; t < 4; t++) {
    if (!((rnti_en >> t) & 1)) continue;
    const auto parity = shm::crc24c_dci(a_pad, rnti[t]);
    if (std::equal(parity.begin(), parity.end(), c.begin() + cons.A_pad)) {
      out.hit      = true;
      out.rnti_idx = t;
      break;
    }
  }
  out.payload.assign(c.begin(), c.begin() + a);
  return out;
}

int erasure_size(int e, double* bound) {
  int a = 0;
  for (int candidate = 12; candidate <= 60; candidate++) {
    const shm::Construction cons = shm::construct(candidate, e);
    const auto              z    = shm::bhattacharyya_bec(cons.g.n_log, 0.5);
    double                  sum  = 0;
    for (int i = 0; i < cons.g.N; i++)
      if (cons.role[i] != shm::kFrozen) sum += z[i];
    if (cons.g.N == e && sum < 0.9) {
      a      = candidate;
      *bound = sum;
    }
  }
  return a;
}

// =============================================================================
// Ring abort
// =============================================================================

Abort start_abort(Bench& bench, Software& sw, int ring) {
  const uint32_t ctrl = 0x100u | (sw.rings[ring].enable ? 1u : 0u) | (uint32_t(sw.rings[ring].prio & 3) << 4);
  auto write = bench.lite.write(reg::ring(ring, reg::kRingCtrl), ctrl);
  bench.wait_op(write, "RING_CTRL.ABORT");
  sw.abort_started(ring, write->accept_cycle);
  return {ring, write->accept_cycle, sw.rung[ring]};
}

void finish_abort(Bench& bench, Software& sw, const Abort& abort, const std::string& what) {
  const uint32_t first = bench.rd(reg::ring(abort.ring, reg::kRingStat));
  if (!(first & 2) && (first & 5) != 5)
    bench.fail("RING_STAT after the ABORT write", what, "ABORTING, or STOPPED and ABORT_DONE", hex32(first));

  const uint64_t end  = bench.cycle + 100000;
  uint32_t       stat = first;
  while (!(stat & 4)) {
    if (bench.cycle > end) throw Hang("abort of ring " + std::to_string(abort.ring) + " never ended");
    bench.step(32);
    sw.service();
    stat = bench.rd(reg::ring(abort.ring, reg::kRingStat));
  }
  bench.check_eq("RING_STAT at abort-done", 0x5, stat, what);
  bench.check_eq("IRQ_STATUS.ABORT at abort-done", 4, bench.rd(reg::kIrqStatus) & 4, what);
  bench.check_eq("RING_CONS at abort-done", abort.prod, bench.rd(reg::ring(abort.ring, reg::kRingCons)) & 0xFFFF,
                 what);

  // every record up to the RING_PROD value at the ABORT write is out by now
  const uint64_t drain = bench.cycle + 4000;
  while (static_cast<int16_t>(sw.completed[abort.ring] - abort.prod) < 0 && bench.cycle < drain) {
    bench.step(16);
    sw.service();
  }
  if (static_cast<int16_t>(sw.completed[abort.ring] - abort.prod) < 0)
    bench.fail("records of the aborted ring at abort-done", what, "completed to " + std::to_string(abort.prod),
               "completed to " + std::to_string(sw.completed[abort.ring]));

  // A fetch already queued in the DMA may reach AR after the write, up to the two-descriptor read-ahead.
  const uint32_t lo = sw.rings[abort.ring].base;
  const uint32_t hi = lo + (shm::kDescBytes << sw.rings[abort.ring].size_log);
  int late = 0;
  for (const auto& read : bench.mem.reads)
    late += read.id == 0 && read.ar_cycle > abort.cycle + 1 && read.addr >= lo && read.addr < hi;
  if (late > 2)
    bench.fail("descriptor reads during the abort", what, "at most 2 already queued", std::to_string(late));

  bench.wr(reg::kIrqStatus, 4);
  bench.wr(reg::ring(abort.ring, reg::kRingStat), 0x5);
  bench.check_eq("RING_STAT after restart", 0, bench.rd(reg::ring(abort.ring, reg::kRingStat)), what);
}

}  // namespace shm_tb
