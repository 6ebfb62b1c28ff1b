// =============================================================================
// shm_tests_jobs.cpp
// PBCH, ring abort and mixed-ring tests
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>

#include "shm_pbch.h"
#include "shm_test.h"
#include "shm_uci.h"

namespace shm_tb {

namespace {

// =============================================================================
// PBCH frames and jobs
// =============================================================================

struct PbchFrame {
  std::string          set;
  double               snr  = 0;
  int                  lmax = 8;
  int                  n_id = 0;
  std::vector<uint8_t> a_bar;
  std::vector<uint8_t> llr;
};

bool load_pbch_frames(const std::string& path, std::vector<PbchFrame>& out) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    PbchFrame          frame;
    std::string        a_bar, verdict, decoded, bits, coded, hex;
    fields >> frame.set >> frame.snr >> frame.lmax >> frame.n_id >> a_bar >> verdict >> decoded >> bits >> coded;
    fields >> hex;
    for (char ch : a_bar) frame.a_bar.push_back(ch == '1');
    for (size_t i = 0; i + 1 < hex.size(); i += 2)
      frame.llr.push_back(static_cast<uint8_t>(std::stoi(hex.substr(i, 2), nullptr, 16)));
    if (frame.a_bar.size() == shm::kPbchA && frame.llr.size() == shm::kPbchE) out.push_back(frame);
  }
  return !out.empty();
}

std::vector<PbchFrame> frames_or_fail(Bench& bench, const TestContext& context, const std::string& set) {
  std::vector<PbchFrame> all, chosen;
  const std::string      path = context.vectors + "/pbch_frames.txt";
  if (!load_pbch_frames(path, all)) {
    bench.fail("PBCH vectors", path, "frames from py3gpp", "file missing or empty");
    return chosen;
  }
  for (const auto& frame : all)
    if (frame.set == set) chosen.push_back(frame);
  return chosen;
}

// LLRs at a random byte offset, result record in the hit area
shm::PbchDesc place_pbch(Bench& bench, Layout& layout, Rng& rng, const std::vector<uint8_t>& llr, int n_id,
                         int lmax, int list_code) {
  shm::PbchDesc desc;
  desc.cookie      = static_cast<uint32_t>(rng.next());
  desc.llr_addr    = layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
  desc.n_id        = static_cast<uint16_t>(n_id);
  desc.lmax        = static_cast<uint8_t>(lmax);
  desc.list_code   = list_code;
  desc.result_addr = layout.hits.take(2 * shm::kPbchBytes);
  Demod(bench.mem).write(desc.llr_addr, llr, rng.next() | 1);
  return desc;
}

std::vector<uint8_t> random_a_bar(Rng& rng, int lmax) {
  auto bits = random_bits(rng, shm::kPbchA);
  if (lmax != 64) bits[30] = bits[31] = 0;
  return bits;
}

shm::PbchDesc clean_pbch(Bench& bench, Layout& layout, Rng& rng, int list_code = 3) {
  const int  lmaxes[3] = {4, 8, 64};
  const int  lmax      = lmaxes[rng.below(3)];
  const int  n_id      = static_cast<int>(rng.below(1008));
  const auto coded     = shm::pbch_encode(random_a_bar(rng, lmax), n_id, lmax);
  return place_pbch(bench, layout, rng, Demod(bench.mem).awgn(coded, -4.0, rng.next(), 4.0), n_id, lmax,
                    list_code);
}

shm::PbchDesc noise_pbch(Bench& bench, Layout& layout, Rng& rng, int list_code = 3) {
  const auto llr = Demod(bench.mem).noise(shm::kPbchE, rng.next());
  return place_pbch(bench, layout, rng, llr, static_cast<int>(rng.below(1008)), 8, list_code);
}

shm::UciDesc place_uci(Bench& bench, Rng& rng, Arena& arena) {
  shm::UciDesc desc;
  desc.cookie       = static_cast<uint32_t>(rng.next());
  desc.a            = rng.range(12, 200);
  desc.e            = rng.range(desc.a + 64, 1200);
  desc.payload_addr = arena.take(static_cast<uint32_t>((desc.a + 7) / 8) + 16, 16, rng.below(16));
  desc.out_addr     = arena.take(static_cast<uint32_t>((desc.e + 7) / 8) + 32, 16, rng.below(16));
  for (int i = 0; i < (desc.a + 7) / 8; i++)
    bench.mem.write8(desc.payload_addr + i, static_cast<uint8_t>(rng.next()));
  return desc;
}

shm::SearchDesc dci_set(Bench& bench, Layout& layout, Rng& rng, int count, int e, int noise_every = 3) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code = 3;
  for (int c = 0; c < count; c++) {
    if (c % noise_every == noise_every - 1) set.add_noise(e, 0x1);
    else set.add_dci(0, 0, e, 99.0, 0x1);
  }
  return set.finish(static_cast<uint16_t>(count));
}

// =============================================================================
// Ring helpers
// =============================================================================

// Cycle in which each descriptor was posted. Its read is the first one of its slot
// from then on, which tells it apart from the read of an earlier wrap.
struct Posts {
  std::map<std::pair<int, uint16_t>, uint64_t> cycle;
};

uint16_t post_at(Bench& bench, Software& sw, Posts& posts, int ring,
                 const std::array<uint8_t, shm::kDescBytes>& desc, bool doorbell = true) {
  const uint64_t cycle = bench.cycle;
  const uint16_t index = sw.post(ring, desc, doorbell);
  posts.cycle[{ring, index}] = cycle;
  return index;
}

