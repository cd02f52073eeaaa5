# Integer multiply, multiply-add, divide and fixed point

  .section .text.init
  .globl _start
_start:
  # Enable the vector unit
  li t0, 0x200
  csrs mstatus, t0

  # Multiply and multiply-add at e32
  li a0, 16
  la a1, words_a
  la a2, words_b
  vsetvli t1, a0, e32, m1, ta, mu
  vle32.v v1, (a1)
  vle32.v v2, (a2)
  vmul.vv v3, v1, v2
  vmulh.vv v4, v1, v2
  vmulhu.vv v5, v1, v2
  vmulhsu.vv v6, v1, v2
  vmv.v.v v7, v1
  vmacc.vv v7, v1, v2
  vmv.v.v v8, v2
  vnmsub.vx v8, a0, v1
  vwmul.vv v10, v1, v2
  vwmaccsu.vv v12, v1, v2

  # Divide, with zero and overflow cases in the data
  vdiv.vv v14, v1, v2
  vdivu.vv v15, v1, v2
  vrem.vv v16, v1, v2
  vremu.vv v17, v1, v2
  li a3, -1
  vdiv.vx v18, v1, a3

  # Fixed point with every rounding mode
  vsetvli t1, a0, e16, m1, ta, mu
  vsadd.vv v19, v1, v2
  vssubu.vv v20, v1, v2
  csrr a4, vxsat
  csrwi vxsat, 0
  csrwi vxrm, 0
  vaadd.vv v21, v1, v2
  vsmul.vv v22, v1, v2
  csrwi vxrm, 1
  vasubu.vv v23, v1, v2
  vssra.vi v24, v1, 3
  csrwi vxrm, 2
  vssrl.vx v25, v1, a0
  csrwi vxrm, 3
  vnclip.wi v26, v10, 5
  vnclipu.wv v27, v10, v2
  csrr a5, vcsr

  # Byte multiply-add with a mask
  li a0, 64
  vsetvli t1, a0, e8, m1, ta, mu
  vmsltu.vx v0, v1, a0
  vmadd.vv v28, v1, v2, v0.t
  vmulhu.vx v29, v2, a3
  vrem.vx v30, v1, zero
  vmv.x.s a6, v30

  # Finish through the host interface
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
2:
  j 2b

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .align 6
  .globl fromhost
fromhost: .dword 0

  .data
  .align 6
words_a:
  .word 0x80000000, 0x7fffffff, 0xffffffff, 0x00000000, 0x12345678, 0xfedcba98, 0x00010000, 0x80000001
  .word 0x00000007, 0xfffffff9, 0x40000000, 0x55555555, 0xaaaaaaaa, 0x00000001, 0x7ffffffe, 0x0000ffff
  .align 6
words_b:
  .word 0xffffffff, 0x00000002, 0x00000000, 0x00000000, 0x00000010, 0xfffffff0, 0x00010000, 0x80000000
  .word 0x00000003, 0x00000003, 0xc0000000, 0x00000005, 0x00000005, 0xffffffff, 0x7fffffff, 0x00008000
