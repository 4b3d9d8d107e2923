  .equ PERIPH, 0x40000000

  .section .text.start
  .globl _start
_start:
  li    s1, PERIPH
  li    t0, 0x0123456789abcdef
  li    t1, 0x5851f42d4c957f2d
  li    s3, 0

  # leave time for the mode change
  li    t2, 1500
1:
  addi  t2, t2, -1
  bnez  t2, 1b

round:
  andi  t2, s3, 15
  slli  t2, t2, 10
  add   s2, s1, t2

  # beat data, different in every round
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

  # four-beat burst
  sd    a0, 0x000(s2)
  sd    a1, 0x008(s2)
  sd    a2, 0x010(s2)
  sd    a3, 0x018(s2)
  addi  t3, s3, 1

  # single beat
  sd    a4, 0x040(s2)
  addi  t3, t3, 1

  # eight-beat burst
  sd    a5, 0x080(s2)
  sd    a6, 0x088(s2)
  sd    a7, 0x090(s2)
  sd    s4, 0x098(s2)
  sd    s5, 0x0a0(s2)
  sd    s6, 0x0a8(s2)
  sd    s7, 0x0b0(s2)
  sd    s8, 0x0b8(s2)
  addi  t3, t3, 1

  # single narrow beat, upper word
  sw    s9, 0x104(s2)
  addi  t3, t3, 1

  # sixteen-beat burst
  sd    a0, 0x200(s2)
  sd    s4, 0x208(s2)
  sd    a1, 0x210(s2)
  sd    s5, 0x218(s2)
  sd    a2, 0x220(s2)
  sd    s6, 0x228(s2)
  sd    a3, 0x230(s2)
  sd    s7, 0x238(s2)
  sd    a4, 0x240(s2)
  sd    s8, 0x248(s2)
  sd    a5, 0x250(s2)
  sd    s9, 0x258(s2)
  sd    a6, 0x260(s2)
  sd    s10, 0x268(s2)
  sd    a7, 0x270(s2)
  sd    s11, 0x278(s2)
  addi  t3, t3, 1

  # three-beat burst with partial strobes
  sw    s10, 0x304(s2)
  sd    s11, 0x308(s2)
  sh    a0, 0x312(s2)

  # wait for the checkpoint and the release
  li    t2, 1500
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
