// =============================================================================
// shm_tests_rings.cpp
// Rings, completion ring, FENCE, enables and reset under traffic
// =============================================================================

#include <cstdio>

#include "shm_test.h"

namespace shm_tb {

namespace {

int ring_of(uint32_t addr) { return static_cast<int>((addr - kRingArea) / 0x10000u); }

bool ring_has_room(const Software& sw, int ring) {
  return static_cast<uint16_t>(sw.prod[ring] - sw.completed[ring]) < (1u << sw.rings[ring].size_log);
}

// posts once the ring has room, servicing completions meanwhile
void post_when_room(Bench& bench, Software& sw, int ring, const std::array<uint8_t, shm::kDescBytes>& desc) {
  const uint64_t end = bench.cycle + 200000;
  while (!ring_has_room(sw, ring)) {
    if (bench.cycle > end) throw Hang("ring " + std::to_string(ring) + " never drained");
    bench.step(16);
    sw.service();
  }
  sw.post(ring, desc);
}

shm::SearchDesc small_set(Bench& bench, Layout& layout, Rng& rng) {
  SetBuilder set(bench, layout, rng);
  set.desc.list_code = static_cast<int>(rng.below(2));
  const int count = 1 + static_cast<int>(rng.below(3));
  for (int c = 0; c < count; c++) {
    if (rng.below(2)) set.add_dci(0, 0, 108, 99.0, 0x1);
    else set.add_noise(108, 0x1);
  }
  return set.finish(4);
}

void check_completion_slots(Bench& bench, const Software& sw) {
  // a record may only go to a slot that software has released
  const uint32_t size = 1u << sw.cpl_log;
  std::vector<uint64_t> aws;
  for (const auto& write : bench.mem.writes)
    if (write.id == 3 && write.resp == 0 && write.addr >= sw.cpl_base && write.addr < sw.cpl_base + 16 * size)
      aws.push_back(write.aw_cycle);
  for (size_t k = size; k < aws.size(); k++) {
    const uint16_t needed = static_cast<uint16_t>(k - size + 1);
    bool released = false;
    for (const auto& entry : sw.cons_log)
      if (entry.first < aws[k] && static_cast<int16_t>(entry.second - needed) >= 0) released = true;
    if (!released) {
      bench.fail("completion written into an unreleased slot", "record " + std::to_string(k),
                 "CPL_CONS at least " + std::to_string(needed) + " first", "written at cycle " + std::to_string(aws[k]));
      return;
    }
  }
}

}  // namespace

// =============================================================================
// Completion ring wrap and full
// =============================================================================

SHM_TEST(ring_wrap_full, 3000000) {
  Rng rng(bench.seed + 2000);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 3, 2);
  sw.consume_delay = 150;
  Layout layout;

  for (int i = 0; i < 60; i++) {
    const int ring = i % 3 == 0 ? 1 : 3;
    if (i % 10 == 5) post_when_room(bench, sw, 0, small_set(bench, layout, rng).bytes());
    post_when_room(bench, sw, ring, shm::simple_desc(shm::kDescNop, 0x1000 + i));
    if (rng.below(4) == 0) sw.service();
  }
  sw.run_until_done(400000, 32);
  check_completion_slots(bench, sw);

  // completion ring disabled: completions wait, nothing is lost
  bench.wr(reg::kCplCtrl, 0);
  bench.step(2);
  const size_t writes_before = bench.mem.writes.size();
  for (int i = 0; i < 3; i++) sw.post(3, shm::simple_desc(shm::kDescNop, 0x2000 + i));
  bench.step(1500);
  for (size_t i = writes_before; i < bench.mem.writes.size(); i++)
    if (bench.mem.writes[i].id == 3)
      bench.fail("completion written while CPL_CTRL.EN is 0", "3 NOPs with the completion ring disabled",
                 "no write", "write at " + hex32(bench.mem.writes[i].addr));
  bench.wr(reg::kCplCtrl, 1);
  sw.run_until_done(100000, 32);
  sw.check_end();
  std::printf("  %llu completions through a ring of 4\n", static_cast<unsigned long long>(sw.cpl_total));
}

// =============================================================================
// Ring priority and round robin
// =============================================================================

