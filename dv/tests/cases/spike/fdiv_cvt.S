# Divide, square root, conversions and estimates in FP16, FP32 and FP64

  .section .text.init
  .globl _start
_start:
  # Enable the vector and FP units
  li t0, 0x2200
  csrs mstatus, t0
  csrwi frm, 0

  # Divide and square root at FP32, in two rounding modes
  li a0, 16
  la a1, num32
  la a2, den32
  vsetvli t1, a0, e32, m1, ta, mu
  vle32.v v1, (a1)
  vle32.v v2, (a2)
  vfdiv.vv v3, v1, v2
  flw fa0, three32, t0
  vfdiv.vf v4, v1, fa0
  vfrdiv.vf v5, v2, fa0
  vfsqrt.v v6, v1
  csrwi frm, 2
  vfdiv.vv v7, v1, v2
  vfsqrt.v v8, v2
  csrwi frm, 0
  frflags a3
  csrwi fflags, 0

  # Estimates, then one Newton step
  vfrec7.v v9, v2
  vfrsqrt7.v v10, v1
  vfmul.vv v11, v9, v2
  frflags a4

  # FP16 and FP64 division with subnormal operands
  li a0, 32
  la a1, half
  vsetvli t1, a0, e16, m1, ta, mu
  vle16.v v12, (a1)
  vfdiv.vv v13, v12, v1
  vfsqrt.v v14, v12
  vfrec7.v v15, v12
  li a0, 8
  la a1, dbl
  vsetvli t1, a0, e64, m1, ta, mu
  vle64.v v16, (a1)
  vfdiv.vv v17, v16, v16
  vfsqrt.v v18, v16
  vfrsqrt7.v v19, v16
  frflags a5
  csrwi fflags, 0

  # Conversions: integer to FP and back, widening and narrowing
  li a0, 16
  vsetvli t1, a0, e32, m1, ta, mu
  vfcvt.x.f.v v20, v1
  vfcvt.rtz.xu.f.v v21, v2
  vfcvt.f.x.v v22, v20
  vfwcvt.f.f.v v24, v1
  vfwcvt.x.f.v v26, v3
  vfncvt.f.f.w v28, v24
  vsetvli t1, a0, e16, mf2, ta, mu
  vfncvt.rod.f.f.w v29, v1
  vfncvt.x.f.w v30, v1
  vfwcvt.f.f.v v31, v12
  vsetvli t1, a0, e8, mf4, ta, mu
  vfwcvt.f.x.v v23, v20
  frflags a6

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
three32: .float 3.0
  .align 6
num32:
  .word 0x3f800000, 0x40490fdb, 0xc1200000, 0x00000003, 0x7f7fffff, 0x00800000, 0x80000000, 0x7f800000
  .word 0x42c80000, 0x3eaaaaab, 0x4b000001, 0xcf000000, 0x3dcccccd, 0x447a0000, 0x7fc00000, 0x00000001
  .align 6
den32:
  .word 0x40400000, 0x00000000, 0x3f000000, 0x40e00000, 0x00000010, 0xbf800000, 0x80000000, 0x41200000
  .word 0x7f800000, 0x3f7fffff, 0x40000000, 0x41b00000, 0x7f7fffff, 0x3c23d70a, 0x40400000, 0x7fa00000
  .align 6
half:
  .set i, 0
  .rept 32
  .half 0x0001 + i * 0x0211
  .set i, i + 1
  .endr
  .align 6
dbl:
  .dword 0x3ff0000000000000, 0x0000000000000001, 0x000fffffffffffff, 0x4000000000000000
  .dword 0xbff0000000000000, 0x7ff0000000000000, 0x3fb999999999999a, 0x7fefffffffffffff
