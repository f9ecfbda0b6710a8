/* Bytecode machine */

#ifndef VM_H
#define VM_H

#include <stdint.h>

#define VM_REGISTERS 8
#define VM_CALL_DEPTH 16
#define PRIME_LIMIT 100
#define COLLATZ_LIMIT 20

enum vm_opcode {
  OP_HALT,
  OP_LI,
  OP_MOV,
  OP_ADD,
  OP_MUL,
  OP_MULI,
  OP_REM,
  OP_ADDI,
  OP_ANDI,
  OP_SHRI,
  OP_BLT,
  OP_BEQ,
  OP_JMP,
  OP_CALL,
  OP_RET,
  OP_FMAC,
  OP_COUNT
};

struct vm_instruction {
  uint8_t op;
  uint8_t rd;
  uint8_t rs1;
  uint8_t rs2;
  int32_t imm;
};

struct vm_result {
  int64_t primes;
  int64_t steps;
  double blend;
};

#define IS_PRIME 26

/*
 * Count the primes below PRIME_LIMIT, then sum the Collatz steps of every
 * start below COLLATZ_LIMIT. r0 is never written, so it reads as zero.
 */
static const struct vm_instruction vm_program[] = {
  /* 0: prime count */
  {OP_LI, 1, 0, 0, 2},
  {OP_LI, 5, 0, 0, 0},
  {OP_LI, 6, 0, 0, PRIME_LIMIT},
  {OP_CALL, 0, 0, 0, IS_PRIME},
  {OP_ADD, 5, 5, 4, 0},
  {OP_FMAC, 0, 4, 0, 0},
  {OP_ADDI, 1, 1, 0, 1},
  {OP_BLT, 0, 1, 6, 3},

  /* 8: Collatz steps */
  {OP_LI, 1, 0, 0, 1},
  {OP_LI, 7, 0, 0, 0},
  {OP_LI, 6, 0, 0, COLLATZ_LIMIT},
  {OP_LI, 3, 0, 0, 1},
  {OP_MOV, 2, 1, 0, 0},
  {OP_BEQ, 0, 2, 3, 22},
  {OP_ADDI, 7, 7, 0, 1},
  {OP_ANDI, 4, 2, 0, 1},
  {OP_BEQ, 0, 4, 0, 20},
  {OP_MULI, 2, 2, 0, 3},
  {OP_ADDI, 2, 2, 0, 1},
  {OP_JMP, 0, 0, 0, 13},
  {OP_SHRI, 2, 2, 0, 1},
  {OP_JMP, 0, 0, 0, 13},
  {OP_FMAC, 0, 7, 0, 0},
  {OP_ADDI, 1, 1, 0, 1},
  {OP_BLT, 0, 1, 6, 12},
  {OP_HALT, 0, 0, 0, 0},

  /* 26: r4 = 1 when r1 is prime, clobbers r2 and r3 */
  {OP_LI, 4, 0, 0, 1},
  {OP_LI, 2, 0, 0, 2},
  {OP_MUL, 3, 2, 2, 0},
  {OP_BLT, 0, 1, 3, 35},
  {OP_REM, 3, 1, 2, 0},
  {OP_BEQ, 0, 3, 0, 34},
  {OP_ADDI, 2, 2, 0, 1},
  {OP_JMP, 0, 0, 0, 28},
  {OP_LI, 4, 0, 0, 0},
  {OP_RET, 0, 0, 0, 0},
};

/* Compute the same results natively */
static inline void vm_reference(struct vm_result *result)
{
  int64_t primes = 0;
  int64_t steps = 0;
  double blend = 0.0;

  for (int64_t n = 2; n < PRIME_LIMIT; n++) {
    int64_t prime = 1;
    for (int64_t d = 2; d * d <= n; d++) {
      if (n % d == 0) {
        prime = 0;
        break;
      }
    }
    primes += prime;
    blend = blend * 0.5 + (double)prime;
  }

  for (int64_t start = 1; start < COLLATZ_LIMIT; start++) {
    for (int64_t x = start; x != 1; steps++)
      x = (x & 1) ? x * 3 + 1 : x >> 1;
    blend = blend * 0.5 + (double)steps;
  }

  result->primes = primes;
  result->steps = steps;
  result->blend = blend;
}

/* Compare the interpreter against the reference */
static inline int vm_check(const struct vm_result *result)
{
  struct vm_result expected;

  vm_reference(&expected);
  if (result->primes != expected.primes)
    return 1;
  if (result->steps != expected.steps)
    return 2;
  if (result->blend != expected.blend)
    return 3;
  return 0;
}

#endif
