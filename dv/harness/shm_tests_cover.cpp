// =============================================================================
// shm_tests_cover.cpp
// Aborts at every job stage and descriptor errors on every ring
// =============================================================================

#include <cstdio>

#include "shm_pbch.h"
#include "shm_test.h"
#include "shm_uci.h"

namespace shm_tb {

namespace {

// =============================================================================
// Jobs
// =============================================================================

// A fixed shape gives every job the same L_max and the same place of its LLRs
// against the 1 KB burst boundaries, so that it takes the same cycles.
shm::PbchDesc coded_pbch(Bench& bench, Layout& layout, Rng& rng, bool fixed_shape = false) {
  const int lmaxes[3] = {4, 8, 64};
  const int lmax      = fixed_shape ? 8 : lmaxes[rng.below(3)];
  const int n_id      = static_cast<int>(rng.below(1008));
  auto      a_bar     = random_bits(rng, shm::kPbchA);
  if (lmax != 64) a_bar[30] = a_bar[31] = 0;
  Demod         demod(bench.mem);
  const auto    llr = demod.awgn(shm::pbch_encode(a_bar, n_id, lmax), -4.0, rng.next(), 4.0);
  shm::PbchDesc desc;
  desc.cookie      = static_cast<uint32_t>(rng.next());
  desc.llr_addr    = fixed_shape ? layout.llrs.take(shm::kPbchE + 16, 1024, 0)
                                : layout.llrs.take(shm::kPbchE + 16, 16, rng.below(16));
  desc.n_id        = static_cast<uint16_t>(n_id);
  desc.lmax        = static_cast<uint8_t>(lmax);
  desc.list_code   = 3;
  desc.result_addr = layout.hits.take(2 * shm::kPbchBytes);
  demod.write(desc.llr_addr, llr, rng.next() | 1);
  return desc;
}

shm::UciDesc placed_uci(Bench& bench, Rng& rng, Arena& arena, int a, int e) {
  shm::UciDesc desc;
  desc.cookie       = static_cast<uint32_t>(rng.next());
  desc.a            = a;
  desc.e            = e;
  desc.payload_addr = arena.take(static_cast<uint32_t>((a + 7) / 8) + 16, 16, rng.below(16));
  desc.out_addr     = arena.take(static_cast<uint32_t>((e + 7) / 8) + 32, 16, rng.below(16));
  for (int i = 0; i < (a + 7) / 8; i++) bench.mem.write8(desc.payload_addr + i, static_cast<uint8_t>(rng.next()));
  return desc;
}

shm::SearchDesc small_set(Bench& bench, Layout& layout, Rng& rng, int count, int e) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code = 3;
  for (int c = 0; c < count; c++) set.add_dci(0, 0, e, 99.0, 0x1);
  return set.finish(static_cast<uint16_t>(count));
}

// Posts the jobs of one ring, waits, aborts, and lets the rest of the jobs
// complete. Software takes each record of the ring as its own or as ABORTED.
void abort_after(Bench& bench, Software& sw, int ring, int delay, const std::string& what) {
  bench.step(delay);
  sw.service();
  const Abort abort = start_abort(bench, sw, ring);
  finish_abort(bench, sw, abort, what + ", abort after " + std::to_string(delay) + " cycles");
  sw.run_until_done(400000, 32);
}

}  // namespace

// =============================================================================
// Abort sweep over the stages of PBCH, search and UCI jobs
// =============================================================================

namespace {

// cycles from posting to the AW of the first write to addr, on a run without abort
uint64_t cycles_to_write(Bench& bench, Software& sw, uint32_t addr, uint64_t posted) {
  sw.run_until_done(400000, 32);
  for (const auto& write : bench.mem.writes)
    if (write.addr == addr && write.aw_cycle >= posted) return write.aw_cycle - posted;
  bench.fail("calibration write", "job posted at cycle " + std::to_string(posted), "a write to " + hex32(addr),
             "none");
  return 0;
}

}  // namespace

