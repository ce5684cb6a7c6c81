// =============================================================================
// interp_switch.c
// Stack bytecode interpreter with switch dispatch
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x7c0b8828d3a4930aull;

#define CODE_WORDS      256
#define STACK_WORDS     32
#define VARIABLE_COUNT  8
#define MEMORY_WORDS    256
#define COLLATZ_LIMIT   20
#define SORT_COUNT      18
#define SIEVE_LIMIT     256
#define SIEVE_PRIMES    54

enum opcode {
  OP_HALT,
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_INC,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_XOR,
  OP_SHL,
  OP_SHR,
  OP_LT,
  OP_EQ,
  OP_DUP,
  OP_DROP,
  OP_SWAP,
  OP_JMP,
  OP_JZ,
  OP_JNZ,
  OP_LOADM,
  OP_STOREM
};

enum variable {
  VAR_N,
  VAR_X,
  VAR_STEPS,
  VAR_TOTAL,
  VAR_I,
  VAR_J,
  VAR_A,
  VAR_B
};

struct assembler {
  int32_t code[CODE_WORDS];
  int     length;
};

static struct assembler program;
static int64_t          variables[VARIABLE_COUNT];
static int64_t          memory[MEMORY_WORDS];

// ----------------------------------------------------------------------------
// Assembler
// ----------------------------------------------------------------------------
static void emit(struct assembler *assembler, int32_t word)
{
  if (assembler->length >= CODE_WORDS) {
    bench_fail(2);
    return;
  }
  assembler->code[assembler->length++] = word;
}

static void emit_arg(struct assembler *assembler, int32_t op, int32_t argument)
{
  emit(assembler, op);
  emit(assembler, argument);
}

static int here(const struct assembler *assembler)
{
  return assembler->length;
}

static int emit_forward(struct assembler *assembler, int32_t op)
{
  emit(assembler, op);
  emit(assembler, 0);
  return assembler->length - 1;
}

static void patch(struct assembler *assembler, int slot)
{
  assembler->code[slot] = assembler->length;
}

// ----------------------------------------------------------------------------
// Interpreter
// ----------------------------------------------------------------------------
static uint64_t execute(const int32_t *code)
{
  int64_t  stack[STACK_WORDS];
  int      top = 0;
  int      pc = 0;
  uint64_t executed = 0;
  int64_t  value;
  int64_t  address;

  for (;;) {
    int32_t op = code[pc++];

    executed++;
    switch (op) {
    case OP_HALT:
      return executed;
    case OP_PUSH:
      stack[top++] = code[pc++];
      break;
    case OP_LOAD:
      stack[top++] = variables[code[pc++]];
      break;
    case OP_STORE:
      variables[code[pc++]] = stack[--top];
      break;
    case OP_INC:
      variables[code[pc++]]++;
      break;
    case OP_ADD:
      top--;
      stack[top - 1] += stack[top];
      break;
    case OP_SUB:
      top--;
      stack[top - 1] -= stack[top];
      break;
    case OP_MUL:
      top--;
      stack[top - 1] *= stack[top];
      break;
    case OP_AND:
      top--;
      stack[top - 1] &= stack[top];
      break;
    case OP_XOR:
      top--;
      stack[top - 1] ^= stack[top];
      break;
    case OP_SHL:
      top--;
      stack[top - 1] <<= stack[top] & 63;
      break;
    case OP_SHR:
      top--;
      stack[top - 1] >>= stack[top] & 63;
      break;
    case OP_LT:
      top--;
      stack[top - 1] = stack[top - 1] < stack[top];
      break;
    case OP_EQ:
      top--;
      stack[top - 1] = stack[top - 1] == stack[top];
      break;
    case OP_DUP:
      stack[top] = stack[top - 1];
      top++;
      break;
    case OP_DROP:
      top--;
      break;
    case OP_SWAP:
      value = stack[top - 1];
      stack[top - 1] = stack[top - 2];
      stack[top - 2] = value;
      break;
    case OP_JMP:
      pc = code[pc];
      break;
    case OP_JZ:
      pc = (stack[--top] == 0) ? code[pc] : pc + 1;
      break;
    case OP_JNZ:
      pc = (stack[--top] != 0) ? code[pc] : pc + 1;
      break;
    case OP_LOADM:
      stack[top - 1] = memory[stack[top - 1] & (MEMORY_WORDS - 1)];
      break;
    case OP_STOREM:
      value = stack[--top];
      address = stack[--top];
      memory[address & (MEMORY_WORDS - 1)] = value;
      break;
    default:
      bench_fail(3);
      return executed;
    }

    if (top < 0 || top >= STACK_WORDS) {
      bench_fail(4);
      return executed;
    }
  }
}