void post_with_room(Bench& bench, Software& sw, Posts& posts, int ring,
                    const std::array<uint8_t, shm::kDescBytes>& desc) {
  const uint64_t end = bench.cycle + 400000;
  while (static_cast<uint16_t>(sw.prod[ring] - sw.completed[ring]) >= (1u << sw.rings[ring].size_log)) {
    if (bench.cycle > end) throw Hang("ring " + std::to_string(ring) + " never drained");
    bench.step(16);
    sw.service();
  }
  post_at(bench, sw, posts, ring, desc);
}

void post_with_room(Bench& bench, Software& sw, int ring, const std::array<uint8_t, shm::kDescBytes>& desc) {
  Posts unused;
  post_with_room(bench, sw, unused, ring, desc);
}

uint32_t desc_slot(const Software& sw, int ring, uint16_t index) {
  return sw.rings[ring].base + shm::kDescBytes * (index & ((1u << sw.rings[ring].size_log) - 1));
}

// =============================================================================
// Abort records against the descriptor reads
// =============================================================================

struct CookieTally {
  int returned   = 0;   // descriptor read returned before the ABORT write
  int in_flight  = 0;   // AR taken, data not all back at the write
  int unread     = 0;   // no AR before the write
  int same_cycle = 0;   // last beat in the cycle of the write
  int own_status = 0;   // completed with its own status after the write
  int late_ar    = 0;   // descriptor AR taken after the write
  int late_most  = 0;   // cycles from the write to the latest such AR

  std::string str() const {
    return std::to_string(returned) + " read before the ABORT write, " + std::to_string(in_flight) +
           " in flight, " + std::to_string(unread) + " not read, " + std::to_string(same_cycle) +
           " returned in the cycle of the write, " + std::to_string(own_status) + " with their own status, " +
           std::to_string(late_ar) + " with the AR after the write (at most " + std::to_string(late_most) +
           " cycles)";
  }
};

struct AbortRun {
  Abort    abort;
  size_t   seen_from = 0;
  uint16_t open_from = 0;
};

AbortRun begin_abort(Bench& bench, Software& sw, int ring) {
  AbortRun run;
  run.seen_from = sw.seen.size();
  run.open_from = sw.completed[ring];
  run.abort     = start_abort(bench, sw, ring);
  return run;
}

// Every job of the ring that was open at the ABORT write completes once, in ring
// order, with the model's record or ABORTED. COOKIE_VALID is 1 exactly when its
// descriptor read returned without error before the write. A read whose last
// beat is taken in the cycle of the write is not ordered by the specification,
// so either value is taken there and counted.
void check_abort_cookies(Bench& bench, const Software& sw, const Posts& posts, const AbortRun& run,
                         CookieTally& tally, const std::string& what) {
  const int ring     = run.abort.ring;
  uint16_t  expected = run.open_from;
  for (size_t k = run.seen_from; k < sw.seen.size(); k++) {
    const shm::CplRecord& rec = sw.seen[k];
    if (rec.ring != ring || static_cast<int16_t>(rec.index - run.abort.prod) >= 0) continue;
    if (static_cast<int16_t>(rec.index - run.open_from) < 0) continue;
    if (rec.index != expected) {
      bench.fail("aborted ring out of order or duplicated", what, "index " + std::to_string(expected),
                 rec.str());
      return;
    }
    expected++;

    const shm::JobOutcome* job = nullptr;
    for (auto it = sw.done_jobs.rbegin(); it != sw.done_jobs.rend() && !job; ++it)
      if (it->cpl.ring == ring && it->cpl.index == rec.index) job = &*it;
    const auto post = posts.cycle.find({ring, rec.index});
    if (!job || post == posts.cycle.end()) {
      bench.fail("abort record without a posted job", what, "a job posted by the test", rec.str());
      continue;
    }

    const ReadSeen read   = bench.mem.find_read(0, desc_slot(sw, ring, rec.index), shm::kDescBytes, post->second);
    const bool     before = read.returned && read.r_cycle < run.abort.cycle;
    const bool     same   = read.returned && read.r_cycle == run.abort.cycle;
    shm::CplRecord model  = job->cpl;
    model.phase           = rec.phase;
    const auto     bytes  = rec.bytes();
    const auto     own    = model.bytes();
    const auto     valid  = shm::aborted_record(model, !read.error).bytes();
    const auto     none   = shm::aborted_record(model, false).bytes();

    bool ok = bytes == none;
    if (before) ok = bytes == own || bytes == valid;
    if (same) ok |= bytes == own || bytes == valid;
    if (!ok) {
      char stimulus[200];
      std::snprintf(stimulus, sizeof stimulus,
                    "ring %d descriptor %u, ABORT write in cycle %llu, descriptor AR %s%llu, last R beat %s%llu%s",
                    ring, rec.index, static_cast<unsigned long long>(run.abort.cycle), read.issued ? "" : "none ",
                    static_cast<unsigned long long>(read.ar_cycle), read.returned ? "" : "none ",
                    static_cast<unsigned long long>(read.r_cycle), read.error ? " with error" : "");
      const std::string want = before ? shm::aborted_record(model, !read.error).str() + " or " + model.str()
                                      : shm::aborted_record(model, false).str();
      bench.fail("COOKIE_VALID under abort", stimulus, want, rec.str());
    }
    if (same) tally.same_cycle++;
    else if (before) tally.returned++;
    else if (read.issued && read.ar_cycle <= run.abort.cycle) tally.in_flight++;
    else tally.unread++;
    if (read.issued && read.ar_cycle > run.abort.cycle) {
      tally.late_ar++;
      tally.late_most = std::max(tally.late_most, static_cast<int>(read.ar_cycle - run.abort.cycle));
    }
    tally.own_status += bytes == own && rec.status != shm::kStAborted;
  }
  if (expected != run.abort.prod)
    bench.fail("records of the aborted ring", what, "indices " + std::to_string(run.open_from) + " to " +
               std::to_string(static_cast<uint16_t>(run.abort.prod - 1)) + " once each",
               "up to " + std::to_string(static_cast<uint16_t>(expected - 1)));
}

