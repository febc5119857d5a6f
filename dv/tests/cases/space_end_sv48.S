# Fetch at the top of the lower half of the Sv48 space in S-mode, with PMP
# entry 15 NAPOT over all memory. VA 0x7ffffffff000 ends in 15 compressed
# instructions and the lower parcel of a 32-bit instruction whose upper parcel,
# at 2^47, is not canonical, so it takes a page fault with the faulting address
# pc + 2. VA 0xffff800000000000, the first page of the upper half, is mapped
# executable and holds 0x2222. The same code at VA 0xfffffffffffff000 wraps
# legally to VA 0, where the upper parcel completes an ADD and a return
# follows.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xef
  .equ PTE_CODE, 0x4b
  .equ SATP_SV48, 9 << 60
  .equ PT_BASE, 0x80030
  .equ LOW_LAST, 0x7ffffffffffe
  .equ LOW_CODE, 0x7fffffffffe0

  # page-table pages from PT_BASE on: the root, four chains of three tables
  # and four code pages
  .equ ROOT, PT_BASE
  .equ CHAIN_ZERO, PT_BASE + 1
  .equ CHAIN_LOW, PT_BASE + 4
  .equ CHAIN_HIGH, PT_BASE + 7
  .equ CHAIN_TOP, PT_BASE + 10
  .equ PAGE_ZERO, PT_BASE + 13
  .equ PAGE_LOW, PT_BASE + 14
  .equ PAGE_HIGH, PT_BASE + 15
  .equ PAGE_TOP, PT_BASE + 16

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  csrw pmpcfg0, zero
  li t0, -1
  csrw pmpaddr15, t0
  li t0, 0x1f << 56
  csrw pmpcfg2, t0
  li t0, SATP_SV48 | ROOT
  csrw satp, t0
  sfence.vma
  li a7, 1
  la a6, s_entry
  ecall

  # each fault returns to ra, the wrapped instruction returns by its own ret
s_entry:
  li s1, 3
1:
  li t0, LOW_LAST
  jalr ra, 0(t0)
  li t0, LOW_CODE
  jalr ra, 0(t0)
  li t0, -2
  jalr ra, 0(t0)
  li t0, -32
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 1b
  j finish

  # fetch faults return to ra in the trapping mode, ecall continues at a6 in mode a7
  .balign 4
m_trap:
  csrr t6, mcause
  li t5, 1
  beq t6, t5, 2f
  li t5, 12
  beq t6, t5, 2f
  csrw mepc, a6
  li t5, 0x1800
  csrc mstatus, t5
  slli t5, a7, 11
  csrs mstatus, t5
  mret
2:
  csrw mepc, ra
  mret

  .macro code_end reg
  .org . + 0xfe0
  .rept 15
  c.addi \reg, 1
  .endr
  .half 0x8ab3
  .endm

  .section .pt, "awx", @progbits
  # root: VA 0 and the identity gigapage, 0x7f8000000000, 0xffff800000000000 and
  # 0xffffff8000000000
  .dword (CHAIN_ZERO << 10) | PTE_BRANCH
  .org 0xff * 8
  .dword (CHAIN_LOW << 10) | PTE_BRANCH
  .dword (CHAIN_HIGH << 10) | PTE_BRANCH
  .org 0x1ff * 8
  .dword (CHAIN_TOP << 10) | PTE_BRANCH

  # VA 0 to the zero page, VA 0x80000000 to the gigapage at PA 0x80000000
  .balign 4096
  .dword ((CHAIN_ZERO + 1) << 10) | PTE_BRANCH
  .dword 0
  .dword (0x80000 << 10) | PTE_GIGA
  .balign 4096
  .dword ((CHAIN_ZERO + 2) << 10) | PTE_BRANCH
  .balign 4096
  .dword (PAGE_ZERO << 10) | PTE_CODE

  # last page of the lower half
  .balign 4096
  .org . + 0x1ff * 8
  .dword ((CHAIN_LOW + 1) << 10) | PTE_BRANCH
  .org . + 0x1ff * 8
  .dword ((CHAIN_LOW + 2) << 10) | PTE_BRANCH
  .org . + 0x1ff * 8
  .dword (PAGE_LOW << 10) | PTE_CODE

  # first page of the upper half
  .balign 4096
  .dword ((CHAIN_HIGH + 1) << 10) | PTE_BRANCH
  .balign 4096
  .dword ((CHAIN_HIGH + 2) << 10) | PTE_BRANCH
  .balign 4096
  .dword (PAGE_HIGH << 10) | PTE_CODE

  # last page of the space
  .balign 4096
  .org . + 0x1ff * 8
  .dword ((CHAIN_TOP + 1) << 10) | PTE_BRANCH
  .org . + 0x1ff * 8
  .dword ((CHAIN_TOP + 2) << 10) | PTE_BRANCH
  .org . + 0x1ff * 8
  .dword (PAGE_TOP << 10) | PTE_CODE

  # VA 0: upper parcel of ADD s5, ra, zero, then a return
  .balign 4096
  .half 0x0000
  c.jr ra

  .balign 4096
  code_end a2

  # VA 0xffff800000000000
  .balign 4096
  .half 0x2222

  .balign 4096
  code_end a3
