#!/usr/bin/env python3
"""Reduce a Spike -l --log-commits log to the testbench trace."""

import argparse
import re
import sys

BOOT_END = 0x80000000

FETCH_LINE = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
COMMIT_LINE = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
TRAP_LINE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")
TVAL_LINE = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")
SYMBOL_LINE = re.compile(r"^core\s+\d+: >>>>")
INT_REG = re.compile(r"^x(\d+)$")
CSR_REG = re.compile(r"^c(\d+)_\w+$")

# csr numbers that the front end sees: satp, pmpcfg0, pmpcfg2, pmpaddr0 to 15
CSR_SATP = 0x180
CSR_PMPCFG = {0x3A0: 0, 0x3A2: 1}
CSR_PMPADDR = 0x3B0
PRIV_M = 3
PMPADDR_MASK = (1 << 54) - 1
PMP_LOCK = 0x80
PMP_TOR = 0x08
CSRRW = 1
CSRRWI = 5

# Spike opens pmp entry 0 (NAPOT over everything, RWX) at reset for software that ignores the PMP
RESET_PMPCFG0 = 0x1F
RESET_PMPADDR0 = PMPADDR_MASK

FETCH_FAULTS = {"trap_instruction_access_fault": 2, "trap_instruction_page_fault": 3}
INSTRUCTION_TRAPS = ("trap_illegal_instruction", "trap_breakpoint", "trap_machine_ecall",
                     "trap_supervisor_ecall", "trap_user_ecall")


def fail(message):
    print(f"spike_trace: {message}", file=sys.stderr)
    sys.exit(1)


