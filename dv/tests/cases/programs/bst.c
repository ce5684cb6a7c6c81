// =============================================================================
// bst.c
// Recursive binary search tree insert and walks
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x9c28eef9959bf588ull;

#define NODE_COUNT    700
#define KEY_RANGE     100000
#define LOOKUP_COUNT  600
#define NONE          (-1)

struct node {
  uint32_t key;
  int16_t  left;
  int16_t  right;
};

static struct node nodes[NODE_COUNT];
static int         node_count;

// ----------------------------------------------------------------------------
// Tree
// ----------------------------------------------------------------------------
static int insert(int root, uint32_t key)
{
  if (root == NONE) {
    if (node_count >= NODE_COUNT) {
      bench_fail(2);
      return NONE;
    }
    nodes[node_count].key = key;
    nodes[node_count].left = NONE;
    nodes[node_count].right = NONE;
    return node_count++;
  }

  if (key < nodes[root].key)
    nodes[root].left = insert(nodes[root].left, key);
  else if (key > nodes[root].key)
    nodes[root].right = insert(nodes[root].right, key);
  return root;
}

static int contains(int root, uint32_t key)
{
  if (root == NONE)
    return 0;
  if (key == nodes[root].key)
    return 1;
  return contains(key < nodes[root].key ? nodes[root].left : nodes[root].right, key);
}

static int height(int root)
{
  int left;
  int right;

  if (root == NONE)
    return 0;
  left = height(nodes[root].left);
  right = height(nodes[root].right);
  return 1 + (left > right ? left : right);
}

// In-order walk checks ordering and folds keys with their rank.
struct walk {
  uint64_t checksum;
  uint32_t previous;
  int      rank;
};

static void walk(int root, struct walk *state)
{
  if (root == NONE)
    return;
  walk(nodes[root].left, state);
  if (state->rank > 0 && nodes[root].key <= state->previous)
    bench_fail(3);
  state->previous = nodes[root].key;
  state->checksum = bench_mix(state->checksum, nodes[root].key + (uint64_t)state->rank);
  state->rank++;
  walk(nodes[root].right, state);
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t    seed = BENCH_SEED;
  uint64_t    checksum = 0;
  int         root = NONE;
  int         found = 0;
  struct walk state = { 0, 0, 0 };

  // build
  for (int i = 0; i < NODE_COUNT; i++)
    root = insert(root, 1 + bench_random(&seed) % KEY_RANGE);

  // lookups of inserted and random keys
  for (int i = 0; i < LOOKUP_COUNT; i++) {
    uint32_t key = (i & 1) ? nodes[bench_random(&seed) % node_count].key
                           : 1 + bench_random(&seed) % KEY_RANGE;

    found += contains(root, key);
  }

  // walks
  walk(root, &state);
  if (state.rank != node_count)
    bench_fail(4);

  checksum = bench_mix(checksum, state.checksum);
  checksum = bench_mix(checksum, (uint64_t)found);
  checksum = bench_mix(checksum, (uint64_t)height(root));
  checksum = bench_mix(checksum, (uint64_t)node_count);
  return checksum;
}
