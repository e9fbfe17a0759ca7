#include "random.h"

#define STACK_DEPTH 16
#define LOCALS 4
#define COLLATZ_RUNS 12
#define GCD_RUNS 24

enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_INC,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_SHR,
  OP_LT,
  OP_JMP,
  OP_JZ,
  OP_HALT
};

struct instruction {
  unsigned char op;
  unsigned char arg;
};

/* local 0 is n, local 1 counts steps */
static const struct instruction collatz_code[] = {
  {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_SUB, 0}, {OP_JZ, 21},
  {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_AND, 0}, {OP_JZ, 15},
  {OP_LOAD, 0}, {OP_PUSH, 3}, {OP_MUL, 0}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_STORE, 0}, {OP_JMP, 19},
  {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_SHR, 0}, {OP_STORE, 0},
  {OP_INC, 1}, {OP_JMP, 0},
  {OP_LOAD, 1}, {OP_HALT, 0},
};

/* gcd of locals 0 and 1 by subtraction */
static const struct instruction gcd_code[] = {
  {OP_LOAD, 0}, {OP_LOAD, 1}, {OP_SUB, 0}, {OP_JZ, 18},
  {OP_LOAD, 1}, {OP_LOAD, 0}, {OP_LT, 0}, {OP_JZ, 13},
  {OP_LOAD, 0}, {OP_LOAD, 1}, {OP_SUB, 0}, {OP_STORE, 0}, {OP_JMP, 0},
  {OP_LOAD, 1}, {OP_LOAD, 0}, {OP_SUB, 0}, {OP_STORE, 1}, {OP_JMP, 0},
  {OP_LOAD, 0}, {OP_HALT, 0},
};

static long run(const struct instruction *code, long *locals)
{
  long stack[STACK_DEPTH];
  int top = -1;
  int pc = 0;

  for (;;) {
    const struct instruction *inst = &code[pc++];
    long right;

    switch (inst->op) {
    case OP_PUSH:
      stack[++top] = inst->arg;
      break;
    case OP_LOAD:
      stack[++top] = locals[inst->arg];
      break;
    case OP_STORE:
      locals[inst->arg] = stack[top--];
      break;
    case OP_INC:
      locals[inst->arg]++;
      break;
    case OP_ADD:
      right = stack[top--];
      stack[top] += right;
      break;
    case OP_SUB:
      right = stack[top--];
      stack[top] -= right;
      break;
    case OP_MUL:
      right = stack[top--];
      stack[top] *= right;
      break;
    case OP_AND:
      right = stack[top--];
      stack[top] &= right;
      break;
    case OP_SHR:
      right = stack[top--];
      stack[top] >>= right;
      break;
    case OP_LT:
      right = stack[top--];
      stack[top] = stack[top] < right;
      break;
    case OP_JMP:
      pc = inst->arg;
      break;
    case OP_JZ:
      if (stack[top--] == 0)
        pc = inst->arg;
      break;
    case OP_HALT:
      return stack[top];
    default:
      return -1;
    }
  }
}

static long collatz_steps(long n)
{
  long steps = 0;

  while (n != 1) {
    n = (n & 1) ? 3 * n + 1 : n >> 1;
    steps++;
  }
  return steps;
}

static long euclid(long a, long b)
{
  while (b != 0) {
    long rest = a % b;

    a = b;
    b = rest;
  }
  return a;
}

int main(void)
{
  unsigned long state = 0xd1b54a32d192ed03UL;
  long locals[LOCALS];
  long total = 0;
  long expected = 0;

  /* COLLATZ STEP COUNTS */
  for (int i = 0; i < COLLATZ_RUNS; i++) {
    long n = 2 + random_below(&state, 3000);

    locals[0] = n;
    locals[1] = 0;
    total += run(collatz_code, locals);
    expected += collatz_steps(n);
  }

  /* GCD BY SUBTRACTION */
  for (int i = 0; i < GCD_RUNS; i++) {
    long common = 1 + random_below(&state, 12);
    long a = common * (8 + random_below(&state, 90));
    long b = common * (8 + random_below(&state, 90));

    locals[0] = a;
    locals[1] = b;
    total += run(gcd_code, locals);
    expected += euclid(a, b);
  }

  return total != expected;
}
