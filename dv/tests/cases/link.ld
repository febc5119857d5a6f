OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }

  . = ALIGN(0x1000);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(0x40);
  .data : {
    *(.rodata .rodata.*)
    *(.data .data.*)
    *(.sdata .sdata.*)
  }

  .bss (NOLOAD) : {
    *(.bss .bss.*)
    *(.sbss .sbss.*)
    . = ALIGN(16);
    . += 0x4000;
    stack_top = .;
  }

  /* page tables and a remapped code page at fixed addresses */
  .pt 0x80030000 : {
    KEEP(*(.pt))
  }

  .remap 0x80033000 : {
    KEEP(*(.remap))
  }

  /* code placed against the end of the first 256 KiB of memory */
  .edge 0x8003ffc0 : {
    KEEP(*(.edge))
  }

  /* code from 0x8040_0000 on, out of reach of a BTB slot target from the rest, with a few
     jumps and branches into the 2 MiB region below it */
  .far_low 0x803ff000 : {
    KEEP(*(.far_low))
  }

  .far 0x803fffe0 : {
    KEEP(*(.far))
  }
}