SHM_TEST(ring_priority, 1000000) {
  bench.mem.cfg.ar_ready_pct = 100;
  bench.reset();
  Software sw(bench);
  RingPlan plan[4];
  const int prio[4] = {0, 0, 1, 3};
  for (int r = 0; r < 4; r++) plan[r] = {kRingArea + 0x10000u * r, 4, prio[r], r != 0};
  sw.configure(plan, kCplArea, 6, false);

  for (int i = 0; i < 8; i++)
    for (int r = 1; r < 4; r++) sw.post(r, shm::simple_desc(shm::kDescNop, r * 100 + i));
  size_t first_read = bench.mem.reads.size();
  bench.wr(reg::kCtrl, 1);
  sw.run_until_done(200000, 32);

  int first_ring[4] = {-1, -1, -1, -1};
  int order = 0;
  int first = -1;
  for (size_t i = first_read; i < bench.mem.reads.size(); i++) {
    if (bench.mem.reads[i].id != 0) continue;
    const int ring = ring_of(bench.mem.reads[i].addr);
    if (first < 0) first = ring;
    if (ring >= 0 && ring < 4 && first_ring[ring] < 0) first_ring[ring] = order;
    order++;
  }
  bench.check_eq("first descriptor read after enable", 3, static_cast<uint64_t>(first), "PRIO 0, 1, 3 on rings 1, 2, 3");
  if (first_ring[2] > first_ring[1])
    bench.fail("priority between rings 1 and 2", "PRIO 0 on ring 1, PRIO 1 on ring 2",
               "ring 2 read first", "ring 1 read first");

  // equal priorities alternate
  bench.wr(reg::kCtrl, 0);
  bench.wr(reg::ring(3, reg::kRingCtrl), 0);
  bench.wr(reg::ring(1, reg::kRingCtrl), 1 | (2 << 4));
  bench.wr(reg::ring(2, reg::kRingCtrl), 1 | (2 << 4));
  for (int i = 0; i < 8; i++)
    for (int r = 1; r < 3; r++) sw.post(r, shm::simple_desc(shm::kDescNop, r * 1000 + i));
  first_read = bench.mem.reads.size();
  bench.wr(reg::kCtrl, 1);
  sw.run_until_done(200000, 32);
  std::vector<int> rings;
  for (size_t i = first_read; i < bench.mem.reads.size(); i++)
    if (bench.mem.reads[i].id == 0) rings.push_back(ring_of(bench.mem.reads[i].addr));
  int longest = 0, run = 0;
  for (size_t i = 0; i < rings.size() && i < 8; i++) {
    run     = (i > 0 && rings[i] == rings[i - 1]) ? run + 1 : 1;
    longest = run > longest ? run : longest;
  }
  if (longest > 2)
    bench.fail("round robin at equal priority", "rings 1 and 2 at PRIO 2, 8 NOPs each",
               "no ring read three times in a row while the other waits", std::to_string(longest) + " in a row");
  sw.check_end();
}

// =============================================================================
// Exactly-once ring-order completion across all rings, ABORT written at random
// =============================================================================

SHM_TEST(ring_order_random, 6000000) {
  Rng rng(bench.seed + 2100);
  bench.mem.cfg = AxiMemConfig{50, 50, 50, 50, 60, 2, 40, 20, true, 32};
  bench.reset();
  Software sw(bench);
  const int prio[4] = {1, 0, 2, 3};
  standard_setup(bench, sw, 3, 3, prio);
  sw.check_engines = false;
  Layout layout;

  const uint8_t ring1_types[4] = {shm::kDescPbch, shm::kDescNop, shm::kDescUci, 0x7F};
  const uint8_t ring2_types[3] = {shm::kDescUci, shm::kDescNop, shm::kDescFence};
  const uint8_t ring3_types[4] = {shm::kDescNop, shm::kDescFence, shm::kDescSearch, 0x00};
  for (int i = 0; i < 90; i++) {
    const int ring = static_cast<int>(rng.below(4));
    const uint32_t cookie = 0xC0000000u | static_cast<uint32_t>(i);
    sw.consume_delay = static_cast<int>(rng.below(3)) * 40;
    switch (ring) {
      case 0:
        if (rng.below(5) == 0) {
          shm::SearchDesc bad = small_set(bench, layout, rng);
          bad.cand_count = rng.below(2) ? 0 : 65;
          post_when_room(bench, sw, 0, bad.bytes());
        } else if (rng.below(6) == 0) {
          post_when_room(bench, sw, 0, shm::simple_desc(rng.below(2) ? shm::kDescNop : shm::kDescPbch, cookie));
        } else {
          post_when_room(bench, sw, 0, small_set(bench, layout, rng).bytes());
        }
        break;
      case 1: post_when_room(bench, sw, 1, shm::simple_desc(ring1_types[rng.below(4)], cookie)); break;
      case 2: post_when_room(bench, sw, 2, shm::simple_desc(ring2_types[rng.below(3)], cookie)); break;
      default: post_when_room(bench, sw, 3, shm::simple_desc(ring3_types[rng.below(4)], cookie)); break;
    }
    if (rng.below(10) == 0) {
      const int target = static_cast<int>(rng.below(4));
      finish_abort(bench, sw, start_abort(bench, sw, target), "ABORT of ring " + std::to_string(target));
    }
    if (rng.below(3) == 0) bench.step(static_cast<int>(rng.below(300)));
    if (rng.below(3) == 0) sw.service();
  }
  sw.run_until_done(2000000, 32);
  std::printf("  %llu jobs completed once each, in ring order\n", static_cast<unsigned long long>(sw.cpl_total));
  sw.check_end();
}

