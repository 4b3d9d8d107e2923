  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    t0, 0x5a5a000000000000

loop:
  sd    t0, 0(s0)
  sd    s0, 8(s0)
  sd    t0, 16(s0)
  sd    s0, 24(s0)
  sd    t0, 32(s0)
  sd    s0, 40(s0)
  sd    t0, 48(s0)
  sd    s0, 56(s0)
  addi  t0, t0, 1
  addi  s0, s0, 64
  la    t4, buffer_end
  bltu  s0, t4, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 131072
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
