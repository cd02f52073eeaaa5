# Slides, gathers, compress, mask operations and reductions

  .section .text.init
  .globl _start
_start:
  # Enable the vector and FP units
  li t0, 0x2200
  csrs mstatus, t0
  csrwi frm, 0

  # Slides at e32 and LMUL=2
  li a0, 27
  la a1, words
  vsetvli t1, a0, e32, m2, ta, mu
  vle32.v v2, (a1)
  li a2, 5
  vslideup.vx v4, v2, a2
  vslidedown.vx v6, v2, a2
  vslideup.vi v8, v2, 1
  vslidedown.vi v10, v2, 30
  li a3, 0x1234
  vslide1up.vx v12, v2, a3
  vslide1down.vx v14, v2, a3
  flw fa0, one32, t0
  vfslide1down.vf v16, v2, fa0

  # Gathers with indices inside and past VLMAX
  vid.v v18
  li a4, 20
  vadd.vx v18, v18, a4
  vrgather.vv v20, v2, v18
  li a4, 31
  vrgather.vx v22, v2, a4
  vrgather.vi v24, v2, 3
  vsetvli t1, a0, e8, m1, ta, mu
  vle8.v v1, (a1)
  vsetvli t1, a0, e16, m2, ta, mu
  vid.v v26
  vsll.vi v26, v26, 2
  vsetvli t1, a0, e8, m1, ta, mu
  vrgatherei16.vv v28, v1, v26

  # Compress, iota and the mask set-before-first forms
  vmsltu.vx v0, v1, a3
  vand.vi v29, v1, 1
  vmseq.vi v30, v29, 1
  vcompress.vm v31, v1, v30
  viota.m v3, v30
  vmsbf.m v5, v30
  vmsif.m v7, v30
  vmsof.m v9, v30
  vcpop.m a5, v30
  vfirst.m a6, v30
  vfirst.m a7, v5

  # Integer reductions at every width
  li a0, 40
  la a1, words
  vsetvli t1, a0, e16, m1, ta, mu
  vle16.v v11, (a1)
  vredsum.vs v12, v11, v11
  vredmaxu.vs v13, v11, v11
  vredmin.vs v14, v11, v11, v0.t
  vredxor.vs v15, v11, v11
  vwredsum.vs v16, v11, v11
  li a0, 16
  vsetvli t1, a0, e32, m1, ta, mu
  vle32.v v17, (a1)
  vredand.vs v18, v17, v17
  vredor.vs v19, v17, v17
  vmv.x.s s2, v18

  # FP reductions, exact sums so the order does not matter
  la a1, small32
  vle32.v v20, (a1)
  vfredusum.vs v21, v20, v20
  vfredosum.vs v22, v20, v20
  vfredmin.vs v23, v20, v20
  vfredmax.vs v24, v20, v20, v0.t
  vsetvli t1, a0, e16, m1, ta, mu
  la a1, small16
  vle16.v v25, (a1)
  vfwredosum.vs v26, v25, v21
  vfwredusum.vs v27, v25, v21
  vfmv.f.s fa1, v27
  frflags s3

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
one32: .float 1.0
  .align 6
words:
  .set i, 0
  .rept 64
  .word (0x9e3779b9 * (i + 1)) & 0xffffffff
  .set i, i + 1
  .endr
  .align 6
small32:
  .set i, 0
  .rept 16
  .word 0x3f800000 + (i % 5) * 0x00800000
  .set i, i + 1
  .endr
  .align 6
small16:
  .set i, 0
  .rept 16
  .half 0x4000 + (i % 3) * 0x0400
  .set i, i + 1
  .endr
