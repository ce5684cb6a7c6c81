// =============================================================================
// host.c
// Host build entry point for checksum cross-checks
// =============================================================================

#include <stdio.h>
#include "bench.h"

int bench_error;

int main(void)
{
  uint64_t checksum = bench_run();

  printf("checksum 0x%016llx expected 0x%016llx error %d\n",
         (unsigned long long)checksum,
         (unsigned long long)bench_expected,
         bench_error);
  return (bench_error != 0 || checksum != bench_expected) ? 1 : 0;
}
