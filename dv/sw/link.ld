/* Bare-metal layout for Spike */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  .text : { *(.text*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x1000);
  .rodata : { *(.rodata*) *(.srodata*) }
  . = ALIGN(0x1000);
  .data : { *(.data*) *(.sdata*) }
  .bss : { *(.bss*) *(.sbss*) *(COMMON) }
  . = ALIGN(0x1000);
  .signature (NOLOAD) : {
    begin_signature = .;
    *(.signature)
    end_signature = .;
  }
  . = ALIGN(0x1000);
  . = . + 0x10000;
  stack_top = .;
}
