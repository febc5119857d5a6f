  .option norvc
  .text

  # 52 independent additions, then the loop counter and its branch: 216 bytes
  .macro kernel_body
  .irp r, a0, a1, a2, a3, a4, a5, a6, a7, t0, t1, t2, t3, t4
  addi \r, \r, 1
  addi \r, \r, 2
  addi \r, \r, 3
  addi \r, \r, 4
  .endr
  .endm

  .macro kernel index, offset
  li s0, 300
  j uc_loop\index\()_lo
  .balign 32
  .if \offset
  .fill \offset / 4, 4, 0x00000013
  .endif
uc_loop\index\()_lo:
  kernel_body
  addi s0, s0, -1
  bnez s0, uc_loop\index\()_lo
uc_loop\index\()_hi:
  .endm

  .globl main
main:
  kernel 0, 0
  kernel 1, 4
  kernel 2, 16
  kernel 3, 28
  ret
