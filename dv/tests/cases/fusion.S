  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 40

loop:
  # 32-bit pairs inside one window
  .option push
  .option norvc
  .balign 32
  lui a0, 0x12345
  addi a0, a0, 0x678
  lui a1, 0xfffff
  addi a1, a1, -1
  slli a2, a0, 20
  srli a2, a2, 7
  slli a3, a1, 63
  srli a3, a3, 63
  .balign 32
  auipc ra, 0
  jalr ra, 12(ra)
  j 1f
1:
  .option pop

  # compressed forms
  .balign 32
  c.lui a4, 3
  c.addi a4, 9
  .option push
  .option norvc
  lui sp, 0x80004
  .option pop
  c.addi16sp sp, 496
  la sp, stack_top
  addi sp, sp, -16
  c.slli s0, 12
  c.srli s0, 4
  c.lui a5, 7
  c.addi a5, -1
  c.li a4, 5
  c.slli a4, 3
  c.srli a4, 2
far_call:
  auipc ra, 1
  c.jalr ra

  # mismatched registers and x0, never fused
  .option push
  .option norvc
  .balign 32
  lui a0, 1
  addi a1, a0, 1
  lui a2, 2
  addi a2, a3, 1
  slli a4, a0, 2
  srli a5, a4, 2
  lui zero, 1
  addi zero, zero, 1
  .option pop

  # pairs whose first parcels lie in two windows, never fused
  .balign 32
  .fill 14, 2, 0x0001
  .option push
  .option norvc
  lui a0, 0x21
  addi a0, a0, 0x11
  .balign 32
  .fill 15, 2, 0x0001
  lui a1, 0x22
  addi a1, a1, 0x22
  .option pop
  .balign 32
  .fill 15, 2, 0x0001
  c.lui a2, 4
  c.addi a2, 4

  # three in a row pair greedily from the first
  .option push
  .option norvc
  .balign 32
  lui a3, 5
  addi a3, a3, 5
  addi a3, a3, 5
  slli a4, a3, 1
  slli a4, a4, 1
  srli a4, a4, 1
  .option pop

  # calls through a fused auipc and jalr
  call leaf
  call leaf

  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

leaf:
  addi a7, a7, 1
  ret

  # target of the compressed pair, one page past its auipc
  .org far_call + 0x1000
far_leaf:
  addi a7, a7, 2
  ret
