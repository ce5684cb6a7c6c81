// =============================================================================
// mergesort.c
// Top-down merge sort on random and nearly sorted keys
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xa6b758e2dec59e67ull;

#define KEY_COUNT       600
#define INSERTION_LIMIT 6
#define SWAP_COUNT      12

static uint32_t keys[KEY_COUNT];
static uint32_t scratch[KEY_COUNT];

// ----------------------------------------------------------------------------
// Sort
// ----------------------------------------------------------------------------
static void insertion_sort(uint32_t *values, int low, int high)
{
  for (int i = low + 1; i < high; i++) {
    uint32_t value = values[i];
    int      j = i - 1;

    while (j >= low && values[j] > value) {
      values[j + 1] = values[j];
      j--;
    }
    values[j + 1] = value;
  }
}

static void merge(uint32_t *values, int low, int middle, int high)
{
  int left = low;
  int right = middle;
  int out = low;

  while (left < middle && right < high) {
    if (values[right] < values[left])
      scratch[out++] = values[right++];
    else
      scratch[out++] = values[left++];
  }
  while (left < middle)
    scratch[out++] = values[left++];
  while (right < high)
    scratch[out++] = values[right++];

  for (int i = low; i < high; i++)
    values[i] = scratch[i];
}

static void merge_sort(uint32_t *values, int low, int high)
{
  int middle;

  if (high - low <= INSERTION_LIMIT) {
    insertion_sort(values, low, high);
    return;
  }

  middle = low + (high - low) / 2;
  merge_sort(values, low, middle);
  merge_sort(values, middle, high);

  // already ordered halves skip the merge
  if (values[middle - 1] <= values[middle])
    return;
  merge(values, low, middle, high);
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
static uint64_t check(uint64_t sum_before)
{
  uint64_t checksum = 0;
  uint64_t sum_after = 0;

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
  uint64_t sum = 0;

  // random keys
  for (int i = 0; i < KEY_COUNT; i++) {
    keys[i] = bench_random(&seed) % 100000;
    sum += keys[i];
  }
  merge_sort(keys, 0, KEY_COUNT);
  checksum = bench_mix(checksum, check(sum));

  // nearly sorted keys
  for (int i = 0; i < SWAP_COUNT; i++) {
    int      a = bench_random(&seed) % KEY_COUNT;
    int      b = bench_random(&seed) % KEY_COUNT;
    uint32_t value = keys[a];

    keys[a] = keys[b];
    keys[b] = value;
  }
  merge_sort(keys, 0, KEY_COUNT);
  checksum = bench_mix(checksum, check(sum));

  // descending keys
  for (int i = 0; i < KEY_COUNT / 2; i++) {
    uint32_t value = keys[i];

    keys[i] = keys[KEY_COUNT - 1 - i];
    keys[KEY_COUNT - 1 - i] = value;
  }
  merge_sort(keys, 0, KEY_COUNT);
  checksum = bench_mix(checksum, check(sum));

  return checksum;
}
