# Integer, widening, narrowing and mask operations over byte and halfword data

  .section .text.init
  .globl _start
_start:
  # Enable the vector unit
  li t0, 0x200
  csrs mstatus, t0

  # Byte data, compares into a mask, masked arithmetic
  li a0, 64
  la a1, bytes
  vsetvli t1, a0, e8, m1, ta, mu
  vle8.v v1, (a1)
  vid.v v2
  vmsltu.vx v0, v1, a0
  vadd.vv v3, v1, v2, v0.t
  vmerge.vim v4, v3, -3, v0
  vmseq.vi v5, v2, 7
  vmor.mm v6, v5, v0
  vmnand.mm v7, v6, v5
  la a2, mask_out
  vsm.v v7, (a2)
  vlm.v v8, (a2)

  # Widening and narrowing
  vwaddu.vv v10, v1, v2
  vwsub.vx v12, v1, a0
  vsetvli t1, a0, e16, m2, ta, mu
  vwadd.wx v16, v12, a0
  vnsra.wi v20, v16, 3
  vzext.vf2 v22, v1
  vsext.vf2 v24, v3
  vminu.vv v26, v10, v22
  vmax.vx v28, v24, a0
  vsll.vi v30, v28, 2

  # Scalar results and whole-register moves
  vmv.x.s a3, v30
  vmv4r.v v8, v28
  vsetvli t1, zero, e64, m1, ta, ma
  vmv.s.x v9, a1
  vmv.x.s a4, v9
  csrr a5, vlenb
  li t2, 3
  csrw vstart, t2
  csrr a6, vstart
  csrw vstart, zero
  vadd.vi v9, v9, 1
  la a2, words_out
  vs4r.v v28, (a2)

  # Finish through the host interface
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .align 6
  .globl fromhost
fromhost: .dword 0

  .data
  .align 6
bytes:
  .set i, 0
  .rept 64
  .byte (i * 29 + 11) & 0xff
  .set i, i + 1
  .endr
  .align 6
mask_out:
  .zero 64
  .align 6
words_out:
  .zero 256
