  .equ DATA, 0x50000000

  .section .text.start
  .globl _start
_start:
  li    s0, DATA
  # long enough for the mode change
  li    t0, 4000
1:
  addi  t0, t0, -1
  bnez  t0, 1b

  ld    a0, 0x10(s0)

  # no use of a0, so the core goes on while the read is on the bus
  li    t0, 500
2:
  addi  t0, t0, -1
  bnez  t0, 2b

  ld    a1, 0x18(s0)
3:
  j     3b

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
