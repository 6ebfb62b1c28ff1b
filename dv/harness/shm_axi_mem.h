// =============================================================================
// shm_axi_mem.h
// AXI4 slave memory model with random stalls
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

#include "shm_rand.h"

class Vshm_tb_top;

namespace shm_tb {

// =============================================================================
// Settings
// =============================================================================

struct AxiMemConfig {
  int  aw_ready_pct     = 70;
  int  w_ready_pct      = 70;
  int  ar_ready_pct     = 70;
  int  b_valid_pct      = 70;
  int  r_valid_pct      = 70;
  int  read_latency_min = 2;
  int  read_latency_max = 24;
  int  write_latency_max = 12;
  bool interleave       = true;   // beats of different IDs may interleave
  int  w_early_beats    = 32;     // W beats accepted ahead of their AW
};

// Beats overlapping [lo, hi) answer with resp.
struct ErrorRange {
  uint32_t lo;
  uint32_t hi;
  uint8_t  resp;
  bool     on_read;
  bool     on_write;
};

// one write burst as seen from the outside
struct WriteLog {
  uint8_t              id;
  uint32_t             addr;
  int                  beats;
  uint64_t             aw_cycle;
  uint64_t             b_cycle;    // 0 until the response is taken
  uint8_t              resp;
  std::vector<uint8_t> data;       // strobed bytes from addr, first 64 only
};

// one read burst: AR, then each R beat as it was taken
struct ReadLog {
  uint8_t               id;
  uint32_t              addr;
  int                   beats;
  uint64_t              ar_cycle;         // handshake
  uint64_t              ar_valid_cycle;   // ARVALID first raised for this burst
  std::vector<uint64_t> beat_cycle = {};
  std::vector<uint8_t>  beat_resp  = {};
};

// Bursts of `id` (any ID when negative) overlapping [lo, hi) return no R beat while
// the stall is active. Later bursts of the same ID wait behind them.
struct ReadStall {
  uint32_t lo;
  uint32_t hi;
  int      id;
  bool     active;
};

// what the log says of the bytes [addr, addr + len) read on `id` from cycle `from` on
struct ReadSeen {
  bool     issued         = false;   // AR accepted
  bool     returned       = false;   // every beat holding the bytes taken
  bool     error          = false;   // SLVERR or DECERR on one of those beats
  uint64_t ar_cycle       = 0;
  uint64_t ar_valid_cycle = 0;       // ARVALID first raised
  uint64_t r_cycle        = 0;       // last beat holding the bytes
};

// =============================================================================
// Memory model
// =============================================================================

class AxiMem {
 public:
  AxiMem();

  AxiMemConfig cfg;

  // backdoor
  uint8_t  read8(uint32_t addr) const;
  void     write8(uint32_t addr, uint8_t value);
  uint32_t read32(uint32_t addr) const;
  void     write32(uint32_t addr, uint32_t value);
  void     read_block(uint32_t addr, uint8_t* dst, size_t len) const;
  void     write_block(uint32_t addr, const uint8_t* src, size_t len);
  void     fill(uint32_t addr, uint8_t value, size_t len);

  // error injection
  void add_error(uint32_t lo, uint32_t hi, uint8_t resp, bool on_read, bool on_write);
  void clear_errors() { errors_.clear(); }
  bool read_fails(uint32_t addr, uint32_t len) const;
  bool write_fails(uint32_t addr, uint32_t len) const;

  // read stalls
  int  stall_reads(uint32_t lo, uint32_t hi, int id = -1);
  void release_stall(int handle) { stalls_[handle].active = false; }
  bool stalled(const ReadLog& read) const;

  // ARREADY held low in cycles [from, until), on top of the random stalls
  void close_ar(uint64_t from, uint64_t until) {
    ar_closed_from_  = from;
    ar_closed_until_ = until;
  }

  // first read on `id` holding [addr, addr + len) whose AR was taken in `from` or later
  ReadSeen find_read(uint8_t id, uint32_t addr, uint32_t len, uint64_t from) const;

  // clocking
  void seed(uint64_t s) { rng_.seed(s); }
  void drive(Vshm_tb_top* top);
  void sample(Vshm_tb_top* top, uint64_t cycle, bool in_reset);
  void reset();
  bool in_reset = false;
  std::string state() const;

  // observation
  std::vector<WriteLog> writes;
  std::vector<ReadLog>  reads;
  int      reads_outstanding  = 0;
  int      writes_outstanding = 0;
  int      peak_reads         = 0;
  int      peak_writes        = 0;
  uint64_t b_done[16]         = {};
  uint64_t beats_read         = 0;
  std::vector<std::string> violations;

 private:
  struct ReadBurst {
    uint8_t  id;
    uint32_t addr;
    int      len;
    int      beat;
    uint64_t ready_cycle;
    size_t   log_index;
  };
  struct WriteBurst {
    uint8_t  id;
    uint32_t addr;
    int      len;
    int      beat;
    uint8_t  resp;
    size_t   log_index;
  };
  struct WBeat {
    std::array<uint8_t, 16> data;
    uint16_t                strb;
    bool                    last;
  };
  struct BResp {
    uint8_t  id;
    uint8_t  resp;
    uint64_t ready_cycle;
    size_t   log_index;
  };
  struct Held {
    bool                    valid = false;
    uint64_t                key[6] = {};
  };

  uint8_t beat_resp(uint32_t beat_addr, bool read) const;
  void    violation(uint64_t cycle, const std::string& what);
  void    check_stable(Held& held, bool valid, bool ready, const uint64_t* key, int n,
                       uint64_t cycle, const char* channel);
  void    check_ax(uint64_t cycle, const char* channel, int id, uint32_t addr, int len, int size,
                   int burst, int lock, int cache, int prot, int qos);
  void    match_write_beats(uint64_t cycle);
  void    snoop_lite(Vshm_tb_top* top);
  bool    in_cpl_ring(uint32_t addr, int beats) const;

  std::unordered_map<uint32_t, std::vector<uint8_t>> pages_;
  std::vector<ErrorRange> errors_;
  std::vector<ReadStall>  stalls_;
  Rng rng_;
  uint64_t now_ = 0;

  // outputs of this cycle
  bool aw_ready_ = false;
  bool w_ready_  = false;
  bool ar_ready_ = false;
  bool b_valid_  = false;
  bool r_valid_  = false;
  BResp b_cur_{};
  int   r_cur_id_ = -1;

  std::deque<ReadBurst>  read_q_[16];
  std::deque<WriteBurst> aw_q_;
  std::deque<WBeat>      w_q_;
  std::deque<BResp>      b_q_[16];
  int                    r_lock_id_ = -1;   // burst in progress when not interleaving

  Held aw_held_, w_held_, ar_held_;
  uint64_t ar_raised_       = 0;
  uint64_t ar_closed_from_  = 0;
  uint64_t ar_closed_until_ = 0;

  // Completion ring registers as written over AXI4-Lite. The model follows the
  // register bus itself, because many tests program the ring without the
  // software layer.
  struct LiteWrite {
    bool     aw   = false;
    bool     w    = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t  strb = 0;
  };
  LiteWrite           lite_wr_;
  uint32_t            cpl_base_ = 0;
  uint32_t            cpl_log_  = 1;
  bool                cpl_en_   = false;
  std::vector<size_t> cpl_open_;   // write log indices
};

}  // namespace shm_tb
