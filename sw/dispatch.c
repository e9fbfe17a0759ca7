#include "random.h"

#define ELEMENTS 96
#define ROUNDS 16
#define REGISTERS 4

enum opcode {
  OP_GET_A,
  OP_MUL_B,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_LESS,
  OP_BUMP,
  OP_STEP,
  OP_IF_ZERO,
  OP_LOOP,
  OP_HALT
};

struct instruction {
  unsigned char op;
  unsigned char arg;
};

/* Register 1 sums a * b, register 2 sums a and register 2 of the count
   holds the threshold. OP_STORE is followed by three different opcodes in
   each pass of the dot product, so the target of its dispatch depends on
   the path that led there. */
static const struct instruction dot_code[] = {
  {OP_GET_A, 0}, {OP_STORE, 3}, {OP_MUL_B, 0}, {OP_ADD, 1}, {OP_STORE, 1},
  {OP_LOAD, 3}, {OP_ADD, 2}, {OP_STORE, 2}, {OP_STEP, 0}, {OP_LOOP, 0},
  {OP_LOAD, 1}, {OP_ADD, 2}, {OP_HALT, 0},
};

static const struct instruction count_code[] = {
  {OP_GET_A, 0}, {OP_LESS, 2}, {OP_IF_ZERO, 4}, {OP_BUMP, 1},
  {OP_STEP, 0}, {OP_LOOP, 0},
  {OP_LOAD, 1}, {OP_HALT, 0},
};

static long element_a[ELEMENTS + 1];
static long element_b[ELEMENTS + 1];

/* An accumulator machine over element index i, which counts down to zero */
static long run(const struct instruction *code, long *registers)
{
  static void *const handlers[] = {
    [OP_GET_A] = &&get_a, [OP_MUL_B] = &&mul_b, [OP_LOAD] = &&load, [OP_STORE] = &&store,
    [OP_ADD] = &&add, [OP_LESS] = &&less, [OP_BUMP] = &&bump, [OP_STEP] = &&step,
    [OP_IF_ZERO] = &&if_zero, [OP_LOOP] = &&loop, [OP_HALT] = &&halt,
  };
  const struct instruction *inst = code;
  long accumulator = 0;
  long i = ELEMENTS;

next:
  goto *handlers[inst->op];

get_a:
  accumulator = element_a[i];
  inst++;
  goto next;
mul_b:
  accumulator *= element_b[i];
  inst++;
  goto next;
load:
  accumulator = registers[inst->arg];
  inst++;
  goto next;
store:
  registers[inst->arg] = accumulator;
  inst++;
  goto next;
add:
  accumulator += registers[inst->arg];
  inst++;
  goto next;
less:
  accumulator = accumulator < registers[inst->arg];
  inst++;
  goto next;
bump:
  registers[inst->arg]++;
  inst++;
  goto next;
step:
  i--;
  inst++;
  goto next;
if_zero:
  if (accumulator == 0) {
    inst = code + inst->arg;
    goto next;
  }
  inst++;
  goto next;
loop:
  if (i != 0) {
    inst = code + inst->arg;
    goto next;
  }
  inst++;
  goto next;
halt:
  return accumulator;
}

static void fill(unsigned long *state)
{
  for (int i = 0; i <= ELEMENTS; i++) {
    element_a[i] = random_below(state, 100);
    element_b[i] = random_below(state, 100);
  }
}

int main(void)
{
  long registers[REGISTERS];
  unsigned long state = 0xbf58476d1ce4e5b9UL;
  long total = 0, expected = 0;

  for (int round = 0; round < ROUNDS; round++) {
    fill(&state);

    /* DOT PRODUCT AND SUM */
    registers[1] = 0;
    registers[2] = 0;
    total += run(dot_code, registers);
    for (int i = ELEMENTS; i > 0; i--)
      expected += element_a[i] * element_b[i] + element_a[i];

    /* COUNT BELOW THRESHOLD */
    long threshold = 20 + 5 * round;

    registers[1] = 0;
    registers[2] = threshold;
    total += run(count_code, registers);
    for (int i = ELEMENTS; i > 0; i--)
      expected += element_a[i] < threshold;
  }

  return total != expected;
}
