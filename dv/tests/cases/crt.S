  .section .text.init, "ax"
  .globl _start
_start:
  la t0, trap_entry
  csrw mtvec, t0
  li t0, 0x6000
  csrs mstatus, t0
  csrwi fcsr, 0
  la sp, stack_top
  call main

  .globl finish
finish:
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

  # the handler returns past the trapping instruction, or to ra after a fetch
  # fault, with an indirect jump instead of mret. It clobbers t5 and t6, so
  # the programs keep nothing live in them.
  .balign 4
trap_entry:
  csrr t6, mcause
  li t5, 1
  beq t6, t5, fetch_fault
  csrr t6, mepc
  lhu t5, 0(t6)
  andi t5, t5, 3
  addi t6, t6, 2
  xori t5, t5, 3
  bnez t5, 1f
  addi t6, t6, 2
1:
  jr t6

fetch_fault:
  jr ra

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
