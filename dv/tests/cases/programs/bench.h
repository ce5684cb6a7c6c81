// =============================================================================
// bench.h
// Shared helpers for the test programs
// =============================================================================

#ifndef BENCH_H
#define BENCH_H

#include <stdint.h>
#include <stddef.h>

// ----------------------------------------------------------------------------
// Per-program entry and result
// ----------------------------------------------------------------------------
extern const uint64_t bench_expected;
extern int            bench_error;

uint64_t bench_run(void);

// Codes 2 to 63 are the programs' own checks, 1 is a checksum mismatch.
static inline void bench_fail(int code)
{
  if (bench_error == 0)
    bench_error = code;
}

// ----------------------------------------------------------------------------
// Pseudo-random numbers and checksum
// ----------------------------------------------------------------------------
#define BENCH_SEED 0x2545f491u

static inline uint32_t bench_random(uint32_t *state)
{
  uint32_t value = *state;

  value ^= value << 13;
  value ^= value >> 17;
  value ^= value << 5;
  *state = value;
  return value;
}

static inline uint64_t bench_mix(uint64_t sum, uint64_t value)
{
  sum ^= value;
  sum *= 0x100000001b3ull;
  return sum ^ (sum >> 29);
}

#endif
