// =============================================================================
// shm_axi_mem.cpp
// AXI4 slave memory model with random stalls
// =============================================================================

#include "shm_axi_mem.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vshm_tb_top.h"
#include "shm_bench.h"

namespace shm_tb {

namespace {

constexpr uint32_t kPageBytes = 4096;
constexpr uint32_t kBeatBytes = 16;
constexpr uint32_t kBlockBytes = 256;
constexpr uint32_t kLlrBlockBytes = 1024;
constexpr int      kMaxOutstanding = 8;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

AxiMem::AxiMem() : rng_(1) {}

// =============================================================================
// Backdoor
// =============================================================================

uint8_t AxiMem::read8(uint32_t addr) const {
  auto page = pages_.find(addr / kPageBytes);
  return page == pages_.end() ? 0 : page->second[addr % kPageBytes];
}

void AxiMem::write8(uint32_t addr, uint8_t value) {
  auto& page = pages_[addr / kPageBytes];
  if (page.empty()) page.assign(kPageBytes, 0);
  page[addr % kPageBytes] = value;
}

uint32_t AxiMem::read32(uint32_t addr) const {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= static_cast<uint32_t>(read8(addr + i)) << (8 * i);
  return value;
}

void AxiMem::write32(uint32_t addr, uint32_t value) {
  for (int i = 0; i < 4; i++) write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
}

void AxiMem::read_block(uint32_t addr, uint8_t* dst, size_t len) const {
  for (size_t i = 0; i < len; i++) dst[i] = read8(addr + static_cast<uint32_t>(i));
}

void AxiMem::write_block(uint32_t addr, const uint8_t* src, size_t len) {
  for (size_t i = 0; i < len; i++) write8(addr + static_cast<uint32_t>(i), src[i]);
}

void AxiMem::fill(uint32_t addr, uint8_t value, size_t len) {
  for (size_t i = 0; i < len; i++) write8(addr + static_cast<uint32_t>(i), value);
}

// =============================================================================
// Error injection
// =============================================================================

void AxiMem::add_error(uint32_t lo, uint32_t hi, uint8_t resp, bool on_read, bool on_write) {
  errors_.push_back({lo, hi, resp, on_read, on_write});
}

uint8_t AxiMem::beat_resp(uint32_t beat_addr, bool read) const {
  for (const auto& range : errors_) {
    if (read ? !range.on_read : !range.on_write) continue;
    if (beat_addr < range.hi && beat_addr + kBeatBytes > range.lo) return range.resp;
  }
  return 0;
}

bool AxiMem::read_fails(uint32_t addr, uint32_t len) const {
  if (len == 0) return false;
  for (uint32_t beat = addr & ~(kBeatBytes - 1); beat < addr + len; beat += kBeatBytes) {
    if (beat_resp(beat, true)) return true;
  }
  return false;
}

bool AxiMem::write_fails(uint32_t addr, uint32_t len) const {
  if (len == 0) return false;
  for (uint32_t beat = addr & ~(kBeatBytes - 1); beat < addr + len; beat += kBeatBytes) {
    if (beat_resp(beat, false)) return true;
  }
  return false;
}

// =============================================================================
// Read stalls and the read log
// =============================================================================

int AxiMem::stall_reads(uint32_t lo, uint32_t hi, int id) {
  stalls_.push_back({lo, hi, id, true});
  return static_cast<int>(stalls_.size()) - 1;
}

bool AxiMem::stalled(const ReadLog& read) const {
  const uint32_t first = read.addr & ~(kBeatBytes - 1);
  const uint32_t end   = first + kBeatBytes * static_cast<uint32_t>(read.beats);
  for (const auto& stall : stalls_) {
    if (!stall.active || (stall.id >= 0 && stall.id != read.id)) continue;
    if (first < stall.hi && end > stall.lo) return true;
  }
  return false;
}

ReadSeen AxiMem::find_read(uint8_t id, uint32_t addr, uint32_t len, uint64_t from) const {
  ReadSeen seen;
  for (const ReadLog& read : reads) {
    const uint32_t first = read.addr & ~(kBeatBytes - 1);
    if (read.id != id || read.ar_cycle < from) continue;
    if (addr < first || addr + len > first + kBeatBytes * static_cast<uint32_t>(read.beats)) continue;
    seen.issued         = true;
    seen.ar_cycle       = read.ar_cycle;
    seen.ar_valid_cycle = read.ar_valid_cycle;
    seen.returned       = true;
    for (uint32_t beat = (addr - first) / kBeatBytes; beat <= (addr + len - 1 - first) / kBeatBytes; beat++) {
      if (beat >= read.beat_cycle.size()) {
        seen.returned = false;
        break;
      }
      seen.r_cycle = std::max(seen.r_cycle, read.beat_cycle[beat]);
      seen.error |= read.beat_resp[beat] != 0;
    }
    if (!seen.returned) seen.r_cycle = 0;
    return seen;
  }
  return seen;
}

// =============================================================================
// Reset
// =============================================================================

void AxiMem::reset() {
  for (auto& queue : read_q_) queue.clear();
  for (auto& queue : b_q_) queue.clear();
  aw_q_.clear();
  w_q_.clear();
  aw_ready_ = w_ready_ = ar_ready_ = b_valid_ = r_valid_ = false;
  r_cur_id_           = -1;
  r_lock_id_          = -1;
  reads_outstanding   = 0;
  writes_outstanding  = 0;
  aw_held_ = w_held_ = ar_held_ = Held{};
  ar_raised_ = 0;
  lite_wr_   = LiteWrite{};
  cpl_base_  = 0;
  cpl_log_   = 1;
  cpl_en_    = false;
  cpl_open_.clear();
}

std::string AxiMem::state() const {
  size_t b_pending = 0;
  for (const auto& queue : b_q_) b_pending += queue.size();
  return std::to_string(aw_q_.size()) + " AW awaiting W beats, " + std::to_string(w_q_.size()) +
         " W beats awaiting AW, " + std::to_string(b_pending) + " B responses not taken";
}

// =============================================================================
// Drive
// =============================================================================

void AxiMem::drive(Vshm_tb_top* top) {
  if (in_reset) {
    top->aw_ready = top->w_ready = top->ar_ready = top->b_valid = top->r_valid = 0;
    return;
  }

  aw_ready_ = rng_.percent(cfg.aw_ready_pct);
  // A beat for an accepted AW is always taken, so that w_early_beats of 0 cannot block W.
  w_ready_  = rng_.percent(cfg.w_ready_pct) &&
             (!aw_q_.empty() || static_cast<int>(w_q_.size()) < cfg.w_early_beats);
  const bool ar_closed = now_ >= ar_closed_from_ && now_ < ar_closed_until_;
  ar_ready_ = rng_.percent(cfg.ar_ready_pct) && !ar_closed;

  // write response
  if (!b_valid_ && rng_.percent(cfg.b_valid_pct)) {
    int ready_ids[16];
    int count = 0;
    for (int id = 0; id < 16; id++) {
      if (!b_q_[id].empty() && b_q_[id].front().ready_cycle <= now_) ready_ids[count++] = id;
    }
    if (count) {
      b_cur_   = b_q_[ready_ids[rng_.below(count)]].front();
      b_valid_ = true;
    }
  }

  // read data
  if (!r_valid_ && rng_.percent(cfg.r_valid_pct)) {
    int ready_ids[16];
    int count = 0;
    for (int id = 0; id < 16; id++) {
      if (read_q_[id].empty() || read_q_[id].front().ready_cycle > now_) continue;
      if (stalled(reads[read_q_[id].front().log_index])) continue;
      if (!cfg.interleave && r_lock_id_ >= 0 && id != r_lock_id_) continue;
      ready_ids[count++] = id;
    }
    if (count) {
      r_cur_id_ = ready_ids[rng_.below(count)];
      r_valid_  = true;
    }
  }

  top->aw_ready = aw_ready_;
  top->w_ready  = w_ready_;
  top->ar_ready = ar_ready_;
  top->b_valid  = b_valid_;
  top->b_id     = b_valid_ ? b_cur_.id : 0;
  top->b_resp   = b_valid_ ? b_cur_.resp : 0;
  top->r_valid  = r_valid_;
  if (r_valid_) {
    const ReadBurst& burst = read_q_[r_cur_id_].front();
    const uint32_t   beat  = (burst.addr & ~(kBeatBytes - 1)) + kBeatBytes * burst.beat;
    const uint8_t    resp  = beat_resp(beat, true);
    for (int word = 0; word < 4; word++) {
      top->r_data[word] = resp ? 0xDEADBEEFu : read32(beat + 4 * word);
    }
    top->r_id   = burst.id;
    top->r_resp = resp;
    top->r_last = burst.beat == burst.len;
  } else {
    for (int word = 0; word < 4; word++) top->r_data[word] = 0;
    top->r_id   = 0;
    top->r_resp = 0;
    top->r_last = 0;
  }
}

// =============================================================================
// Checks
// =============================================================================

void AxiMem::violation(uint64_t cycle, const std::string& what) {
  if (violations.size() < 20) violations.push_back("cycle " + std::to_string(cycle) + ": " + what);
}

void AxiMem::check_stable(Held& held, bool valid, bool ready, const uint64_t* key, int n,
                          uint64_t cycle, const char* channel) {
  if (held.valid) {
    if (!valid) violation(cycle, std::string(channel) + " valid dropped before ready");
    else if (std::memcmp(held.key, key, sizeof(uint64_t) * n) != 0)
      violation(cycle, std::string(channel) + " payload changed before ready");
  }
  held.valid = valid && !ready;
  std::memcpy(held.key, key, sizeof(uint64_t) * n);
}

void AxiMem::check_ax(uint64_t cycle, const char* channel, int id, uint32_t addr, int len, int size,
                      int burst, int lock, int cache, int prot, int qos) {
  const std::string name(channel);
  // LLR reads (AR ID 2) run to 64 beats inside 1 KB, every other burst to 16 inside 256 bytes
  const bool     llr   = name == "AR" && id == 2;
  const uint32_t block = llr ? kLlrBlockBytes : kBlockBytes;
  if (kBeatBytes * static_cast<uint32_t>(len + 1) > block)
    violation(cycle, name + " ID " + std::to_string(id) + " burst of " + std::to_string(len + 1) +
                         " beats");
  if ((addr % block) / kBeatBytes + static_cast<uint32_t>(len) >= block / kBeatBytes)
    violation(cycle, name + " ID " + std::to_string(id) + " burst at " + hex(addr) + " crosses a " +
                         std::to_string(block) + "-byte boundary");
  if (size != 4) violation(cycle, name + " size " + std::to_string(size));
  if (burst != 1) violation(cycle, name + " burst type " + std::to_string(burst));
  if (lock != 0 || cache != 3 || prot != 0 || qos != 0)
    violation(cycle, name + " lock/cache/prot/qos not 0/0011/000/0");
  const uint32_t first = addr & ~(kBeatBytes - 1);
  const uint32_t last  = first + kBeatBytes * (len + 1) - 1;
  if ((first / kPageBytes) != (last / kPageBytes))
    violation(cycle, name + " burst at " + hex(addr) + " crosses 4 KB");
}

// =============================================================================
// Completion ring
// =============================================================================

// The slave takes one write at a time, with AW and W in either order.
void AxiMem::snoop_lite(Vshm_tb_top* top) {
  if (top->lite_aw_valid && top->lite_aw_ready) {
    lite_wr_.aw   = true;
    lite_wr_.addr = top->lite_aw_addr;
  }
  if (top->lite_w_valid && top->lite_w_ready) {
    lite_wr_.w    = true;
    lite_wr_.data = top->lite_w_data;
    lite_wr_.strb = top->lite_w_strb;
  }
  if (!lite_wr_.aw || !lite_wr_.w) return;

  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++)
    if ((lite_wr_.strb >> byte) & 1) mask |= 0xFFu << (8 * byte);
  const uint32_t word = lite_wr_.addr & 0xFFCu;
  if (word == reg::kCplCtrl && (mask & 1)) {
    cpl_en_ = lite_wr_.data & 1;
  } else if (word == reg::kCplBase && !cpl_en_) {
    cpl_base_ = ((cpl_base_ & ~mask) | (lite_wr_.data & mask)) & ~15u;
  } else if (word == reg::kCplSize && !cpl_en_ && (mask & 0xF)) {
    cpl_log_ = lite_wr_.data & 15u;
    if (cpl_log_ == 0) cpl_log_ = 1;
  }
  lite_wr_ = LiteWrite{};
}

bool AxiMem::in_cpl_ring(uint32_t addr, int beats) const {
  const uint64_t first = addr & ~(kBeatBytes - 1);
  const uint64_t end   = first + uint64_t(kBeatBytes) * beats;
  const uint64_t lo    = cpl_base_;
  const uint64_t hi    = lo + (uint64_t(16) << cpl_log_);
  return first < hi && end > lo;
}

// =============================================================================
// Sample
// =============================================================================

void AxiMem::match_write_beats(uint64_t cycle) {
  while (!aw_q_.empty() && !w_q_.empty()) {
    WriteBurst&    burst = aw_q_.front();
    const WBeat    beat  = w_q_.front();
    const uint32_t base  = (burst.addr & ~(kBeatBytes - 1)) + kBeatBytes * burst.beat;
    w_q_.pop_front();

    if (burst.beat == 0) {
      const uint16_t below = static_cast<uint16_t>((1u << (burst.addr % kBeatBytes)) - 1);
      if (beat.strb & below) violation(cycle, "W strobe below burst address " + hex(burst.addr));
    }
    if (beat.last != (burst.beat == burst.len))
      violation(cycle, "WLAST wrong on beat " + std::to_string(burst.beat) + " of burst at " +
                           hex(burst.addr));

    const uint8_t resp = beat_resp(base, false);
    if (resp) burst.resp = resp;
    WriteLog& log = writes[burst.log_index];
    for (uint32_t byte = 0; byte < kBeatBytes; byte++) {
      if (!((beat.strb >> byte) & 1)) continue;
      if (!resp) write8(base + byte, beat.data[byte]);
      const int64_t offset = static_cast<int64_t>(base + byte) - burst.addr;
      if (offset >= 0 && offset < 64) {
        if (log.data.size() <= static_cast<size_t>(offset)) log.data.resize(offset + 1, 0);
        log.data[offset] = beat.data[byte];
      }
    }

    if (burst.beat == burst.len) {
      const uint64_t ready = cycle + rng_.range(0, cfg.write_latency_max);
      b_q_[burst.id].push_back({burst.id, burst.resp, ready, burst.log_index});
      log.resp = burst.resp;
      aw_q_.pop_front();
    } else {
      burst.beat++;
    }
  }
}

void AxiMem::sample(Vshm_tb_top* top, uint64_t cycle, bool in_reset) {
  now_ = cycle + 1;

  if (in_reset) {
    if (top->aw_valid || top->w_valid || top->ar_valid || top->b_ready || top->r_ready)
      violation(cycle, "AXI valid or ready output high in reset");
    reset();
    return;
  }

  snoop_lite(top);

  // write address
  {
    const uint64_t key[3] = {top->aw_id, top->aw_addr,
                             static_cast<uint64_t>(top->aw_len) | (uint64_t(top->aw_size) << 8) |
                                 (uint64_t(top->aw_burst) << 12) | (uint64_t(top->aw_lock) << 16) |
                                 (uint64_t(top->aw_cache) << 20) | (uint64_t(top->aw_prot) << 24) |
                                 (uint64_t(top->aw_qos) << 28)};
    check_stable(aw_held_, top->aw_valid, aw_ready_, key, 3, cycle, "AW");
    if (top->aw_valid && aw_ready_) {
      check_ax(cycle, "AW", top->aw_id, top->aw_addr, top->aw_len, top->aw_size, top->aw_burst,
               top->aw_lock, top->aw_cache, top->aw_prot, top->aw_qos);
      writes.push_back({static_cast<uint8_t>(top->aw_id), top->aw_addr, top->aw_len + 1, cycle, 0,
                        0, {}});
      aw_q_.push_back({static_cast<uint8_t>(top->aw_id), top->aw_addr, top->aw_len, 0, 0,
                       writes.size() - 1});
      if (++writes_outstanding > kMaxOutstanding)
        violation(cycle, "more than eight write bursts outstanding");
      if (writes_outstanding > peak_writes) peak_writes = writes_outstanding;

      // one completion-record write outstanding at a time
      if (in_cpl_ring(top->aw_addr, top->aw_len + 1)) {
        cpl_open_.push_back(writes.size() - 1);
        if (cpl_open_.size() > 1) {
          const WriteLog& open = writes[cpl_open_.front()];
          violation(cycle, "completion-record write at " + hex(top->aw_addr) + " (ID " +
                               std::to_string(top->aw_id) + ") accepted while the one at " +
                               hex(open.addr) + " from cycle " + std::to_string(open.aw_cycle) +
                               " has no B");
        }
      }
      match_write_beats(cycle);
    }
  }

  // write data
  {
    const uint64_t key[3] = {uint64_t(top->w_data[0]) | (uint64_t(top->w_data[1]) << 32),
                             uint64_t(top->w_data[2]) | (uint64_t(top->w_data[3]) << 32),
                             uint64_t(top->w_strb) | (uint64_t(top->w_last) << 16)};
    check_stable(w_held_, top->w_valid, w_ready_, key, 3, cycle, "W");
    if (top->w_valid && w_ready_) {
      WBeat beat;
      for (int byte = 0; byte < 16; byte++)
        beat.data[byte] = static_cast<uint8_t>(top->w_data[byte / 4] >> (8 * (byte % 4)));
      beat.strb = top->w_strb;
      beat.last = top->w_last;
      w_q_.push_back(beat);
      match_write_beats(cycle);
    }
  }

  // write response
  if (b_valid_ && top->b_ready) {
    b_q_[b_cur_.id].pop_front();
    b_done[b_cur_.id]++;
    writes[b_cur_.log_index].b_cycle = cycle;
    writes_outstanding--;
    cpl_open_.erase(std::remove(cpl_open_.begin(), cpl_open_.end(), b_cur_.log_index), cpl_open_.end());
    b_valid_ = false;
  }

  // read address
  {
    const uint64_t key[3] = {top->ar_id, top->ar_addr,
                             static_cast<uint64_t>(top->ar_len) | (uint64_t(top->ar_size) << 8) |
                                 (uint64_t(top->ar_burst) << 12) | (uint64_t(top->ar_lock) << 16) |
                                 (uint64_t(top->ar_cache) << 20) | (uint64_t(top->ar_prot) << 24) |
                                 (uint64_t(top->ar_qos) << 28)};
    if (top->ar_valid && !ar_held_.valid) ar_raised_ = cycle;
    check_stable(ar_held_, top->ar_valid, ar_ready_, key, 3, cycle, "AR");
    if (top->ar_valid && ar_ready_) {
      check_ax(cycle, "AR", top->ar_id, top->ar_addr, top->ar_len, top->ar_size, top->ar_burst,
               top->ar_lock, top->ar_cache, top->ar_prot, top->ar_qos);
      const uint64_t ready = cycle + rng_.range(cfg.read_latency_min, cfg.read_latency_max);
      read_q_[top->ar_id & 15].push_back(
          {static_cast<uint8_t>(top->ar_id), top->ar_addr, top->ar_len, 0, ready, reads.size()});
      reads.push_back({static_cast<uint8_t>(top->ar_id), top->ar_addr, top->ar_len + 1, cycle, ar_raised_});
      if (++reads_outstanding > kMaxOutstanding)
        violation(cycle, "more than eight read bursts outstanding");
      if (reads_outstanding > peak_reads) peak_reads = reads_outstanding;
    }
  }

  // read data
  if (r_valid_) {
    if (!top->r_ready) {
      violation(cycle, "RREADY low with read data offered");
    } else {
      ReadBurst&     burst = read_q_[r_cur_id_].front();
      const uint32_t beat  = (burst.addr & ~(kBeatBytes - 1)) + kBeatBytes * burst.beat;
      ReadLog&       log   = reads[burst.log_index];
      log.beat_cycle.push_back(cycle);
      log.beat_resp.push_back(beat_resp(beat, true));
      beats_read++;
      if (burst.beat == burst.len) {
        read_q_[r_cur_id_].pop_front();
        reads_outstanding--;
        r_lock_id_ = -1;
      } else {
        burst.beat++;
        r_lock_id_ = r_cur_id_;
      }
      r_valid_ = false;
    }
  }
}

}  // namespace shm_tb
