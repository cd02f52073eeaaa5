# Strip-mined SAXPY on FP32 and FP16 with widening accumulation

  .section .text.init
  .globl _start
_start:
  # Enable the vector and FP units
  li t0, 0x2200
  csrs mstatus, t0
  csrwi frm, 0

  # y = a * x + y over 100 FP32 elements, 16 at a time at LMUL=1
  li a0, 100
  la a1, x32
  la a2, y32
  flw fa0, scale32, t0
1:
  vsetvli t1, a0, e32, m1, ta, ma
  vle32.v v8, (a1)
  vle32.v v9, (a2)
  vfmacc.vf v9, fa0, v8
  vse32.v v9, (a2)
  slli t2, t1, 2
  add a1, a1, t2
  add a2, a2, t2
  sub a0, a0, t1
  bnez a0, 1b

  # FP16 products accumulated into FP32 at LMUL=2
  li a0, 48
  la a1, x16
  la a2, y16
  flh fa1, scale16, t0
  vsetvli t1, a0, e16, m1, ta, ma
  vle16.v v4, (a1)
  vle16.v v5, (a2)
  vfwmul.vv v16, v4, v5
  vfwmacc.vf v16, fa1, v4
  vfwadd.wv v18, v16, v5
  vsetvli t1, a0, e32, m2, ta, ma
  vfsub.vv v20, v18, v16
  vfmax.vf v22, v20, fa0
  vmflt.vv v0, v20, v22
  vfmerge.vfm v24, v20, fa0, v0
  la a3, out32
  vse32.v v24, (a3)
  vfmv.f.s fa2, v24
  vmv.x.s a4, v18
  csrr a5, vl
  csrr a6, vtype
  frflags a7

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
scale32: .float 1.5
scale16: .half 0x3a00
  .align 6
x32:
  .set i, 0
  .rept 100
  .word 0xc0e00000 + i * 0x00091a2b
  .set i, i + 1
  .endr
  .align 6
y32:
  .set i, 0
  .rept 100
  .word 0x40400000 + i * 0x0003f1c5
  .set i, i + 1
  .endr
  .align 6
x16:
  .set i, 0
  .rept 48
  .half 0x3c00 + i * 37
  .set i, i + 1
  .endr
  .align 6
y16:
  .set i, 0
  .rept 48
  .half 0x0010 + i * 5
  .set i, i + 1
  .endr
  .align 6
out32:
  .zero 256
