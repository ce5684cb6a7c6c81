// =============================================================================
// interp_call.c
// Register bytecode interpreter with handler table dispatch
// =============================================================================

#include "bench.h"

const uint64_t bench_expected = 0x14920a131ad8187bull;

#define CODE_WORDS    128
#define REGISTERS     16
#define MEMORY_WORDS  256
#define GCD_PAIRS     40
#define BIT_WORDS     48
#define SCAN_WORDS    160

// ----------------------------------------------------------------------------
// Instruction encoding
// ----------------------------------------------------------------------------
// op[31:24] rd[23:20] rs1[19:16] rs2[15:12] imm[11:0], imm sign-extended.
// Branch and jump immediates are absolute code indices.
enum opcode {
  OP_HALT,
  OP_LI,
  OP_ADD,
  OP_ADDI,
  OP_SUB,
  OP_AND,
  OP_XOR,
  OP_SRLI,
  OP_LD,
  OP_ST,
  OP_BEQ,
  OP_BNE,
  OP_BLT,
  OP_JMP,
  OP_COUNT
};

struct machine {
  int64_t  reg[REGISTERS];
  int64_t  memory[MEMORY_WORDS];
  uint32_t code[CODE_WORDS];
  int      length;
  int      pc;
  int      running;
  uint64_t executed;
};

typedef void (*handler_fn)(struct machine *machine, uint32_t insn);

static struct machine vm;

#define FIELD_RD(insn)   (((insn) >> 20) & 15)
#define FIELD_RS1(insn)  (((insn) >> 16) & 15)
#define FIELD_RS2(insn)  (((insn) >> 12) & 15)
#define FIELD_IMM(insn)  ((int32_t)((insn) << 20) >> 20)

// ----------------------------------------------------------------------------
// Handlers
// ----------------------------------------------------------------------------
static void op_halt(struct machine *machine, uint32_t insn)
{
  (void)insn;
  machine->running = 0;
}

static void op_li(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] = FIELD_IMM(insn);
}

static void op_add(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] =
    machine->reg[FIELD_RS1(insn)] + machine->reg[FIELD_RS2(insn)];
}

static void op_addi(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] = machine->reg[FIELD_RS1(insn)] + FIELD_IMM(insn);
}

static void op_sub(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] =
    machine->reg[FIELD_RS1(insn)] - machine->reg[FIELD_RS2(insn)];
}

static void op_and(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] =
    machine->reg[FIELD_RS1(insn)] & machine->reg[FIELD_RS2(insn)];
}

static void op_xor(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] =
    machine->reg[FIELD_RS1(insn)] ^ machine->reg[FIELD_RS2(insn)];
}

static void op_srli(struct machine *machine, uint32_t insn)
{
  machine->reg[FIELD_RD(insn)] =
    (int64_t)((uint64_t)machine->reg[FIELD_RS1(insn)] >> (FIELD_IMM(insn) & 63));
}

static void op_ld(struct machine *machine, uint32_t insn)
{
  int64_t address = machine->reg[FIELD_RS1(insn)] + FIELD_IMM(insn);

  machine->reg[FIELD_RD(insn)] = machine->memory[address & (MEMORY_WORDS - 1)];
}

static void op_st(struct machine *machine, uint32_t insn)
{
  int64_t address = machine->reg[FIELD_RS1(insn)] + FIELD_IMM(insn);

  machine->memory[address & (MEMORY_WORDS - 1)] = machine->reg[FIELD_RS2(insn)];
}

static void op_beq(struct machine *machine, uint32_t insn)
{
  if (machine->reg[FIELD_RS1(insn)] == machine->reg[FIELD_RS2(insn)])
    machine->pc = FIELD_IMM(insn);
}

static void op_bne(struct machine *machine, uint32_t insn)
{
  if (machine->reg[FIELD_RS1(insn)] != machine->reg[FIELD_RS2(insn)])
    machine->pc = FIELD_IMM(insn);
}