def pmp_cfg(csr, entry):
    return (csr[2 + entry // 8] >> (8 * (entry % 8))) & 0xFF


def track_csr(csr, number, value, raw, rs1_value):
    if number == CSR_SATP:
        csr[1] = value
    elif number in CSR_PMPCFG:
        csr[2 + CSR_PMPCFG[number]] = value
    elif CSR_PMPADDR <= number < CSR_PMPADDR + 16:
        # the log shows pmpaddr as read under the mode of that moment, which hides low bits
        # that a later NAPOT mode uses, so a plain write is taken from its operand
        entry = number - CSR_PMPADDR
        locked = pmp_cfg(csr, entry) & PMP_LOCK
        if entry < 15 and pmp_cfg(csr, entry + 1) & (PMP_LOCK | 0x18) == PMP_LOCK | PMP_TOR:
            locked = True
        funct3 = (raw >> 12) & 7
        if funct3 == CSRRW:
            value = rs1_value
        elif funct3 == CSRRWI:
            value = (raw >> 15) & 31
        if not locked:
            csr[4 + entry] = value & PMPADDR_MASK


def track_line(csr, regs, commit, line):
    csr[0] = int(line.split(":", 1)[1].split()[0])
    raw = int(commit.group(2), 16)
    rs1_value = regs[(raw >> 15) & 31]
    tokens = commit.group(3).split()
    for name, value in zip(tokens, tokens[1:]):
        if not value.startswith("0x"):
            continue
        reg = CSR_REG.match(name)
        if reg:
            track_csr(csr, int(reg.group(1)), int(value, 16), raw, rs1_value)
        reg = INT_REG.match(name)
        if reg and int(reg.group(1)) != 0:
            regs[int(reg.group(1))] = int(value, 16)


def length_of(raw):
    return 4 if raw & 3 == 3 else 2


def parse(log_path, tohost, start, cut=False):
    regs = [0] * 32
    records = []
    # privilege, satp, pmpcfg0, pmpcfg2 and pmpaddr0 to 15, after reset
    csr = [PRIV_M, 0, RESET_PMPCFG0, 0, RESET_PMPADDR0] + [0] * 15
    states = []
    pending_trap = None
    last_fetch = None

    def set_next(pc):
        if records and records[-1][2] is None:
            records[-1][2] = pc

    def close_trap(next_pc):
        nonlocal pending_trap
        kind, pc, raw, tval, state = pending_trap
        records.append([pc, raw, next_pc, kind, tval, 0, 0, 0, 0, 0])
        states.append(state)
        pending_trap = None

    # the boot rom runs below BOOT_END before the program starts
    started = False
    with open(log_path) as log:
        for line in log:
            line = line.rstrip("\n")
            if not started:
                match = COMMIT_LINE.match(line) or FETCH_LINE.match(line)
                if not match:
                    continue
                pc = int(match.group(1), 16)
                if pc < BOOT_END or (start is not None and pc != start):
                    commit = COMMIT_LINE.match(line)
                    if commit:
                        track_line(csr, regs, commit, line)
                    continue
                started = True
            if SYMBOL_LINE.match(line):
                continue

            match = TRAP_LINE.match(line)
            if match:
                name, epc = match.group(1), int(match.group(2), 16)
                set_next(epc)
                if name in FETCH_FAULTS:
                    pending_trap = [FETCH_FAULTS[name], epc, 0, epc, list(csr)]
                elif name in INSTRUCTION_TRAPS:
                    if last_fetch is None or last_fetch[0] != epc:
                        fail(f"no fetch line for the trap at {epc:#x}")
                    pending_trap = [1, epc, last_fetch[1], epc, list(csr)]
                else:
                    fail(f"unexpected trap {name} at {epc:#x}")
                continue

            match = TVAL_LINE.match(line)
            if match:
                if pending_trap is not None:
                    pending_trap[3] = int(match.group(1), 16)
                continue

            match = COMMIT_LINE.match(line)
            if match:
                pc, raw = int(match.group(1), 16), int(match.group(2), 16)
                if pending_trap is not None:
                    close_trap(pc)
                set_next(pc)
                csr[0] = int(line.split(":", 1)[1].split()[0])
                fetch_state = list(csr)
                rs1_value = regs[(raw >> 15) & 31]
                rs2_value = regs[(raw >> 20) & 31]
                tokens = match.group(3).split()
                store = (0, 0, 0)
                index = 0
                while index < len(tokens):
                    if tokens[index] == "mem":
                        addr = int(tokens[index + 1], 16)
                        value = tokens[index + 2] if index + 2 < len(tokens) else ""
                        if value.startswith("0x"):
                            store = (addr, (len(value) - 2) // 2, int(value, 16))
                            index += 3
                        else:
                            index += 2
                        continue
                    if index + 1 >= len(tokens) or not tokens[index + 1].startswith("0x"):
                        fail(f"unparsed commit line: {line}")
                    reg = INT_REG.match(tokens[index])
                    if reg and int(reg.group(1)) != 0:
                        regs[int(reg.group(1))] = int(tokens[index + 1], 16)
                    reg = CSR_REG.match(tokens[index])
                    if reg:
                        track_csr(csr, int(reg.group(1)), int(tokens[index + 1], 16), raw,
                                  rs1_value)
                    index += 2
                records.append([pc, raw, None, 0, 0, store[0], store[1], store[2], rs1_value,
                                rs2_value])
                states.append(fetch_state)
                if store[1] and store[0] == tohost:
                    if store[2] != 1:
                        fail(f"the program ends with tohost {store[2]:#x}, not a pass")
                    records[-1][2] = pc + length_of(raw)
                    return records, states
                continue

            match = FETCH_LINE.match(line)
            if match:
                pc, raw = int(match.group(1), 16), int(match.group(2), 16)
                if pending_trap is not None:
                    close_trap(pc)
                set_next(pc)
                last_fetch = (pc, raw if raw & 3 == 3 else raw & 0xFFFF)

    # a program that never ends is stopped by an instruction count, and its last record, whose
    # next pc is unknown, is left out
    if cut and records and pending_trap is None:
        return records[:-1], states[:-1]
    fail("the log ends before the store to tohost")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("trace")
    parser.add_argument("--tohost", required=True, type=lambda text: int(text, 16))
    parser.add_argument("--start", default="", help="first pc of the trace, hex")
    parser.add_argument("--csr", default="", help="output file of the csr state changes")
    parser.add_argument("--cut", action="store_true",
                        help="the log may end before the store to tohost (spike --instructions)")
    args = parser.parse_args()

    records, states = parse(args.log, args.tohost, int(args.start, 16) if args.start else None,
                            args.cut)
    with open(args.trace, "w") as out:
        for record in records:
            out.write(" ".join(f"{field:x}" for field in record) + "\n")

    # csr state from each record on where it changes: index, privilege, satp, pmpcfg0, pmpcfg2,
    # pmpaddr0 to 15
    if args.csr:
        with open(args.csr, "w") as out:
            for index, state in enumerate(states):
                if index == 0 or state != states[index - 1]:
                    out.write(" ".join(f"{field:x}" for field in [index] + state) + "\n")
    print(f"spike_trace: {len(records)} instructions")


if __name__ == "__main__":
    main()
