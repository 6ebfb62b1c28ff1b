// =============================================================================
// shm_tests_regs.cpp
// Register map, W1C, skew and same-cycle meetings
// =============================================================================

#include <cstdio>

#include "shm_test.h"

namespace shm_tb {

namespace {

struct RegReset {
  uint32_t    addr;
  uint32_t    value;
  const char* name;
};

std::vector<RegReset> reset_values(int build) {
  std::vector<RegReset> regs = {
      {reg::kId, reg::kIdValue, "ID"},
      {reg::kBuild, build == 1 ? reg::kBuildSmall : reg::kBuildLarge, "BUILD"},
      {reg::kCtrl, 0, "CTRL"},
      {reg::kStatus, 1, "STATUS"},
      {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},
      {reg::kCoalCount, 1, "COAL_COUNT"},
      {reg::kCoalTimer, 0, "COAL_TIMER"},
      {reg::kErrStatus, 0, "ERR_STATUS"},
      {reg::kErrAddr, 0, "ERR_ADDR"},
      {reg::kVersion, reg::kVersionValue, "VERSION"},
      {reg::kCplBase, 0, "CPL_BASE"},
      {reg::kCplSize, 1, "CPL_SIZE"},
      {reg::kCplProd, 0, "CPL_PROD"},
      {reg::kCplCons, 0, "CPL_CONS"},
      {reg::kCplCtrl, 0, "CPL_CTRL"},
      {reg::kCplStat, 0, "CPL_STAT"},
  };
  const char* ring_names[6] = {"RING_BASE", "RING_SIZE", "RING_PROD", "RING_CONS", "RING_CTRL", "RING_STAT"};
  for (int r = 0; r < 4; r++)
    for (int i = 0; i < 6; i++) regs.push_back({reg::ring(r, 4u * i), i == 1 ? 1u : 0u, ring_names[i]});
  const int engines = build == 1 ? 1 : 2;
  const char* eng_names[4] = {"ENG_BUSY", "ENG_JOBS", "ENG_EARLY", "ENG_MOVED"};
  for (int e = 0; e < engines; e++)
    for (int i = 0; i < 4; i++) regs.push_back({reg::eng(e, 4u * i), 0, eng_names[i]});
  return regs;
}

void check_resets(Bench& bench, const std::string& when) {
  for (const auto& r : reset_values(bench.build)) {
    uint8_t resp = 0;
    const uint32_t value = bench.rd(r.addr, &resp);
    bench.check_eq(std::string(r.name) + " at " + hex32(r.addr) + " " + when, r.value, value, "read after reset");
    bench.check_eq(std::string(r.name) + " read response", 0, resp, "read after reset");
  }
}

}  // namespace

// =============================================================================
// Reset values and unmapped addresses
// =============================================================================

SHM_TEST(regs_reset, 200000) {
  bench.reset();
  check_resets(bench, "after reset");

  // ENG_MOVED of the first engine that the build lacks is unmapped too
  const uint32_t missing_moved = reg::eng(bench.engines, reg::kEngMoved);
  for (uint32_t addr : {0x02Cu, 0x0FCu, 0x118u, 0x11Cu, 0x180u, 0x218u, 0x2FCu, 0x34Cu, missing_moved, 0xFFCu}) {
    uint8_t resp = 0;
    const uint32_t value = bench.rd(addr, &resp);
    bench.check_eq("unmapped read response at " + hex32(addr), 2, resp, "read of an unmapped address");
    bench.check_eq("unmapped read data at " + hex32(addr), 0, value, "read of an unmapped address");
    bench.wr(addr, 0xFFFFFFFF, 0xF, 0, &resp);
    bench.check_eq("unmapped write response at " + hex32(addr), 2, resp, "write of an unmapped address");
  }

  // registers written, then a second reset
  bench.wr(reg::kCoalTimer, 0x123456);
  bench.wr(reg::ring(2, reg::kRingBase), 0x12345640);
  bench.wr(reg::kCplSize, 7);
  bench.reset();
  check_resets(bench, "after a second reset");
}

// =============================================================================
// Read and write, masks, strobes, read-only registers
// =============================================================================

SHM_TEST(regs_rw, 400000) {
  Rng rng(bench.seed + 1000);
  bench.reset();

  struct Field {
    uint32_t    addr;
    uint32_t    mask;
    const char* name;
  };
  std::vector<Field> fields = {{reg::kCtrl, 0x1, "CTRL"},           {reg::kIrqEnable, 0x7, "IRQ_ENABLE"},
                               {reg::kCoalCount, 0xFFFF, "COAL_COUNT"}, {reg::kCoalTimer, 0xFFFFFF, "COAL_TIMER"},
                               {reg::kCplBase, 0xFFFFFFF0, "CPL_BASE"}, {reg::kCplCons, 0xFFFF, "CPL_CONS"},
                               {reg::kCplCtrl, 0x1, "CPL_CTRL"}};
  for (int r = 0; r < 4; r++) {
    fields.push_back({reg::ring(r, reg::kRingBase), 0xFFFFFFC0, "RING_BASE"});
    fields.push_back({reg::ring(r, reg::kRingProd), 0xFFFF, "RING_PROD"});
    fields.push_back({reg::ring(r, reg::kRingCtrl), 0x31, "RING_CTRL"});
  }

  for (int pass = 0; pass < 3; pass++) {
    for (const auto& field : fields) {
      // the block stays disabled, so a ring enable fetches nothing
      const bool ring_ctrl = field.addr >= 0x100 && field.addr < 0x180 && (field.addr & 0x1F) == reg::kRingCtrl;
      uint32_t   value     = static_cast<uint32_t>(rng.next());
      if (field.addr == reg::kCtrl || field.addr == reg::kCplCtrl) value &= ~1u;
      // ABORT is a command, so the random pass leaves it out
      if (ring_ctrl) value &= ~0x100u;
      const int skew = static_cast<int>(rng.below(7)) - 3;
      bench.wr(field.addr, value, 0xF, skew);
      const uint32_t seen = bench.rd(field.addr);
      bench.check_eq(std::string(field.name) + " read back", value & field.mask, seen,
                     "write " + hex32(value) + " skew " + std::to_string(skew));
      if (ring_ctrl) bench.wr(field.addr, 0);
    }
  }

  // RING_CTRL.ABORT reads 0, on an idle ring so that the abort ends at once
  bench.wr(reg::ring(1, reg::kRingProd), bench.rd(reg::ring(1, reg::kRingCons)));
  bench.wr(reg::ring(1, reg::kRingCtrl), 0x100);
  bench.check_eq("RING_CTRL.ABORT reads 0", 0, bench.rd(reg::ring(1, reg::kRingCtrl)) & 0x100, "write 0x100");
  bench.wait_until([&] { return (bench.rd(reg::ring(1, reg::kRingStat)) & 4) != 0; }, 4000, "abort-done of idle ring 1");
  bench.wr(reg::ring(1, reg::kRingStat), 0x5);
  bench.wr(reg::kIrqStatus, 4);
  bench.wr(reg::ring(1, reg::kRingCtrl), 0);

  // sizes: 0 is taken as 1
  for (uint32_t addr : {reg::ring(0, reg::kRingSize), reg::ring(3, reg::kRingSize), reg::kCplSize}) {
    for (uint32_t value : {0u, 1u, 9u, 15u, 0x1Au}) {
      bench.wr(addr, value);
      uint32_t expected = value & 0xF;
      if (expected == 0) expected = 1;
      bench.check_eq("size register at " + hex32(addr), expected, bench.rd(addr), "write " + hex32(value));
    }
  }

  // byte strobes
  bench.wr(reg::kCoalTimer, 0x00112233);
  bench.wr(reg::kCoalTimer, 0xAABBCCDD, 0x2);
  bench.check_eq("COAL_TIMER with strobe 0010", 0x0011CC33, bench.rd(reg::kCoalTimer), "0x00112233 then 0xAABBCCDD strobe 0x2");
  bench.wr(reg::kCoalTimer, 0xAABBCCDD, 0x5);
  bench.check_eq("COAL_TIMER with strobe 0101", 0x00BBCCDD, bench.rd(reg::kCoalTimer), "then 0xAABBCCDD strobe 0x5");

  // read-only registers ignore writes
  std::vector<uint32_t> read_only = {reg::kId, reg::kBuild, reg::kStatus, reg::kErrAddr, reg::kVersion, reg::kCplProd,
                                     reg::ring(2, reg::kRingCons), reg::eng(0, reg::kEngBusy), reg::eng(0, reg::kEngJobs)};
  for (int e = 0; e < bench.engines; e++) read_only.push_back(reg::eng(e, reg::kEngMoved));
  for (uint32_t addr : read_only) {
    const uint32_t before = bench.rd(addr);
    bench.wr(addr, ~before);
    bench.check_eq("read-only register at " + hex32(addr), before, bench.rd(addr), "write of the inverse");
  }

  // W1C registers cannot be set by software
  for (uint32_t addr : {reg::kIrqStatus, reg::kErrStatus, reg::kCplStat, reg::ring(0, reg::kRingStat)}) {
    bench.wr(addr, 0xFFFFFFFF);
    bench.check_eq("W1C register written with ones at " + hex32(addr), 0, bench.rd(addr), "no event");
  }

  // base and size ignore writes while their ring is enabled
  bench.wr(reg::ring(1, reg::kRingBase), 0x00200000);
  bench.wr(reg::ring(1, reg::kRingSize), 3);
  bench.wr(reg::ring(1, reg::kRingCtrl), 1);
  bench.wr(reg::ring(1, reg::kRingBase), 0x00300000);
  bench.wr(reg::ring(1, reg::kRingSize), 5);
  bench.check_eq("RING_BASE write while enabled", 0x00200000, bench.rd(reg::ring(1, reg::kRingBase)), "ring 1 enabled");
  bench.check_eq("RING_SIZE write while enabled", 3, bench.rd(reg::ring(1, reg::kRingSize)), "ring 1 enabled");
  bench.wr(reg::ring(1, reg::kRingCtrl), 0);
  bench.wr(reg::kCplBase, 0x00400000);
  bench.wr(reg::kCplSize, 2);
  bench.wr(reg::kCplCtrl, 1);
  bench.wr(reg::kCplBase, 0x00500000);
  bench.wr(reg::kCplSize, 6);
  bench.check_eq("CPL_BASE write while enabled", 0x00400000, bench.rd(reg::kCplBase), "completion ring enabled");
  bench.check_eq("CPL_SIZE write while enabled", 2, bench.rd(reg::kCplSize), "completion ring enabled");
  bench.wr(reg::kCplCtrl, 0);
}

// =============================================================================
// AW/W skew and a read meeting a write
// =============================================================================

SHM_TEST(regs_skew, 400000) {
  Rng rng(bench.seed + 1100);
  bench.reset();

  for (int skew = -6; skew <= 6; skew++) {
    const uint32_t value = static_cast<uint32_t>(rng.next()) & 0xFFFFFF;
    auto op = bench.lite.write(reg::kCoalTimer, value, 0xF, skew);
    bench.wait_op(op, "skewed write");
    bench.check_eq("write with skew " + std::to_string(skew), value, bench.rd(reg::kCoalTimer), "COAL_TIMER");
    bench.check_eq("B response with skew " + std::to_string(skew), 0, op->resp, "COAL_TIMER");
  }

  // read and write of one register issued together
  int same_cycle = 0;
  bench.lite.r_ready_pct = 100;
  bench.lite.b_ready_pct = 100;
  for (int trial = 0; trial < 60; trial++) {
    const uint32_t before = bench.rd(reg::kCoalTimer);
    const uint32_t after  = (before + 0x10101) & 0xFFFFFF;
    const int skew = static_cast<int>(rng.below(5)) - 2;
    auto write = bench.lite.write(reg::kCoalTimer, after, 0xF, skew);
    for (int wait = static_cast<int>(rng.below(3)); wait > 0; wait--) bench.step();
    auto read = bench.lite.read(reg::kCoalTimer);
    bench.wait_op(write, "write");
    bench.wait_op(read, "read");
    if (read->accept_cycle <= write->accept_cycle) {
      same_cycle += read->accept_cycle == write->accept_cycle;
      bench.check_eq("read accepted with or before the write", before, read->rdata,
                     "read at cycle " + std::to_string(read->accept_cycle) + ", write at " +
                         std::to_string(write->accept_cycle));
    }
  }
  std::printf("  %d read and write acceptances in the same cycle\n", same_cycle);
}

// =============================================================================
// Same-cycle meetings seen at the ports
// =============================================================================

SHM_TEST(regs_meet, 2000000) {
  bench.mem.cfg = AxiMemConfig{100, 100, 100, 100, 100, 4, 4, 0, false, 32};
  bench.lite.b_ready_pct = 100;
  bench.lite.r_ready_pct = 100;
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw, 6, 6);
  bench.wr(reg::kCoalCount, 1);
  bench.wr(reg::kIrqEnable, 1);

