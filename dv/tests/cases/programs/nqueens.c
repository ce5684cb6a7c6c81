// =============================================================================
// nqueens.c
// N-queens backtracking search
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xd781eb30b6982c93ull;

#define BOARD_LIMIT 8

static int column_of[BOARD_LIMIT];

// ----------------------------------------------------------------------------
// Search
// ----------------------------------------------------------------------------
static int safe(int row, int column)
{
  for (int earlier = 0; earlier < row; earlier++) {
    int offset = column_of[earlier] - column;

    if (offset == 0 || offset == row - earlier || offset == earlier - row)
      return 0;
  }
  return 1;
}

static int place(int row, int size, uint64_t *checksum)
{
  int count = 0;

  if (row == size) {
    uint64_t board = 0;

    for (int i = 0; i < size; i++)
      board = board * BOARD_LIMIT + (uint64_t)column_of[i];
    *checksum = bench_mix(*checksum, board);
    return 1;
  }

  for (int column = 0; column < size; column++) {
    if (safe(row, column)) {
      column_of[row] = column;
      count += place(row + 1, size, checksum);
    }
  }
  return count;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
// Restricting the first queen to the left half of the board finds exactly
// half of the solutions, because the board is mirror symmetric and even.
static int search(int size, int first_columns, uint64_t *checksum)
{
  int count = 0;

  for (int column = 0; column < first_columns; column++) {
    column_of[0] = column;
    count += place(1, size, checksum);
  }
  return count;
}

uint64_t bench_run(void)
{
  static const struct {
    int size;
    int first_columns;
    int solutions;
  } runs[] = {
    { 5, 5, 10 },
    { 6, 6, 4 },
    { 8, 4, 46 }
  };
  uint64_t checksum = 0;

  for (unsigned i = 0; i < sizeof(runs) / sizeof(runs[0]); i++) {
    int count = search(runs[i].size, runs[i].first_columns, &checksum);

    if (count != runs[i].solutions)
      bench_fail(2);
    checksum = bench_mix(checksum, (uint64_t)count);
  }
  return checksum;
}
