# Sv48 with every page size. Root entry 0 leads to the 1 GiB identity page at
# 0x80000000, the 2 MiB page at VA 0x40000000 (the program text again) and 64
# pages of 4 KiB from VA 0x40200000, all holding the code page at 0x80034000.
# Root entry 1 is a 512 GiB leaf at PA 0, so VA 0x8080000000 is the program
# text again and VA 0x80c0000000 lies outside memory, where the PMP denies it.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xef
  .equ PTE_CODE, 0x4b
  .equ SATP_SV48, 9 << 60

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li t0, (0x80000000 >> 2) | 0x1ffff
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, SATP_SV48 | 0x80030
  csrw satp, t0
  sfence.vma
  li a7, 1
  la a6, s_entry
  ecall

s_entry:
  li s1, 2
1:
  # 2 MiB page
  la t0, text_leaf
  li t1, -0x40000000
  add t0, t0, t1
  jalr ra, 0(t0)
  # 4 KiB pages, more than the itlb holds
  li s2, 0x40200000
  li s3, 64
2:
  jalr ra, 0(s2)
  li t0, 4096
  add s2, s2, t0
  addi s3, s3, -1
  bnez s3, 2b
  addi s1, s1, -1
  bnez s1, 1b

  # the 512 GiB leaf in two 1 GiB regions, then remapped and fenced by the other address
  li s1, 3
3:
  la t0, text_leaf
  li t1, 0x8000000000
  add t0, t0, t1
  jalr ra, 0(t0)
  li t0, 0x80c0000000
  jalr ra, 0(t0)
  la t0, root_leaf
  sd zero, 0(t0)
  li a0, 0x80c0000000
  sfence.vma a0, zero
  la t0, text_leaf
  li t1, 0x8000000000
  add t0, t0, t1
  jalr ra, 0(t0)
  la t0, root_leaf
  li t1, PTE_CODE
  sd t1, 0(t0)
  sfence.vma
  addi s1, s1, -1
  bnez s1, 3b
  j finish

text_leaf:
  addi a2, a2, 1
  ret

  # fetch faults return to ra in the trapping mode, ecall continues at a6 in mode a7
  .balign 4
m_trap:
  csrr t6, mcause
  li t5, 1
  beq t6, t5, 4f
  li t5, 12
  beq t6, t5, 4f
  csrw mepc, a6
  li t5, 0x1800
  csrc mstatus, t5
  slli t5, a7, 11
  csrs mstatus, t5
  mret
4:
  csrw mepc, ra
  mret

  .section .pt, "awx", @progbits
root:
  .dword (0x80031 << 10) | PTE_BRANCH
root_leaf:
  .dword PTE_CODE
  .balign 4096
level2:
  .dword 0
  .dword (0x80032 << 10) | PTE_BRANCH
  .dword (0x80000 << 10) | PTE_GIGA
  .balign 4096
level1:
  .dword (0x80000 << 10) | PTE_CODE
  .dword (0x80033 << 10) | PTE_BRANCH
  .balign 4096
level0:
  .rept 64
  .dword (0x80034 << 10) | PTE_CODE
  .endr
  .balign 4096
  addi a1, a1, 1
  ret
