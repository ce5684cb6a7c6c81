// =============================================================================
// edit_distance.c
// Levenshtein distance by dynamic programming
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x00c1b6f4ff3e625bull;

#define STRING_BYTES  48
#define PAIR_COUNT    6
#define ALPHABET      6

static uint8_t  source[STRING_BYTES];
static uint8_t  target[STRING_BYTES + 16];
static uint16_t previous_row[STRING_BYTES + 17];
static uint16_t current_row[STRING_BYTES + 17];

// ----------------------------------------------------------------------------
// Distance
// ----------------------------------------------------------------------------
static int distance(const uint8_t *a, int a_length, const uint8_t *b, int b_length)
{
  for (int j = 0; j <= b_length; j++)
    previous_row[j] = (uint16_t)j;

  for (int i = 1; i <= a_length; i++) {
    current_row[0] = (uint16_t)i;
    for (int j = 1; j <= b_length; j++) {
      int best = previous_row[j - 1] + (a[i - 1] != b[j - 1]);
      int remove = previous_row[j] + 1;
      int insert = current_row[j - 1] + 1;

      if (remove < best)
        best = remove;
      if (insert < best)
        best = insert;
      current_row[j] = (uint16_t)best;
    }
    for (int j = 0; j <= b_length; j++)
      previous_row[j] = current_row[j];
  }
  return previous_row[b_length];
}

// ----------------------------------------------------------------------------
// Mutated copies
// ----------------------------------------------------------------------------
// Every edit raises the distance by at most one, which bounds the result.
static int mutate(int length, int edits, uint32_t *seed)
{
  int out_length = length;

  for (int i = 0; i < length; i++)
    target[i] = source[i];

  for (int edit = 0; edit < edits; edit++) {
    uint32_t value = bench_random(seed);
    int      position = (value >> 4) % out_length;

    switch (value & 3) {
    case 0:
      target[position] = (uint8_t)((target[position] + 1) % ALPHABET);
      break;
    case 1:
      if (out_length < STRING_BYTES + 16) {
        for (int i = out_length; i > position; i--)
          target[i] = target[i - 1];
        target[position] = (uint8_t)((value >> 16) % ALPHABET);
        out_length++;
      }
      break;
    default:
      if (out_length > 1) {
        for (int i = position; i + 1 < out_length; i++)
          target[i] = target[i + 1];
        out_length--;
      }
      break;
    }
  }
  return out_length;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t seed = BENCH_SEED;
  uint64_t checksum = 0;

  for (int pair = 0; pair < PAIR_COUNT; pair++) {
    int length = 32 + bench_random(&seed) % (STRING_BYTES - 31);
    int edits = 1 + bench_random(&seed) % 12;
    int target_length;
    int result;

    for (int i = 0; i < length; i++)
      source[i] = (uint8_t)(bench_random(&seed) % ALPHABET);
    target_length = mutate(length, edits, &seed);

    result = distance(source, length, target, target_length);
    if (result > edits)
      bench_fail(2);
    if (pair == 0 && distance(source, length, source, length) != 0)
      bench_fail(3);

    checksum = bench_mix(checksum, (uint64_t)result);
    checksum = bench_mix(checksum, (uint64_t)target_length);
  }

  return checksum;
}
