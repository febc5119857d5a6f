#!/usr/bin/env python3
"""Write a straight run of small blocks, each ending in a taken branch to the next one, and run
it a few times, so that every block trains the L1 BTB while it is cold."""

import argparse


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--blocks", type=int, default=1500)
    parser.add_argument("--passes", type=int, default=2)
    args = parser.parse_args()

    out = ["  .option norelax", "  .text", "  .globl main", "main:", "  li s0, 1",
           f"  li s1, {args.passes}", "  .balign 64", "  .globl cold_lo", "cold_lo:"]

    # 16 bytes a block: two adds, the branch, and two parcels it jumps over
    for index in range(args.blocks):
        target = f"block{index + 1}" if index + 1 < args.blocks else "cold_end"
        branch = f"j {target}" if index % 2 == 0 else f"bnez s0, {target}"
        out += [f"block{index}:", "  .option push", "  .option norvc", "  addi a0, a0, 1",
                "  addi a1, a1, 1", f"  {branch}", "  .option pop", "  c.nop", "  c.nop"]

    out += ["cold_end:", "  addi s1, s1, -1", "  bnez s1, cold_lo", "  .globl cold_hi", "cold_hi:",
            "  ret"]
    print("\n".join(out))


if __name__ == "__main__":
    main()