  // calibrate: cycles from the doorbell to the interrupt
  sw.post(3, shm::simple_desc(shm::kDescNop, 1), false);
  auto bell = bench.lite.write(reg::ring(3, reg::kRingProd), sw.prod[3]);
  bench.wait_op(bell, "doorbell");
  if (!bench.wait_for([&] { return bench.irq(); }, 2000)) {
    bench.fail("interrupt after a NOP", "NOP on ring 3, COAL_COUNT 1", "irq_o high", "irq_o low");
    return;
  }
  const uint64_t latency = bench.cycle - bell->accept_cycle;
  sw.run_until_done(5000, 8);
  bench.wr(reg::kIrqStatus, 1);

  // IRQ_STATUS W1C swept across the hardware set; every event must show on irq_o
  for (int offset = -4; offset <= 4; offset++) {
    sw.post(3, shm::simple_desc(shm::kDescNop, 100 + offset), false);
    auto ring = bench.lite.write(reg::ring(3, reg::kRingProd), sw.prod[3]);
    bench.wait_op(ring, "doorbell");
    const uint64_t target = ring->accept_cycle + latency + offset - 3;
    while (bench.cycle < target) bench.step();
    auto clear = bench.lite.write(reg::kIrqStatus, 1);
    bool seen_high = false;
    for (int i = 0; i < 40; i++) {
      bench.step();
      seen_high |= bench.irq();
    }
    if (!seen_high)
      bench.fail("completion event lost to a W1C", "NOP, IRQ_STATUS W1C at offset " + std::to_string(offset),
                 "irq_o high at least one cycle", "never high");
    sw.run_until_done(5000, 8);
    bench.wr(reg::kIrqStatus, 1);
  }

