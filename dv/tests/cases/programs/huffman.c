// =============================================================================
// huffman.c
// Huffman coder with bitwise tree decode
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xa7a6f1ca6ddf3977ull;

#define SYMBOLS       16
#define NODE_LIMIT    (2 * SYMBOLS)
#define TEXT_LENGTH   1200
#define BUFFER_WORDS  (TEXT_LENGTH * SYMBOLS / 32 + 1)
#define NONE          (-1)

struct node {
  uint32_t weight;
  int8_t   left;
  int8_t   right;
  int8_t   active;
};

static uint8_t     text[TEXT_LENGTH];
static uint8_t     decoded[TEXT_LENGTH];
static uint32_t    buffer[BUFFER_WORDS];
static struct node nodes[NODE_LIMIT];
static uint32_t    code_bits[SYMBOLS];
static int         code_length[SYMBOLS];
static int         node_count;

// ----------------------------------------------------------------------------
// Text with a skewed symbol distribution
// ----------------------------------------------------------------------------
static void make_text(uint32_t *seed)
{
  for (int i = 0; i < TEXT_LENGTH; i++) {
    uint32_t value = bench_random(seed);
    int      symbol = 0;

    while ((value & 1) && symbol < SYMBOLS - 1) {
      symbol++;
      value >>= 1;
    }
    if ((value & 0x70) == 0x70)
      symbol = (value >> 8) % SYMBOLS;
    text[i] = (uint8_t)symbol;
  }
}

// ----------------------------------------------------------------------------
// Tree
// ----------------------------------------------------------------------------
static int take_smallest(void)
{
  int best = NONE;

  for (int i = 0; i < node_count; i++) {
    if (nodes[i].active && (best == NONE || nodes[i].weight < nodes[best].weight))
      best = i;
  }
  if (best != NONE)
    nodes[best].active = 0;
  return best;
}

static int build_tree(void)
{
  uint32_t frequency[SYMBOLS] = { 0 };
  int      active = 0;

  for (int i = 0; i < TEXT_LENGTH; i++)
    frequency[text[i]]++;

  // leaves are node 0 to SYMBOLS - 1
  node_count = SYMBOLS;
  for (int symbol = 0; symbol < SYMBOLS; symbol++) {
    nodes[symbol].weight = frequency[symbol];
    nodes[symbol].left = NONE;
    nodes[symbol].right = NONE;
    nodes[symbol].active = frequency[symbol] != 0;
    active += nodes[symbol].active;
  }

  // merge the two lightest until one root is left
  while (active > 1) {
    int first = take_smallest();
    int second = take_smallest();

    nodes[node_count].weight = nodes[first].weight + nodes[second].weight;
    nodes[node_count].left = (int8_t)first;
    nodes[node_count].right = (int8_t)second;
    nodes[node_count].active = 1;
    node_count++;
    active--;
  }
  return take_smallest();
}

static void assign_codes(int index, uint32_t bits, int length)
{
  if (nodes[index].left == NONE) {
    code_bits[index] = bits;
    code_length[index] = length;
    return;
  }
  assign_codes(nodes[index].left, bits << 1, length + 1);
  assign_codes(nodes[index].right, (bits << 1) | 1, length + 1);
}

// ----------------------------------------------------------------------------
// Coder
// ----------------------------------------------------------------------------
static int encode(void)
{
  int position = 0;

  for (int i = 0; i < BUFFER_WORDS; i++)
    buffer[i] = 0;

  for (int i = 0; i < TEXT_LENGTH; i++) {
    int symbol = text[i];

    for (int bit = code_length[symbol] - 1; bit >= 0; bit--) {
      if ((code_bits[symbol] >> bit) & 1)
        buffer[position >> 5] |= 1u << (position & 31);
      position++;
    }
  }
  return position;
}

static void decode(int root, int bit_count)
{
  int position = 0;

  for (int i = 0; i < TEXT_LENGTH; i++) {
    int index = root;

    while (nodes[index].left != NONE) {
      if (position >= bit_count) {
        bench_fail(2);
        return;
      }
      index = ((buffer[position >> 5] >> (position & 31)) & 1) ? nodes[index].right
                                                               : nodes[index].left;
      position++;
    }
    decoded[i] = (uint8_t)index;
  }
  if (position != bit_count)
    bench_fail(3);
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint32_t seed = BENCH_SEED;
  uint64_t checksum = 0;

  for (int round = 0; round < 2; round++) {
    int root;
    int bit_count;

    make_text(&seed);
    root = build_tree();
    assign_codes(root, 0, 0);
    bit_count = encode();
    decode(root, bit_count);

    for (int i = 0; i < TEXT_LENGTH; i++) {
      if (decoded[i] != text[i])
        bench_fail(4);
    }
    for (int i = 0; i < SYMBOLS; i++)
      checksum = bench_mix(checksum, (uint64_t)code_length[i]);
    for (int i = 0; i < (bit_count + 31) / 32; i++)
      checksum = bench_mix(checksum, buffer[i]);
    checksum = bench_mix(checksum, (uint64_t)bit_count);
  }

  return checksum;
}
