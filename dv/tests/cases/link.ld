OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  tcm (rwx) : ORIGIN = 0x80000000, LENGTH = 256K
}

SECTIONS
{
  .text : { *(.text.start) *(.text*) } > tcm
  .data : ALIGN(8) { *(.data*) *(.sdata*) *(.rodata*) } > tcm
  .bss : ALIGN(8) { *(.bss*) *(.sbss*) *(COMMON) } > tcm
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) } > tcm
}