void end_abort(Bench& bench, Software& sw, const Posts& posts, const AbortRun& run, CookieTally& tally,
               const std::string& what) {
  finish_abort(bench, sw, run.abort, what);
  check_abort_cookies(bench, sw, posts, run, tally, what);
}

// first LLR address of every candidate of a set
std::vector<uint32_t> candidate_starts(const Bench& bench, const shm::SearchDesc& set) {
  std::vector<uint32_t> starts;
  for (int c = 0; c < set.cand_count; c++) {
    uint8_t raw[shm::kCandBytes];
    bench.mem.read_block(set.cand_addr + shm::kCandBytes * c, raw, sizeof raw);
    starts.push_back(shm::Candidate::parse(raw).llr_addr);
  }
  return starts;
}

// candidates whose first LLR burst was issued from read `from` on
int candidates_read(const Bench& bench, size_t from, const std::vector<uint32_t>& starts) {
  int count = 0;
  for (size_t i = from; i < bench.mem.reads.size(); i++) {
    const ReadLog& read = bench.mem.reads[i];
    if (read.id != 2) continue;
    for (uint32_t start : starts) count += (read.addr & ~15u) == (start & ~15u);
  }
  return count;
}

int llr_reads_since(const Bench& bench, size_t from, uint32_t lo, uint32_t hi) {
  int count = 0;
  for (size_t i = from; i < bench.mem.reads.size(); i++) {
    const ReadLog& read = bench.mem.reads[i];
    count += read.id == 2 && read.addr >= lo && read.addr < hi;
  }
  return count;
}

// LLR beats asked for on ID 2 in [lo, hi) from read `from` on
int llr_beats_since(const Bench& bench, size_t from, uint32_t lo, uint32_t hi) {
  int count = 0;
  for (size_t i = from; i < bench.mem.reads.size(); i++) {
    const ReadLog& read = bench.mem.reads[i];
    if (read.id == 2 && read.addr >= lo && read.addr < hi) count += read.beats;
  }
  return count;
}

}  // namespace

// =============================================================================
// PBCH frames from py3gpp at high SNR
// =============================================================================

SHM_TEST(pbch_vectors, 600000) {
  const auto frames = frames_or_fail(bench, context, "high");
  if (frames.empty()) return;
  Rng rng(bench.seed + 5000);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 5, 6);
  Layout layout;

  struct Sent {
    uint32_t             result;
    std::vector<uint8_t> a_bar;
    int                  list;
    int                  lmax;
  };
  std::vector<Sent> sent;
  for (size_t f = 0; f < frames.size(); f++) {
    const int  list_code = static_cast<int>(f % 4);
    const auto desc      = place_pbch(bench, layout, rng, frames[f].llr, frames[f].n_id, frames[f].lmax, list_code);
    post_with_room(bench, sw, 1, desc.bytes());
    sent.push_back({desc.result_addr, frames[f].a_bar, 1 << list_code, frames[f].lmax});
  }
  sw.run_until_done(600000, 32);

  // fields as transmitted, independent of the model
  int equal = 0;
  for (const auto& job : sent) {
    uint8_t raw[shm::kPbchBytes];
    bench.mem.read_block(job.result, raw, sizeof raw);
    const auto rec = shm::PbchRecord::parse(raw);
    if (rec.hit && rec.a_bar == job.a_bar) {
      equal++;
      continue;
    }
    bench.fail("PBCH fields", "L_max " + std::to_string(job.lmax) + " list " + std::to_string(job.list),
               "HIT with the transmitted a-bar", rec.str());
  }
  std::printf("  %d of %zu frames decoded to the transmitted MIB and timing bits\n", equal, sent.size());
  sw.check_end();
}

// =============================================================================
// PBCH frames from py3gpp at low SNR, CRC failures included
// =============================================================================

SHM_TEST(pbch_low_snr, 700000) {
  const auto frames = frames_or_fail(bench, context, "low");
  if (frames.empty()) return;
  Rng rng(bench.seed + 5100);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 5, 6);
  Layout layout;

  for (size_t f = 0; f < frames.size(); f++) {
    auto desc         = place_pbch(bench, layout, rng, frames[f].llr, frames[f].n_id, frames[f].lmax,
                                   static_cast<int>(f % 4));
    desc.ee_dis       = rng.below(3) == 0;
    desc.metric_limit = rng.below(3) == 0 ? static_cast<uint16_t>(rng.range(100, 2000)) : 0;
    post_with_room(bench, sw, 1, desc.bytes());
  }
  sw.run_until_done(600000, 32);

  int hits = 0, misses = 0;
  for (const auto& job : sw.done_jobs) (job.cpl.count ? hits : misses)++;
  std::printf("  %d hits and %d CRC or limit failures, records compared bit for bit\n", hits, misses);
  if (!hits || !misses)
    bench.fail("PBCH low-SNR mix", "py3gpp low set", "both hits and failures", std::to_string(hits) + " hits");
  sw.check_end();
}

// =============================================================================
// Noise-only PBCH blocks at list 8 without a metric limit
// =============================================================================

SHM_TEST(pbch_noise, 200000) {
  Rng rng(bench.seed + 5200);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 5, 6);
  Layout layout;

  std::vector<uint32_t> results;
  for (int i = 0; i < 24; i++) {
    auto desc   = noise_pbch(bench, layout, rng, 3);
    desc.ee_dis = i % 4 == 3;
    post_with_room(bench, sw, 1, desc.bytes());
    results.push_back(desc.result_addr);
  }
  sw.run_until_done(300000, 32);

  int early = 0;
  for (size_t i = 0; i < results.size(); i++) {
    uint8_t raw[shm::kPbchBytes];
    bench.mem.read_block(results[i], raw, sizeof raw);
    const auto rec = shm::PbchRecord::parse(raw);
    early += rec.early_exit;
    if (rec.hit || sw.done_jobs[i].cpl.count)
      bench.fail("MIB reported from noise", "noise-only PBCH block " + std::to_string(i), "no HIT, count 0",
                 rec.str());
  }
  std::printf("  %zu noise-only blocks without a MIB, %d ended early\n", results.size(), early);
  sw.check_end();
}

