# Strip-mined SAXPY in e32 and a widening FP16 FMA

  .section .text
  .globl main
main:
  # Clear every vector register
  vsetvli t0, zero, e8, m8, ta, ma
  vmv.v.i v0, 0
  vmv.v.i v8, 0
  vmv.v.i v16, 0
  vmv.v.i v24, 0
  csrwi frm, 0
  csrwi fflags, 0

  # y = a * x + y over 100 FP32 elements at LMUL=2
  li a0, 100
  la a1, x32
  la a2, y32
  flw fa0, scale32, t0
1:
  vsetvli t1, a0, e32, m2, ta, ma
  vle32.v v8, (a1)
  vle32.v v10, (a2)
  vfmacc.vf v10, fa0, v8
  vse32.v v10, (a2)
  slli t2, t1, 2
  add a1, a1, t2
  add a2, a2, t2
  sub a0, a0, t1
  bnez a0, 1b

  # Products and sums of the last strip in other forms
  vfmul.vv v12, v8, v10
  vfadd.vv v14, v12, v8
  vfsub.vf v16, v14, fa0
  vfmadd.vv v12, v8, v14
  vfnmsac.vf v14, fa0, v12
  vfsgnjn.vv v18, v14, v12
  vfmax.vv v20, v12, v14
  vfmin.vf v22, v12, fa0
  vmflt.vv v1, v12, v14
  vfmerge.vfm v24, v20, fa0, v0
  vfmv.f.s fa1, v14
  csrr a3, fflags

  # FP16 x FP16 accumulated into FP32 at LMUL=1, with subnormal inputs
  csrwi frm, 1
  li a0, 48
  la a1, x16
  la a2, y16
  flh fa2, scale16, t0
  vsetvli t1, zero, e32, m2, ta, ma
  vmv.v.i v2, 0
2:
  vsetvli t1, a0, e16, m1, ta, ma
  vle16.v v4, (a1)
  vle16.v v5, (a2)
  vfwmacc.vf v2, fa2, v4
  vfwmacc.vv v2, v4, v5
  vfwadd.vv v6, v4, v5
  slli t2, t1, 1
  add a1, a1, t2
  add a2, a2, t2
  sub a0, a0, t1
  bnez a0, 2b

  # Store the accumulator and move scalars in and out
  vsetvli t1, zero, e32, m2, ta, ma
  la a1, out32
  vse32.v v2, (a1)
  vfmv.s.f v26, fa0
  vfmv.f.s fa3, v2
  csrr a4, fflags
  csrwi frm, 0
  li a0, 0
  ret

  .section .data
  .align 6
scale32:
  .float 1.5
scale16:
  .half 0x3a00
  .align 6
x32:
  .rept 25
  .float 1.0, -2.25, 3.5e-3, 1.0e30
  .endr
y32:
  .rept 25
  .float 0.5, 7.0, -1.0e-40, 3.0e38
  .endr
  .align 6
x16:
  .rept 12
  .half 0x3c00, 0x0001, 0x83ff, 0x7bff
  .endr
y16:
  .rept 12
  .half 0x4200, 0x0200, 0x7c00, 0xbc00
  .endr
  .align 6
out32:
  .zero 128
