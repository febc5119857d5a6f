# Sv39 walks that fault. VA 0x40000000 and 0x40003000 are good supervisor
# pages whose last 32-bit instruction straddles into the page after them. VA
# 0x40001000 is a leaf with A = 0, 0x40002000 a leaf with X = 0, and
# 0x40004000 a leaf whose physical address has bit 48 set. The walks of VA
# 0x40200000 and 0xc0000000 read a table pointer outside memory, at level 1
# and at the root.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xef
  .equ PTE_SCODE, 0x4b
  .equ PTE_NO_A, 0x0b
  .equ PTE_NO_X, 0x43
  .equ SATP_SV39, 8 << 60

  .macro addi4 reg
  .option push
  .option norvc
  addi \reg, \reg, 1
  .option pop
  .endm

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li t0, (0x80000000 >> 2) | 0x1ffff
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, SATP_SV39 | 0x80030
  csrw satp, t0
  sfence.vma
  li a7, 1
  la a6, s_entry
  ecall

s_entry:
  li s1, 3
1:
  # good page, then its straddler into the page without A
  li t0, 0x40000000
  jalr ra, 0(t0)
  li t0, 0x40000ff8
  jalr ra, 0(t0)
  li t0, 0x40001000
  jalr ra, 0(t0)
  # leaf without X
  li t0, 0x40002000
  jalr ra, 0(t0)
  # physical address above 48 bits, at a block start and in an upper half
  li t0, 0x40003ff8
  jalr ra, 0(t0)
  li t0, 0x40004000
  jalr ra, 0(t0)
  # table pointers outside memory
  li t0, 0x40200000
  jalr ra, 0(t0)
  li t0, 0xc0000000
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 1b
  j finish

  # fetch faults return to ra in the trapping mode, ecall continues at a6 in mode a7
  .balign 4
m_trap:
  csrr t6, mcause
  li t5, 1
  beq t6, t5, 3f
  li t5, 12
  beq t6, t5, 3f
  csrw mepc, a6
  li t5, 0x1800
  csrc mstatus, t5
  slli t5, a7, 11
  csrs mstatus, t5
  mret
3:
  csrw mepc, ra
  mret

  .section .pt, "awx", @progbits
root:
  .dword 0
  .dword (0x80031 << 10) | PTE_BRANCH
  .dword (0x80000 << 10) | PTE_GIGA
  .dword (0x90000 << 10) | PTE_BRANCH
  .balign 4096
level1:
  .dword (0x80032 << 10) | PTE_BRANCH
  .dword (0x90001 << 10) | PTE_BRANCH
  .balign 4096
level0:
  .dword (0x80033 << 10) | PTE_SCODE
  .dword (0x80034 << 10) | PTE_NO_A
  .dword (0x80035 << 10) | PTE_NO_X
  .dword (0x80036 << 10) | PTE_SCODE
  .dword (((1 << 36) | 0x80037) << 10) | PTE_SCODE

  # VA 0x40000000, ending in the lower half of a 32-bit instruction
  .org 0x3000
  addi a1, a1, 1
  ret
  .org 0x3ff8
  addi4 a2
  c.addi a2, 1
  .half 0x0013

  # VA 0x40001000, A = 0
  .org 0x4000
  .half 0x0000
  addi a3, a3, 1
  ret

  # VA 0x40002000, X = 0
  .org 0x5000
  addi a3, a3, 1
  ret

  # VA 0x40003000, ending in the lower half of a 32-bit instruction
  .org 0x6ff8
  addi4 a4
  c.addi a4, 1
  .half 0x0013

  # physical page 0x80037000, reached only by its address with bit 48 cleared
  .org 0x7000
  .half 0x0000
  addi a5, a5, 1
  ret