// =============================================================================
// PBCH LLR read error, result write error and bad fields
// =============================================================================

SHM_TEST(pbch_errors, 100000) {
  Rng rng(bench.seed + 5300);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  const auto read_fail = clean_pbch(bench, layout, rng);
  bench.mem.add_error(read_fail.llr_addr + 300, read_fail.llr_addr + 301, 2, true, false);
  bench.mem.fill(read_fail.result_addr, 0x5A, shm::kPbchBytes);
  const auto write_fail = clean_pbch(bench, layout, rng);
  bench.mem.add_error(write_fail.result_addr, write_fail.result_addr + shm::kPbchBytes, 3, false, true);
  auto bad_lmax = clean_pbch(bench, layout, rng);
  bad_lmax.lmax = 16;
  auto bad_e    = clean_pbch(bench, layout, rng);
  bad_e.e       = shm::kPbchE - 1;

  const size_t reads_before = bench.mem.reads.size();
  for (const auto& desc : {read_fail, write_fail, bad_lmax, bad_e}) sw.post(1, desc.bytes());
  sw.post(1, clean_pbch(bench, layout, rng).bytes());
  sw.run_until_done(400000, 32);

  bench.check_eq("READ_ERR", shm::kStReadErr, sw.done_jobs[0].cpl.status, "SLVERR on one LLR beat");
  bench.check_eq("WRITE_ERR", shm::kStWriteErr, sw.done_jobs[1].cpl.status, "DECERR on the result write");
  for (int i = 0; i < shm::kPbchBytes; i++)
    if (bench.mem.read8(read_fail.result_addr + i) != 0x5A) {
      bench.fail("result written after an LLR read error", "SLVERR on one LLR beat", "untouched", "written");
      break;
    }
  for (size_t i = reads_before; i < bench.mem.reads.size(); i++) {
    const uint32_t addr = bench.mem.reads[i].addr;
    if (bench.mem.reads[i].id == 2 && ((addr >= bad_lmax.llr_addr - 16 && addr < bad_lmax.llr_addr + shm::kPbchE) ||
                                        (addr >= bad_e.llr_addr - 16 && addr < bad_e.llr_addr + shm::kPbchE)))
      bench.fail("LLRs read for a PARAM_ERR descriptor", "L_max 16 or E 863", "no read", hex32(addr));
  }
  sw.check_end();
}

// =============================================================================
// PBCH, search and UCI jobs together, then ring priority at the decode queue
// =============================================================================

SHM_TEST(pbch_mixed, 400000) {
  Rng rng(bench.seed + 5400);
  bench.mem.cfg = AxiMemConfig{45, 45, 45, 50, 55, 2, 60, 30, true, 16};
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 5);
  Layout layout;
  Arena  uci_area(0x02000000);

  for (int round = 0; round < 16; round++) {
    const int list = static_cast<int>(rng.below(4));
    switch (rng.below(4)) {
      case 0: post_with_room(bench, sw, 0, dci_set(bench, layout, rng, 1 + list % 3, 432).bytes()); break;
      case 1: post_with_room(bench, sw, 2, place_uci(bench, rng, uci_area).bytes()); break;
      case 2: post_with_room(bench, sw, 1, noise_pbch(bench, layout, rng, list).bytes()); break;
      default: post_with_room(bench, sw, 1, clean_pbch(bench, layout, rng, list).bytes()); break;
    }
    if (rng.below(2)) bench.step(static_cast<int>(rng.below(600)));
    sw.service();
  }
  sw.run_until_done(300000, 32);

  // ring 1 above and then below ring 0
  bench.mem.cfg = AxiMemConfig{};
  for (int pass = 0; pass < 2; pass++) {
    const int prio1 = pass == 0 ? 3 : 0;
    const int prio0 = pass == 0 ? 0 : 3;
    sw.rings[0].prio = prio0;
    sw.rings[1].prio = prio1;
    bench.wr(reg::ring(0, reg::kRingCtrl), 1u | (uint32_t(prio0) << 4));
    bench.wr(reg::ring(1, reg::kRingCtrl), 1u | (uint32_t(prio1) << 4));

    const auto set    = dci_set(bench, layout, rng, 20, 864, 2);
    const auto starts = candidate_starts(bench, set);
    sw.post_search(set);
    bench.wait_until([&] { return candidates_read(bench, 0, starts) >= 2; }, 100000, "first candidate reads");

    const size_t   from    = bench.mem.reads.size();
    const uint32_t pbch_lo = layout.llrs.take(0);
    for (int i = 0; i < 3; i++) sw.post(1, clean_pbch(bench, layout, rng).bytes());
    const uint32_t pbch_hi = layout.llrs.take(0);
    sw.run_until_done(300000, 32);

    // first and last PBCH LLR bursts
    size_t first = 0, last = 0;
    for (size_t i = from; i < bench.mem.reads.size(); i++) {
      const ReadLog& read = bench.mem.reads[i];
      if (read.id != 2 || read.addr < pbch_lo || read.addr >= pbch_hi) continue;
      if (!first) first = i;
      last = i;
    }
    // candidates whose first LLR burst follows the last PBCH burst
    const int after = first ? candidates_read(bench, last + 1, starts) : 0;
    std::printf("  ring 1 PRIO %d, ring 0 PRIO %d: %d of 20 candidates read after the last PBCH block\n", prio1,
                prio0, after);
    const std::string stimulus = "20 candidates queued on ring 0 PRIO " + std::to_string(prio0) +
                                 ", then 3 PBCH jobs on ring 1 PRIO " + std::to_string(prio1);
    if (!first) bench.fail("PBCH LLR reads", stimulus, "3 PBCH blocks read", "none");
    if (pass == 0 && after < 10)
      bench.fail("PBCH dispatched ahead of queued candidates", stimulus, "at least 10 candidates read after",
                 std::to_string(after));
    if (pass == 1 && after != 0)
      bench.fail("PBCH dispatched behind queued candidates", stimulus, "no candidate read after",
                 std::to_string(after));
  }
  sw.check_end();
}

