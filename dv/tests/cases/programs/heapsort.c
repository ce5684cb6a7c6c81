// =============================================================================
// heapsort.c
// In-place heap sort with sift-down
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x5796605f6736ec2dull;

#define KEY_COUNT 700

static uint32_t keys[KEY_COUNT];

// ----------------------------------------------------------------------------
// Sort
// ----------------------------------------------------------------------------
static void sift_down(uint32_t *values, int root, int count)
{
  uint32_t value = values[root];

  for (;;) {
    int child = 2 * root + 1;

    if (child >= count)
      break;
    if (child + 1 < count && values[child + 1] > values[child])
      child++;
    if (values[child] <= value)
      break;
    values[root] = values[child];
    root = child;
  }
  values[root] = value;
}

static void heap_sort(uint32_t *values, int count)
{
  for (int root = count / 2 - 1; root >= 0; root--)
    sift_down(values, root, count);

  for (int end = count - 1; end > 0; end--) {
    uint32_t value = values[0];

    values[0] = values[end];
    values[end] = value;
    sift_down(values, 0, end);
  }
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
static uint64_t sort_and_check(uint32_t modulus, uint32_t *seed)
{
  uint64_t checksum = 0;
  uint64_t sum_before = 0;
  uint64_t sum_after = 0;

  for (int i = 0; i < KEY_COUNT; i++) {
    keys[i] = bench_random(seed) % modulus;
    sum_before += keys[i];
  }

  heap_sort(keys, KEY_COUNT);

  for (int i = 0; i < KEY_COUNT; i++) {
    if (i > 0 && keys[i - 1] > keys[i])
      bench_fail(2);
    sum_after += keys[i];
    checksum = bench_mix(checksum, keys[i]);
  }
  if (sum_after != sum_before)
    bench_fail(3);
  return checksum;
}

uint64_t bench_run(void)
{
  uint32_t seed = BENCH_SEED;
  uint64_t checksum = 0;

  // wide and narrow key ranges
  checksum = bench_mix(checksum, sort_and_check(1000000, &seed));
  checksum = bench_mix(checksum, sort_and_check(16, &seed));
  return checksum;
}
