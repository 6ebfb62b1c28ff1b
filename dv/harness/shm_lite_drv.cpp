// =============================================================================
// shm_lite_drv.cpp
// AXI4-Lite register driver with AW/W skew
// =============================================================================

#include "shm_lite_drv.h"

#include "Vshm_tb_top.h"

namespace shm_tb {

LiteHandle LiteDriver::write(uint32_t addr, uint32_t data, uint8_t strb, int skew) {
  auto op   = std::make_shared<LiteOp>();
  op->write = true;
  op->addr  = addr;
  op->data  = data;
  op->strb  = strb;
  op->skew  = skew;
  wq_.push_back(op);
  return op;
}

LiteHandle LiteDriver::read(uint32_t addr) {
  auto op  = std::make_shared<LiteOp>();
  op->addr = addr;
  rq_.push_back(op);
  return op;
}

void LiteDriver::violation(uint64_t cycle, const std::string& what) {
  if (violations.size() < 20) violations.push_back("cycle " + std::to_string(cycle) + ": " + what);
}

// =============================================================================
// Reset
// =============================================================================

void LiteDriver::reset() {
  for (auto* current : {&wcur_, &rcur_}) {
    if (*current) (*current)->dropped = true;
    current->reset();
  }
  for (auto& op : wq_) op->dropped = true;
  for (auto& op : rq_) op->dropped = true;
  wq_.clear();
  rq_.clear();
  aw_valid_ = w_valid_ = ar_valid_ = b_ready_ = r_ready_ = false;
  b_held_ = r_held_ = false;
}

// =============================================================================
// Drive
// =============================================================================

void LiteDriver::drive(Vshm_tb_top* top) {
  if (in_reset) {
    top->lite_aw_valid = top->lite_w_valid = top->lite_ar_valid = 0;
    top->lite_b_ready = top->lite_r_ready = 0;
    return;
  }

  if (!wcur_ && !wq_.empty()) {
    wcur_ = wq_.front();
    wq_.pop_front();
    wcur_->start_cycle = now_;
    aw_done_ = w_done_ = false;
  }
  if (!rcur_ && !rq_.empty()) {
    rcur_ = rq_.front();
    rq_.pop_front();
    rcur_->start_cycle = now_;
    ar_done_ = false;
  }

  aw_valid_ = w_valid_ = ar_valid_ = false;
  if (wcur_) {
    const uint64_t elapsed = now_ - wcur_->start_cycle;
    aw_valid_ = !aw_done_ && elapsed >= static_cast<uint64_t>(wcur_->skew < 0 ? -wcur_->skew : 0);
    w_valid_  = !w_done_ && elapsed >= static_cast<uint64_t>(wcur_->skew > 0 ? wcur_->skew : 0);
  }
  if (rcur_) ar_valid_ = !ar_done_;
  b_ready_ = rng_.percent(b_ready_pct);
  r_ready_ = rng_.percent(r_ready_pct);

  top->lite_aw_valid = aw_valid_;
  top->lite_aw_addr  = wcur_ ? wcur_->addr : 0;
  top->lite_w_valid  = w_valid_;
  top->lite_w_data   = wcur_ ? wcur_->data : 0;
  top->lite_w_strb   = wcur_ ? wcur_->strb : 0;
  top->lite_b_ready  = b_ready_;
  top->lite_ar_valid = ar_valid_;
  top->lite_ar_addr  = rcur_ ? rcur_->addr : 0;
  top->lite_r_ready  = r_ready_;
}

// =============================================================================
// Sample
// =============================================================================

void LiteDriver::sample(Vshm_tb_top* top, uint64_t cycle, bool in_reset_now) {
  now_ = cycle + 1;
  if (in_reset_now) {
    if (top->lite_aw_ready || top->lite_w_ready || top->lite_ar_ready || top->lite_b_valid ||
        top->lite_r_valid)
      violation(cycle, "AXI-Lite ready or valid output high in reset");
    return;
  }

  // response stability
  const uint64_t b_key = top->lite_b_resp;
  if (b_held_ && (!top->lite_b_valid || b_key != b_key_)) violation(cycle, "B changed before BREADY");
  b_held_ = top->lite_b_valid && !b_ready_;
  b_key_  = b_key;
  const uint64_t r_key = top->lite_r_data | (uint64_t(top->lite_r_resp) << 32);
  if (r_held_ && (!top->lite_r_valid || r_key != r_key_)) violation(cycle, "R changed before RREADY");
  r_held_ = top->lite_r_valid && !r_ready_;
  r_key_  = r_key;

  // write
  if (aw_valid_ && top->lite_aw_ready) {
    aw_done_  = true;
    aw_cycle_ = cycle;
  }
  if (w_valid_ && top->lite_w_ready) {
    w_done_  = true;
    w_cycle_ = cycle;
  }
  if (top->lite_b_valid && b_ready_) {
    if (!wcur_ || !aw_done_ || !w_done_) {
      violation(cycle, "B without a complete write");
    } else {
      wcur_->resp         = top->lite_b_resp;
      wcur_->accept_cycle = aw_cycle_ > w_cycle_ ? aw_cycle_ : w_cycle_;
      wcur_->done_cycle   = cycle;
      wcur_->done         = true;
      wcur_.reset();
    }
  }

  // read
  if (ar_valid_ && top->lite_ar_ready) {
    ar_done_ = true;
    if (rcur_) rcur_->accept_cycle = cycle;
  }
  if (top->lite_r_valid && r_ready_) {
    if (!rcur_ || !ar_done_) {
      violation(cycle, "R without a read");
    } else {
      rcur_->rdata      = top->lite_r_data;
      rcur_->resp       = top->lite_r_resp;
      rcur_->done_cycle = cycle;
      rcur_->done       = true;
      if (on_read) on_read(on_read_context, *rcur_);
      rcur_.reset();
    }
  }
}

}  // namespace shm_tb
