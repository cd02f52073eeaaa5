# Integer ALU, masks, moves and whole-register accesses

  .section .text
  .globl main
main:
  # Clear every vector register
  vsetvli t0, zero, e8, m8, ta, ma
  vmv.v.i v0, 0
  vmv.v.i v8, 0
  vmv.v.i v16, 0
  vmv.v.i v24, 0

  # Load two e32 sources at LMUL=4
  li a0, 50
  vsetvli t1, a0, e32, m4, ta, mu
  la a1, src_a
  la a2, src_b
  vle32.v v4, (a1)
  vle32.v v8, (a2)

  # Arithmetic and logic, vector, scalar and immediate forms
  vadd.vv v12, v4, v8
  vsub.vx v16, v4, a0
  vrsub.vi v20, v8, 7
  vand.vv v12, v12, v8
  vor.vx v16, v16, a0
  vxor.vi v20, v20, -3
  vsll.vi v24, v4, 5
  vsrl.vx v28, v8, t1
  vsra.vv v12, v4, v20
  vminu.vv v16, v4, v8
  vmax.vx v20, v8, a0

  # Compare into v0, then masked and merged operations
  vmslt.vv v0, v4, v8
  vadd.vi v24, v4, 1, v0.t
  vmerge.vxm v28, v8, a0, v0
  vmseq.vi v1, v4, 0
  vmsne.vx v2, v8, a0
  vmand.mm v3, v1, v2
  vmnor.mm v1, v0, v3

  # Scalar moves at e64 and e8
  vsetvli t1, zero, e64, m1, ta, ma
  vmv.x.s a3, v12
  li a4, -77
  vmv.s.x v1, a4
  vsetivli t1, 9, e8, mf2, tu, mu
  vmv.x.s a5, v8
  vadd.vx v2, v2, a4
  csrr a6, vl
  csrr a7, vtype
  csrr t3, vlenb

  # Whole-register and mask accesses
  la a1, whole
  vl2re32.v v2, (a1)
  vmv2r.v v6, v2
  vs2r.v v4, (a1)
  vsetvli t1, a0, e16, m2, ta, ma
  la a2, mask_bytes
  vlm.v v0, (a2)
  vle16.v v10, (a1), v0.t
  vsm.v v1, (a2)
  vmv1r.v v7, v0
  li a0, 0
  ret

  .section .data
  .align 6
src_a:
  .rept 13
  .word 0, 1, -5, 0x7fffffff
  .endr
src_b:
  .rept 13
  .word 50, 31, 0x80000000, 3
  .endr
  .align 6
whole:
  .rept 32
  .dword 0x0123456789abcdef
  .endr
  .align 6
mask_bytes:
  .byte 0xa5, 0x3c, 0xff, 0x00, 0x81, 0x7e, 0x11, 0x22
  .zero 56
