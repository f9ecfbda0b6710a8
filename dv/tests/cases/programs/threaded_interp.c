/* Threaded-code interpreter */

#include "runtime.h"
#include "vm.h"

NOINLINE static int64_t vm_remainder(int64_t a, int64_t b)
{
  return a % b;
}

NOINLINE static void vm_run(const struct vm_instruction *code, struct vm_result *result)
{
  static const void *const handlers[OP_COUNT] = {
    [OP_HALT] = &&op_halt,
    [OP_LI] = &&op_li,
    [OP_MOV] = &&op_mov,
    [OP_ADD] = &&op_add,
    [OP_MUL] = &&op_mul,
    [OP_MULI] = &&op_muli,
    [OP_REM] = &&op_rem,
    [OP_ADDI] = &&op_addi,
    [OP_ANDI] = &&op_andi,
    [OP_SHRI] = &&op_shri,
    [OP_BLT] = &&op_blt,
    [OP_BEQ] = &&op_beq,
    [OP_JMP] = &&op_jmp,
    [OP_CALL] = &&op_call,
    [OP_RET] = &&op_ret,
    [OP_FMAC] = &&op_fmac,
  };
  int64_t regs[VM_REGISTERS] = {0};
  uint32_t stack[VM_CALL_DEPTH];
  uint32_t depth = 0;
  double blend = 0.0;
  const struct vm_instruction *ins = code;

#define DISPATCH() goto *handlers[ins->op]
#define NEXT() \
  do { \
    ins++; \
    DISPATCH(); \
  } while (0)

  DISPATCH();

op_li:
  regs[ins->rd] = ins->imm;
  NEXT();
op_mov:
  regs[ins->rd] = regs[ins->rs1];
  NEXT();
op_add:
  regs[ins->rd] = regs[ins->rs1] + regs[ins->rs2];
  NEXT();
op_mul:
  regs[ins->rd] = regs[ins->rs1] * regs[ins->rs2];
  NEXT();
op_muli:
  regs[ins->rd] = regs[ins->rs1] * ins->imm;
  NEXT();
op_rem:
  regs[ins->rd] = vm_remainder(regs[ins->rs1], regs[ins->rs2]);
  NEXT();
op_addi:
  regs[ins->rd] = regs[ins->rs1] + ins->imm;
  NEXT();
op_andi:
  regs[ins->rd] = regs[ins->rs1] & ins->imm;
  NEXT();
op_shri:
  regs[ins->rd] = regs[ins->rs1] >> ins->imm;
  NEXT();
op_blt:
  ins = regs[ins->rs1] < regs[ins->rs2] ? &code[ins->imm] : ins + 1;
  DISPATCH();
op_beq:
  ins = regs[ins->rs1] == regs[ins->rs2] ? &code[ins->imm] : ins + 1;
  DISPATCH();
op_jmp:
  ins = &code[ins->imm];
  DISPATCH();
op_call:
  stack[depth++ % VM_CALL_DEPTH] = (uint32_t)(ins - code) + 1;
  ins = &code[ins->imm];
  DISPATCH();
op_ret:
  ins = &code[stack[--depth % VM_CALL_DEPTH]];
  DISPATCH();
op_fmac:
  blend = blend * 0.5 + (double)regs[ins->rs1];
  NEXT();
op_halt:
  result->primes = regs[5];
  result->steps = regs[7];
  result->blend = blend;

#undef NEXT
#undef DISPATCH
}

int main(void)
{
  struct vm_result result;

  vm_run(vm_program, &result);
  return vm_check(&result);
}
