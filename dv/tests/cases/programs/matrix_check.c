// =============================================================================
// matrix_check.c
// Matrix loops behind rarely failing checks
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x0de97a6525415616ull;

#define SIZE          16
#define ROUNDS        6
#define SCAN_LENGTH   100
#define SCAN_ROUNDS   40

static int32_t left[SIZE][SIZE];
static int32_t right[SIZE][SIZE];
static int32_t product[SIZE][SIZE];
static int32_t scan[SCAN_LENGTH];

// ----------------------------------------------------------------------------
// Multiply with rare checks
// ----------------------------------------------------------------------------
// The inner check fires about once in 4,096 products and the row check about
// once in 64 rows.
static uint64_t multiply(int *rare_hits, int *row_hits)
{
  uint64_t checksum = 0;

  for (int row = 0; row < SIZE; row++) {
    int32_t row_sum = 0;

    for (int column = 0; column < SIZE; column++) {
      int32_t sum = 0;

      for (int k = 0; k < SIZE; k++) {
        sum += left[row][k] * right[k][column];
        if (((uint32_t)sum & 0xfff) == 0x5a5)
          (*rare_hits)++;
      }
      product[row][column] = sum;
      row_sum += sum;
    }

    if (((uint32_t)row_sum & 0x3f) == 0x11) {
      (*row_hits)++;
      checksum = bench_mix(checksum, (uint64_t)(uint32_t)row_sum);
    }
  }
  return checksum;
}

// ----------------------------------------------------------------------------
// Fixed-length scan with one marked iteration
// ----------------------------------------------------------------------------
// One store before the loop picks the iteration whose branch goes the other
// way, so only the loop position predicts it.
static int64_t marked_scan(int marker)
{
  int64_t total = 0;

  for (int i = 0; i < SCAN_LENGTH; i++) {
    if (i == marker)
      total += scan[i] * 7;
    else
      total += scan[i];
  }
  return total;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t seed = BENCH_SEED;
  uint64_t checksum = 0;
  int      rare_hits = 0;
  int      row_hits = 0;
  int64_t  trace = 0;

  for (int i = 0; i < SIZE; i++) {
    for (int j = 0; j < SIZE; j++) {
      left[i][j] = (int32_t)(bench_random(&seed) % 2001) - 1000;
      right[i][j] = (int32_t)(bench_random(&seed) % 2001) - 1000;
    }
  }

  // repeated products, feeding each result back
  for (int round = 0; round < ROUNDS; round++) {
    checksum = bench_mix(checksum, multiply(&rare_hits, &row_hits));
    for (int i = 0; i < SIZE; i++) {
      for (int j = 0; j < SIZE; j++)
        left[i][j] = (product[i][j] >> 12) % 1000 + (int32_t)(bench_random(&seed) & 15);
    }
    trace += product[round][round];
  }

  // marked scans
  for (int i = 0; i < SCAN_LENGTH; i++)
    scan[i] = (int32_t)(bench_random(&seed) % 100);
  for (int round = 0; round < SCAN_ROUNDS; round++) {
    int marker = (round * 37) % SCAN_LENGTH;

    checksum = bench_mix(checksum, (uint64_t)marked_scan(marker));
  }

  checksum = bench_mix(checksum, (uint64_t)rare_hits);
  checksum = bench_mix(checksum, (uint64_t)row_hits);
  checksum = bench_mix(checksum, (uint64_t)trace);
  return checksum;
}
