// =============================================================================
// shm_tests_perf.cpp
// Cycle counts, engine busy fraction, early-exit gain
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "shm_test.h"

namespace shm_tb {

namespace {

struct BusyWindow {
  uint64_t first = 0;
  uint64_t last  = 0;
  uint32_t busy[2]  = {};
  uint32_t jobs[2]  = {};
  uint32_t early[2] = {};
};

// polls the busy counters while the jobs run, so the window is seen from outside
BusyWindow run_and_watch(Bench& bench, Software& sw, uint64_t max_cycles) {
  BusyWindow window;
  uint32_t base[2] = {}, last_value[2] = {}, jobs_base[2] = {}, early_base[2] = {};
  for (int e = 0; e < bench.engines; e++) {
    base[e]       = bench.rd(reg::eng(e, reg::kEngBusy));
    last_value[e] = base[e];
    jobs_base[e]  = bench.rd(reg::eng(e, reg::kEngJobs));
    early_base[e] = bench.rd(reg::eng(e, reg::kEngEarly));
  }
  for (int r = 0; r < 4; r++)
    if (sw.rung[r] != sw.prod[r]) sw.doorbell(r);

  const uint64_t end = bench.cycle + max_cycles;
  int polls = 0;
  while (!sw.done()) {
    if (bench.cycle > end) throw Hang("measurement jobs not completed");
    for (int e = 0; e < bench.engines; e++) {
      auto op = bench.lite.read(reg::eng(e, reg::kEngBusy));
      bench.wait_op(op, "ENG_BUSY");
      if (op->rdata != last_value[e]) {
        if (!window.first) window.first = op->accept_cycle;
        window.last   = op->accept_cycle;
        last_value[e] = op->rdata;
      }
    }
    if (++polls % 16 == 0) sw.service();
  }
  bench.step(64);
  for (int e = 0; e < bench.engines; e++) {
    window.busy[e]  = bench.rd(reg::eng(e, reg::kEngBusy)) - base[e];
    window.jobs[e]  = bench.rd(reg::eng(e, reg::kEngJobs)) - jobs_base[e];
    window.early[e] = bench.rd(reg::eng(e, reg::kEngEarly)) - early_base[e];
  }
  return window;
}

// Splits each engine's idle cycles inside the busy window by cause, as
// percentages of the window.
void report_idle_split(Bench& bench, const BusyWindow& window, const std::string& name) {
  static const char* const kCauses[6] = {"busy", "feed", "fill", "held", "start", "tail"};
  bench.probe_on = false;
  for (int e = 0; e < bench.engines; e++) {
    uint64_t count[6] = {};
    for (uint64_t c = window.first; c < window.last; c++) {
      const uint64_t index = c - bench.probe_start;
      if (index < bench.probe_log[e].size()) count[bench.probe_log[e][index]]++;
    }
    const double span = static_cast<double>(window.last - window.first);
    std::printf("  idle split, %s, engine %d:", name.c_str(), e);
    for (int k = 1; k < 6; k++) std::printf(" %s %.1f%%", kCauses[k], span > 0 ? 100.0 * count[k] / span : 0.0);
    std::printf("\n");
  }
}

}  // namespace

// =============================================================================
// Cycles per candidate, N = 512, K = 164, list 8, no early exit
// =============================================================================

SHM_TEST(perf_cycles, 4000000) {
  Rng rng(bench.seed + 4000);
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;

  SetBuilder set(bench, layout, rng);
  set.desc.size_a[0] = 140;
  set.desc.ee_dis    = true;
  const int count = 8 * bench.engines;
  for (int c = 0; c < count; c++) {
    if (c % 2) set.add_noise(864, 0x1);
    else set.add_dci(0, 0, 864, 4.0, 0x1);
  }
  const auto desc = set.finish(16);
  const shm::Construction cons = shm::construct(140, 864);
  if (cons.g.N != 512 || cons.K != 164)
    bench.fail("measurement geometry", "A 140, E 864", "N 512, K 164", "N " + std::to_string(cons.g.N));

  sw.post_search(desc, false);
  const uint64_t start = bench.cycle;
  const BusyWindow window = run_and_watch(bench, sw, 3000000);
  uint32_t busy = 0, jobs = 0;
  for (int e = 0; e < bench.engines; e++) {
    busy += window.busy[e];
    jobs += window.jobs[e];
  }
  const double per_job = jobs ? static_cast<double>(busy) / jobs : 0;
  const double target  = bench.build == 1 ? 2200 : 1800;
  report_figure("cycles per candidate, N 512 K 164 list 8", per_job,
                "<= " + std::to_string(static_cast<int>(target)), jobs && per_job <= target);
  report_figure("set throughput, cycles per candidate", static_cast<double>(bench.cycle - start) / count,
                "(info)", true);
  sw.check_end();
}

// =============================================================================
// Engine busy fraction with 48 mixed candidates
// =============================================================================

namespace {

// A third each at N of 128, 256 and 512, six of the 48 hiding a DCI, once in
// aggregation-level order and once shuffled, all at the sustained-rate point.
// A read latency of 0 keeps the memory model's own random latency.
void measure_busy(Bench& bench, int read_latency, const std::string& label) {
  const shm::EePoint& point = ee_point("p3");
  for (int order = 0; order < 2; order++) {
    Rng rng(bench.seed + 4100 + order);
    if (read_latency > 0) {
      bench.mem.cfg.read_latency_min = read_latency;
      bench.mem.cfg.read_latency_max = read_latency;
    }
    bench.reset();
    Software sw(bench);
    standard_setup(bench, sw);
    Layout layout;

    struct Plan { int e; bool dci; };
    std::vector<Plan> plans;
    const int levels[3] = {108, 216, 432};
    for (int level = 0; level < 3; level++)
      for (int c = 0; c < 16; c++) plans.push_back({levels[level], c % 8 == 3});
    if (order == 1)
      for (size_t i = plans.size() - 1; i > 0; i--) std::swap(plans[i], plans[rng.below(static_cast<uint32_t>(i + 1))]);

    SetBuilder set(bench, layout, rng);
    set.desc.size_a[0]    = 40;
    set.desc.metric_limit = point.limit;
    for (const auto& plan : plans) {
      if (plan.dci) set.add_dci_at(0, 0, plan.e, point, 0x1);
      else set.add_noise_at(plan.e, point, 0x1);
    }
    sw.post_search(set.finish(16), false);
    bench.probe_begin(plans.size());
    const BusyWindow window = run_and_watch(bench, sw, 4000000);
    const double span = static_cast<double>(window.last - window.first);
    double lowest = 1.0;
    for (int e = 0; e < bench.engines; e++)
      lowest = std::min(lowest, span > 0 ? window.busy[e] / span : 0.0);
    const std::string name = "engine busy fraction, " + label + (order ? "random order" : "aggregation-level order");
    if (bench.build == 0) report_figure(name + " (%)", 100.0 * lowest, ">= 92", lowest >= 0.92);
    else report_figure(name + " (%)", 100.0 * lowest, "(small, info)", true);
    report_idle_split(bench, window, name);
    check_hidden_found(bench, sw.done_jobs.back(), set.hidden);
    sw.check_end();
  }
}

}  // namespace

SHM_TEST(perf_busy, 8000000) { measure_busy(bench, 0, ""); }

// every LLR read waits 150 cycles, so the feeders must keep reads overlapped
SHM_TEST(perf_busy_lat150, 10000000) { measure_busy(bench, 150, "read latency 150, "); }

// =============================================================================
// Noise-only decode time against the full decode
// =============================================================================

namespace {

// Noise-only candidates at one operating point, decoded once with early exit
// and once more from the same LLRs with EE_DIS set. The figure is the mean
// decode time of the first pass against that of the second.
void measure_noise(Bench& bench, const std::string& point_name, const std::vector<int>& sizes, int per_size) {
  const shm::EePoint& point = ee_point(point_name);
  Rng rng(bench.seed + 4200 + static_cast<uint64_t>(point_name.back()));
  bench.reset();
  Software sw(bench);
  standard_setup(bench, sw);
  Layout layout;
  std::printf("  point %s: Es/N0 %.2f dB, scale %.2f, metric limit %u\n", point.name, point.snr_db, point.scale,
              point.limit);

  double per_job[2] = {0, 0};
  uint32_t early[2] = {0, 0};
  std::vector<shm::Candidate> cands;
  for (int pass = 0; pass < 2; pass++) {
    SetBuilder set(bench, layout, rng);
    set.desc.size_a[0]    = 40;
    set.desc.metric_limit = point.limit;
    set.desc.ee_dis       = pass == 1;
    if (pass == 0) {
      for (int c = 0; c < per_size; c++)
        for (int e : sizes) set.add_noise_at(e, point, 0x1);
    } else {
      for (const auto& cand : cands) set.add_at(cand.llr_addr, cand.e, cand.mask);
    }
    cands = set.cands;
    sw.post_search(set.finish(16), false);
    const BusyWindow window = run_and_watch(bench, sw, 4000000);
    uint32_t busy = 0, jobs = 0;
    for (int e = 0; e < bench.engines; e++) {
      busy += window.busy[e];
      jobs += window.jobs[e];
      early[pass] += window.early[e];
    }
    bench.check_eq("decode jobs of the measurement set", cands.size(), jobs, "noise-only set at " + point_name);
    per_job[pass] = jobs ? static_cast<double>(busy) / jobs : 0;
  }

  std::string label = point_name;
  label[0] = 'P';
  label += ", N";
  for (int e : sizes) label += " " + std::to_string(shm::construct(40, e).g.N);
  const double ratio = per_job[1] > 0 ? per_job[0] / per_job[1] : 1.0;
  report_figure("noise-only mean decode, early exit, " + label + " (cycles)", per_job[0], "(info)", true);
  report_figure("noise-only mean decode, full, " + label + " (cycles)", per_job[1], "(info)", true);
  report_figure("noise-only early exits, " + label, early[0], "(info)", true);
  report_figure("noise-only decode time against full, " + label + " (%)", 100.0 * ratio, "<= 70",
                per_job[1] > 0 && ratio <= 0.70);
  sw.check_end();
}

}  // namespace

// one test per point, so that a known miss names its point
SHM_TEST(perf_noise_p1, 4000000) { measure_noise(bench, "p1", {864}, 24); }
SHM_TEST(perf_noise_p2, 4000000) { measure_noise(bench, "p2", {864}, 24); }
SHM_TEST(perf_noise_p3, 4000000) { measure_noise(bench, "p3", {108, 216, 432}, 8); }

}  // namespace shm_tb
