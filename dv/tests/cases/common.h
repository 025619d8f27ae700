// =============================================================================
// common.h : shared helpers of the trace programs
// =============================================================================

#ifndef COMMON_H
#define COMMON_H

#include <stdint.h>

#define ALIGNED(n) __attribute__((aligned(n)))

// Small linear congruential source, so that every run makes the same trace
static inline uint64_t next_random(uint64_t *state) {
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return *state >> 11;
}

#endif
