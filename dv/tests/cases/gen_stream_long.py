#!/usr/bin/env python3
"""Write straight-line code of 32-bit ALU instructions, four times the size of the I-cache, and
run it a few times, so that every line of every pass misses."""

import argparse

OPS = [
    "  addi a0, a0, 1",
    "  xor a1, a1, a0",
    "  slli a2, a0, 3",
    "  add a3, a3, a2",
    "  sub a4, a4, a1",
    "  ori a5, a5, 5",
    "  srli a6, a3, 2",
    "  and a7, a7, a4",
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kib", type=int, default=256)
    parser.add_argument("--passes", type=int, default=2)
    args = parser.parse_args()

    out = ["  .option norelax", "  .option norvc", "  .text", "  .globl main", "main:",
           f"  li s1, {args.passes}", "  .balign 64", "  .globl stream_lo", "stream_lo:"]
    out += [OPS[index % len(OPS)] for index in range(args.kib * 1024 // 4)]
    out += ["  .globl stream_hi", "stream_hi:", "  addi s1, s1, -1", "  bnez s1, stream_lo",
            "  ret"]
    print("\n".join(out))


if __name__ == "__main__":
    main()