// =============================================================================
// All paths failed on one engine while the other holds a hit
// =============================================================================

SHM_TEST(pbch_kill_beside_hit, 100000) {
  Rng rng(bench.seed + 5500);
  bench.mem.cfg.ar_ready_pct = 100;
  bench.mem.cfg.r_valid_pct  = 100;
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  for (int variant = 0; variant < 4; variant++) {
    uint32_t busy_before[2] = {};
    for (int e = 0; e < bench.engines; e++) busy_before[e] = bench.rd(reg::eng(e, reg::kEngBusy));

    // a noise block whose every survivor fails its CRC, and a DCI that passes
    if (variant < 2) {
      SetBuilder set(bench, layout, rng);
      set.desc.list_code = 3;
      set.desc.ee_dis    = variant == 1;
      set.add_noise(864, 0x1);
      set.add_dci(0, 0, 864, 99.0, 0x1);
      sw.post_search(set.finish(2));
    } else {
      bench.wr(reg::kCtrl, 0);
      auto noise   = noise_pbch(bench, layout, rng);
      noise.ee_dis = variant == 3;
      sw.post(1, noise.bytes());
      sw.post_search(dci_set(bench, layout, rng, 1, 864));
      bench.wr(reg::kCtrl, 1);
    }
    sw.run_until_done(200000, 32);

    // the stimulus itself, from the model
    int failed = 0, hits = 0;
    for (size_t j = sw.done_jobs.size() - (variant < 2 ? 1 : 2); j < sw.done_jobs.size(); j++) {
      for (const auto& job : sw.done_jobs[j].jobs) {
        failed += job.decoded && !job.result.hit;
        hits += job.decoded && job.result.hit;
      }
    }
    if (failed != 1 || hits != 1)
      bench.fail("directed stimulus", "variant " + std::to_string(variant), "one failed block and one hit",
                 std::to_string(failed) + " failed, " + std::to_string(hits) + " hits");
    if (bench.engines == 2) {
      for (int e = 0; e < 2; e++)
        if (bench.rd(reg::eng(e, reg::kEngBusy)) == busy_before[e])
          bench.fail("both engines decoding", "variant " + std::to_string(variant), "ENG_BUSY advanced on both",
                     "engine " + std::to_string(e) + " idle");
    }
  }
  sw.check_end();
}

// =============================================================================
// Abort of the search ring while other rings complete
// =============================================================================

// candidates whose LLRs have all returned, found by the burst that holds the
// last LLR, since the bursts of one read return in order
int candidates_returned(const Bench& bench, const std::vector<uint32_t>& starts, uint32_t e) {
  int count = 0;
  for (uint32_t start : starts) count += bench.mem.find_read(2, start + e - 1, 1, 0).returned;
  return count;
}

SHM_TEST(abort_search, 400000) {
  Rng rng(bench.seed + 6000);
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 4, 6);
  bench.wr(reg::kIrqEnable, 4);
  Layout      layout;
  Arena       uci_area(0x02000000);
  Posts       posts;
  CookieTally tally;

  for (int trial = 0; trial < 2; trial++) {
    const auto set   = dci_set(bench, layout, rng, 12, 864);
    const auto first = candidate_starts(bench, set);
    post_at(bench, sw, posts, 0, set.bytes());
    post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 6, 432).bytes());
    for (int i = 0; i < 3; i++) post_at(bench, sw, posts, 1, clean_pbch(bench, layout, rng).bytes());
    post_at(bench, sw, posts, 2, place_uci(bench, rng, uci_area).bytes());
    post_at(bench, sw, posts, 3, shm::simple_desc(shm::kDescNop, 0x3000 + trial));

    // every engine decoding a candidate of the set, more candidates queued
    const int wanted = bench.engines + 1;
    bench.wait_until([&] { return candidates_returned(bench, first, 864) >= wanted; }, 200000,
                     "candidate LLR reads");
    uint32_t busy[2] = {};
    for (int e = 0; e < bench.engines; e++) busy[e] = bench.rd(reg::eng(e, reg::kEngBusy));
    bench.step(20 + static_cast<int>(rng.below(300)));
    for (int e = 0; e < bench.engines; e++)
      if (bench.rd(reg::eng(e, reg::kEngBusy)) == busy[e])
        bench.fail("engines busy at the abort", "12 candidates of 864 LLRs", "ENG_BUSY advancing",
                   "engine " + std::to_string(e) + " idle");

    // a descriptor posted just ahead of the write, so its read is in flight or not yet issued
    post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 1, 216).bytes());
    const AbortRun run = begin_abort(bench, sw, 0);

    // posted during the abort, read after the restart
    post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 2, 216).bytes());
    bench.wait_until([&] { return bench.irq(); }, 100000, "abort interrupt");
    end_abort(bench, sw, posts, run, tally, "abort of ring 0, trial " + std::to_string(trial));
    if (bench.irq()) bench.fail("interrupt after IRQ_STATUS.ABORT clear", "", "low", "high");
    sw.run_until_done(200000, 32);
  }
  std::printf("  %d ABORTED records checked\n", sw.aborted_records);
  std::printf("  descriptors of the aborted ring: %s\n", tally.str().c_str());
  if (!sw.aborted_records) bench.fail("abort with candidates in flight", "two trials", "ABORTED records", "none");
  sw.check_end();
}

