  .equ PERIPH, 0x40000000

  .section .text.start
  .globl _start
_start:
  la    s0, table
  li    s1, PERIPH + 0x2000
  li    s3, 0
  li    t0, 0x7766554433221100

loop:
  # narrow tcm stores, then loads of the whole doubleword
  sb    t0, 0(s0)
  sh    t0, 2(s0)
  sw    t0, 4(s0)
  ld    a0, 0(s0)
  ld    a1, -8(s0)
  add   t0, t0, a0
  sub   t0, t0, a1

  # peripheral write and read-back on its own page
  andi  t2, s3, 0x1f8
  add   t2, t2, s1
  sd    t0, 0(t2)
  ld    a2, 0(t2)
  xor   t0, t0, a2
  slli  t1, t0, 3
  add   t0, t0, t1

  addi  s3, s3, 8
  addi  s0, s0, 8
  la    t4, table_end
  bltu  s0, t4, loop
  la    s0, table
  j     loop

  .data
  .align 3
  .dword 0x0123456789abcdef
table:
  .space 1024
table_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
