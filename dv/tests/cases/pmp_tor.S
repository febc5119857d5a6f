# PMP TOR bounds inside a 64-byte line, fetched in S-mode with translation
# off. Entries 0 to 3 are TOR regions up to 0x80037020 with X, 0x800370a0
# without X, 0x80037120 with X and 0x800371a0 without X, and entry 4 is a
# NAPOT region over the memory with X. At a granule of 64 bytes the low bits
# of a TOR bound do not take part in the match, so the regions end at
# 0x80037000, 0x80037080, 0x80037100 and 0x80037180. The lines at 0x80037000
# and 0x80037100 are not executable, and the lines at 0x80037080 and
# 0x80037180 are, although the bounds as written say otherwise.

  .option norelax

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
  li t0, 0x80037020 >> 2
  csrw pmpaddr0, t0
  li t0, 0x800370a0 >> 2
  csrw pmpaddr1, t0
  li t0, 0x80037120 >> 2
  csrw pmpaddr2, t0
  li t0, 0x800371a0 >> 2
  csrw pmpaddr3, t0
  li t0, (0x80000000 >> 2) | 0x1ffff
  csrw pmpaddr4, t0
  li t0, 0x1f090f090f
  csrw pmpcfg0, t0
  li a7, 1
  la a6, s_entry
  ecall

s_entry:
  li s1, 3
1:
  # straddler into the line of the first bound
  li t0, 0x80036ff8
  jalr ra, 0(t0)
  # below and above the first bound as written
  li t0, 0x80037010
  jalr ra, 0(t0)
  li t0, 0x80037030
  jalr ra, 0(t0)
  # the line of the second bound, below and above it as written
  li t0, 0x80037080
  jalr ra, 0(t0)
  li t0, 0x80037090
  jalr ra, 0(t0)
  li t0, 0x800370a8
  jalr ra, 0(t0)
  # a run that falls into the line of the third bound, and a jump into it
  li t0, 0x800370e0
  jalr ra, 0(t0)
  li t0, 0x80037110
  jalr ra, 0(t0)
  # the line of the fourth bound, below it as written
  li t0, 0x80037190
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
  .org 0x6ff8
  addi4 a2
  c.addi a2, 1
  .half 0x0013

  .org 0x7000
  .half 0x0000
  addi a3, a3, 1
  ret
  .org 0x7010
  addi a3, a3, 1
  ret
  .org 0x7030
  addi a3, a3, 1
  ret

  .org 0x7080
  addi a4, a4, 1
  c.addi a4, 1
  addi4 a4
  ret
  .org 0x7090
  addi a4, a4, 1
  c.addi a4, 1
  addi4 a4
  ret
  .org 0x70a8
  addi a5, a5, 1
  ret

  .org 0x70e0
  .rept 8
  addi4 a6
  .endr
  addi s2, s2, 1
  ret
  .org 0x7110
  addi s2, s2, 1
  ret

  .org 0x7190
  addi s3, s3, 1
  c.addi s3, 1
  ret
