#include "random.h"

#define ELEMENTS 96
#define ROUNDS 8
#define STACK_DEPTH 8
#define LOCALS 4

enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ELEMENT_A,
  OP_ELEMENT_B,
  OP_ADD,
  OP_MUL,
  OP_LT,
  OP_DEC,
  OP_INC,
  OP_JZ,
  OP_JNZ,
  OP_HALT
};

struct instruction {
  unsigned char op;
  unsigned char arg;
};

/* Locals: 0 index, 1 result, 2 threshold. The LOADs in the loops are
   followed by different opcodes, so the dispatch target after a LOAD can
   only be told from the path that led to it. */
static const struct instruction dot_code[] = {
  {OP_ELEMENT_A, 0}, {OP_ELEMENT_B, 0}, {OP_MUL, 0}, {OP_LOAD, 1}, {OP_ADD, 0}, {OP_STORE, 1},
  {OP_DEC, 0}, {OP_LOAD, 0}, {OP_JNZ, 0},
  {OP_LOAD, 1}, {OP_HALT, 0},
};

/* counts the elements of a below the threshold, a data-dependent JZ */
static const struct instruction count_code[] = {
  {OP_ELEMENT_A, 0}, {OP_LOAD, 2}, {OP_LT, 0}, {OP_JZ, 5}, {OP_INC, 1},
  {OP_DEC, 0}, {OP_LOAD, 0}, {OP_JNZ, 0},
  {OP_LOAD, 1}, {OP_HALT, 0},
};

static long element_a[ELEMENTS + 1];
static long element_b[ELEMENTS + 1];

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
    case OP_ELEMENT_A:
      stack[++top] = element_a[locals[0]];
      break;
    case OP_ELEMENT_B:
      stack[++top] = element_b[locals[0]];
      break;
    case OP_ADD:
      right = stack[top--];
      stack[top] += right;
      break;
    case OP_MUL:
      right = stack[top--];
      stack[top] *= right;
      break;
    case OP_LT:
      right = stack[top--];
      stack[top] = stack[top] < right;
      break;
    case OP_DEC:
      locals[inst->arg]--;
      break;
    case OP_INC:
      locals[inst->arg]++;
      break;
    case OP_JZ:
      if (stack[top--] == 0)
        pc = inst->arg;
      break;
    case OP_JNZ:
      if (stack[top--] != 0)
        pc = inst->arg;
      break;
    case OP_HALT:
      return stack[top];
    default:
      return -1;
    }
  }
}

int main(void)
{
  unsigned long state = 0xbf58476d1ce4e5b9UL;
  long locals[LOCALS];
  long total = 0;
  long expected = 0;

  for (int round = 0; round < ROUNDS; round++) {
    for (int i = 0; i <= ELEMENTS; i++) {
      element_a[i] = random_below(&state, 100);
      element_b[i] = random_below(&state, 100);
    }

    /* DOT PRODUCT */
    locals[0] = ELEMENTS;
    locals[1] = 0;
    total += run(dot_code, locals);
    for (int i = ELEMENTS; i > 0; i--)
      expected += element_a[i] * element_b[i];

    /* COUNT BELOW THRESHOLD */
    long threshold = 20 + 5 * round;

    locals[0] = ELEMENTS;
    locals[1] = 0;
    locals[2] = threshold;
    total += run(count_code, locals);
    for (int i = ELEMENTS; i > 0; i--)
      expected += element_a[i] < threshold;
  }

  return total != expected;
}
