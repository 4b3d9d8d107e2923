  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  la    s1, buffer_end
  li    t0, 0x0123456789abcdef
  li    t1, 0x5a5a3c3c0f0f9696
  li    t2, 0x1122334455667788
  li    t3, 0

loop:
  # every strobe pattern after a store, back to back
  sd    t0, 0(s0)
  sw    t1, 0(s0)
  sw    t2, 4(s0)
  sh    t0, 0(s0)
  sh    t1, 2(s0)
  sh    t2, 4(s0)
  sh    t0, 6(s0)
  sb    t1, 0(s0)
  sb    t2, 1(s0)
  sb    t0, 2(s0)
  sb    t1, 3(s0)
  sb    t2, 4(s0)
  sb    t0, 5(s0)
  sb    t1, 6(s0)
  sb    t2, 7(s0)

  # a load right after each pattern
  sd    t2, 0(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sw    t0, 4(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sw    t1, 0(s0)
  lw    a0, 0(s0)
  add   t3, t3, a0
  sh    t2, 2(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sh    t0, 6(s0)
  lhu   a0, 6(s0)
  add   t3, t3, a0
  sh    t1, 0(s0)
  lw    a0, 0(s0)
  add   t3, t3, a0
  sh    t2, 4(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sb    t0, 7(s0)
  lb    a0, 7(s0)
  add   t3, t3, a0
  sb    t1, 0(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sb    t2, 3(s0)
  lwu   a0, 0(s0)
  add   t3, t3, a0
  sb    t0, 4(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sb    t1, 1(s0)
  lbu   a0, 1(s0)
  add   t3, t3, a0
  sb    t2, 2(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0
  sb    t0, 5(s0)
  lh    a0, 4(s0)
  add   t3, t3, a0
  sb    t1, 6(s0)
  ld    a0, 0(s0)
  add   t3, t3, a0

  # one instruction apart
  sd    t3, 8(s0)
  xor   t4, t3, t0
  ld    a1, 8(s0)
  sb    t4, 13(s0)
  addi  t4, t4, 1
  sh    t4, 8(s0)
  slli  t5, t4, 3
  ld    a1, 8(s0)
  sw    t5, 12(s0)
  add   t4, t4, a1
  sb    t4, 9(s0)
  xor   t5, t5, t4
  lw    a1, 8(s0)
  sh    t5, 14(s0)
  addi  t5, t5, 7
  sw    t5, 8(s0)
  or    t4, t4, t5
  ld    a1, 8(s0)
  add   t3, t3, a1

  # stores to neighbouring doublewords back to back, each with other strobes,
  # then loads of them
  sd    t1, 16(s0)
  sw    t2, 28(s0)
  sh    t0, 34(s0)
  sb    t1, 47(s0)
  sh    t2, 48(s0)
  ld    a3, 16(s0)
  ld    a4, 24(s0)
  add   t3, t3, a3
  ld    a3, 32(s0)
  xor   t3, t3, a4
  ld    a4, 40(s0)
  add   t3, t3, a3
  ld    a3, 48(s0)
  xor   t3, t3, a4
  add   t3, t3, a3

  # a store right after a load of the same doubleword
  ld    a2, 0(s0)
  sd    t3, 0(s0)
  ld    a2, 0(s0)
  add   t3, t3, a2

  # new values and the next doubleword pair
  slli  t4, t0, 13
  xor   t0, t0, t4
  add   t1, t1, t3
  srli  t4, t2, 7
  xor   t2, t2, t4
  addi  t2, t2, 0x35
  addi  s0, s0, 16
  bltu  s0, s1, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 1024
buffer_end:
  .space 64

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