// =============================================================================
// FENCE with an unfetched descriptor on another ring
// =============================================================================

SHM_TEST(fence_unfetched, 2000000) {
  Rng rng(bench.seed + 2200);
  bench.reset();
  Software sw(bench);
  RingPlan plan[4];
  for (int r = 0; r < 4; r++) plan[r] = {kRingArea + 0x10000u * r, 4, 0, r != 0};
  sw.configure(plan, kCplArea, 6);
  Layout layout;

  sw.post_search(small_set(bench, layout, rng));
  sw.post(1, shm::simple_desc(shm::kDescPbch, 0x11));
  sw.post(3, shm::simple_desc(shm::kDescFence, 0xFE));
  sw.post(3, shm::simple_desc(shm::kDescNop, 0x33));
  bench.step(4000);
  sw.service();
  for (const auto& rec : sw.seen)
    if (rec.ring == 3)
      bench.fail("FENCE passed a disabled ring", "search set posted on disabled ring 0, then FENCE",
                 "FENCE waits", rec.str());

  bench.wr(reg::ring(0, reg::kRingCtrl), 1);
  sw.run_until_done(400000, 32);
  int fence_pos = -1, set_pos = -1;
  for (size_t i = 0; i < sw.seen.size(); i++) {
    if (sw.seen[i].ring == 3 && fence_pos < 0) fence_pos = static_cast<int>(i);
    if (sw.seen[i].ring == 0) set_pos = static_cast<int>(i);
  }
  if (fence_pos < set_pos)
    bench.fail("FENCE order", "set on ring 0 before FENCE", "set record first", "FENCE record first");

  // a ring stopped by a descriptor error holds the FENCE until it is restarted
  sw.auto_restart = false;
  const uint16_t failed = sw.prod[1];
  const uint32_t slot   = sw.rings[1].base + shm::kDescBytes * (failed & 15);
  bench.mem.add_error(slot, slot + shm::kDescBytes, 3, true, false);
  for (int i = 0; i < 3; i++) sw.post(1, shm::simple_desc(shm::kDescPbch, 0x60 + i));
  bench.wait_until([&] {
    bench.step(16);
    sw.service();
    return !sw.seen.empty() && sw.seen.back().status == shm::kStDescErr;
  }, 20000, "DESC_ERR on ring 1");
  bench.mem.clear_errors();
  const size_t seen_before = sw.seen.size();
  sw.post(3, shm::simple_desc(shm::kDescFence, 0xFF));
  bench.step(3000);
  sw.service();
  for (size_t i = seen_before; i < sw.seen.size(); i++)
    if (sw.seen[i].ring == 3)
      bench.fail("FENCE passed a stopped ring", "DECERR on ring 1 descriptor, then FENCE", "FENCE waits",
                 sw.seen[i].str());
  bench.check_eq("ring 1 stopped", 1, bench.rd(reg::ring(1, reg::kRingStat)) & 1, "DECERR on a descriptor");
  bench.wr(reg::ring(1, reg::kRingStat), 1);
  sw.run_until_done(100000, 32);
  sw.check_end();
}

// =============================================================================
// CTRL.EN and RING_CTRL.EN cleared with fetches in flight
// =============================================================================

