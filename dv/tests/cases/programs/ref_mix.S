# Permutes, reductions, divides, conversions and other memory forms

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
  csrwi vxrm, 2

  # Sources at e32, LMUL=2
  li a0, 27
  vsetvli t1, a0, e32, m2, ta, mu
  la a1, words
  vle32.v v2, (a1)
  vid.v v4
  vmul.vv v6, v2, v4
  vmulh.vx v8, v2, a0
  vdivu.vv v10, v2, v4
  vrem.vx v12, v2, a0
  vsadd.vv v14, v2, v2
  vssrl.vi v16, v2, 3
  csrr a2, vxsat

  # Permutes and masks
  li t2, 26
  vrsub.vx v18, v4, t2
  vrgather.vv v20, v2, v18
  vslideup.vi v22, v2, 5
  vslidedown.vx v24, v2, a0
  vmsgtu.vi v0, v4, 9
  vcompress.vm v26, v2, v0
  viota.m v28, v0
  vcpop.m a3, v0
  vfirst.m a4, v0
  vmsbf.m v1, v0

  # Integer reductions and narrowing
  vredsum.vs v30, v2, v30
  vredmaxu.vs v31, v2, v2
  vsetvli t1, a0, e16, m1, ta, ma
  vnsrl.wi v30, v2, 4
  vzext.vf2 v6, v30

  # FP at e32, with the ordered sum only because the unordered order is free
  vsetvli t1, a0, e32, m2, ta, ma
  la a1, floats
  vle32.v v2, (a1)
  vfredosum.vs v8, v2, v8
  vfredmax.vs v9, v2, v9
  vfdiv.vv v10, v2, v4
  vfsqrt.v v12, v2
  vfrec7.v v14, v2
  vfrsqrt7.v v16, v2
  vfcvt.x.f.v v18, v2
  vfcvt.f.xu.v v20, v4
  vfclass.v v22, v2
  vfslide1down.vf v24, v2, fa0
  vsetvli t1, a0, e16, m1, ta, ma
  vfncvt.f.f.w v26, v2
  vfwcvt.f.f.v v28, v26
  vfncvt.rod.f.f.w v27, v2
  csrr a5, fflags

  # Strided, indexed and segment loads and stores
  vsetvli t1, a0, e32, m1, ta, ma
  la a1, words
  li a6, 12
  vlse32.v v1, (a1), a6
  vsll.vi v2, v4, 2
  vluxei32.v v3, (a1), v2
  la a2, scratch
  vsse32.v v1, (a2), a6
  vsetivli t1, 8, e16, m1, ta, ma
  vlseg3e16.v v10, (a1)
  vid.v v13
  vsll.vi v13, v13, 2
  vsoxei16.v v11, (a2), v13
  vle8ff.v v14, (a1)
  csrr a7, vl
  li a0, 0
  ret

  .section .data
  .align 6
words:
  .rept 32
  .word 0x9e3779b9, 7, 0xfffffff0, 1000
  .endr
  .align 6
floats:
  .rept 7
  .float 1.5, -0.25, 3.0e-39, 64.0
  .endr
  .align 6
scratch:
  .zero 1024
