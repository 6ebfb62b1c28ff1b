// =============================================================================
// shm_tests_dma.cpp
// DMA alignment, bursts in flight and bus errors
// =============================================================================

#include <cstdio>

#include "shm_test.h"

namespace shm_tb {

// =============================================================================
// Unaligned LLRs, 4 KB crossings, reads in flight
// =============================================================================

SHM_TEST(dma_unaligned, 6000000) {
  Rng rng(bench.seed + 3000);
  bench.mem.cfg.read_latency_min = 40;
  bench.mem.cfg.read_latency_max = 120;
  bench.mem.cfg.r_valid_pct      = 90;
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;

  SetBuilder set(bench, layout, rng);
  set.desc.size_a[0] = 40;
  set.desc.size_a[1] = 140;
  set.desc.list_code = 1;
  for (int offset = 0; offset < 16; offset++) {
    const int e = 200 + static_cast<int>(rng.below(1400));
    set.add_dci(0, 0, e, 3.0, 0x1);
    set.cands.pop_back();
    // move the LLRs so that they straddle a 4 KB boundary at this byte offset
    const uint32_t page = layout.llrs.take(8192, 4096);
    const uint32_t addr = page + 4096 - 16 * (1 + rng.below(8)) + offset;
    std::vector<uint8_t> llrs(e);
    bench.mem.read_block(set.last_llr_addr, llrs.data(), llrs.size());
    bench.mem.write_block(addr, llrs.data(), llrs.size());
    set.add_at(addr, e, 0x1);
    set.hidden.back().cand = static_cast<int>(set.cands.size()) - 1;
  }
  for (int e : {8192, 8000}) {
    const uint32_t addr = layout.llrs.take(e + 4096, 4096, 4093);
    const auto payload  = random_bits(rng, 140);
    Demod demod(bench.mem);
    demod.write(addr, demod.awgn(shm::encode_dci(payload, set.desc.rnti[0], e), -6.0, rng.next(), 2.0), rng.next() | 1);
    const int cand = set.add_at(addr, e, 0x2);
    set.hidden.push_back({cand, 1, 0, payload});
  }
  const auto outcome = run_set(bench, sw, set.finish(24));
  check_hidden_found(bench, outcome, set.hidden);
  std::printf("  peak read bursts in flight %d, write bursts %d\n", bench.mem.peak_reads, bench.mem.peak_writes);
  report_figure("peak read bursts in flight", bench.mem.peak_reads, "8", bench.mem.peak_reads == 8);
  sw.check_end();
}

// =============================================================================
// Bus errors
// =============================================================================

SHM_TEST(dma_errors, 6000000) {
  Rng rng(bench.seed + 3100);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 4, 5);
  bench.wr(reg::kIrqEnable, 2);
  Layout layout;
  sw.auto_restart = false;

  // descriptor read error on ring 3
  {
    const uint16_t failed = static_cast<uint16_t>(sw.prod[3] + 2);
    const uint32_t addr   = sw.rings[3].base + shm::kDescBytes * (failed & 15);
    bench.mem.add_error(addr, addr + shm::kDescBytes, 2, true, false);
    for (int i = 0; i < 5; i++) sw.post(3, shm::simple_desc(shm::kDescNop, 0x900 + i));
    bench.wait_until([&] {
      sw.service();
      for (const auto& rec : sw.seen)
        if (rec.status == shm::kStDescErr) return true;
      bench.step(16);
      return false;
    }, 20000, "DESC_ERR record");
    bench.check_eq("RING_STAT.STOPPED after DESC_ERR", 1, bench.rd(reg::ring(3, reg::kRingStat)), "SLVERR on descriptor " + std::to_string(failed));
    bench.check_eq("RING_CONS after DESC_ERR", static_cast<uint16_t>(failed + 1), bench.rd(reg::ring(3, reg::kRingCons)), "SLVERR on descriptor " + std::to_string(failed));
    bench.check_eq("ERR_STATUS.DESC ring 3", 0x80, bench.rd(reg::kErrStatus) & 0xF1, "SLVERR on a ring-3 descriptor");
    bench.check_eq("IRQ_STATUS.ERR", 2, bench.rd(reg::kIrqStatus) & 2, "SLVERR on a descriptor");
    bench.check_eq("irq_o with ERR enabled", 1, bench.irq(), "SLVERR on a descriptor");
    bench.mem.clear_errors();
    bench.wr(reg::kErrStatus, 0xF1);
    bench.wr(reg::kIrqStatus, 3);
    bench.check_eq("ERR_STATUS after W1C", 0, bench.rd(reg::kErrStatus), "0xF1 written");
    bench.check_eq("IRQ_STATUS after W1C", 0, bench.rd(reg::kIrqStatus), "3 written");
    bench.wr(reg::ring(3, reg::kRingStat), 1);
    sw.run_until_done(100000, 32);
  }