// ----------------------------------------------------------------------------
// Collatz step count
// ----------------------------------------------------------------------------
static void build_collatz(struct assembler *assembler, int limit)
{
  int loop_n;
  int loop_x;
  int exit_x;
  int even;
  int join;

  emit_arg(assembler, OP_PUSH, 1);
  emit_arg(assembler, OP_STORE, VAR_N);
  emit_arg(assembler, OP_PUSH, 0);
  emit_arg(assembler, OP_STORE, VAR_TOTAL);

  loop_n = here(assembler);
  emit_arg(assembler, OP_LOAD, VAR_N);
  emit_arg(assembler, OP_STORE, VAR_X);
  emit_arg(assembler, OP_PUSH, 0);
  emit_arg(assembler, OP_STORE, VAR_STEPS);

  loop_x = here(assembler);
  emit_arg(assembler, OP_LOAD, VAR_X);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_EQ);
  exit_x = emit_forward(assembler, OP_JNZ);
  emit_arg(assembler, OP_LOAD, VAR_X);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_AND);
  even = emit_forward(assembler, OP_JZ);

  emit_arg(assembler, OP_LOAD, VAR_X);
  emit(assembler, OP_DUP);
  emit(assembler, OP_DUP);
  emit(assembler, OP_ADD);
  emit(assembler, OP_ADD);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_ADD);
  emit_arg(assembler, OP_STORE, VAR_X);
  join = emit_forward(assembler, OP_JMP);

  patch(assembler, even);
  emit_arg(assembler, OP_LOAD, VAR_X);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_SHR);
  emit_arg(assembler, OP_STORE, VAR_X);

  patch(assembler, join);
  emit_arg(assembler, OP_INC, VAR_STEPS);
  emit_arg(assembler, OP_JMP, loop_x);

  patch(assembler, exit_x);
  emit_arg(assembler, OP_LOAD, VAR_TOTAL);
  emit_arg(assembler, OP_LOAD, VAR_STEPS);
  emit(assembler, OP_ADD);
  emit_arg(assembler, OP_STORE, VAR_TOTAL);
  emit_arg(assembler, OP_INC, VAR_N);
  emit_arg(assembler, OP_LOAD, VAR_N);
  emit_arg(assembler, OP_PUSH, limit);
  emit(assembler, OP_LT);
  emit_arg(assembler, OP_JNZ, loop_n);
  emit(assembler, OP_HALT);
}

static int64_t collatz_reference(int limit)
{
  int64_t total = 0;

  for (int64_t n = 1; n < limit; n++) {
    int64_t x = n;

    while (x != 1) {
      x = (x & 1) ? 3 * x + 1 : x >> 1;
      total++;
    }
  }
  return total;
}

// ----------------------------------------------------------------------------
// Bubble sort over interpreter memory
// ----------------------------------------------------------------------------
static void build_bubble(struct assembler *assembler, int count)
{
  int outer;
  int inner;
  int no_swap;

  emit_arg(assembler, OP_PUSH, count - 1);
  emit_arg(assembler, OP_STORE, VAR_I);

  outer = here(assembler);
  emit_arg(assembler, OP_PUSH, 0);
  emit_arg(assembler, OP_STORE, VAR_J);

  inner = here(assembler);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit(assembler, OP_LOADM);
  emit_arg(assembler, OP_STORE, VAR_A);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_ADD);
  emit(assembler, OP_LOADM);
  emit_arg(assembler, OP_STORE, VAR_B);
  emit_arg(assembler, OP_LOAD, VAR_B);
  emit_arg(assembler, OP_LOAD, VAR_A);
  emit(assembler, OP_LT);
  no_swap = emit_forward(assembler, OP_JZ);

  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_LOAD, VAR_B);
  emit(assembler, OP_STOREM);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_ADD);
  emit_arg(assembler, OP_LOAD, VAR_A);
  emit(assembler, OP_STOREM);

  patch(assembler, no_swap);
  emit_arg(assembler, OP_INC, VAR_J);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_LOAD, VAR_I);
  emit(assembler, OP_LT);
  emit_arg(assembler, OP_JNZ, inner);

  emit_arg(assembler, OP_LOAD, VAR_I);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_SUB);
  emit(assembler, OP_DUP);
  emit_arg(assembler, OP_STORE, VAR_I);
  emit_arg(assembler, OP_JNZ, outer);
  emit(assembler, OP_HALT);
}

