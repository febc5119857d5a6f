# SFENCE.VMA while a walk is outstanding. VA 0x40000000 is a supervisor page
# whose loop at 0x40000f80 fences VA 0x40001000, remaps that page to the other
# of code A and code B, and fences it again in its last word, from which it
# falls through into the remapped page. Fetch runs ahead into 0x40001000
# after the first fence and walks it before the store of the new entry is
# committed, so the second fence meets that walk and its answer must be
# dropped. The test runs with a long walker latency.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xef
  .equ PTE_SCODE, 0x4b
  .equ SATP_SV39, 8 << 60
  .equ PASSES, 16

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
  li s1, PASSES
  la s2, s_done
  li s3, 0x40001000
  la s4, level0
  addi s4, s4, 8
  li s5, (0x80034 << 10) | PTE_SCODE
  li s6, (0x80035 << 10) | PTE_SCODE
  xor s8, s5, s6
  mv s7, s5
  li s9, 0x40000f80
  jr s9
s_done:
  j finish

  # ecall continues at a6 in mode a7
  .balign 4
m_trap:
  csrw mepc, a6
  li t5, 0x1800
  csrc mstatus, t5
  slli t5, a7, 11
  csrs mstatus, t5
  mret

  .section .pt, "awx", @progbits
root:
  .dword 0
  .dword (0x80031 << 10) | PTE_BRANCH
  .dword (0x80000 << 10) | PTE_GIGA
  .balign 4096
level1:
  .dword (0x80032 << 10) | PTE_BRANCH
  .balign 4096
level0:
  .dword (0x80033 << 10) | PTE_SCODE
  .dword (0x80034 << 10) | PTE_SCODE

  # VA 0x40000f80 to the end of its page, all 32-bit
  .org 0x3f80
  .option push
  .option norvc
  sfence.vma s3, zero
  xor s7, s7, s8
  .rept 28
  nop
  .endr
  sd s7, 0(s4)
  .org 0x3ffc
  sfence.vma s3, zero
  .option pop

  # code A and code B, each mapped in turn at VA 0x40001000
  .org 0x4000
  addi a1, a1, 1
  addi s1, s1, -1
  beqz s1, 1f
  jr s9
1:
  jr s2

  .org 0x5000
  addi a2, a2, 1
  addi s1, s1, -1
  beqz s1, 1f
  jr s9
1:
  jr s2