// =============================================================================
// Abort at random cycles with long read stalls outstanding
// =============================================================================

SHM_TEST(abort_random, 400000) {
  Rng rng(bench.seed + 6100);
  bench.mem.cfg = AxiMemConfig{60, 60, 60, 60, 60, 120, 400, 30, true, 16};
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 3, 5);
  Layout      layout;
  Arena       uci_area(0x02000000);
  Posts       posts;
  CookieTally tally;

  int stalled = 0;
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 6; i++) {
      const int list = static_cast<int>(rng.below(4));
      switch (rng.below(5)) {
        case 0:
        case 1: post_with_room(bench, sw, posts, 0, dci_set(bench, layout, rng, 1 + list, 288).bytes()); break;
        case 2: post_with_room(bench, sw, posts, 1, clean_pbch(bench, layout, rng, list).bytes()); break;
        case 3: post_with_room(bench, sw, posts, 2, place_uci(bench, rng, uci_area).bytes()); break;
        default:
          post_with_room(bench, sw, posts, 3, shm::simple_desc(list & 1 ? shm::kDescNop : shm::kDescFence, i));
          break;
      }
    }
    bench.step(static_cast<int>(rng.below(3000)));
    sw.service();
    const int ring = round < 4 ? static_cast<int>(round % 2) : static_cast<int>(rng.below(4));
    stalled += bench.mem.reads_outstanding > 0;
    const AbortRun run = begin_abort(bench, sw, ring);
    end_abort(bench, sw, posts, run, tally,
              "round " + std::to_string(round) + " abort of ring " + std::to_string(ring));
  }
  sw.run_until_done(300000, 32);
  std::printf("  %d ABORTED records, %d of 6 aborts with reads outstanding\n", sw.aborted_records, stalled);
  std::printf("  descriptors of the aborted rings: %s\n", tally.str().c_str());
  if (!stalled) bench.fail("reads outstanding at an abort", "6 rounds", "at least one", "none");

  // new sets on the aborted rings decode correctly
  for (int i = 0; i < 3; i++) sw.post_search(dci_set(bench, layout, rng, 2, 432));
  sw.post(1, clean_pbch(bench, layout, rng).bytes());
  sw.run_until_done(400000, 32);
  sw.check_end();
}

// =============================================================================
// Idle, PBCH and maintenance rings, FENCE, descriptor reads in flight
// =============================================================================

SHM_TEST(abort_corners, 400000) {
  Rng rng(bench.seed + 6200);
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 4, 6);
  Layout      layout;
  Posts       posts;
  CookieTally tally;

  // idle ring, then a disabled ring with descriptors waiting
  end_abort(bench, sw, posts, begin_abort(bench, sw, 2), tally, "abort of idle ring 2");
  sw.rings[3].enable = false;
  bench.wr(reg::ring(3, reg::kRingCtrl), 0);
  for (int i = 0; i < 3; i++) post_at(bench, sw, posts, 3, shm::simple_desc(shm::kDescNop, 0x700 + i));
  end_abort(bench, sw, posts, begin_abort(bench, sw, 3), tally, "abort of disabled ring 3 with 3 NOPs");
  sw.rings[3].enable = true;
  bench.wr(reg::ring(3, reg::kRingCtrl), 1);

  // PBCH ring with decodes in flight
  const uint32_t lo = layout.llrs.take(0);
  for (int i = 0; i < 6; i++) post_at(bench, sw, posts, 1, clean_pbch(bench, layout, rng, 3).bytes());
  const uint32_t hi = layout.llrs.take(0);
  bench.wait_until([&] { return llr_reads_since(bench, 0, lo, hi) >= 1; }, 100000, "PBCH LLR read");
  bench.step(300);
  end_abort(bench, sw, posts, begin_abort(bench, sw, 1), tally, "abort of ring 1 with PBCH decodes in flight");

  // maintenance ring with a FENCE waiting on a disabled ring
  sw.rings[0].enable = false;
  bench.wr(reg::ring(0, reg::kRingCtrl), 0);
  post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 2, 216).bytes());
  post_at(bench, sw, posts, 3, shm::simple_desc(shm::kDescFence, 0xFE0));
  bench.step(2000);
  sw.service();
  end_abort(bench, sw, posts, begin_abort(bench, sw, 3), tally, "abort of ring 3 with a FENCE waiting");
  bench.check_eq("FENCE status", shm::kStAborted, sw.seen.back().status, "FENCE waiting on disabled ring 0");

  // FENCE waiting on the ring that is aborted
  post_at(bench, sw, posts, 3, shm::simple_desc(shm::kDescFence, 0xFE1));
  bench.step(1000);
  const AbortRun run = begin_abort(bench, sw, 0);
  auto second = bench.lite.write(reg::ring(0, reg::kRingCtrl), 0x100u);
  bench.wait_op(second, "second ABORT");
  end_abort(bench, sw, posts, run, tally, "abort of disabled ring 0 under a FENCE, second ABORT write");
  sw.run_until_done(100000, 32);
  bench.check_eq("FENCE after the aborted ring", shm::kStOk, sw.seen.back().status, "FENCE on ring 3");

  // descriptor read held over the ABORT write, once clean and once ending in SLVERR
  for (int variant = 0; variant < 2; variant++) {
    const std::string what  = variant ? "NOP descriptor read held over the ABORT write, SLVERR on beat 1"
                                       : "NOP descriptor read held over the ABORT write";
    const uint16_t    index = sw.prod[3];
    const uint32_t    slot  = desc_slot(sw, 3, index);
    const int         stall = bench.mem.stall_reads(slot, slot + shm::kDescBytes, 0);
    if (variant) bench.mem.add_error(slot + 16, slot + 17, 2, true, false);
    const uint64_t posted = bench.cycle;
    post_at(bench, sw, posts, 3, shm::simple_desc(shm::kDescNop, 0xD00 + variant));
    bench.wait_until([&] { return bench.mem.find_read(0, slot, shm::kDescBytes, posted).issued; }, 20000,
                     "held descriptor AR");
    const AbortRun held = begin_abort(bench, sw, 3);
    bench.step(400);
    bench.check_eq("RING_STAT while the descriptor read is held", 0x2, bench.rd(reg::ring(3, reg::kRingStat)),
                   what);
    bench.mem.release_stall(stall);
    end_abort(bench, sw, posts, held, tally, what);
    bench.mem.clear_errors();
    bench.check_eq("ERR_STATUS.DESC after the abort", 0, bench.rd(reg::kErrStatus) & 0xF0u, what);
    bench.check_eq("IRQ_STATUS.ERR after the abort", 0, bench.rd(reg::kIrqStatus) & 2u, what);
  }
  if (tally.in_flight < 2)
    bench.fail("descriptor reads in flight at an ABORT write", "two held NOP reads", "at least 2",
               std::to_string(tally.in_flight));

  sw.rings[0].enable = true;
  bench.wr(reg::ring(0, reg::kRingCtrl), 1);
  sw.post_search(dci_set(bench, layout, rng, 2, 216));
  sw.post(1, clean_pbch(bench, layout, rng).bytes());
  sw.run_until_done(400000, 32);
  std::printf("  %d ABORTED records checked\n", sw.aborted_records);
  std::printf("  descriptors of the aborted rings: %s\n", tally.str().c_str());
  sw.check_end();
}

