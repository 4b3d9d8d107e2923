  .equ READS, 0x40001000
  .equ WRITES, 0x40002000
  .equ OWN, 0x40003000

  .section .text.start
  .globl _start
_start:
  # the first requests after a reset: a TCM store, a write and a read of another page
  sd    zero, 0x7f8(t0)
  lui   s5, 0x40004
  sd    zero, 0(s5)
  lui   s6, 0x40005
  ld    a5, 0(s6)

  la    s0, buffer
  li    s1, WRITES
  li    s2, READS
  li    s4, OWN
  li    s3, 0
  li    t0, 0x5a0f3c1e2d4b6978

  # a distinct value in every doubleword that the loop reads
  li    t1, 0x2222000000000001
  li    t2, 0x0101010101010101
  li    t3, 16
  mv    t4, s2
1:
  sd    t1, 0(t4)
  add   t1, t1, t2
  addi  t4, t4, 8
  addi  t3, t3, -1
  bnez  t3, 1b

loop:
  # tcm store
  sd    t0, 0(s0)

  # four stores to consecutive doublewords, one burst when the halves join them
  andi  t2, s3, 0x3e0
  add   t2, t2, s1
  sd    t0, 0(t2)
  sd    s3, 8(t2)
  sh    t0, 18(t2)
  sb    s3, 29(t2)

  # four reads of another page, back to back
  andi  t3, s3, 0x60
  add   t3, t3, s2
  ld    a0, 0(t3)
  ld    a1, 8(t3)
  lw    a2, 16(t3)
  ld    a3, 24(t3)
  add   t0, t0, a0
  xor   t0, t0, a1
  add   t0, t0, a2
  xor   t0, t0, a3

  # every fourth pass, a write and a read of one doubleword in a page of its own
  andi  t6, s3, 0x60
  bnez  t6, 2f
  andi  t5, s3, 0x1f8
  add   t5, t5, s4
  sd    t0, 0(t5)
  ld    a4, 0(t5)
  add   t0, t0, a4
2:
  slli  t1, t0, 5
  xor   t0, t0, t1

  addi  s3, s3, 0x20
  addi  s0, s0, 8
  la    t4, buffer_end
  bltu  s0, t4, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 4096
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