  // RING_PROD write: no descriptor read in the same cycle
  for (int trial = 0; trial < 4; trial++) {
    const size_t reads_before = bench.mem.reads.size();
    sw.post(3, shm::simple_desc(shm::kDescNop, 200 + trial), false);
    auto ring = bench.lite.write(reg::ring(3, reg::kRingProd), sw.prod[3]);
    bench.wait_op(ring, "doorbell");
    bench.step(20);
    for (size_t i = reads_before; i < bench.mem.reads.size(); i++)
      if (bench.mem.reads[i].ar_cycle <= ring->accept_cycle)
        bench.fail("descriptor read before RING_PROD took effect", "doorbell at " + std::to_string(ring->accept_cycle),
                   "AR after the write", "AR at " + std::to_string(bench.mem.reads[i].ar_cycle));
    sw.run_until_done(5000, 8);
  }

  // CPL_CONS write against a full completion ring
  {
    bench.wr(reg::kCtrl, 0);
    bench.step(50);
    Software full(bench);
    RingPlan plan[4];
    for (int r = 0; r < 4; r++) plan[r] = {kRingArea + 0x10000u * r, 6, 0, r == 3};
    bench.wr(reg::kCplCtrl, 0);
    full.configure(plan, kCplArea + 0x1000, 1);
    for (int i = 0; i < 4; i++) full.post(3, shm::simple_desc(shm::kDescNop, 300 + i), false);
    full.doorbell(3);
    bench.step(400);
    const uint16_t prod = static_cast<uint16_t>(bench.rd(reg::kCplProd));
    bench.check_eq("completion ring of 2 full", 2, static_cast<uint16_t>(prod - full.cpl_cons), "4 NOPs, nothing consumed");
    const size_t writes_before = bench.mem.writes.size();
    full.service();
    const uint64_t released = full.cons_log.back().first;
    bench.step(100);
    for (size_t i = writes_before; i < bench.mem.writes.size(); i++)
      if (bench.mem.writes[i].id == 3 && bench.mem.writes[i].aw_cycle <= released)
        bench.fail("completion write before CPL_CONS took effect", "CPL_CONS at " + std::to_string(released),
                   "AW after the write", "AW at " + std::to_string(bench.mem.writes[i].aw_cycle));
    full.run_until_done(20000, 16);
  }
}

