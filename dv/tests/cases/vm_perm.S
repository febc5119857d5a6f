# Sv39 permission and PMP faults. The root table maps 0x80000000 as one
# global 1 GiB page. VA 0x40000000 is a user page, 0x40001000 and 0x40002000
# are supervisor pages, and 0x40003000 is unmapped. PMP entry 0 locks the line
# at 0x800370c0 without execute, entries 1 and 2 take execute from the lines at
# 0x80037000 and 0x80037080, and entry 3 opens the memory to S and U.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xef
  .equ PTE_SCODE, 0x4b
  .equ PTE_UCODE, 0x5b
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
  li t0, (0x800370c0 >> 2) | 7
  csrw pmpaddr0, t0
  li t0, (0x80037000 >> 2) | 7
  csrw pmpaddr1, t0
  li t0, (0x80037080 >> 2) | 7
  csrw pmpaddr2, t0
  li t0, (0x80000000 >> 2) | 0x1ffff
  csrw pmpaddr3, t0
  li t0, 0x1f191999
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
  # user mode fetches from a supervisor page
  la s2, s_back
  li a7, 0
  li a6, 0x40000000
  ecall
s_back:
  # supervisor mode fetches from a user page, then from its own
  li t0, 0x40000000
  jalr ra, 0(t0)
  li t0, 0x40001000
  jalr ra, 0(t0)
  # straddler whose upper parcel is on the unmapped page
  li t0, 0x40002ff4
  jalr ra, 0(t0)
  # pmp: a denied block start, and a straddler into a denied line
  li t0, 0x80037000
  jalr ra, 0(t0)
  li t0, 0x80037070
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 1b

  # machine mode is held only by the locked entry
  li a7, 3
  la a6, m_entry
  ecall
m_entry:
  li s1, 2
2:
  li t0, 0x800370c0
  jalr ra, 0(t0)
  li t0, 0x80037000
  jalr ra, 0(t0)
  li t0, 0x80037070
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 2b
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
  .balign 4096
level1:
  .dword (0x80032 << 10) | PTE_BRANCH
  .balign 4096
level0:
  .dword (0x80034 << 10) | PTE_UCODE
  .dword (0x80035 << 10) | PTE_SCODE
  .dword (0x80036 << 10) | PTE_SCODE

  # user page at VA 0x40000000
  .org 0x4000
  li t0, 0x40001000
  jalr ra, 0(t0)
  addi a1, a1, 1
  mv a6, s2
  li a7, 1
  ecall

  # supervisor page at VA 0x40001000
  .org 0x5000
  addi a2, a2, 1
  ret

  # supervisor page at VA 0x40002000 ending in the lower half of a 32-bit instruction
  .org 0x6ff4
  addi4 a3
  c.addi a3, 1
  c.addi a3, 1
  c.nop
  .half 0x0013

  # pmp lines
  .org 0x7000
  addi a4, a4, 1
  ret
  .org 0x7070
  c.addi a4, 1
  c.addi a4, 1
  addi4 a4
  addi4 a4
  c.nop
  addi4 a4
  ret
  .org 0x70c0
  addi a5, a5, 1
  ret