static void op_blt(struct machine *machine, uint32_t insn)
{
  if (machine->reg[FIELD_RS1(insn)] < machine->reg[FIELD_RS2(insn)])
    machine->pc = FIELD_IMM(insn);
}

static void op_jmp(struct machine *machine, uint32_t insn)
{
  machine->pc = FIELD_IMM(insn);
}

static handler_fn const handlers[OP_COUNT] = {
  [OP_HALT] = op_halt,
  [OP_LI]   = op_li,
  [OP_ADD]  = op_add,
  [OP_ADDI] = op_addi,
  [OP_SUB]  = op_sub,
  [OP_AND]  = op_and,
  [OP_XOR]  = op_xor,
  [OP_SRLI] = op_srli,
  [OP_LD]   = op_ld,
  [OP_ST]   = op_st,
  [OP_BEQ]  = op_beq,
  [OP_BNE]  = op_bne,
  [OP_BLT]  = op_blt,
  [OP_JMP]  = op_jmp
};

// ----------------------------------------------------------------------------
// Assembler and dispatch loop
// ----------------------------------------------------------------------------
static int emit(int op, int rd, int rs1, int rs2, int imm)
{
  if (vm.length >= CODE_WORDS) {
    bench_fail(2);
    return 0;
  }
  vm.code[vm.length] = ((uint32_t)op << 24) | ((uint32_t)rd << 20) |
                       ((uint32_t)rs1 << 16) | ((uint32_t)rs2 << 12) |
                       ((uint32_t)imm & 0xfff);
  return vm.length++;
}

static void patch(int slot, int target)
{
  vm.code[slot] = (vm.code[slot] & ~0xfffu) | ((uint32_t)target & 0xfff);
}

static void reset(void)
{
  vm.length = 0;
  for (int i = 0; i < REGISTERS; i++)
    vm.reg[i] = 0;
}

static uint64_t run(void)
{
  vm.pc = 0;
  vm.running = 1;
  vm.executed = 0;
  while (vm.running) {
    uint32_t insn = vm.code[vm.pc++];
    uint32_t op = insn >> 24;

    if (op >= OP_COUNT) {
      bench_fail(3);
      break;
    }
    handlers[op](&vm, insn);
    vm.executed++;
  }
  return vm.executed;
}

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
// Subtractive GCD of memory pairs, sum in r7
static void build_gcd(int pairs)
{
  int loop_pair;
  int loop_gcd;
  int found;
  int less;

  emit(OP_LI, 1, 0, 0, 0);
  emit(OP_LI, 2, 0, 0, pairs);
  emit(OP_LI, 7, 0, 0, 0);

  loop_pair = emit(OP_LD, 3, 1, 0, 0);
  emit(OP_LD, 4, 1, 0, 128);

  loop_gcd = emit(OP_BEQ, 0, 3, 4, 0);
  less = emit(OP_BLT, 0, 3, 4, 0);
  emit(OP_SUB, 3, 3, 4, 0);
  emit(OP_JMP, 0, 0, 0, loop_gcd);
  patch(less, emit(OP_SUB, 4, 4, 3, 0));
  emit(OP_JMP, 0, 0, 0, loop_gcd);

  found = emit(OP_ADD, 7, 7, 3, 0);
  patch(loop_gcd, found);
  emit(OP_ADDI, 1, 1, 0, 1);
  emit(OP_BLT, 0, 1, 2, loop_pair);
  emit(OP_HALT, 0, 0, 0, 0);
}