// =============================================================================
// Access in the first cycle after reset
// =============================================================================

SHM_TEST(regs_after_reset, 200000) {
  bench.reset();
  for (int trial = 0; trial < 3; trial++) {
    bench.wr(reg::kCoalTimer, 0x55AA);
    bench.reset_assert();
    bench.step(3 + trial);
    bench.reset_release();
    auto read  = bench.lite.read(reg::kId);
    auto write = bench.lite.write(reg::kCoalCount, 0x77, 0xF, trial - 1);
    const uint64_t first = bench.cycle;
    bench.wait_op(read, "ID read in the first cycle after reset");
    bench.wait_op(write, "COAL_COUNT write in the first cycle after reset");
    bench.check_eq("ID read in the first cycle after reset", reg::kIdValue, read->rdata, "read presented at cycle " + std::to_string(first));
    bench.check_eq("COAL_COUNT written in the first cycle after reset", 0x77, bench.rd(reg::kCoalCount), "write presented at cycle " + std::to_string(first));
    bench.check_eq("COAL_TIMER reset", 0, bench.rd(reg::kCoalTimer), "written before the reset");
  }
}

}  // namespace shm_tb

namespace shm_tb {

// =============================================================================
// Interrupt coalescing
// =============================================================================

SHM_TEST(irq_coalesce, 400000) {
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  bench.wr(reg::kIrqEnable, 1);

  // count
  bench.wr(reg::kCoalCount, 4);
  for (int i = 0; i < 3; i++) sw.post(3, shm::simple_desc(shm::kDescNop, i));
  sw.run_until_done(20000, 16);
  bench.step(200);
  bench.check_eq("irq_o after 3 of 4 completions", 0, bench.irq(), "COAL_COUNT 4, timer off");
  sw.post(3, shm::simple_desc(shm::kDescNop, 3));
  sw.run_until_done(20000, 16);
  if (!bench.wait_for([&] { return bench.irq(); }, 100))
    bench.fail("irq_o after 4 of 4 completions", "COAL_COUNT 4, timer off", "high", "low");
  bench.wr(reg::kIrqStatus, 1);
  bench.step(4);
  bench.check_eq("irq_o after W1C", 0, bench.irq(), "IRQ_STATUS written with 1");

  // timer
  const uint32_t timer = 600;
  bench.wr(reg::kCoalCount, 100);
  bench.wr(reg::kCoalTimer, timer);
  const size_t writes_before = bench.mem.writes.size();
  sw.post(3, shm::simple_desc(shm::kDescNop, 4));
  bench.wait_until([&] { return bench.irq(); }, 5000, "timer interrupt");
  const uint64_t raised = bench.cycle;
  uint64_t written = 0;
  for (size_t i = writes_before; i < bench.mem.writes.size(); i++)
    if (bench.mem.writes[i].id == 3) written = bench.mem.writes[i].aw_cycle;
  if (!written || raised < written + timer - 20 || raised > written + timer + 200)
    bench.fail("COAL_TIMER interrupt time", "COAL_TIMER " + std::to_string(timer) + ", COAL_COUNT 100",
               "about " + std::to_string(timer) + " cycles after the completion write",
               written ? std::to_string(raised - written) + " cycles" : "no completion write");
  sw.run_until_done(20000, 16);
  bench.wr(reg::kIrqStatus, 1);

  // COAL_COUNT 0 acts as 1
  bench.wr(reg::kCoalTimer, 0);
  bench.wr(reg::kCoalCount, 0);
  sw.post(3, shm::simple_desc(shm::kDescNop, 5));
  sw.run_until_done(20000, 16);
  if (!bench.wait_for([&] { return bench.irq(); }, 100))
    bench.fail("irq_o with COAL_COUNT 0", "one completion", "high", "low");
  sw.check_end();
}

}  // namespace shm_tb