SHM_TEST(enable_clear, 2000000) {
  bench.mem.cfg.read_latency_min = 30;
  bench.mem.cfg.read_latency_max = 60;
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 5, 6);

  for (uint32_t addr : {reg::kCtrl, reg::ring(3, reg::kRingCtrl)}) {
    const size_t reads_before = bench.mem.reads.size();
    for (int i = 0; i < 16; i++) sw.post(3, shm::simple_desc(shm::kDescNop, 0x500 + i), false);
    sw.doorbell(3);
    bench.wait_until([&] {
      for (size_t i = reads_before; i < bench.mem.reads.size(); i++)
        if (bench.mem.reads[i].id == 0) return true;
      return false;
    }, 5000, "first descriptor read");
    bench.step(3);
    auto stop = bench.lite.write(addr, 0);
    bench.wait_op(stop, "enable clear");
    bench.step(1500);
    sw.service();

    // An AR raised by the cycle after the write may be taken later and is processed.
    int fetched = 0, late = 0;
    for (size_t i = reads_before; i < bench.mem.reads.size(); i++) {
      const ReadLog& read = bench.mem.reads[i];
      if (read.id != 0 || ring_of(read.addr) != 3) continue;
      if (read.ar_valid_cycle > stop->accept_cycle + 1) late++;
      else fetched += read.beats * 16 / shm::kDescBytes;
    }
    if (late)
      bench.fail("descriptor AR raised after the enable was cleared", hex32(addr) + " written 0",
                 "none raised after cycle " + std::to_string(stop->accept_cycle + 1), std::to_string(late) + " reads");
    const int done = static_cast<int>(static_cast<uint16_t>(sw.completed[3] - (sw.prod[3] - 16)));
    bench.check_eq("descriptors fetched before the clear were processed", fetched, done, hex32(addr) + " written 0");
    bench.wr(addr, 1);
    sw.run_until_done(200000, 32);
  }
  sw.check_end();
}

// =============================================================================
// Reset in mid-traffic
// =============================================================================

SHM_TEST(reset_midtraffic, 6000000) {
  Rng rng(bench.seed + 2300);
  bench.reset();
  for (int trial = 0; trial < 3; trial++) {
    {
      Software sw(bench);
      standard_setup(bench, sw, 4, 4);
      Layout layout;
      SetBuilder set(bench, layout, rng);
      for (int c = 0; c < 8; c++) set.add_dci(0, 0, 1500 + 500 * c, 99.0, 0x1);
      sw.post_search(set.finish(8));
      for (int i = 0; i < 6; i++) sw.post(3, shm::simple_desc(shm::kDescNop, i));
      const uint64_t when = bench.cycle + 200 + rng.below(3000);
      while (bench.cycle < when) {
        bench.step(8);
        if (rng.below(8) == 0) sw.service();
      }
    }
    const int reads = bench.mem.reads_outstanding, writes = bench.mem.writes_outstanding;
    bench.reset_assert();
    bench.step(2 + trial);
    bench.reset_release();
    auto read = bench.lite.read(reg::kId);
    bench.wait_op(read, "ID read in the first cycle after reset");
    bench.check_eq("ID after reset in mid-traffic", reg::kIdValue, read->rdata,
                   std::to_string(reads) + " reads and " + std::to_string(writes) + " writes cut off");
    bench.check_eq("CPL_PROD after reset", 0, bench.rd(reg::kCplProd), "reset in mid-traffic");
    bench.check_eq("RING_CONS 0 after reset", 0, bench.rd(reg::ring(0, reg::kRingCons)), "reset in mid-traffic");
    bench.check_eq("STATUS.IDLE after reset", 1, bench.rd(reg::kStatus) & 1, "reset in mid-traffic");

    // fresh traffic after the reset completes against the model
    Software sw(bench);
    RingPlan plan[4];
    for (int r = 0; r < 4; r++) plan[r] = {0x00300000u + 0x10000u * r, 4, 0, true};
    sw.configure(plan, kCplArea + 0x8000u * (trial + 1), 4);
    Layout layout;
    layout.llrs  = Arena(kLlrArea + 0x00800000u * (trial + 1));
    layout.hits  = Arena(kHitArea + 0x00100000u * (trial + 1));
    SetBuilder set(bench, layout, rng);
    for (int c = 0; c < 4; c++) set.add_dci(0, 0, 216, 99.0, 0x1);
    sw.post_search(set.finish(8));
    sw.post(3, shm::simple_desc(shm::kDescNop, 0x77));
    sw.run_until_done(400000, 32);
    sw.check_end();
  }
}

}  // namespace shm_tb
