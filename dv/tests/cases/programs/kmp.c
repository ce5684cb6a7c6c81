// =============================================================================
// kmp.c
// Knuth-Morris-Pratt and Horspool string search
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xc5abc666a6b60b9dull;

#define TEXT_BYTES      2200
#define PATTERN_BYTES   16
#define PATTERN_COUNT   8

static uint8_t text[TEXT_BYTES];
static uint8_t pattern[PATTERN_BYTES];
static int     failure[PATTERN_BYTES];
static int     shift[256];

// ----------------------------------------------------------------------------
// Knuth-Morris-Pratt
// ----------------------------------------------------------------------------
static void build_failure(const uint8_t *needle, int length)
{
  int k = 0;

  failure[0] = 0;
  for (int i = 1; i < length; i++) {
    while (k > 0 && needle[i] != needle[k])
      k = failure[k - 1];
    if (needle[i] == needle[k])
      k++;
    failure[i] = k;
  }
}

static int kmp_count(const uint8_t *needle, int length, uint64_t *positions)
{
  int matched = 0;
  int count = 0;

  build_failure(needle, length);
  for (int i = 0; i < TEXT_BYTES; i++) {
    while (matched > 0 && text[i] != needle[matched])
      matched = failure[matched - 1];
    if (text[i] == needle[matched])
      matched++;
    if (matched == length) {
      count++;
      *positions = bench_mix(*positions, (uint64_t)(i + 1 - length));
      matched = failure[matched - 1];
    }
  }
  return count;
}

// ----------------------------------------------------------------------------
// Horspool
// ----------------------------------------------------------------------------
static int horspool_count(const uint8_t *needle, int length, uint64_t *positions)
{
  int count = 0;

  for (int i = 0; i < 256; i++)
    shift[i] = length;
  for (int i = 0; i < length - 1; i++)
    shift[needle[i]] = length - 1 - i;

  for (int start = 0; start + length <= TEXT_BYTES;) {
    uint8_t last = text[start + length - 1];
    int     j = length - 1;

    while (j >= 0 && text[start + j] == needle[j])
      j--;
    if (j < 0) {
      count++;
      *positions = bench_mix(*positions, (uint64_t)start);
    }
    start += shift[last];
  }
  return count;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t seed = BENCH_SEED;
  uint64_t checksum = 0;

  // four-letter text with runs
  for (int i = 0; i < TEXT_BYTES; i++) {
    uint32_t value = bench_random(&seed);

    text[i] = (i > 0 && (value & 7) < 3) ? text[i - 1] : (uint8_t)('a' + (value >> 8) % 4);
  }

  // patterns cut from the text or made up
  for (int round = 0; round < PATTERN_COUNT; round++) {
    int      length = 3 + bench_random(&seed) % 8;
    uint64_t kmp_positions = 0;
    uint64_t horspool_positions = 0;
    int      kmp_found;
    int      horspool_found;

    if (round & 1) {
      int start = bench_random(&seed) % (TEXT_BYTES - length);

      for (int i = 0; i < length; i++)
        pattern[i] = text[start + i];
    } else {
      for (int i = 0; i < length; i++)
        pattern[i] = (uint8_t)('a' + bench_random(&seed) % 4);
    }

    kmp_found = kmp_count(pattern, length, &kmp_positions);
    horspool_found = horspool_count(pattern, length, &horspool_positions);
    if (kmp_found != horspool_found || kmp_positions != horspool_positions)
      bench_fail(2);
    if ((round & 1) && kmp_found == 0)
      bench_fail(3);

    checksum = bench_mix(checksum, (uint64_t)kmp_found);
    checksum = bench_mix(checksum, kmp_positions);
  }

  return checksum;
}
