  .equ PERIPH, 0x40000000

  .section .text.start
  .globl _start
_start:
  li    s1, PERIPH
  li    t0, 0x0f1e2d3c4b5a6978
  li    t1, 0x5851f42d4c957f2d
  li    s3, 0

  # leave time for the mode change
  li    t2, 1500
1:
  addi  t2, t2, -1
  bnez  t2, 1b

round:
  mul   t0, t0, t1
  addi  t0, t0, 1
  xor   a0, t0, s3
  slli  a1, a0, 3
  xor   a1, a1, t0
  srli  a2, a1, 5
  xor   a2, a2, a0
  slli  a3, a2, 7
  xor   a3, a3, a1
  srli  a4, a3, 11
  xor   a4, a4, a2
  slli  a5, a4, 13
  xor   a5, a5, a3
  srli  a6, a5, 17
  xor   a6, a6, a4
  slli  a7, a6, 19
  xor   a7, a7, a5
  not   s4, a0
  not   s5, a1
  not   s6, a2
  not   s7, a3
  not   s8, a4
  not   s9, a5
  not   s10, a6
  not   s11, a7

  # 17 beats
  li    s2, PERIPH + 0x1000
  sd    a0, 0x000(s2)
  sd    a1, 0x008(s2)
  sd    a2, 0x010(s2)
  sd    a3, 0x018(s2)
  sd    a4, 0x020(s2)
  sd    a5, 0x028(s2)
  sd    a6, 0x030(s2)
  sd    a7, 0x038(s2)
  sd    s4, 0x040(s2)
  sd    s5, 0x048(s2)
  sd    s6, 0x050(s2)
  sd    s7, 0x058(s2)
  sd    s8, 0x060(s2)
  sd    s9, 0x068(s2)
  sd    s10, 0x070(s2)
  sd    s11, 0x078(s2)
  sd    t0, 0x080(s2)

  # 32 beats
  li    s2, PERIPH + 0x2000
  .set offset, 0
  .rept 2
  sd    a0, offset + 0x00(s2)
  sd    a1, offset + 0x08(s2)
  sd    a2, offset + 0x10(s2)
  sd    a3, offset + 0x18(s2)
  sd    a4, offset + 0x20(s2)
  sd    a5, offset + 0x28(s2)
  sd    a6, offset + 0x30(s2)
  sd    a7, offset + 0x38(s2)
  sd    s4, offset + 0x40(s2)
  sd    s5, offset + 0x48(s2)
  sd    s6, offset + 0x50(s2)
  sd    s7, offset + 0x58(s2)
  sd    s8, offset + 0x60(s2)
  sd    s9, offset + 0x68(s2)
  sd    s10, offset + 0x70(s2)
  sd    s11, offset + 0x78(s2)
  .set offset, offset + 0x80
  .endr

  # 256 beats
  li    s2, PERIPH + 0x3000
  .set offset, 0
  .rept 16
  sd    a0, offset + 0x00(s2)
  sd    a1, offset + 0x08(s2)
  sd    a2, offset + 0x10(s2)
  sd    a3, offset + 0x18(s2)
  sd    a4, offset + 0x20(s2)
  sd    a5, offset + 0x28(s2)
  sd    a6, offset + 0x30(s2)
  sd    a7, offset + 0x38(s2)
  sd    s4, offset + 0x40(s2)
  sd    s5, offset + 0x48(s2)
  sd    s6, offset + 0x50(s2)
  sd    s7, offset + 0x58(s2)
  sd    s8, offset + 0x60(s2)
  sd    s9, offset + 0x68(s2)
  sd    s10, offset + 0x70(s2)
  sd    s11, offset + 0x78(s2)
  .set offset, offset + 0x80
  .endr

  li    t2, 200
2:
  addi  t2, t2, -1
  bnez  t2, 2b
  addi  s3, s3, 1
  j     round

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
