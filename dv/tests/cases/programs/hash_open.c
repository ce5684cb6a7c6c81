// =============================================================================
// hash_open.c
// Open-addressing hash table with linear probing
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x7e5b86660dd08018ull;

#define TABLE_BITS    11
#define TABLE_SIZE    (1 << TABLE_BITS)
#define KEY_RANGE     3000
#define INSERT_COUNT  2200
#define LOOKUP_COUNT  3000

struct slot {
  uint32_t key;
  uint32_t count;
};

static struct slot table[TABLE_SIZE];
static uint16_t    reference[KEY_RANGE + 1];
static int         used;

// ----------------------------------------------------------------------------
// Table
// ----------------------------------------------------------------------------
static uint32_t slot_of(uint32_t key)
{
  return (key * 0x9e3779b1u) >> (32 - TABLE_BITS);
}

static int insert(uint32_t key)
{
  uint32_t index = slot_of(key);

  for (int probes = 0; probes < TABLE_SIZE; probes++) {
    if (table[index].key == key) {
      table[index].count++;
      return probes;
    }
    if (table[index].key == 0) {
      table[index].key = key;
      table[index].count = 1;
      used++;
      return probes;
    }
    index = (index + 1) & (TABLE_SIZE - 1);
  }
  bench_fail(2);
  return 0;
}

static uint32_t lookup(uint32_t key, int *probe_total)
{
  uint32_t index = slot_of(key);

  for (int probes = 0; probes < TABLE_SIZE; probes++) {
    if (table[index].key == key) {
      *probe_total += probes;
      return table[index].count;
    }
    if (table[index].key == 0) {
      *probe_total += probes;
      return 0;
    }
    index = (index + 1) & (TABLE_SIZE - 1);
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t seed = BENCH_SEED;
  uint64_t checksum = 0;
  int      probe_total = 0;
  int      distinct = 0;

  // inserts with repeats
  for (int i = 0; i < INSERT_COUNT; i++) {
    uint32_t key = 1 + bench_random(&seed) % KEY_RANGE;

    probe_total += insert(key);
    if (reference[key]++ == 0)
      distinct++;
  }
  if (used != distinct)
    bench_fail(3);

  // lookups, about half of them misses
  for (int i = 0; i < LOOKUP_COUNT; i++) {
    uint32_t key = 1 + bench_random(&seed) % (2 * KEY_RANGE);
    uint32_t count = lookup(key, &probe_total);
    uint32_t expected = (key <= KEY_RANGE) ? reference[key] : 0;

    if (count != expected)
      bench_fail(4);
    checksum = bench_mix(checksum, count);
  }

  checksum = bench_mix(checksum, (uint64_t)used);
  checksum = bench_mix(checksum, (uint64_t)probe_total);
  return checksum;
}
