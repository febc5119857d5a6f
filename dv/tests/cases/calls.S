  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 5

loop:
  # shallow calls from a loop
  li a0, 3
  call add_two
  call add_two
  jal ra, leaf_t0

  # recursion deeper than the return address stack
  li a0, 40
  call descend
  li a0, 12
  call descend

  # two levels, call inside a callee
  call outer

  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

add_two:
  addi a0, a0, 2
  ret

  # alternate link register
leaf_t0:
  jal t0, leaf_x5
  ret

leaf_x5:
  addi a0, a0, 1
  jr t0

descend:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  beqz a0, 1f
  call descend
1:
  ld a0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

outer:
  addi sp, sp, -16
  sd ra, 8(sp)
  call add_two
  call add_two
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
