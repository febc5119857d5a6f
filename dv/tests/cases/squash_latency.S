# A one-block loop of a compressed ADDI at 0x800046ba and a BNE back to it,
# taken on every iteration but the last, and 120 KiB of straight-line ALU
# code that the program never runs. The back-end model sends fetch into the
# straight-line code by interrupt redirects and back to the loop head a few
# cycles later, while the lines it missed on are still in flight.

  .option norelax
  .equ ITERATIONS, 30000
  .equ COLD_BYTES, 60 * 2048

  .text
  .globl main
  .balign 4096
main:
  li s1, ITERATIONS
  li a0, 0
  j lat_lo

  .org 0x36ba
lat_lo:
  c.addi a0, 1
  bne a0, s1, lat_lo
lat_hi:
  ret

  # 0x80009000, reached only on the wrong path
  .org 0x8000
  .option push
  .option norvc
  .rept COLD_BYTES / 8
  add t3, t3, t4
  xor t4, t4, t3
  .endr
  .option pop
