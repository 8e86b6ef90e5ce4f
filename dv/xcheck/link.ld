/* QEMU virt, RAM at 0x80000000, image and stack below the page-table pool */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  image (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
  tramp (rx)  : ORIGIN = 0x80100000, LENGTH = 4K
  data  (rw)  : ORIGIN = 0x80101000, LENGTH = 1M - 4K
}

SECTIONS
{
  .text : { *(.text.start) *(.text .text.*) } > image
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > image
  .tramp : { *(.tramp) } > tramp
  .data : { *(.data .data.* .sdata .sdata.*) } > data
  .bss (NOLOAD) : { *(.bss .bss.* .sbss .sbss.* COMMON) } > data
  .stack (NOLOAD) : { . = ALIGN(16); . += 64K; stack_top = .; } > data
}
