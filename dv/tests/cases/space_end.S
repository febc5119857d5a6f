# Fetch at the top of the 48-bit physical space in M-mode, Bare, with no PMP
# entry. The last 32 bytes below 2^48 hold 15 compressed instructions and the
# lower parcel of a 32-bit instruction, copied there by the program. Its upper
# parcel lies at 2^48, beyond the physical range, so it takes an access fault
# with the faulting address pc + 2. The testbench places 0x1111 at physical
# address 0, where a wrapped address would read it.

  .equ TOP_CODE, 0xffffffffffe0
  .equ TOP_LAST, 0xfffffffffffe
  .equ PARCELS, 16

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  csrw pmpcfg0, zero

  # copy the code below 2^48
  la t0, top_code
  li t1, TOP_CODE
  li t2, PARCELS
1:
  lhu t3, 0(t0)
  sh t3, 0(t1)
  addi t0, t0, 2
  addi t1, t1, 2
  addi t2, t2, -1
  bnez t2, 1b
  fence.i

  # the straddler at a block start, then as the last instruction of a block;
  # each fault returns to ra
  li s1, 3
2:
  li t0, TOP_LAST
  jalr ra, 0(t0)
  li t0, TOP_CODE
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 2b

  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .data
  .balign 2
top_code:
  .rept 15
  c.addi a2, 1
  .endr
  .half 0x8ab3
