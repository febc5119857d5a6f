# root table at 0x80030000 maps 0x80000000 as one 1 GiB page and VA
# 0x40000000 through two more levels to the 4 KiB page at 0x80033000. The
# page after it is unmapped.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xcf
  .equ PTE_CODE, 0x4b
  .equ WARM_PASSES, 1200

  .text
  .globl main
main:
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, 1 << 12
  csrw medeleg, t0
  la t0, s_trap
  csrw stvec, t0
  li t0, (8 << 60) | 0x80030
  csrw satp, t0
  sfence.vma
  la t0, s_main
  csrw mepc, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x800
  csrs mstatus, t0
  mret

  # supervisor mode from here on
s_main:
  # a pass takes at least one cycle, so the calls below come after the
  # 1,024-cycle predictor sweep, when the perceptron looks blocks up again
  li s1, WARM_PASSES
warm:
  addi s1, s1, -1
  bnez s1, warm

  li s1, 4
1:
  li t0, 0x40000000
  jalr ra, 0(t0)
  li t0, 0x40001100
  jalr ra, 0(t0)
  li t0, 0x40000ffe
  jalr ra, 0(t0)
  li t0, 0x40000010
  jalr ra, 0(t0)
  li t0, 0x40000040
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 1b
  j finish

  # every trap here is a fetch page fault, so return to ra
  .balign 4
s_trap:
  jr ra

  .section .pt, "aw", @progbits
root:
  .dword 0
  .dword (0x80031 << 10) | PTE_BRANCH
  .dword (0x80000 << 10) | PTE_GIGA
  .balign 4096
level1:
  .dword (0x80032 << 10) | PTE_BRANCH
  .balign 4096
level0:
  .dword (0x80033 << 10) | PTE_CODE
  .balign 4096

  .section .remap, "ax", @progbits
  addi a0, a0, 1
  ret
  .balign 16
  addi a0, a0, 2
  c.addi a1, 1
  addi a2, a2, 3
  ret

  # a call whose first instruction is on the unmapped page
  .org 0x40
remap_call:
  mv t1, ra
  jal ra, remap_call + 0xfc0
  mv ra, t1
  ret
  .org 0xffe
  .half 0x0013