// Kernighan bit count of memory words, total in r7
static void build_bits(int words)
{
  int loop_word;
  int loop_bit;
  int next;

  emit(OP_LI, 1, 0, 0, 0);
  emit(OP_LI, 2, 0, 0, words);
  emit(OP_LI, 7, 0, 0, 0);

  loop_word = emit(OP_LD, 3, 1, 0, 0);
  loop_bit = emit(OP_BEQ, 0, 3, 0, 0);
  emit(OP_ADDI, 4, 3, 0, -1);
  emit(OP_AND, 3, 3, 4, 0);
  emit(OP_ADDI, 7, 7, 0, 1);
  emit(OP_JMP, 0, 0, 0, loop_bit);
  next = emit(OP_ADDI, 1, 1, 0, 1);
  patch(loop_bit, next);
  emit(OP_BLT, 0, 1, 2, loop_word);
  emit(OP_HALT, 0, 0, 0, 0);
}

// Running sum with a clamp and an xor fold, written back in place
static void build_scan(int words)
{
  int loop;
  int no_clamp;

  emit(OP_LI, 1, 0, 0, 0);
  emit(OP_LI, 2, 0, 0, words);
  emit(OP_LI, 5, 0, 0, 0);
  emit(OP_LI, 6, 0, 0, 1500);
  emit(OP_LI, 7, 0, 0, 0);

  loop = emit(OP_LD, 3, 1, 0, 0);
  emit(OP_ADD, 5, 5, 3, 0);
  no_clamp = emit(OP_BLT, 0, 5, 6, 0);
  emit(OP_SUB, 5, 5, 6, 0);
  emit(OP_ADDI, 7, 7, 0, 1);
  patch(no_clamp, emit(OP_SRLI, 4, 5, 0, 3));
  emit(OP_XOR, 4, 4, 3, 0);
  emit(OP_ST, 0, 1, 4, 0);
  emit(OP_ADDI, 1, 1, 0, 1);
  emit(OP_BLT, 0, 1, 2, loop);
  emit(OP_HALT, 0, 0, 0, 0);
}

// ----------------------------------------------------------------------------
// Reference results
// ----------------------------------------------------------------------------
static int64_t gcd_reference(int64_t a, int64_t b)
{
  while (b != 0) {
    int64_t remainder = a % b;

    a = b;
    b = remainder;
  }
  return a;
}

static int64_t bits_reference(uint64_t value)
{
  int64_t count = 0;

  for (; value != 0; value >>= 1)
    count += value & 1;
  return count;
}

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
uint64_t bench_run(void)
{
  uint64_t checksum = 0;
  uint32_t seed = BENCH_SEED;
  int64_t  expected;

  // gcd pairs
  reset();
  expected = 0;
  for (int i = 0; i < GCD_PAIRS; i++) {
    vm.memory[i] = 1 + bench_random(&seed) % 120;
    vm.memory[i + 128] = 1 + bench_random(&seed) % 120;
    expected += gcd_reference(vm.memory[i], vm.memory[i + 128]);
  }
  build_gcd(GCD_PAIRS);
  checksum = bench_mix(checksum, run());
  if (vm.reg[7] != expected)
    bench_fail(4);
  checksum = bench_mix(checksum, (uint64_t)vm.reg[7]);

  // bit count
  reset();
  expected = 0;
  for (int i = 0; i < BIT_WORDS; i++) {
    vm.memory[i] = (int64_t)(bench_random(&seed) & bench_random(&seed));
    expected += bits_reference((uint64_t)vm.memory[i]);
  }
  build_bits(BIT_WORDS);
  checksum = bench_mix(checksum, run());
  if (vm.reg[7] != expected)
    bench_fail(5);
  checksum = bench_mix(checksum, (uint64_t)vm.reg[7]);

  // clamped scan
  reset();
  for (int i = 0; i < SCAN_WORDS; i++)
    vm.memory[i] = bench_random(&seed) % 400;
  build_scan(SCAN_WORDS);
  checksum = bench_mix(checksum, run());
  for (int i = 0; i < SCAN_WORDS; i++)
    checksum = bench_mix(checksum, (uint64_t)vm.memory[i]);
  checksum = bench_mix(checksum, (uint64_t)vm.reg[7]);

  return checksum;
}
