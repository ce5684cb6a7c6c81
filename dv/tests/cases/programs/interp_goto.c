// =============================================================================
// interp_goto.c
// Threaded stack interpreter with computed goto dispatch
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0xaaa7b34613b41c58ull;

#define CODE_WORDS    128
#define STACK_WORDS   32
#define SLOT_COUNT    8
#define PRIME_LIMIT   300
#define PRIME_COUNT   62
#define FIB_TERMS     90
#define HASH_BYTES    96

enum opcode {
  OP_HALT,
  OP_PUSH,
  OP_GET,
  OP_SET,
  OP_ADD,
  OP_MUL,
  OP_REM,
  OP_XOR,
  OP_LT,
  OP_DUP,
  OP_OVER,
  OP_DROP,
  OP_JMP,
  OP_JZ,
  OP_JNZ,
  OP_FETCH,
  OP_COUNT
};

struct program {
  int32_t code[CODE_WORDS];
  int     length;
};

static struct program program;
static int64_t        slots[SLOT_COUNT];
static uint8_t        bytes[HASH_BYTES];

// ----------------------------------------------------------------------------
// Assembler
// ----------------------------------------------------------------------------
static int emit(int32_t word)
{
  if (program.length >= CODE_WORDS) {
    bench_fail(2);
    return 0;
  }
  program.code[program.length] = word;
  return program.length++;
}

static int emit_arg(int32_t op, int32_t argument)
{
  emit(op);
  return emit(argument);
}

static void patch(int slot)
{
  program.code[slot] = program.length;
}

// ----------------------------------------------------------------------------
// Interpreter
// ----------------------------------------------------------------------------
// Operands stay inline, so every handler ends in its own indirect jump.
static uint64_t execute(const int32_t *code)
{
  static void *const dispatch[OP_COUNT] = {
    [OP_HALT]  = &&do_halt,
    [OP_PUSH]  = &&do_push,
    [OP_GET]   = &&do_get,
    [OP_SET]   = &&do_set,
    [OP_ADD]   = &&do_add,
    [OP_MUL]   = &&do_mul,
    [OP_REM]   = &&do_rem,
    [OP_XOR]   = &&do_xor,
    [OP_LT]    = &&do_lt,
    [OP_DUP]   = &&do_dup,
    [OP_OVER]  = &&do_over,
    [OP_DROP]  = &&do_drop,
    [OP_JMP]   = &&do_jmp,
    [OP_JZ]    = &&do_jz,
    [OP_JNZ]   = &&do_jnz,
    [OP_FETCH] = &&do_fetch
  };
  int64_t        stack[STACK_WORDS];
  int64_t       *top = stack;
  const int32_t *pc = code;
  uint64_t       executed = 0;

#define NEXT                                    \
  do {                                          \
    executed++;                                 \
    goto *dispatch[*pc++ & (OP_COUNT - 1)];     \
  } while (0)

  NEXT;

do_halt:
  return executed;
do_push:
  *++top = *pc++;
  NEXT;
do_get:
  *++top = slots[*pc++];
  NEXT;
do_set:
  slots[*pc++] = *top--;
  NEXT;
do_add:
  top[-1] += top[0];
  top--;
  NEXT;
do_mul:
  top[-1] *= top[0];
  top--;
  NEXT;
do_rem:
  top[-1] = (top[0] != 0) ? top[-1] % top[0] : 0;
  top--;
  NEXT;
do_xor:
  top[-1] ^= top[0];
  top--;
  NEXT;
do_lt:
  top[-1] = top[-1] < top[0];
  top--;
  NEXT;
do_dup:
  top[1] = top[0];
  top++;
  NEXT;
do_over:
  top[1] = top[-1];
  top++;
  NEXT;
do_drop:
  top--;
  NEXT;
do_jmp:
  pc = code + *pc;
  NEXT;
do_jz:
  pc = (*top-- == 0) ? code + *pc : pc + 1;
  NEXT;
do_jnz:
  pc = (*top-- != 0) ? code + *pc : pc + 1;
  NEXT;
do_fetch:
  top[0] = bytes[top[0] % HASH_BYTES];
  NEXT;

#undef NEXT
}

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
enum { SLOT_N, SLOT_D, SLOT_COUNTER, SLOT_A, SLOT_B, SLOT_I, SLOT_HASH };

