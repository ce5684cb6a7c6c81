// =============================================================================
// avl.c
// AVL tree insert with rotations and validation
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xf3a55a7f74e2e180ull;

#define NODE_COUNT  350
#define KEY_RANGE   50000
#define NONE        (-1)

struct node {
  uint32_t key;
  int16_t  left;
  int16_t  right;
  int8_t   height;
};

static struct node nodes[NODE_COUNT];
static int         node_count;
static int         rotations;

// ----------------------------------------------------------------------------
// Node helpers
// ----------------------------------------------------------------------------
static int height_of(int index)
{
  return index == NONE ? 0 : nodes[index].height;
}

static void update(int index)
{
  int left = height_of(nodes[index].left);
  int right = height_of(nodes[index].right);

  nodes[index].height = (int8_t)(1 + (left > right ? left : right));
}

static int balance_of(int index)
{
  return height_of(nodes[index].left) - height_of(nodes[index].right);
}

static int rotate_right(int top)
{
  int pivot = nodes[top].left;

  nodes[top].left = nodes[pivot].right;
  nodes[pivot].right = (int16_t)top;
  update(top);
  update(pivot);
  rotations++;
  return pivot;
}

static int rotate_left(int top)
{
  int pivot = nodes[top].right;

  nodes[top].right = nodes[pivot].left;
  nodes[pivot].left = (int16_t)top;
  update(top);
  update(pivot);
  rotations++;
  return pivot;
}

// ----------------------------------------------------------------------------
// Insert
// ----------------------------------------------------------------------------
static int insert(int root, uint32_t key)
{
  int balance;

  if (root == NONE) {
    if (node_count >= NODE_COUNT) {
      bench_fail(2);
      return NONE;
    }
    nodes[node_count].key = key;
    nodes[node_count].left = NONE;
    nodes[node_count].right = NONE;
    nodes[node_count].height = 1;
    return node_count++;
  }

  if (key < nodes[root].key)
    nodes[root].left = (int16_t)insert(nodes[root].left, key);
  else if (key > nodes[root].key)
    nodes[root].right = (int16_t)insert(nodes[root].right, key);
  else
    return root;

  update(root);
  balance = balance_of(root);

  // rebalance
  if (balance > 1) {
    if (key > nodes[nodes[root].left].key)
      nodes[root].left = (int16_t)rotate_left(nodes[root].left);
    return rotate_right(root);
  }
  if (balance < -1) {
    if (key < nodes[nodes[root].right].key)
      nodes[root].right = (int16_t)rotate_right(nodes[root].right);
    return rotate_left(root);
  }
  return root;
}

// ----------------------------------------------------------------------------
// Validation walk
// ----------------------------------------------------------------------------
struct walk {
  uint64_t checksum;
  uint32_t previous;
  int      rank;
};

static int validate(int root, struct walk *state)
{
  int left;
  int right;

  if (root == NONE)
    return 0;

  left = validate(nodes[root].left, state);
  if (state->rank > 0 && nodes[root].key <= state->previous)
    bench_fail(3);
  state->previous = nodes[root].key;
  state->checksum = bench_mix(state->checksum, nodes[root].key ^ ((uint64_t)state->rank << 20));
  state->rank++;
  right = validate(nodes[root].right, state);

  if (left - right > 1 || right - left > 1)
    bench_fail(4);
  if (nodes[root].height != 1 + (left > right ? left : right))
    bench_fail(5);
  return nodes[root].height;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t    seed = BENCH_SEED;
  uint64_t    checksum = 0;
  int         root = NONE;
  struct walk state = { 0, 0, 0 };

  // random keys, then an ascending run that rotates on every insert
  for (int i = 0; i < NODE_COUNT * 3 / 4; i++)
    root = insert(root, 1 + bench_random(&seed) % KEY_RANGE);
  for (uint32_t key = KEY_RANGE + 1; node_count < NODE_COUNT; key += 3)
    root = insert(root, key);

  checksum = bench_mix(checksum, (uint64_t)validate(root, &state));
  if (state.rank != node_count)
    bench_fail(6);

  checksum = bench_mix(checksum, state.checksum);
  checksum = bench_mix(checksum, (uint64_t)rotations);
  checksum = bench_mix(checksum, (uint64_t)node_count);
  return checksum;
}
