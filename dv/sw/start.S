# Bare-metal start and exit

  .section .text.init
  .globl _start
_start:
  # Enable the FP and vector units
  li t0, 0x2200
  csrs mstatus, t0
  la sp, stack_top
  call main

  # Report pass (1) or fail ((code << 1) | 1) to the host
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
1:
  sd a0, 0(t0)
  j 1b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
