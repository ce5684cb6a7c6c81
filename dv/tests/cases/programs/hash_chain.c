// =============================================================================
// hash_chain.c
// Chained hash table of short strings
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xe78a6a9e680a78cbull;

#define BUCKET_COUNT    128
#define NODE_COUNT      2048
#define WORD_BYTES      8
#define OPERATION_COUNT 1100
#define END             0xffff

struct node {
  char     word[WORD_BYTES];
  uint16_t next;
  uint16_t count;
};

static struct node nodes[NODE_COUNT];
static uint16_t    buckets[BUCKET_COUNT];
static uint16_t    free_list;
static int         live;

// ----------------------------------------------------------------------------
// Strings
// ----------------------------------------------------------------------------
static void make_word(char *word, uint32_t *seed)
{
  static const char letters[] = "etaoin";
  int length = 2 + bench_random(seed) % 3;

  for (int i = 0; i < WORD_BYTES; i++)
    word[i] = 0;
  for (int i = 0; i < length; i++)
    word[i] = letters[bench_random(seed) % 6];
}

static int same_word(const char *a, const char *b)
{
  for (int i = 0; i < WORD_BYTES; i++) {
    if (a[i] != b[i])
      return 0;
    if (a[i] == 0)
      return 1;
  }
  return 1;
}

static uint32_t hash_word(const char *word)
{
  uint32_t hash = 2166136261u;

  for (int i = 0; i < WORD_BYTES && word[i] != 0; i++) {
    hash ^= (uint8_t)word[i];
    hash *= 16777619u;
  }
  return hash;
}

// ----------------------------------------------------------------------------
// Table
// ----------------------------------------------------------------------------
static void table_init(void)
{
  for (int i = 0; i < BUCKET_COUNT; i++)
    buckets[i] = END;
  for (int i = 0; i < NODE_COUNT; i++)
    nodes[i].next = (i + 1 < NODE_COUNT) ? i + 1 : END;
  free_list = 0;
  live = 0;
}

static struct node *find(const char *word)
{
  uint16_t index = buckets[hash_word(word) % BUCKET_COUNT];

  while (index != END) {
    if (same_word(nodes[index].word, word))
      return &nodes[index];
    index = nodes[index].next;
  }
  return 0;
}

static void insert(const char *word)
{
  struct node *found = find(word);
  uint32_t     bucket;
  uint16_t     index;

  if (found != 0) {
    found->count++;
    return;
  }
  if (free_list == END) {
    bench_fail(2);
    return;
  }

  index = free_list;
  free_list = nodes[index].next;
  for (int i = 0; i < WORD_BYTES; i++)
    nodes[index].word[i] = word[i];
  nodes[index].count = 1;
  bucket = hash_word(word) % BUCKET_COUNT;
  nodes[index].next = buckets[bucket];
  buckets[bucket] = index;
  live++;
}

static int remove_word(const char *word)
{
  uint16_t *link = &buckets[hash_word(word) % BUCKET_COUNT];

  while (*link != END) {
    uint16_t index = *link;

    if (same_word(nodes[index].word, word)) {
      *link = nodes[index].next;
      nodes[index].next = free_list;
      free_list = index;
      live--;
      return 1;
    }
    link = &nodes[index].next;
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
  char     word[WORD_BYTES];
  int      walked = 0;

  table_init();

  // mixed inserts, lookups and removals
  for (int i = 0; i < OPERATION_COUNT; i++) {
    uint32_t choice = bench_random(&seed) % 8;
    struct node *found;

    make_word(word, &seed);
    if (choice < 5) {
      insert(word);
    } else if (choice < 7) {
      found = find(word);
      checksum = bench_mix(checksum, found != 0 ? found->count : 0);
    } else {
      checksum = bench_mix(checksum, (uint64_t)remove_word(word));
    }
  }

  // bucket walk
  for (int bucket = 0; bucket < BUCKET_COUNT; bucket++) {
    for (uint16_t index = buckets[bucket]; index != END; index = nodes[index].next) {
      checksum = bench_mix(checksum, hash_word(nodes[index].word) ^ nodes[index].count);
      walked++;
    }
  }
  if (walked != live)
    bench_fail(3);

  checksum = bench_mix(checksum, (uint64_t)live);
  return checksum;
}