  // candidate table read error, then an LLR read error in the middle of a set
  for (uint8_t resp : {2, 3}) {
    SetBuilder table(bench, layout, rng);
    for (int c = 0; c < 4; c++) table.add_dci(0, 0, 216, 99.0, 0x1);
    const auto bad_table = table.finish(8);
    bench.mem.add_error(bad_table.cand_addr + 16, bad_table.cand_addr + 32, resp, true, false);

    SetBuilder set(bench, layout, rng);
    set.desc.size_a[1] = 20;
    set.add_dci(0, 0, 216, 99.0, 0x3);
    set.add_dci(0, 0, 108, 99.0, 0x3);
    set.add_at(set.cands[0].llr_addr, 20, 0x1);   // skipped before the failing job
    const int failing = set.add_dci(0, 0, 432, 99.0, 0x3);
    set.add_dci(0, 0, 216, 99.0, 0x3);
    set.add_dci(0, 0, 108, 99.0, 0x3);
    bench.mem.add_error(set.cands[failing].llr_addr + 100, set.cands[failing].llr_addr + 101, resp, true, false);
    const auto llr_set = set.finish(8);

    sw.post_search(bad_table);
    sw.post(3, shm::simple_desc(shm::kDescNop, 0xA00));
    sw.post_search(llr_set);
    sw.post(3, shm::simple_desc(shm::kDescNop, 0xA01));
    sw.run_until_done(400000, 32);
    bench.mem.clear_errors();
  }

  // hit record write error
  {
    SetBuilder set(bench, layout, rng);
    for (int c = 0; c < 4; c++) set.add_dci(0, 0, 108, 99.0, 0x1);
    const auto desc = set.finish(8);
    bench.mem.add_error(desc.hit_addr + 32, desc.hit_addr + 64, 2, false, true);
    sw.post_search(desc);
    sw.run_until_done(400000, 32);
    bench.check_eq("status after a hit write error", shm::kStWriteErr, sw.done_jobs.back().cpl.status, "SLVERR on hit record 1");
    bench.mem.clear_errors();
  }

  // completion record write error, then a restart
  {
    const uint32_t slot = sw.cpl_base + shm::kCplBytes * (sw.cpl_cons & ((1u << sw.cpl_log) - 1));
    bench.mem.add_error(slot, slot + 16, 3, false, true);
    sw.post(3, shm::simple_desc(shm::kDescNop, 0xB00));
    bench.wait_until([&] { return (bench.rd(reg::kCplStat) & 1) != 0; }, 20000, "CPL_STAT.STOPPED");
    bench.check_eq("ERR_STATUS.CPL_WR", 1, bench.rd(reg::kErrStatus) & 1, "DECERR on a completion write");
    bench.check_eq("ERR_ADDR", slot, bench.rd(reg::kErrAddr), "DECERR on a completion write");
    bench.check_eq("IRQ_STATUS.ERR", 2, bench.rd(reg::kIrqStatus) & 2, "DECERR on a completion write");
    bench.check_eq("CPL_PROD held", sw.cpl_cons, bench.rd(reg::kCplProd), "DECERR on a completion write");
    bench.mem.clear_errors();
    bench.wr(reg::kErrStatus, 1);
    bench.wr(reg::kIrqStatus, 3);
    bench.wr(reg::kCplStat, 1);
    sw.run_until_done(100000, 32);
  }
  sw.check_end();
}

}  // namespace shm_tb

namespace shm_tb {

// =============================================================================
// AXI extremes: no stalls, heavy stalls, one slow channel at a time
// =============================================================================

SHM_TEST(axi_extremes, 8000000) {
  Rng rng(bench.seed + 3200);
  const AxiMemConfig profiles[6] = {
      {100, 100, 100, 100, 100, 0, 0, 0, false, 32},
      {10, 10, 10, 10, 10, 0, 200, 100, true, 32},
      {5, 100, 100, 100, 100, 0, 4, 0, true, 32},
      {100, 5, 100, 100, 100, 0, 4, 0, true, 32},
      {100, 100, 5, 5, 100, 0, 4, 0, true, 32},
      {100, 100, 100, 100, 5, 0, 4, 0, true, 2},
  };
  for (const auto& profile : profiles) {
    bench.mem.cfg = profile;
    bench.reset();
    Software sw(bench);
    standard_setup(bench, sw, 4, 3);
    Layout layout;
    SetBuilder set(bench, layout, rng);
    set.desc.size_a[1] = 100;
    set.desc.list_code = 1;
    for (int c = 0; c < 6; c++) set.add_dci(c % 2, 0, c % 2 ? 432 : 216, 99.0, 0x3);
    set.add_noise(700, 0x3);
    sw.post_search(set.finish(8));
    for (int i = 0; i < 10; i++) sw.post(3, shm::simple_desc(shm::kDescNop, i));
    sw.post(1, shm::simple_desc(shm::kDescPbch, 0x42));
    sw.run_until_done(3000000, 32);
    for (const auto& job : sw.done_jobs)
      if (job.type == shm::kDescSearch) check_hidden_found(bench, job, set.hidden);
    sw.check_end();
  }
}

}  // namespace shm_tb
