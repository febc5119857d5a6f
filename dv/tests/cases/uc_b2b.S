  .option norvc
  .text
  .globl main

  # Two branches and an indirect jump on random bits in a hot loop. Their
  # commits keep the training queues of the perceptron, the BTB and the
  # indirect table busy while the loop runs from the micro-op cache, so
  # training accesses are forced.
main:
  li s1, 1500
  li s2, 0x1234567
  li s3, 1103515245
  li s4, 12345
  j lat_lo
  .balign 64
lat_lo:
  mul s2, s2, s3
  add s2, s2, s4
  srli t1, s2, 17
  andi t1, t1, 1
  srli t2, s2, 23
  andi t2, t2, 1
  beqz t1, first_taken
  addi a0, a0, 1
  j second
  .balign 16
first_taken:
  addi a1, a1, 1
  j second
  .balign 16
second:
  beqz t2, second_taken
  addi a2, a2, 1
  j third
  .balign 16
second_taken:
  addi a3, a3, 1
  j third
  .balign 16
third:
  srli t3, s2, 29
  andi t3, t3, 1
  slli t3, t3, 4
  la t4, third_a
  add t4, t4, t3
  jr t4
  .balign 16
third_a:
  addi a4, a4, 1
  j join
  .balign 16
third_b:
  addi a5, a5, 1
  j join
  .balign 16
join:
  addi s1, s1, -1
  bnez s1, lat_lo
lat_hi:
  ret