// =============================================================================
// LLR read errors on rings 0 and 1 while the other rings proceed, then aborts
// =============================================================================

SHM_TEST(abort_llr_error, 300000) {
  Rng rng(bench.seed + 6300);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  Layout      layout;
  Arena       uci_area(0x02000000);
  Posts       posts;
  CookieTally tally;

  SetBuilder set(bench, layout, rng);
  set.desc.list_code = 2;
  for (int c = 0; c < 6; c++) set.add_dci(0, 0, 432, 99.0, 0x1);
  const uint32_t failing = set.cands[3].llr_addr;
  bench.mem.add_error(failing + 100, failing + 101, 2, true, false);
  post_at(bench, sw, posts, 0, set.finish(8).bytes());
  const auto pbch = clean_pbch(bench, layout, rng);
  bench.mem.add_error(pbch.llr_addr + 600, pbch.llr_addr + 601, 3, true, false);
  post_at(bench, sw, posts, 1, pbch.bytes());

  for (int i = 0; i < 4; i++) {
    post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 2, 432).bytes());
    post_at(bench, sw, posts, 1, clean_pbch(bench, layout, rng).bytes());
    post_at(bench, sw, posts, 2, place_uci(bench, rng, uci_area).bytes());
    post_at(bench, sw, posts, 3, shm::simple_desc(shm::kDescNop, 0x900 + i));
  }
  sw.run_until_done(300000, 32);
  int read_errors = 0;
  for (const auto& job : sw.done_jobs) read_errors += job.cpl.status == shm::kStReadErr;
  bench.check_eq("READ_ERR completions", 2, read_errors, "SLVERR on a candidate and a PBCH block");

  // abort of ring 0 while a set meets its LLR error
  sw.check_engines = false;
  for (int trial = 0; trial < 2; trial++) {
    SetBuilder bad(bench, layout, rng);
    bad.desc.list_code = 2;
    for (int c = 0; c < 6; c++) bad.add_dci(0, 0, 432, 99.0, 0x1);
    const uint32_t at = bad.cands[1 + trial].llr_addr;
    bench.mem.add_error(at + 50, at + 51, 2, true, false);
    const auto   desc   = bad.finish(8);
    const auto   starts = candidate_starts(bench, desc);
    const size_t from   = bench.mem.reads.size();
    post_at(bench, sw, posts, 0, desc.bytes());
    post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 3, 432).bytes());
    post_at(bench, sw, posts, 1, clean_pbch(bench, layout, rng).bytes());
    post_at(bench, sw, posts, 2, place_uci(bench, rng, uci_area).bytes());
    bench.wait_until([&] { return candidates_read(bench, from, starts) >= 2 + trial; }, 100000,
                     "LLR reads of the set");
    bench.step(static_cast<int>(rng.below(200)));
    post_at(bench, sw, posts, 0, dci_set(bench, layout, rng, 1, 216).bytes());
    const AbortRun run = begin_abort(bench, sw, 0);
    end_abort(bench, sw, posts, run, tally,
              "abort of ring 0 with an LLR error in flight, trial " + std::to_string(trial));
    sw.run_until_done(300000, 32);
  }
  std::printf("  descriptors of the aborted ring: %s\n", tally.str().c_str());
  sw.check_end();
}

// =============================================================================
// PBCH ring abort held open by its descriptor read while search sets decode
// =============================================================================

namespace {

// 48 candidates, a third each at E of 108, 216 and 432, one in eight hiding a
// DCI, in random order
shm::SearchDesc mixed_set(Bench& bench, Layout& layout, Rng& rng) {
  std::vector<std::pair<int, bool>> plans;
  const int levels[3] = {108, 216, 432};
  for (int level = 0; level < 3; level++)
    for (int c = 0; c < 16; c++) plans.push_back({levels[level], c % 8 == 3});
  for (size_t i = plans.size() - 1; i > 0; i--) std::swap(plans[i], plans[rng.below(static_cast<uint32_t>(i + 1))]);

  SetBuilder set(bench, layout, rng);
  set.desc.size_a[0]    = 40;
  set.desc.metric_limit = kMetricLimit;
  for (const auto& plan : plans) {
    if (plan.second) set.add_dci(0, 0, plan.first, 6.0, 0x1);
    else set.add_noise(plan.first, 0x1);
  }
  return set.finish(16);
}

// Lowest engine busy fraction from the ABORT write to the last decode. The
// sustained-rate target is 92% from first start to last finish. This window
// opens with the slots of the stopped PBCH jobs empty, so each engine makes one
// refill (construction and LLR fetch, about 400 cycles) that the target's window
// does not hold, 2% of the 20,000 cycles that 96 candidates take on two engines.
constexpr double kHeldBusyMin = 0.90;

}  // namespace

