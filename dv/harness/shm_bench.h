// =============================================================================
// shm_bench.h
// Clock, reset, watchdog and register access for tests
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "shm_axi_mem.h"
#include "shm_jobs.h"
#include "shm_lite_drv.h"

class Vshm_tb_top;
class VerilatedContext;
class VerilatedFstC;

namespace shm_tb {

// =============================================================================
// Register map
// =============================================================================

namespace reg {
constexpr uint32_t kId         = 0x000;
constexpr uint32_t kBuild      = 0x004;
constexpr uint32_t kCtrl       = 0x008;
constexpr uint32_t kStatus     = 0x00C;
constexpr uint32_t kIrqStatus  = 0x010;
constexpr uint32_t kIrqEnable  = 0x014;
constexpr uint32_t kCoalCount  = 0x018;
constexpr uint32_t kCoalTimer  = 0x01C;
constexpr uint32_t kErrStatus  = 0x020;
constexpr uint32_t kErrAddr    = 0x024;
constexpr uint32_t kVersion    = 0x028;

constexpr uint32_t kRingBase   = 0x00;
constexpr uint32_t kRingSize   = 0x04;
constexpr uint32_t kRingProd   = 0x08;
constexpr uint32_t kRingCons   = 0x0C;
constexpr uint32_t kRingCtrl   = 0x10;
constexpr uint32_t kRingStat   = 0x14;

constexpr uint32_t kCplBase    = 0x200;
constexpr uint32_t kCplSize    = 0x204;
constexpr uint32_t kCplProd    = 0x208;
constexpr uint32_t kCplCons    = 0x20C;
constexpr uint32_t kCplCtrl    = 0x210;
constexpr uint32_t kCplStat    = 0x214;

constexpr uint32_t kEngBusy    = 0x00;
constexpr uint32_t kEngJobs    = 0x04;
constexpr uint32_t kEngEarly   = 0x08;
constexpr uint32_t kEngMoved   = 0x0C;

constexpr uint32_t kIdValue    = 0x53484D53;
constexpr uint32_t kVersionValue = 0x00010001;
constexpr uint32_t kBuildLarge = 0x00082002;
constexpr uint32_t kBuildSmall = 0x00080801;

inline uint32_t ring(int r, uint32_t offset) { return 0x100 + 0x20 * r + offset; }
inline uint32_t eng(int e, uint32_t offset) { return 0x300 + 0x10 * e + offset; }
}  // namespace reg

// =============================================================================
// Failures
// =============================================================================

struct Hang : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// =============================================================================
// Bench
// =============================================================================

class Bench : public shm::MemoryView {
 public:
  Bench(int build, uint64_t seed, const std::string& trace_file);
  ~Bench() override;

  int      build;
  int      engines;
  uint64_t seed;
  AxiMem     mem;
  LiteDriver lite;
  Vshm_tb_top* top = nullptr;
  uint64_t cycle    = 0;
  uint64_t watchdog = 2000000;
  std::string coverage_file;

  // clocking
  void step(int cycles = 1);
  void reset_assert();
  void reset_release();
  void reset(int cycles = 10);
  bool in_reset() const { return !rst_n_; }
  bool irq() const;
  void wait_until(const std::function<bool()>& cond, uint64_t max_cycles, const std::string& what);
  bool wait_for(const std::function<bool()>& cond, uint64_t max_cycles);

  // registers
  uint32_t rd(uint32_t addr, uint8_t* resp = nullptr);
  void     wr(uint32_t addr, uint32_t data, uint8_t strb = 0xF, int skew = 0, uint8_t* resp = nullptr);
  void     wait_op(const LiteHandle& op, const std::string& what);

  // Engine idle causes, one entry a cycle from probe_start while probe_on is
  // set. Code 5 is code 1 after the last of probe_jobs jobs reached an engine.
  bool                 probe_on    = false;
  uint64_t             probe_start = 0;
  uint64_t             probe_jobs  = 0;
  uint64_t             probe_sent  = 0;
  std::vector<uint8_t> probe_log[2];
  void probe_begin(uint64_t jobs);

  // jobs taken for decoding, from probe_take, every cycle out of reset
  struct Take {
    uint64_t cycle;
    int      engine;
    uint32_t llr_addr;
    int      a;
  };
  std::vector<Take> takes;

  // checks
  int  errors = 0;
  void fail(const std::string& what, const std::string& stimulus, const std::string& expected,
            const std::string& seen);
  bool check_eq(const std::string& what, uint64_t expected, uint64_t seen, const std::string& stimulus);
  void check_protocol();

  // shm::MemoryView
  uint8_t read8(uint32_t addr) const override { return mem.read8(addr); }
  bool    read_fails(uint32_t addr, uint32_t len) const override { return mem.read_fails(addr, len); }
  bool    write_fails(uint32_t addr, uint32_t len) const override { return mem.write_fails(addr, len); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  VerilatedFstC* trace_ = nullptr;
  bool           rst_n_ = false;
  size_t         reported_mem_ = 0;
  size_t         reported_lite_ = 0;
};

std::string hex32(uint32_t value);

}  // namespace shm_tb
