  .text
  .globl main
main:
  addi sp, sp, -64
  c.sdsp ra, 56(sp)
  la s0, scratch
  c.li s1, 30
  c.li a0, 7
  c.li a1, -3

  # compressed loop body, with 32-bit instructions at odd parcel offsets
loop:
  c.addi a0, 5
  c.mv a2, a0
  c.add a2, a1
  c.sub a2, a1
  c.and a2, a0
  c.or a2, a1
  c.xor a2, a0
  c.addw a2, a1
  c.subw a2, a0
  c.slli a2, 3
  c.srli a2, 1
  c.srai a2, 2
  c.andi a2, 13
  c.lui a3, 7
  addi a3, a3, 0x123
  c.addiw a3, 1
  c.sw a2, 0(s0)
  c.lw a4, 0(s0)
  c.sd a3, 8(s0)
  c.ld a5, 8(s0)
  c.swsp a2, 0(sp)
  c.lwsp a4, 0(sp)
  c.sdsp a3, 8(sp)
  c.ldsp a5, 8(sp)
  c.fsd fa0, 16(s0)
  c.fld fa1, 16(s0)
  c.fsdsp fa1, 16(sp)
  c.fldsp fa2, 16(sp)
  c.addi4spn a4, sp, 24
  c.addi16sp sp, -16
  c.addi16sp sp, 16
  c.nop
  c.beqz a2, 1f
  c.addi a1, 1
1:
  c.bnez a0, 2f
  c.addi a1, -1
2:
  c.addi s1, -1
  c.bnez s1, loop

  # compressed calls and returns
  c.li s1, 8
3:
  la t0, leaf
  c.jalr t0
  c.mv a0, a1
  c.j 4f
  c.nop
4:
  c.addi s1, -1
  c.bnez s1, 3b

  c.ldsp ra, 56(sp)
  c.addi16sp sp, 64
  c.jr ra

leaf:
  c.addi a1, 1
  c.slli a1, 1
  c.srli a1, 1
  c.jr ra

  .data
  .balign 16
scratch:
  .dword 0, 0, 0, 0
