/* Interpreter with a large code footprint */

#include "runtime.h"

#define HANDLERS 256
#define STEPS 44
#define PROGRAM_LENGTH 256
#define PASSES 2
#define SAMPLES 16
#define START_VALUE 0x243f6a8885a308d3ull

struct vm_op {
  uint32_t handler;
  uint32_t operand;
};

static struct vm_op program[PROGRAM_LENGTH];
static uint64_t history[PROGRAM_LENGTH * PASSES + 1];

/* Apply one step of a handler to the two working values */
static inline __attribute__((always_inline)) void mix_step(uint64_t *x, uint64_t *y, uint32_t kind,
                                                           uint64_t constant, uint32_t shift)
{
  switch (kind) {
  case 0:
    *x += *y ^ constant;
    break;
  case 1:
    *y ^= (*x << shift) | (*x >> (64 - shift));
    break;
  case 2:
    *x *= constant | 1;
    break;
  default:
    *y += (*x >> shift) ^ constant;
    break;
  }
}

#define STEP_KIND(n, s) (((n) + (s)) & 3)
#define STEP_CONSTANT(n, s) ((uint32_t)((n) * 0x9e3779b1u + (s) * 0x85ebca77u) ^ 0x27d4eb2fu)
#define STEP_SHIFT(n, s) (1 + ((n) * 7 + (s) * 13) % 63)

/* Stamp out the handlers, each with its own constants and shifts */
#define STEP(n, s) mix_step(&x, &y, STEP_KIND(n, s), STEP_CONSTANT(n, s), STEP_SHIFT(n, s));
#define STEPS8(n, b) \
  STEP(n, b) STEP(n, b + 1) STEP(n, b + 2) STEP(n, b + 3) \
  STEP(n, b + 4) STEP(n, b + 5) STEP(n, b + 6) STEP(n, b + 7)
#define HANDLER(name, n) \
  NOINLINE static uint64_t handler_##name(uint64_t x, uint64_t y) \
  { \
    STEPS8(n, 0) STEPS8(n, 8) STEPS8(n, 16) STEPS8(n, 24) STEPS8(n, 32) \
    STEP(n, 40) STEP(n, 41) STEP(n, 42) STEP(n, 43) \
    return x ^ y; \
  }
#define HANDLER_ROW(h) \
  HANDLER(h##0, 0x##h##0) HANDLER(h##1, 0x##h##1) HANDLER(h##2, 0x##h##2) \
  HANDLER(h##3, 0x##h##3) HANDLER(h##4, 0x##h##4) HANDLER(h##5, 0x##h##5) \
  HANDLER(h##6, 0x##h##6) HANDLER(h##7, 0x##h##7) HANDLER(h##8, 0x##h##8) \
  HANDLER(h##9, 0x##h##9) HANDLER(h##a, 0x##h##a) HANDLER(h##b, 0x##h##b) \
  HANDLER(h##c, 0x##h##c) HANDLER(h##d, 0x##h##d) HANDLER(h##e, 0x##h##e) \
  HANDLER(h##f, 0x##h##f)

HANDLER_ROW(0) HANDLER_ROW(1) HANDLER_ROW(2) HANDLER_ROW(3)
HANDLER_ROW(4) HANDLER_ROW(5) HANDLER_ROW(6) HANDLER_ROW(7)
HANDLER_ROW(8) HANDLER_ROW(9) HANDLER_ROW(a) HANDLER_ROW(b)
HANDLER_ROW(c) HANDLER_ROW(d) HANDLER_ROW(e) HANDLER_ROW(f)

typedef uint64_t (*handler_t)(uint64_t, uint64_t);

#define TABLE_ROW(h) \
  handler_##h##0, handler_##h##1, handler_##h##2, handler_##h##3, \
  handler_##h##4, handler_##h##5, handler_##h##6, handler_##h##7, \
  handler_##h##8, handler_##h##9, handler_##h##a, handler_##h##b, \
  handler_##h##c, handler_##h##d, handler_##h##e, handler_##h##f,

static const handler_t handlers[HANDLERS] = {
  TABLE_ROW(0) TABLE_ROW(1) TABLE_ROW(2) TABLE_ROW(3)
  TABLE_ROW(4) TABLE_ROW(5) TABLE_ROW(6) TABLE_ROW(7)
  TABLE_ROW(8) TABLE_ROW(9) TABLE_ROW(a) TABLE_ROW(b)
  TABLE_ROW(c) TABLE_ROW(d) TABLE_ROW(e) TABLE_ROW(f)
};

/* Run the program several times and keep the value before every operation */
NOINLINE static uint64_t vm_run(uint64_t value)
{
  uint32_t index = 0;

  for (uint32_t pass = 0; pass < PASSES; pass++) {
    for (uint32_t i = 0; i < PROGRAM_LENGTH; i++) {
      history[index++] = value;
      value = handlers[program[i].handler](value, program[i].operand);
    }
  }
  history[index] = value;
  return value;
}

/* Compute one operation from the handler number, stepping its constants and shifts */
NOINLINE static uint64_t reference_op(uint32_t handler, uint64_t x, uint64_t y)
{
  uint32_t base = handler * 0x9e3779b1u;
  uint32_t rotation = (handler * 7) % 63;

  for (uint32_t step = 0; step < STEPS; step++) {
    mix_step(&x, &y, (handler + step) & 3, base ^ 0x27d4eb2fu, 1 + rotation);
    base += 0x85ebca77u;
    rotation += 13;
    if (rotation >= 63)
      rotation -= 63;
  }
  return x ^ y;
}

int main(void)
{
  uint64_t result;

  /* Visit every handler once per pass in a shuffled order */
  random_seed(0x5eed0005);
  for (uint32_t i = 0; i < PROGRAM_LENGTH; i++) {
    program[i].handler = i % HANDLERS;
    program[i].operand = (uint32_t)random_next();
  }
  for (uint32_t i = PROGRAM_LENGTH - 1; i > 0; i--) {
    uint32_t j = (uint32_t)random_below(i + 1);
    uint32_t swap = program[i].handler;

    program[i].handler = program[j].handler;
    program[j].handler = swap;
  }

  result = vm_run(START_VALUE);
  if (result != history[PROGRAM_LENGTH * PASSES] || result == START_VALUE)
    return 1;

  /* Recompute sampled operations from the values kept before them */
  for (uint32_t sample = 0; sample < SAMPLES; sample++) {
    uint32_t index = (uint32_t)random_below(PROGRAM_LENGTH * PASSES);
    const struct vm_op *op = &program[index % PROGRAM_LENGTH];

    if (reference_op(op->handler, history[index], op->operand) != history[index + 1])
      return 2;
  }
  return 0;
}
