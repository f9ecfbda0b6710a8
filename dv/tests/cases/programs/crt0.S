# Program start-up

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  # Set the global and stack pointers
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, stack_top

  # Send every trap to the failure exit
  la t0, trap
  csrw mtvec, t0

  # Enable the floating-point unit
  li t0, 0x2000
  csrs mstatus, t0

  # Clear bss
  la t0, bss_start
  la t1, bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:

  # Run the program and report its result
  call main
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)

  # Spin until the host stops the simulation
  .globl halt
halt:
  j halt

  # Exit with code 255 on any trap
  .align 2
trap:
  li a0, (255 << 1) | 1
  la t0, tohost
  sd a0, 0(t0)
  j halt

  # Host interface mailboxes
  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
