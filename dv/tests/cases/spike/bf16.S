# BF16 conversions and widening multiply-add against Spike

  # The compiler driver does not know Zvfbfwma yet, so enable the mnemonics in the assembler
  .option arch, +zvfbfmin, +zvfbfwma

  .section .text.init
  .globl _start
_start:
  # Enable the vector and FP units
  li t0, 0x2200
  csrs mstatus, t0
  csrwi frm, 0

  # Widen BF16 with subnormals and NaNs, then accumulate products into FP32
  li a0, 32
  la a1, x16
  la a2, y16
  vsetvli t1, a0, e16, m1, tu, mu
  vle16.v v4, (a1)
  vle16.v v5, (a2)
  vfwcvtbf16.f.f.v v8, v4
  vfwcvtbf16.f.f.v v10, v5
  vfwmaccbf16.vv v10, v4, v5
  flh fa0, scale16, t0
  vfwmaccbf16.vf v8, fa0, v5
  frflags a3
  csrwi fflags, 0

  # An improperly boxed scalar is the BF16 canonical NaN
  li t2, 0xffffffff3f800000
  fmv.d.x fa1, t2
  vmv.v.i v12, 0
  vmv.v.i v13, 0
  vfwmaccbf16.vf v12, fa1, v4
  frflags a4

  # Masked forms with v0 from memory
  la a1, mask
  vlm.v v0, (a1)
  vfwcvtbf16.f.f.v v14, v5, v0.t
  vfwmaccbf16.vv v14, v4, v4, v0.t
  vfwmaccbf16.vf v16, fa0, v4, v0.t

  # The accumulator's upper half is also a source
  addi a1, a2, -64
  vle16.v v9, (a2)
  vle16.v v1, (a1)
  vfwmaccbf16.vv v8, v1, v9

  # Narrow FP32 edges to BF16 in every rounding mode
  la a1, edges32
  vsetvli t1, a0, e32, m2, tu, mu
  vle32.v v20, (a1)
  li a0, 32
  vsetvli t1, a0, e16, m1, tu, mu
  csrwi fflags, 0
  vfncvtbf16.f.f.w v2, v20
  frflags a5
  csrwi frm, 1
  vfncvtbf16.f.f.w v3, v20
  frflags a6
  csrwi frm, 2
  vfncvtbf16.f.f.w v6, v20
  csrwi frm, 3
  vfncvtbf16.f.f.w v7, v20, v0.t
  csrwi frm, 4
  vfncvtbf16.f.f.w v18, v20
  frflags a7
  csrwi frm, 0

  # LMUL 2 with a tail, stored back
  li a0, 45
  la a1, x16
  vsetvli t1, a0, e16, m2, tu, mu
  vle16.v v4, (a1)
  vfwcvtbf16.f.f.v v24, v4
  vfwmaccbf16.vv v24, v4, v4
  vfncvtbf16.f.f.w v28, v24
  la a3, out16
  vse16.v v28, (a3)
  vsetvli t1, a0, e32, m4, tu, mu
  la a3, out32
  vse32.v v24, (a3)
  vfmv.f.s fa2, v24
  csrr a4, vl
  frflags a5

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
scale16: .half 0x3fc0
  .align 6
x16:
  .half 0x3f80, 0x0001, 0x807f, 0x0080, 0x7f7f, 0x7f81, 0x7fc0, 0xff80
  .half 0x4040, 0xc0a0, 0x0040, 0x8001, 0x3f81, 0x5f00, 0x2000, 0x0000
  .set i, 0
  .rept 48
  .half 0x3e00 + i * 0x0123
  .set i, i + 1
  .endr
  .align 6
y16:
  .half 0x4000, 0x4b00, 0x0081, 0x3f80, 0x4000, 0x3f80, 0x3f80, 0x0000
  .half 0x7f80, 0x8000, 0x1f80, 0x7f00, 0xbf80, 0x6000, 0x0003, 0xffa0
  .set i, 0
  .rept 16
  .half 0x0010 + i * 0x0d07
  .set i, i + 1
  .endr
  .align 6
mask:
  .dword 0xa5c30f963c5ae187
  .align 6
edges32:
  .word 0x7f7f8000, 0x7f7f7fff, 0xff7f8000, 0x7f7fffff
  .word 0x007f8000, 0x807f7fff, 0x00008000, 0x00008001
  .word 0x3f808000, 0x3f818000, 0xbf808001, 0x00018000
  .word 0x7f800001, 0x7fc00000, 0xff800000, 0x00000001
  .word 0x00800000, 0x80000000, 0x4b7fc000, 0x007fffff
  .word 0x3c808000, 0x00010000, 0x80018000, 0x7f000000
  .word 0x7fa00000, 0x0000ffff, 0x3f80ffff, 0xc1234567
  .word 0x00400000, 0x80408000, 0x40490fdb, 0x33d6bf95
  .align 6
out16:
  .zero 128
  .align 6
out32:
  .zero 256