// The bus answers without stalls at a fixed latency, so that a job takes the
// same cycles every round. Each round posts fresh jobs and aborts a given
// number of cycles later. A coarse sweep meets the unread descriptor, the
// read, the queue, rate recovery and decoding. A fine sweep just ahead of the
// result write, measured once without abort, meets the result held in the
// engine and the reorder window. UCI jobs are swept cycle by cycle through
// payload fetch, CRC and construction, transform and output, with a second
// job queued behind the first.
SHM_TEST(cover_abort_stages, 8000000) {
  Rng rng(bench.seed + 9000);
  bench.mem.cfg = AxiMemConfig{100, 100, 100, 100, 100, 20, 20, 4, false, 32};
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 4, 6);
  Layout layout;
  Arena  uci_area(0x02000000);

  // PBCH
  auto pbch_job = [&](bool fixed_shape = false) {
    auto desc   = coded_pbch(bench, layout, rng, fixed_shape);
    desc.ee_dis = true;
    return desc;
  };
  auto           probe = pbch_job(true);
  const uint64_t pbch_posted = bench.cycle;
  sw.post(1, probe.bytes());
  const uint64_t pbch_write = cycles_to_write(bench, sw, probe.result_addr, pbch_posted);
  for (int delay = 0; delay < static_cast<int>(pbch_write); delay += 60) {
    for (int i = 0; i < 3; i++) sw.post(1, pbch_job().bytes());
    abort_after(bench, sw, 1, delay, "three PBCH jobs");
  }
  for (int delay = static_cast<int>(pbch_write) - 64; delay <= static_cast<int>(pbch_write) + 2; delay++) {
    sw.post(1, pbch_job(true).bytes());
    abort_after(bench, sw, 1, std::max(delay, 0), "one PBCH job near its result write");
  }

  // search sets beside PBCH jobs
  auto search_job = [&] {
    auto set   = small_set(bench, layout, rng, 1, 432);
    set.ee_dis = true;
    return set;
  };
  auto           set_probe = search_job();
  const uint64_t set_posted = bench.cycle;
  sw.post_search(set_probe);
  const uint64_t set_write = cycles_to_write(bench, sw, set_probe.hit_addr, set_posted);
  for (int delay = 0; delay < static_cast<int>(set_write); delay += 80) {
    sw.post(1, pbch_job().bytes());
    sw.post_search(small_set(bench, layout, rng, 3, 432));
    abort_after(bench, sw, 0, delay, "search set of three beside a PBCH job");
  }
  for (int delay = static_cast<int>(set_write) - 64; delay <= static_cast<int>(set_write) + 2; delay++) {
    sw.post_search(search_job());
    abort_after(bench, sw, 0, std::max(delay, 0), "one-candidate set near its hit write");
  }

  // UCI
  for (int delay = 0; delay < 400; delay += 2) {
    sw.post(2, placed_uci(bench, rng, uci_area, 16 + static_cast<int>(rng.below(40)), 300).bytes());
    sw.post(2, placed_uci(bench, rng, uci_area, 200, 500).bytes());
    abort_after(bench, sw, 2, delay, "two UCI jobs");
  }
  std::printf("  result write after %llu cycles (PBCH) and %llu cycles (set), %d ABORTED records checked\n",
              static_cast<unsigned long long>(pbch_write), static_cast<unsigned long long>(set_write),
              sw.aborted_records);
  if (!sw.aborted_records) bench.fail("abort sweep", "PBCH, search and UCI jobs", "ABORTED records", "none");
  sw.check_end();
}

// =============================================================================
// Maintenance ring under abort
// =============================================================================

