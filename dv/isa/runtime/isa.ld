/* Runtime layout: program at the start of RAM, gadgets on their own page */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  . = ALIGN(16);
  . += 0x4000;
  stack_top = .;
  ASSERT(. < 0x80200000, "runtime overlaps the gadget page")

  . = 0x80200000;
  .gadgets : { *(.gadgets) }
}
