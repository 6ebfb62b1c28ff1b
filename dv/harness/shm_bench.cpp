// =============================================================================
// shm_bench.cpp
// Clock, reset, watchdog and register access for tests
// =============================================================================

#include "shm_bench.h"

#include <cstdio>

#include "Vshm_tb_top.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace shm_tb {

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

extern int    g_argc;
extern char** g_argv;

Bench::Bench(int build_, uint64_t seed_, const std::string& trace_file)
    : build(build_), engines(build_ == 1 ? 1 : 2), seed(seed_), context_(new VerilatedContext) {
  context_->commandArgs(g_argc, g_argv);
  top = new Vshm_tb_top(context_.get());
  mem.seed(seed * 3 + 1);
  lite.seed(seed * 5 + 2);
#if VM_TRACE
  if (!trace_file.empty()) {
    context_->traceEverOn(true);
    trace_ = new VerilatedFstC;
    top->trace(trace_, 99);
    trace_->open(trace_file.c_str());
  }
#else
  (void)trace_file;
#endif
  // An edge on rst_ni is needed for the asynchronous reset to act before the first clock.
  top->clk    = 0;
  top->rst_ni = 1;
  top->eval();
  top->rst_ni = 0;
  mem.in_reset  = true;
  lite.in_reset = true;
  top->eval();
}

Bench::~Bench() {
  top->final();
#if VM_COVERAGE
  if (!coverage_file.empty()) context_->coveragep()->write(coverage_file.c_str());
#endif
#if VM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
  delete top;
}

// =============================================================================
// Clocking
// =============================================================================

void Bench::step(int cycles) {
  for (int i = 0; i < cycles; i++) {
    mem.in_reset  = !rst_n_;
    lite.in_reset = !rst_n_;
    top->rst_ni   = rst_n_;
    mem.drive(top);
    lite.drive(top);
    top->clk = 0;
    top->eval();
#if VM_TRACE
    if (trace_) trace_->dump(2 * cycle);
#endif
    mem.sample(top, cycle, !rst_n_);
    lite.sample(top, cycle, !rst_n_);

    if (probe_on) {
      const uint8_t causes[2] = {top->probe_cause0, top->probe_cause1};
      for (int e = 0; e < 2; e++) {
        uint8_t code = causes[e];
        if (code == 1 && probe_sent >= probe_jobs) code = 5;
        probe_log[e].push_back(code);
      }
      probe_sent += __builtin_popcount(top->probe_sent);
    }
    if (rst_n_ && top->probe_take) {
      const uint32_t addr[2] = {top->probe_take_addr0, top->probe_take_addr1};
      const int      a[2]    = {top->probe_take_a0, top->probe_take_a1};
      for (int e = 0; e < engines; e++)
        if (top->probe_take >> e & 1) takes.push_back({cycle, e, addr[e], a[e]});
    }

    top->clk = 1;
    top->eval();
#if VM_TRACE
    if (trace_) trace_->dump(2 * cycle + 1);
#endif
    context_->timeInc(1);
    cycle++;
    if (cycle >= watchdog) throw Hang("watchdog expired at cycle " + std::to_string(cycle));
  }
  check_protocol();
}

void Bench::probe_begin(uint64_t jobs) {
  probe_on    = true;
  probe_start = cycle;
  probe_jobs  = jobs;
  probe_sent  = 0;
  for (auto& log : probe_log) log.clear();
}

// Reset is asserted between edges, together with the memory model and the register driver.
void Bench::reset_assert() {
  rst_n_      = false;
  top->rst_ni = 0;
  top->eval();
  mem.reset();
  lite.reset();
  mem.in_reset  = true;
  lite.in_reset = true;
}

bool Bench::irq() const { return top->irq_o != 0; }

void Bench::reset_release() { rst_n_ = true; }

void Bench::reset(int cycles) {
  reset_assert();
  step(cycles);
  reset_release();
}

void Bench::wait_until(const std::function<bool()>& cond, uint64_t max_cycles,
                       const std::string& what) {
  const uint64_t end = cycle + max_cycles;
  while (!cond()) {
    if (cycle >= end) throw Hang("timed out waiting for " + what);
    step();
  }
}

bool Bench::wait_for(const std::function<bool()>& cond, uint64_t max_cycles) {
  const uint64_t end = cycle + max_cycles;
  while (!cond()) {
    if (cycle >= end) return false;
    step();
  }
  return true;
}

// =============================================================================
// Registers
// =============================================================================

void Bench::wait_op(const LiteHandle& op, const std::string& what) {
  const uint64_t end = cycle + 2000;
  while (!op->done) {
    if (op->dropped) throw Hang("register access dropped by reset: " + what);
    if (cycle >= end) throw Hang("register access not answered: " + what);
    step();
  }
}

uint32_t Bench::rd(uint32_t addr, uint8_t* resp) {
  auto op = lite.read(addr);
  wait_op(op, "read " + hex32(addr));
  if (resp) *resp = op->resp;
  return op->rdata;
}

void Bench::wr(uint32_t addr, uint32_t data, uint8_t strb, int skew, uint8_t* resp) {
  auto op = lite.write(addr, data, strb, skew);
  wait_op(op, "write " + hex32(addr));
  if (resp) *resp = op->resp;
}

// =============================================================================
// Checks
// =============================================================================

void Bench::fail(const std::string& what, const std::string& stimulus, const std::string& expected,
                 const std::string& seen) {
  errors++;
  if (errors > 12) return;
  std::printf("  FAIL %s (cycle %llu)\n", what.c_str(), static_cast<unsigned long long>(cycle));
  if (!stimulus.empty()) std::printf("    stimulus: %s\n", stimulus.c_str());
  std::printf("    expected: %s\n", expected.c_str());
  std::printf("    seen:     %s\n", seen.c_str());
}

bool Bench::check_eq(const std::string& what, uint64_t expected, uint64_t seen,
                     const std::string& stimulus) {
  if (expected == seen) return true;
  char e[24], s[24];
  std::snprintf(e, sizeof e, "0x%llx", static_cast<unsigned long long>(expected));
  std::snprintf(s, sizeof s, "0x%llx", static_cast<unsigned long long>(seen));
  fail(what, stimulus, e, s);
  return false;
}

void Bench::check_protocol() {
  while (reported_mem_ < mem.violations.size())
    fail("AXI4 protocol", "", "no violation", mem.violations[reported_mem_++]);
  while (reported_lite_ < lite.violations.size())
    fail("AXI4-Lite protocol", "", "no violation", lite.violations[reported_lite_++]);
}

}  // namespace shm_tb
