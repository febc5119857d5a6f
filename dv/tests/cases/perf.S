  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 400
  j chain_lo

  # back-to-back taken jumps, two of them in one window
  .balign 64
chain_lo:
  c.j chain1
  c.nop
chain1:
  c.j chain2
  .balign 32
chain2:
  addi a0, a0, 1
  c.j chain3
  .balign 64
chain3:
  c.j chain4
  .balign 16
chain4:
  addi a1, a1, 1
  addi a2, a2, 1
  c.j chain5
  .balign 64
chain5:
  j chain6
  .balign 32
  .half 0x0001
chain6:
  c.j chain7
  .balign 64
chain7:
  addi s0, s0, -1
  bnez s0, chain_lo
chain_hi:

  # the same with a call and its return in the loop
  li s0, 400
  j call_chain_lo
  .balign 64
call_chain_lo:
  c.j call_chain1
  c.nop
call_chain1:
  jal ra, call_chain_leaf
  c.j call_chain2
  .balign 32
call_chain_leaf:
  c.addi a3, 1
  ret
  .balign 32
call_chain2:
  addi s0, s0, -1
  bnez s0, call_chain_lo
call_chain_hi:

  # a random branch in a hot loop, half of them mispredicted
  li s1, 400
  li s2, 0x1234567
  li s3, 1103515245
  li s4, 12345
  .balign 64
miss_lo:
  mul s2, s2, s3
  add s2, s2, s4
  srli t1, s2, 17
  andi t1, t1, 1
  beqz t1, 1f
  addi a0, a0, 1
1:
  addi a1, a1, 1
  addi s1, s1, -1
  bnez s1, miss_lo
miss_hi:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
