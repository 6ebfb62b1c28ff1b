// =============================================================================
// shm_lite_drv.h
// AXI4-Lite register driver with AW/W skew
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "shm_rand.h"

class Vshm_tb_top;

namespace shm_tb {

struct LiteOp {
  bool     write       = false;
  uint32_t addr        = 0;
  uint32_t data        = 0;
  uint8_t  strb        = 0xF;
  int      skew        = 0;     // > 0: W follows AW by skew cycles, < 0: AW follows W
  bool     done        = false;
  bool     dropped     = false; // cut off by a reset
  uint32_t rdata       = 0;
  uint8_t  resp        = 0;
  uint64_t start_cycle = 0;     // first cycle presented
  uint64_t accept_cycle = 0;    // AR, or the later of AW and W
  uint64_t done_cycle  = 0;
};

using LiteHandle = std::shared_ptr<LiteOp>;

class LiteDriver {
 public:
  LiteHandle write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, int skew = 0);
  LiteHandle read(uint32_t addr);

  void seed(uint64_t s) { rng_.seed(s); }
  void drive(Vshm_tb_top* top);
  void sample(Vshm_tb_top* top, uint64_t cycle, bool in_reset);
  void reset();
  bool idle() const { return !wcur_ && !rcur_ && wq_.empty() && rq_.empty(); }

  int  b_ready_pct = 80;
  int  r_ready_pct = 80;
  bool in_reset    = false;
  std::vector<std::string> violations;

  // called with every completed read, for register invariants
  void (*on_read)(void* context, const LiteOp& op) = nullptr;
  void* on_read_context = nullptr;

 private:
  void violation(uint64_t cycle, const std::string& what);

  Rng rng_{7};
  uint64_t now_ = 0;

  std::deque<LiteHandle> wq_, rq_;
  LiteHandle wcur_, rcur_;
  bool aw_done_ = false, w_done_ = false, ar_done_ = false;
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool b_ready_ = false, r_ready_ = false;
  uint64_t aw_cycle_ = 0, w_cycle_ = 0;

  bool     b_held_ = false, r_held_ = false;
  uint64_t b_key_ = 0, r_key_ = 0;
};

}  // namespace shm_tb
