  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 3

  # every fetch below faults, and the handler returns to ra
loop:
  li t0, 0x800c0000
  jalr ra, 0(t0)
  li t0, 0x80040100
  jalr ra, 0(t0)
  la t0, edge_straddle
  jalr ra, 0(t0)
  la t0, edge_run
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # the last line before the error range, ending in the lower half of a
  # 32-bit instruction whose upper half would be the first parcel after it
  .section .edge, "ax", @progbits
edge_run:
  .fill 31, 2, 0x0505
edge_straddle:
  .half 0x0013
