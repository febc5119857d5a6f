#!/usr/bin/env python3
"""Endless loop of compressed ADDIs closed by a direct jump back to its head."""

import argparse

# ADDIs and the jump that ends the loop, whose last parcel is parcel 15 or 16
VARIANTS = {
    "cj": (15, "c.j loop"),
    "jal": (14, "jal zero, loop"),
    "straddle": (15, "jal zero, loop"),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--variant", required=True, choices=sorted(VARIANTS))
    args = parser.parse_args()
    adds, jump = VARIANTS[args.variant]

    # the loop sits at page offset 0x40, at the start of a 32-byte window and a line
    lines = [
        "  .option norelax",
        "  .text",
        "  .globl main",
        "  .balign 4096",
        "main:",
        "  j loop",
        "  .org 0x40",
        "loop:",
    ]
    lines += ["  c.addi a0, 1"] * adds
    if jump.startswith("c."):
        lines.append(f"  {jump}")
    else:
        lines += ["  .option push", "  .option norvc", f"  {jump}", "  .option pop"]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
