# Start-up code for the Spike trace programs

  .section .text.init, "ax"
  .globl _start
_start:
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  la t0, bv_trap
  csrw mtvec, t0

  # enable F and V, clear fcsr
  li t0, 0x6600
  csrs mstatus, t0
  csrw fcsr, zero

  call main

  # exit code in tohost[63:1], bit 0 set
exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  # any trap ends the run with 100 + mcause
  .align 2
bv_trap:
  csrr a0, mcause
  addi a0, a0, 100
  j exit

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