// A FENCE waits on a search set of the disabled ring 0 while ring 3 is
// aborted, and NOP reads are met unread and in flight.
SHM_TEST(cover_abort_maint, 3000000) {
  Rng rng(bench.seed + 9100);
  bench.mem.cfg.read_latency_min = 60;
  bench.mem.cfg.read_latency_max = 200;
  bench.reset();
  Software sw(bench);
  sw.check_engines = false;
  standard_setup(bench, sw, 4, 6);
  Layout layout;

  sw.rings[0].enable = false;
  bench.wr(reg::ring(0, reg::kRingCtrl), 0);
  sw.post_search(small_set(bench, layout, rng, 1, 216));
  sw.post(3, shm::simple_desc(shm::kDescFence, 0xF00));
  sw.post(3, shm::simple_desc(shm::kDescNop, 0xF01));
  bench.step(1500);
  sw.service();
  finish_abort(bench, sw, start_abort(bench, sw, 3), "ring 3 with a FENCE waiting on disabled ring 0");
  sw.rings[0].enable = true;
  bench.wr(reg::ring(0, reg::kRingCtrl), 1);
  sw.run_until_done(200000, 32);

  for (int delay = 0; delay < 400; delay += 10) {
    for (int i = 0; i < 4; i++) sw.post(3, shm::simple_desc(shm::kDescNop, 0xF10 + i));
    abort_after(bench, sw, 3, delay, "four NOPs");
  }
  std::printf("  %d ABORTED records checked\n", sw.aborted_records);
  sw.check_end();
}

// =============================================================================
// Descriptor read errors on every ring
// =============================================================================

// Unmapped counter reads, then DESC_ERR on rings 0 to 2, each followed by a
// restart and a job that completes normally.
SHM_TEST(cover_desc_errors, 3000000) {
  Rng rng(bench.seed + 9200);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 6);
  sw.auto_restart = false;
  Layout layout;
  Arena  uci_area(0x02000000);

  // the top of the counter block, and the counters of an engine the build lacks
  for (uint32_t addr : {uint32_t{0x3FC}, reg::eng(bench.engines, reg::kEngBusy)}) {
    uint8_t        resp = 0;
    const uint32_t data = bench.rd(addr, &resp);
    bench.check_eq("read data of an unmapped register", 0, data, "read of " + hex32(addr));
    bench.check_eq("read response of an unmapped register", 2, resp, "read of " + hex32(addr));
  }

  for (int ring = 0; ring < 3; ring++) {
    const uint16_t failed = sw.prod[ring];
    const uint32_t addr   = sw.rings[ring].base + shm::kDescBytes * (failed & 15);
    bench.mem.add_error(addr, addr + shm::kDescBytes, ring == 1 ? 3 : 2, true, false);
    switch (ring) {
      case 0: sw.post_search(small_set(bench, layout, rng, 1, 216)); break;
      case 1: sw.post(1, coded_pbch(bench, layout, rng).bytes()); break;
      default: sw.post(2, placed_uci(bench, rng, uci_area, 40, 300).bytes()); break;
    }
    bench.wait_until([&] {
      sw.service();
      for (const auto& rec : sw.seen)
        if (rec.ring == ring && rec.status == shm::kStDescErr) return true;
      bench.step(16);
      return false;
    }, 40000, "DESC_ERR record on ring " + std::to_string(ring));
    bench.check_eq("RING_STAT.STOPPED after DESC_ERR", 1, bench.rd(reg::ring(ring, reg::kRingStat)) & 1,
                   "SLVERR or DECERR on a ring " + std::to_string(ring) + " descriptor");
    bench.mem.clear_errors();
    bench.wr(reg::kErrStatus, 0xF1);
    bench.wr(reg::kIrqStatus, 3);
    bench.wr(reg::ring(ring, reg::kRingStat), 1);
    switch (ring) {
      case 0: sw.post_search(small_set(bench, layout, rng, 1, 216)); break;
      case 1: sw.post(1, coded_pbch(bench, layout, rng).bytes()); break;
      default: sw.post(2, placed_uci(bench, rng, uci_area, 40, 300).bytes()); break;
    }
    sw.run_until_done(200000, 32);
  }
  sw.check_end();
}

}  // namespace shm_tb
