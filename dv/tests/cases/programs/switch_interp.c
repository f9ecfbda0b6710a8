/* Switch-dispatch interpreter */

#include "runtime.h"
#include "vm.h"

NOINLINE static int64_t vm_remainder(int64_t a, int64_t b)
{
  return a % b;
}

NOINLINE static void vm_run(const struct vm_instruction *code, struct vm_result *result)
{
  int64_t regs[VM_REGISTERS] = {0};
  uint32_t stack[VM_CALL_DEPTH];
  uint32_t depth = 0;
  uint32_t ip = 0;
  double blend = 0.0;

  for (;;) {
    const struct vm_instruction *ins = &code[ip++];

    switch (ins->op) {
    case OP_LI:
      regs[ins->rd] = ins->imm;
      break;
    case OP_MOV:
      regs[ins->rd] = regs[ins->rs1];
      break;
    case OP_ADD:
      regs[ins->rd] = regs[ins->rs1] + regs[ins->rs2];
      break;
    case OP_MUL:
      regs[ins->rd] = regs[ins->rs1] * regs[ins->rs2];
      break;
    case OP_MULI:
      regs[ins->rd] = regs[ins->rs1] * ins->imm;
      break;
    case OP_REM:
      regs[ins->rd] = vm_remainder(regs[ins->rs1], regs[ins->rs2]);
      break;
    case OP_ADDI:
      regs[ins->rd] = regs[ins->rs1] + ins->imm;
      break;
    case OP_ANDI:
      regs[ins->rd] = regs[ins->rs1] & ins->imm;
      break;
    case OP_SHRI:
      regs[ins->rd] = regs[ins->rs1] >> ins->imm;
      break;
    case OP_BLT:
      if (regs[ins->rs1] < regs[ins->rs2])
        ip = ins->imm;
      break;
    case OP_BEQ:
      if (regs[ins->rs1] == regs[ins->rs2])
        ip = ins->imm;
      break;
    case OP_JMP:
      ip = ins->imm;
      break;
    case OP_CALL:
      stack[depth++ % VM_CALL_DEPTH] = ip;
      ip = ins->imm;
      break;
    case OP_RET:
      ip = stack[--depth % VM_CALL_DEPTH];
      break;
    case OP_FMAC:
      blend = blend * 0.5 + (double)regs[ins->rs1];
      break;
    default:
      result->primes = regs[5];
      result->steps = regs[7];
      result->blend = blend;
      return;
    }
  }
}

int main(void)
{
  struct vm_result result;

  vm_run(vm_program, &result);
  return vm_check(&result);
}
