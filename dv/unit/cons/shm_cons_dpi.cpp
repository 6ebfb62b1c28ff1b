// =============================================================================
// shm_cons_dpi.cpp
// Model construction calls for tb_cons
// =============================================================================

#include <exception>

#include "../../model/shm_model.h"

namespace {

shm::Construction g_cons;
bool              g_valid = false;

}  // namespace

extern "C" {

int shm_model_construct(int a, int e) {
  try {
    g_cons  = shm::construct(a, e);
    g_valid = true;
    return 0;
  } catch (const std::exception&) {
    g_valid = false;
    return 1;
  }
}

int shm_model_n_log() { return g_valid ? g_cons.g.n_log : -1; }

int shm_model_mode() {
  if (!g_valid) return -1;
  switch (g_cons.g.mode) {
    case shm::RmMode::Repeat:   return 0;
    case shm::RmMode::Puncture: return 1;
    default:                    return 2;
  }
}

int shm_model_k() { return g_valid ? g_cons.K : -1; }

int shm_model_crc_init() { return g_valid ? static_cast<int>(g_cons.crc_init) : -1; }

int shm_model_role(int i) {
  if (!g_valid || i < 0 || i >= g_cons.g.N) return -1;
  return g_cons.role[i];
}

int shm_model_pi(int k) {
  if (!g_valid || k < 0 || k >= g_cons.K) return -1;
  return g_cons.pi[k];
}

}