SHM_TEST(abort_hold_other_ring, 1500000) {
  Rng rng(bench.seed + 6400);
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  const int prio[4] = {0, 3, 0, 0};
  standard_setup(bench, sw, 4, 6, prio);
  Layout      layout;
  Posts       posts;
  CookieTally tally;

  // both search sets read before the stall, which holds every later read on ID 0
  std::vector<uint16_t> sets;
  for (int s = 0; s < 2; s++) sets.push_back(post_at(bench, sw, posts, 0, mixed_set(bench, layout, rng).bytes()));
  bench.wait_until(
      [&] {
        for (uint16_t index : sets)
          if (!bench.mem.find_read(0, desc_slot(sw, 0, index), shm::kDescBytes, posts.cycle[{0, index}]).returned)
            return false;
        return true;
      },
      50000, "search set descriptor reads");

  // PBCH jobs at the higher priority take engine slots, the fifth descriptor read is held
  const uint16_t held_index = static_cast<uint16_t>(sw.prod[1] + 4);
  const uint32_t held_slot  = desc_slot(sw, 1, held_index);
  const int      stall      = bench.mem.stall_reads(held_slot, held_slot + shm::kDescBytes, 0);
  const uint32_t pbch_lo    = layout.llrs.take(0);
  const size_t   reads_from = bench.mem.reads.size();
  for (int i = 0; i < 8; i++) post_at(bench, sw, posts, 1, clean_pbch(bench, layout, rng, 3).bytes());
  const uint32_t pbch_hi = layout.llrs.take(0);
  bench.wait_until(
      [&] {
        return bench.mem.find_read(0, held_slot, shm::kDescBytes, posts.cycle[{1, held_index}]).issued &&
               llr_beats_since(bench, reads_from, pbch_lo, pbch_hi) >= 128;
      },
      100000, "PBCH LLR reads and the held descriptor read");
  bench.step(300);

  const std::string stimulus = "two sets of 48 mixed candidates on ring 0, 8 PBCH jobs on ring 1 at PRIO 3, "
                               "ring 1 aborted with its fifth descriptor read held";
  const AbortRun run = begin_abort(bench, sw, 1);
  std::printf("  ABORT of ring 1 taken in cycle %llu\n", static_cast<unsigned long long>(run.abort.cycle));
  std::fflush(stdout);
  uint32_t       base[2] = {}, last_value[2] = {};
  uint64_t       start = 0, last_change = 0;
  for (int e = 0; e < bench.engines; e++) {
    auto op = bench.lite.read(reg::eng(e, reg::kEngBusy));
    bench.wait_op(op, "ENG_BUSY");
    if (!start) start = op->accept_cycle;
    base[e] = last_value[e] = op->rdata;
  }

  // hold the read until the search sets are done, or long past the time they need
  const uint64_t cap   = bench.cycle + 200000;
  int            polls = 0;
  while (sw.completed[0] != sw.prod[0] && bench.cycle < cap) {
    for (int e = 0; e < bench.engines; e++) {
      auto op = bench.lite.read(reg::eng(e, reg::kEngBusy));
      bench.wait_op(op, "ENG_BUSY");
      if (op->rdata != last_value[e]) {
        last_change   = op->accept_cycle;
        last_value[e] = op->rdata;
      }
    }
    if (++polls % 16 == 0) sw.service();
  }
  const bool finished = sw.completed[0] == sw.prod[0];
  bench.check_eq("RING_STAT of ring 1 while its descriptor read is held", 0x2,
                 bench.rd(reg::ring(1, reg::kRingStat)), stimulus);
  const uint64_t release = bench.cycle;
  bench.mem.release_stall(stall);
  end_abort(bench, sw, posts, run, tally, "abort of ring 1 held by a descriptor read");

  // no decode after the write: the window runs to the end of the hold
  const uint64_t end    = last_change ? last_change : release;
  const double   span   = end > start ? static_cast<double>(end - start) : 0.0;
  double         lowest = 1.0;
  for (int e = 0; e < bench.engines; e++)
    lowest = std::min(lowest, span > 0 ? static_cast<uint32_t>(last_value[e] - base[e]) / span : 0.0);
  std::printf("  ring 0 busy %.1f%% over %.0f cycles from the ABORT write, sets %s while the abort was held\n",
              100.0 * lowest, span, finished ? "finished" : "not finished");
  std::printf("  descriptors of the aborted ring: %s\n", tally.str().c_str());
  if (!finished)
    bench.fail("search sets while the PBCH abort is held", stimulus, "both sets completed within 200,000 cycles",
               std::to_string(static_cast<uint16_t>(sw.prod[0] - sw.completed[0])) + " open");
  if (lowest < kHeldBusyMin) {
    char seen[64];
    std::snprintf(seen, sizeof seen, "%.1f%%", 100.0 * lowest);
    bench.fail("engine busy fraction of ring 0 while ring 1 aborts", stimulus,
               "at least " + std::to_string(static_cast<int>(100 * kHeldBusyMin)) + "% on every engine", seen);
  }

  // the restarted ring decodes again
  sw.post(1, clean_pbch(bench, layout, rng).bytes());
  sw.run_until_done(300000, 32);
  sw.check_end();
}

}  // namespace shm_tb
