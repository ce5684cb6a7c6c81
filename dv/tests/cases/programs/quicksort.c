// =============================================================================
// quicksort.c
// Recursive quicksort with insertion sort on short runs
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x2b517ead6bfd6acdull;

#define KEY_COUNT       1200
#define INSERTION_LIMIT 8

static uint32_t keys[KEY_COUNT];

// ----------------------------------------------------------------------------
// Sort
// ----------------------------------------------------------------------------
static void insertion_sort(uint32_t *values, int low, int high)
{
  for (int i = low + 1; i <= high; i++) {
    uint32_t value = values[i];
    int      j = i - 1;

    while (j >= low && values[j] > value) {
      values[j + 1] = values[j];
      j--;
    }
    values[j + 1] = value;
  }
}

static void swap(uint32_t *values, int a, int b)
{
  uint32_t value = values[a];

  values[a] = values[b];
  values[b] = value;
}

static void quick_sort(uint32_t *values, int low, int high)
{
  int      middle;
  int      i;
  int      j;
  uint32_t pivot;

  if (high - low < INSERTION_LIMIT) {
    insertion_sort(values, low, high);
    return;
  }

  // median of three
  middle = low + (high - low) / 2;
  if (values[middle] < values[low])
    swap(values, middle, low);
  if (values[high] < values[low])
    swap(values, high, low);
  if (values[high] < values[middle])
    swap(values, high, middle);
  pivot = values[middle];

  // Hoare partition
  i = low - 1;
  j = high + 1;
  for (;;) {
    do
      i++;
    while (values[i] < pivot);
    do
      j--;
    while (values[j] > pivot);
    if (i >= j)
      break;
    swap(values, i, j);
  }

  quick_sort(values, low, j);
  quick_sort(values, j + 1, high);
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
static uint64_t sort_and_check(uint32_t mask, uint32_t *seed)
{
  uint64_t checksum = 0;
  uint64_t sum_before = 0;
  uint64_t sum_after = 0;

  for (int i = 0; i < KEY_COUNT; i++) {
    keys[i] = bench_random(seed) & mask;
    sum_before += keys[i];
  }

  quick_sort(keys, 0, KEY_COUNT - 1);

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

  // distinct keys, then heavy duplicates
  checksum = bench_mix(checksum, sort_and_check(0xffffffffu, &seed));
  checksum = bench_mix(checksum, sort_and_check(0x3fu, &seed));
  return checksum;
}
