  .equ TARGETS, 13
  .equ WARM_PASSES, 1200

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # a pass takes at least one cycle, so the jumps below come after the
  # 1,024-cycle predictor sweep, when the perceptron looks blocks up again
  li t0, WARM_PASSES
warm:
  addi t0, t0, -1
  bnez t0, warm

  csrr s6, mtvec
  la t0, wide_trap
  csrw mtvec, t0
  la s3, records
  li s1, 3

  # one jump site, every target faults and the handler resumes at s5
loop:
  la s2, targets
  li s4, TARGETS
next:
  ld t1, 0(s2)
  la s5, resume
  jalr ra, 0(t1)
resume:
  addi s2, s2, 8
  addi s4, s4, -1
  bnez s4, next
  addi s1, s1, -1
  bnez s1, loop

  # the same targets from their own jump sites
  la s5, 1f
  li t1, 0x1234000000001000
  jr t1
1:
  la s5, 1f
  li t1, 0x5678000000001000
  jr t1
1:
  la s5, 1f
  li t1, 0x0001000000001000
  jalr t1
1:
  csrw mtvec, s6
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # records cause, tval and epc of each fetch fault
  .balign 4
wide_trap:
  csrr t6, mcause
  sd t6, 0(s3)
  csrr t6, mtval
  sd t6, 8(s3)
  csrr t6, mepc
  sd t6, 16(s3)
  addi s3, s3, 24
  jr s5

  # reached only when the upper bits of a target are dropped
alias_code:
  addi a0, a0, 1
  jr s5

  .data
  .balign 8
targets:
  .dword 0x1234000000001000
  .dword 0x5678000000001000
  .dword 0x0001000000001000
  .dword 0x0001000000000000
  .dword 0x8000000000001000
  .dword 0xffff000000001000
  .dword alias_code + 0x1234000000000000
  .dword alias_code + 0x5678000000000000
  .dword alias_code + 0x0001000000000000
  .dword alias_code + 0xffff000000000000
  .dword 0x1234000040001000
  .dword 0x0000000040001000
  .dword 0x0000fffffffff000
targets_end:

  .bss
  .balign 8
records:
  .space 24 * 48
