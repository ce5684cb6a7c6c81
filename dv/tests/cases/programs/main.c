// =============================================================================
// main.c
// Target entry point and result check
// =============================================================================

#include "bench.h"

int bench_error;

int main(void)
{
  uint64_t checksum = bench_run();

  if (bench_error != 0)
    return bench_error;
  if (checksum != bench_expected)
    return 1;
  return 0;
}
