# Strided, indexed and segment loads and stores

  .section .text.init
  .globl _start
_start:
  # Enable the vector unit
  li t0, 0x200
  csrs mstatus, t0

  # Strided loads and stores, also with a negative and a zero stride
  li a0, 20
  la a1, table
  la a2, out
  vsetvli t1, a0, e32, m1, ta, mu
  li a3, 12
  vlse32.v v1, (a1), a3
  li a4, -8
  addi a5, a1, 512
  vlse32.v v2, (a5), a4
  vlse32.v v3, (a1), zero
  li a6, 24
  vsse32.v v1, (a2), a6
  vsetvli t1, a0, e8, m1, ta, mu
  li a3, 7
  vlse8.v v4, (a1), a3

  # Indexed loads and stores with byte offsets from vid
  li a0, 16
  vsetvli t1, a0, e16, m1, ta, mu
  vid.v v5
  vsll.vi v5, v5, 3
  vsetvli t1, a0, e32, m1, ta, mu
  vluxei16.v v6, (a1), v5
  vloxei16.v v7, (a1), v5
  addi a5, a2, 640
  vsoxei16.v v6, (a5), v5
  vsetvli t1, a0, e64, m2, ta, mu
  vid.v v8
  vsll.vi v8, v8, 4
  vluxei64.v v10, (a1), v8
  addi a5, a2, 1024
  vsuxei64.v v10, (a5), v8

  # Segment accesses: unit-stride, strided and indexed
  li a0, 10
  vsetvli t1, a0, e8, m1, ta, mu
  vlseg8e8.v v12, (a1)
  addi a5, a2, 1536
  vsseg8e8.v v12, (a5)
  vsetvli t1, a0, e16, m1, ta, mu
  li a3, 20
  vlsseg3e16.v v20, (a1), a3
  addi a5, a2, 1792
  vssseg3e16.v v20, (a5), a3
  vsetvli t1, a0, e32, m1, ta, mu
  vid.v v23
  vsll.vi v23, v23, 4
  vluxseg4ei32.v v24, (a1), v23
  vmv.x.s a7, v27

  # Fault-only-first load that does not fault
  vle32ff.v v28, (a1)
  csrr s2, vl

  # Masked strided accesses with odd elements active
  li a0, 24
  vsetvli t1, a0, e16, m1, ta, mu
  vid.v v1
  vand.vi v1, v1, 1
  vmsne.vi v0, v1, 0
  la s4, spill
  li a3, -6
  addi a5, a1, 600
  vlse16.v v2, (a5), a3, v0.t
  addi a5, s4, 0
  li a3, 10
  vsse16.v v2, (a5), a3, v0.t

  # Segment forms at e64 and ordered indexed segments
  li a0, 6
  vsetvli t1, a0, e64, m1, ta, mu
  li a3, -24
  addi a5, a1, 800
  vlsseg2e64.v v4, (a5), a3
  addi a5, s4, 256
  vsseg2e64.v v4, (a5)
  vsetvli t1, a0, e8, m1, ta, mu
  vid.v v6
  vsll.vi v6, v6, 3
  vsetvli t1, a0, e32, m1, ta, mu
  vloxseg3ei8.v v8, (a1), v6
  addi a5, s4, 512
  vsoxseg3ei8.v v8, (a5), v6
  vsetvli t1, a0, e16, m1, ta, mu
  vid.v v11
  vsll.vi v11, v11, 4
  vsuxseg2ei16.v v8, (a5), v11

  # Segment fault-only-first load that does not fault
  li a0, 12
  vsetvli t1, a0, e16, m1, ta, mu
  vlseg3e16ff.v v13, (a1)
  csrr s3, vl
  addi a5, s4, 1024
  vsseg3e16.v v13, (a5)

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
table:
  .set i, 0
  .rept 256
  .word (0x01000193 * (i + 7)) & 0xffffffff
  .set i, i + 1
  .endr
  .align 6
out:
  .zero 2048
  .align 6
spill:
  .zero 2048
