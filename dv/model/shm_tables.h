// =============================================================================
// shm_tables.h
// 38.212 constant tables
// =============================================================================

#pragma once

namespace shm {

extern const int kReliability[1024];
extern const int kInterleaverMax[164];
extern const int kSubblock[32];

}  // namespace shm
