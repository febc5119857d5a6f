#!/usr/bin/env python3
"""Write a loop whose last conditional branch copies the outcome of the branch DISTANCE back."""

import argparse
import random

DISTANCE = 40


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--iterations", type=int, default=1500)
    parser.add_argument("--variant", choices=["random", "fixed"], default="random")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    out = ["  .option norelax", "  .option norvc", "  .text", "  .globl main", "main:",
           f"  li s1, {args.iterations}", f"  li s2, {rng.randrange(1, 1 << 30)}",
           "  li s3, 6364136223846793005", "  li s4, 1442695040888963407", "loop:",
           "  mul s2, s2, s3", "  add s2, s2, s4", "  srli t1, s2, 16",
           # source branch, its outcome kept in s6
           "  andi s6, t1, 1", "  srli t1, t1, 1", "  beqz s6, source_skip", "  addi a0, a0, 1",
           "source_skip:"]

    # every branch site is 16 bytes, so a 32-byte block never holds more than two branches
    for index in range(1, DISTANCE):
        if args.variant == "random":
            out += ["  andi t0, t1, 1", "  srli t1, t1, 1", f"  beqz t0, skip{index}"]
        else:
            taken = rng.randrange(2)
            out += ["  addi t2, t2, 1", "  addi t3, t3, 1",
                    f"  {'beqz' if taken else 'bnez'} zero, skip{index}"]
        out += ["  addi a1, a1, 1", f"skip{index}:"]

    # the loop branch stays out of any 32-byte block that holds the last two sites
    out += ["  .globl copy_branch", "copy_branch:", "  beqz s6, copy_skip", "  addi a2, a2, 1",
            "copy_skip:", "  addi s1, s1, -1", "  nop", "  nop", "  bnez s1, loop", "  ret"]
    print("\n".join(out))


if __name__ == "__main__":
    main()
