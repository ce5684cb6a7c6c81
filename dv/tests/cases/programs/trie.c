// =============================================================================
// trie.c
// Trie of generated words with lookups and a walk
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x5205597d677c8fd9ull;

#define ALPHABET      8
#define NODE_COUNT    4096
#define WORD_BYTES    12
#define INSERT_COUNT  400
#define QUERY_COUNT   500

struct node {
  uint16_t child[ALPHABET];
  uint16_t count;
};

static struct node nodes[NODE_COUNT];
static int         node_count;

// ----------------------------------------------------------------------------
// Words
// ----------------------------------------------------------------------------
// Syllables give shared prefixes, so the trie has both deep chains and fans.
static int make_word(uint8_t *word, uint32_t *seed)
{
  static const uint8_t syllables[6][2] = {
    { 0, 1 }, { 2, 3 }, { 0, 4 }, { 5, 6 }, { 7, 1 }, { 2, 0 }
  };
  int length = 0;
  int count = 1 + bench_random(seed) % 5;

  for (int i = 0; i < count; i++) {
    uint32_t value = bench_random(seed);

    if ((value & 3) == 0) {
      word[length++] = (uint8_t)((value >> 2) % ALPHABET);
    } else {
      word[length++] = syllables[(value >> 2) % 6][0];
      word[length++] = syllables[(value >> 2) % 6][1];
    }
  }
  return length;
}

// ----------------------------------------------------------------------------
// Trie
// ----------------------------------------------------------------------------
static int new_node(void)
{
  if (node_count >= NODE_COUNT) {
    bench_fail(2);
    return 0;
  }
  for (int i = 0; i < ALPHABET; i++)
    nodes[node_count].child[i] = 0;
  nodes[node_count].count = 0;
  return node_count++;
}

static int insert(const uint8_t *word, int length)
{
  int index = 0;

  for (int i = 0; i < length; i++) {
    if (nodes[index].child[word[i]] == 0)
      nodes[index].child[word[i]] = (uint16_t)new_node();
    index = nodes[index].child[word[i]];
  }
  return nodes[index].count++ == 0;
}

static int find(const uint8_t *word, int length, int *prefix)
{
  int index = 0;

  *prefix = 0;
  for (int i = 0; i < length; i++) {
    index = nodes[index].child[word[i]];
    if (index == 0)
      return 0;
    (*prefix)++;
  }
  return nodes[index].count;
}

// Depth-first walk in lexical order
struct walk {
  uint64_t checksum;
  int      words;
  int      deepest;
};

static void walk(int index, int depth, uint64_t path, struct walk *state)
{
  if (nodes[index].count != 0) {
    state->words++;
    state->checksum = bench_mix(state->checksum, path ^ ((uint64_t)nodes[index].count << 48));
  }
  if (depth > state->deepest)
    state->deepest = depth;
  for (int letter = 0; letter < ALPHABET; letter++) {
    if (nodes[index].child[letter] != 0)
      walk(nodes[index].child[letter], depth + 1, path * ALPHABET + letter + 1, state);
  }
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t    seed = BENCH_SEED;
  uint64_t    checksum = 0;
  uint8_t     word[WORD_BYTES];
  int         distinct = 0;
  int         prefix;
  struct walk state = { 0, 0, 0 };

  new_node();

  // build
  for (int i = 0; i < INSERT_COUNT; i++)
    distinct += insert(word, make_word(word, &seed));

  // queries
  for (int i = 0; i < QUERY_COUNT; i++) {
    int count = find(word, make_word(word, &seed), &prefix);

    checksum = bench_mix(checksum, (uint64_t)count * 16 + (uint64_t)prefix);
  }

  // walk
  walk(0, 0, 0, &state);
  if (state.words != distinct)
    bench_fail(3);

  checksum = bench_mix(checksum, state.checksum);
  checksum = bench_mix(checksum, (uint64_t)state.deepest);
  checksum = bench_mix(checksum, (uint64_t)node_count);
  return checksum;
}
