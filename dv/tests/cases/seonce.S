  .equ DATA, 0x50000000

  .section .text.start
  .globl _start
_start:
  li    s0, DATA
  # long enough for an entry into voting
  li    t0, 6000
1:
  addi  t0, t0, -1
  bnez  t0, 1b

  # one read of the data register, waited for
  ld    a0, 0x10(s0)

  # long enough for a rollback, a resynchronization and a mode change
  li    t0, 20000
2:
  addi  t0, t0, -1
  bnez  t0, 2b
3:
  j     3b

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