// Trial division prime count below limit
static void build_primes(int limit)
{
  int loop_n;
  int loop_d;
  int composite;
  int prime;

  program.length = 0;
  emit_arg(OP_PUSH, 2);
  emit_arg(OP_SET, SLOT_N);
  emit_arg(OP_PUSH, 0);
  emit_arg(OP_SET, SLOT_COUNTER);

  loop_n = program.length;
  emit_arg(OP_PUSH, 2);
  emit_arg(OP_SET, SLOT_D);

  loop_d = program.length;
  emit_arg(OP_GET, SLOT_D);
  emit(OP_DUP);
  emit(OP_MUL);
  emit_arg(OP_GET, SLOT_N);
  emit_arg(OP_PUSH, 1);
  emit(OP_ADD);
  emit(OP_LT);
  prime = emit_arg(OP_JZ, 0);
  emit_arg(OP_GET, SLOT_N);
  emit_arg(OP_GET, SLOT_D);
  emit(OP_REM);
  composite = emit_arg(OP_JZ, 0);
  emit_arg(OP_GET, SLOT_D);
  emit_arg(OP_PUSH, 1);
  emit(OP_ADD);
  emit_arg(OP_SET, SLOT_D);
  emit_arg(OP_JMP, loop_d);

  patch(prime);
  emit_arg(OP_GET, SLOT_COUNTER);
  emit_arg(OP_PUSH, 1);
  emit(OP_ADD);
  emit_arg(OP_SET, SLOT_COUNTER);

  patch(composite);
  emit_arg(OP_GET, SLOT_N);
  emit_arg(OP_PUSH, 1);
  emit(OP_ADD);
  emit(OP_DUP);
  emit_arg(OP_SET, SLOT_N);
  emit_arg(OP_PUSH, limit);
  emit(OP_LT);
  emit_arg(OP_JNZ, loop_n);
  emit(OP_HALT);
}

// Fibonacci terms folded with xor, modulo a prime
static void build_fibonacci(int terms)
{
  int loop;

  program.length = 0;
  emit_arg(OP_PUSH, 0);
  emit_arg(OP_SET, SLOT_A);
  emit_arg(OP_PUSH, 1);
  emit_arg(OP_SET, SLOT_B);
  emit_arg(OP_PUSH, 0);
  emit_arg(OP_SET, SLOT_I);
  emit_arg(OP_PUSH, 0);
  emit_arg(OP_SET, SLOT_HASH);

  loop = program.length;
  emit_arg(OP_GET, SLOT_A);
  emit_arg(OP_GET, SLOT_B);
  emit(OP_OVER);
  emit(OP_ADD);
  emit_arg(OP_PUSH, 1000003);
  emit(OP_REM);
  emit_arg(OP_SET, SLOT_B);
  emit(OP_DROP);
  emit_arg(OP_GET, SLOT_A);
  emit_arg(OP_GET, SLOT_B);
  emit(OP_XOR);
  emit_arg(OP_SET, SLOT_A);
  emit_arg(OP_GET, SLOT_A);
  emit_arg(OP_GET, SLOT_HASH);
  emit(OP_XOR);
  emit_arg(OP_SET, SLOT_HASH);
  emit_arg(OP_GET, SLOT_I);
  emit_arg(OP_PUSH, 1);
  emit(OP_ADD);
  emit(OP_DUP);
  emit_arg(OP_SET, SLOT_I);
  emit_arg(OP_PUSH, terms);
  emit(OP_LT);
  emit_arg(OP_JNZ, loop);
  emit(OP_HALT);
}

// Multiplicative hash of a byte buffer
static void build_hash(int count)
{
  int loop;

  program.length = 0;
  emit_arg(OP_PUSH, 5381);
  emit_arg(OP_SET, SLOT_HASH);
  emit_arg(OP_PUSH, 0);
  emit_arg(OP_SET, SLOT_I);

  loop = program.length;
  emit_arg(OP_GET, SLOT_HASH);
  emit_arg(OP_PUSH, 33);
  emit(OP_MUL);
  emit_arg(OP_GET, SLOT_I);
  emit(OP_FETCH);
  emit(OP_XOR);
  emit_arg(OP_PUSH, 16777213);
  emit(OP_REM);
  emit_arg(OP_SET, SLOT_HASH);
  emit_arg(OP_GET, SLOT_I);
  emit_arg(OP_PUSH, 1);
  emit(OP_ADD);
  emit(OP_DUP);
  emit_arg(OP_SET, SLOT_I);
  emit_arg(OP_PUSH, count);
  emit(OP_LT);
  emit_arg(OP_JNZ, loop);
  emit(OP_HALT);
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint64_t checksum = 0;
  uint32_t seed = BENCH_SEED;
  int64_t  a = 0;
  int64_t  b = 1;
  int64_t  hash = 0;

  // primes
  build_primes(PRIME_LIMIT);
  checksum = bench_mix(checksum, execute(program.code));
  if (slots[SLOT_COUNTER] != PRIME_COUNT)
    bench_fail(3);
  checksum = bench_mix(checksum, (uint64_t)slots[SLOT_COUNTER]);

  // fibonacci against a native loop
  build_fibonacci(FIB_TERMS);
  checksum = bench_mix(checksum, execute(program.code));
  for (int i = 0; i < FIB_TERMS; i++) {
    int64_t next = (a + b) % 1000003;

    a ^= next;
    b = next;
    hash ^= a;
  }
  if (slots[SLOT_HASH] != hash)
    bench_fail(4);
  checksum = bench_mix(checksum, (uint64_t)slots[SLOT_HASH]);

  // byte hash, run twice over changing data
  for (int round = 0; round < 2; round++) {
    for (int i = 0; i < HASH_BYTES; i++)
      bytes[i] = (uint8_t)bench_random(&seed);
    build_hash(HASH_BYTES);
    checksum = bench_mix(checksum, execute(program.code));
    checksum = bench_mix(checksum, (uint64_t)slots[SLOT_HASH]);
  }

  return checksum;
}