// ----------------------------------------------------------------------------
// Sieve of Eratosthenes
// ----------------------------------------------------------------------------
static void build_sieve(struct assembler *assembler, int limit)
{
  int outer;
  int inner;
  int composite;
  int inner_done;

  emit_arg(assembler, OP_PUSH, 0);
  emit_arg(assembler, OP_STORE, VAR_TOTAL);
  emit_arg(assembler, OP_PUSH, 2);
  emit_arg(assembler, OP_STORE, VAR_I);

  outer = here(assembler);
  emit_arg(assembler, OP_LOAD, VAR_I);
  emit(assembler, OP_LOADM);
  composite = emit_forward(assembler, OP_JNZ);
  emit_arg(assembler, OP_INC, VAR_TOTAL);
  emit_arg(assembler, OP_LOAD, VAR_I);
  emit(assembler, OP_DUP);
  emit(assembler, OP_MUL);
  emit_arg(assembler, OP_STORE, VAR_J);

  inner = here(assembler);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_PUSH, limit);
  emit(assembler, OP_LT);
  inner_done = emit_forward(assembler, OP_JZ);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_PUSH, 1);
  emit(assembler, OP_STOREM);
  emit_arg(assembler, OP_LOAD, VAR_J);
  emit_arg(assembler, OP_LOAD, VAR_I);
  emit(assembler, OP_ADD);
  emit_arg(assembler, OP_STORE, VAR_J);
  emit_arg(assembler, OP_JMP, inner);

  patch(assembler, inner_done);
  patch(assembler, composite);
  emit_arg(assembler, OP_INC, VAR_I);
  emit_arg(assembler, OP_LOAD, VAR_I);
  emit_arg(assembler, OP_PUSH, limit);
  emit(assembler, OP_LT);
  emit_arg(assembler, OP_JNZ, outer);
  emit(assembler, OP_HALT);
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
static void reset(void)
{
  program.length = 0;
  for (int i = 0; i < VARIABLE_COUNT; i++)
    variables[i] = 0;
  for (int i = 0; i < MEMORY_WORDS; i++)
    memory[i] = 0;
}

uint64_t bench_run(void)
{
  uint64_t checksum = 0;
  uint32_t seed = BENCH_SEED;

  // collatz
  reset();
  build_collatz(&program, COLLATZ_LIMIT);
  checksum = bench_mix(checksum, execute(program.code));
  if (variables[VAR_TOTAL] != collatz_reference(COLLATZ_LIMIT))
    bench_fail(5);
  checksum = bench_mix(checksum, (uint64_t)variables[VAR_TOTAL]);

  // bubble sort
  reset();
  for (int i = 0; i < SORT_COUNT; i++)
    memory[i] = bench_random(&seed) % 1000;
  build_bubble(&program, SORT_COUNT);
  checksum = bench_mix(checksum, execute(program.code));
  for (int i = 0; i < SORT_COUNT; i++) {
    if (i > 0 && memory[i - 1] > memory[i])
      bench_fail(6);
    checksum = bench_mix(checksum, (uint64_t)memory[i]);
  }

  // sieve
  reset();
  build_sieve(&program, SIEVE_LIMIT);
  checksum = bench_mix(checksum, execute(program.code));
  if (variables[VAR_TOTAL] != SIEVE_PRIMES)
    bench_fail(7);
  checksum = bench_mix(checksum, (uint64_t)variables[VAR_TOTAL]);

  return checksum;
}
