#!/usr/bin/env python3
"""Write a loop of random branch sites driven by an in-program LCG."""

import argparse
import random

SITES = 64
ITERATIONS = 48

FILLERS = [
    ["  addi a0, a0, 1"],
    ["  addi a0, a0, 100"],
    ["  c.addi a1, 3"],
    ["  xor a2, a2, a0"],
    ["  c.slli a3, 1"],
    ["  sub a4, a4, a1"],
    ["  lui t3, 0x12"],
    ["  lui t3, 0x345", "  addi t3, t3, 0x67"],
    ["  c.lui a3, 9", "  c.addi a3, -3"],
    ["  slli t4, a0, 40", "  srli t4, t4, 44"],
    ["  c.slli a4, 7", "  c.srli a4, 9"],
]


def site(rng, index, out):
    shift = rng.randrange(8, 48)
    mask = rng.choice([1, 1, 1, 3, 7, 15])
    out.append("  mul s2, s2, s3")
    out.append("  add s2, s2, s4")
    out.append(f"  srli t0, s2, {shift}")
    out.append(f"  andi t0, t0, {mask}")
    kind = rng.randrange(6)
    if kind == 0:
        out.append(f"  beqz t0, skip{index}")
    elif kind == 1:
        out.append(f"  bnez t0, skip{index}")
    elif kind == 2:
        out.append(f"  blt t0, s5, skip{index}")
    elif kind == 3:
        out.append(f"  bgeu t0, s5, skip{index}")
    elif kind == 4:
        # copy of an earlier outcome
        out.append("  andi t1, s6, 1")
        out.append(f"  bnez t1, skip{index}")
    else:
        out.append(f"  c.beqz a5, skip{index}")
    for _ in range(rng.randrange(1, 4)):
        out.extend(rng.choice(FILLERS))
    out.append(f"skip{index}:")
    out.append("  srli s6, s6, 1")
    out.append("  or s6, s6, t0")
    extra = rng.randrange(12)
    if extra == 0:
        out.append("  call leaf")
    elif extra == 1:
        out.append("  jal leaf")
    elif extra == 2:
        out.append(f"  j over{index}")
        out.append("  c.nop")
        out.append(f"over{index}:")
    elif extra == 3:
        out.append(f"  la t2, over{index}")
        out.append("  jr t2")
        out.append("  c.nop")
        out.append(f"over{index}:")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    out = ["  .option norelax", "  .text", "  .globl main", "main:", "  addi sp, sp, -16",
           "  sd ra, 8(sp)", f"  li s1, {ITERATIONS}", f"  li s2, {rng.randrange(1, 1 << 30)}",
           "  li s3, 6364136223846793005", "  li s4, 1442695040888963407", "  li s5, 2",
           "  li s6, 0", "  li a5, 0", "loop:"]
    for index in range(SITES):
        site(rng, index, out)
        if index % 16 == 15:
            out.append("  andi a5, s2, 1")
    out += ["  addi s1, s1, -1", "  beqz s1, done", "  j loop", "done:", "  ld ra, 8(sp)",
            "  addi sp, sp, 16", "  ret", "leaf:", "  addi a6, a6, 1", "  ret"]
    print("\n".join(out))


if __name__ == "__main__":
    main()
