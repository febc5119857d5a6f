# Knifepoint-IFU

Knifepoint-IFU is the instruction front end of an 8-wide out-of-order RV64GC
core, written in SystemVerilog. A decoupled branch predictor writes fetch
blocks into a 32-entry fetch target queue. The fetch pipeline reads each block
from a 64 KiB instruction cache, finds instruction boundaries, decodes up to
six instructions per cycle with compressed expansion and fusion, and fills a
64-entry micro-op queue that delivers up to 8 micro-ops per cycle to the back
end.

```
  back end: redirect, commit, CSR state                       APB
        |                                                      |
  +-----v------------------------------+              knp_regs: enables, flush,
  |                                    |              threshold, event counters
  | knp_bpu  next PC, history          |
  | knp_btb  L0 (64, flops)            |
  |          L1 (1,024 x 4, SRAM)      |
  +-----+------------------------------+
        | one block per cycle
  +-----v------+
  | knp_ftq 32 |  redirect, squash, commit training
  +-----+------+
        | fetch (bypass when the queue is empty), joint handshake
        +-------------------------------+
  +-----v------+     +----------+   +-----v------+
  | knp_icache +-----> knp_itlb |   | knp_uc     |  64 sets, 8 ways, 8 slots,
  | 64 KiB     |     +----------+   | 4,096 uops |  lines built from the
  | 8 MSHRs    +-----> AXI4 read    +--+------+--+  decoder stream
  +-----+------+  <-- served blocks ---+      |
        | 17 parcels, predecode, faults       | up to 16 micro-ops
  +-----v------+  predecode override          |
  | knp_align  |  -> knp_ftq                  |
  +-----+------+                              |
        | up to 6 instructions                |
  +-----v------+                              |
  | knp_dec    |  RV64GC, RVC, fusion         |
  +-----+------+                              |
        | up to 6 micro-ops                   |
  +-----v------+                              |
  | knp_uq 64  <------------------------------+
  +-----+------+  in order, final blocks only
        | up to 8 micro-ops per cycle
     back end
```

## Features

| Unit | Built | Main storage |
|---|---|---|
| `knp_bpu` | Next-PC select, S0 to S3, speculative global (128-bit) and path history with per-entry checkpoints, overrides | flops |
| `knp_btb` | L0 BTB, 64 entries, fully associative, zero-bubble taken redirect. L1 BTB, 1,024 sets by 4 ways, two slots per block, bimodal counters, training by read-modify-write only when something changes | L0 flops, L1 `knp_ram_sp` |
| `knp_ftq` | 32-entry fetch target queue, fetch bypass, back-end redirect with the keep bit, in-order commit and training requests | flops |
| `knp_icache` | 64 KiB, 4 ways, 64-byte lines, VIPT, predecode per parcel, two halves per access, 8 MSHRs, AXI4 wrapping bursts, FENCE.I marking, error responses as access faults | `knp_ram_sp` |
| `knp_itlb` | Untranslated path only (Bare mode and M-mode) | none |
| `knp_align` | Instruction boundaries over 17 parcels, straddlers, three predecode overrides, fusion pairing, fault micro-ops | flops |
| `knp_dec` | 6-wide RV64GC with Zicsr and Zifencei, every compressed encoding, illegal encodings, LUI+ADDI, AUIPC+JALR and SLLI+SRLI fusion | none |
| `knp_uc` | Micro-op cache, 64 sets by 8 ways by 8 slots, lines of one 32-byte window chaining up to three ways, both windows of a block in one lookup, the aligner's end checks at a hit, builder from the decoder stream, one-cycle invalidation on FENCE.I, flush and I-cache eviction, 64-cycle SFENCE.VMA sweep | data and tags `knp_ram_sp`, valid and inclusion flops |
| `knp_uq` | Two input streams in block order, 64 entries, 8-wide output, final blocks only | flops |
| `knp_regs` | APB registers with no wait states, ten 64-bit event counters, L0 and L1 enables, the I-cache flush and the predictor flush | flops |

Not built yet: the hashed perceptron, the indirect
predictor and return-address stack, paged translation with the PMP and the
prefetcher (see the known issues).

## Measured results

Every figure below is printed by the make target named in its row as a
`FIGURE` line. Limits are the specification's.

| Figure | Measured | Limit | Target |
|---|---|---|---|
| Taken branches hitting the L0, blocks per cycle | 1.000 | 1.0 | `make test-top_perf`, `make test-ftq_directed` |
| Taken branches hitting the L0 with a call and return in one window, blocks per cycle | 1.000 | 1.0 | `make test-top_perf`, `make test-ftq_directed` |
| Back-end redirect to first micro-op in the miss loop, micro-op cache on | 9 cycles (fails, see the known issues) | 8 | `make test-top_perf` |
| Back-end redirect to fetch request | 1 cycle | | `make test-ftq_directed` |
| Demand-miss stream, R beats per cycle, 32 beats in flight at peak | 0.915 | 1.0 (8 fills cover a 30-cycle L2 hit) | `make test-icache_stream` |
| Micro-op queue, 16-micro-op blocks on the cache stream, micro-ops per cycle | 8.000 | 8 peak | `make test-uq` |
| Micro-ops per cycle from the micro-op cache | not measured | 7.0 | measurement test not written |
| Redirect to first micro-op, micro-op cache hit | not measured | 4 cycles | measurement test not written |
| Copy-40 branch accuracy | not measured | 99% | perceptron not built |

`make check` runs 35 checks: `lint`, `elab`, 30 simulations, the two
SymbiYosys proofs and the mutant table. At this revision 34 pass, and
`top_sv39` fails as listed in the known issues.

| Proof or table | Result | Target |
|---|---|---|
| Every fill matched to exactly one MSHR, no line held by two unmarked MSHRs | proved, abc pdr, unbounded | `make formal-mshr` |
| Queue delivers every block's micro-ops exactly once and in order across stream switches and squashes (depth 8, 2 and 4 input lanes, 2 output lanes, abstract FTQ) | proved, k-induction | `make formal-uq` |
| 30 one-line mutants of the built units | 23 killed, 5 proved equivalent with eqy, 1 waived, 1 surviving | `make mutants` |

## Building and testing

The test command is `make check`. It runs `lint` (Verilator `-Wall` and slang
on the simulation and synthesis views), `elab` (Yosys reads the whole design
and fails on a latch, a combinational loop or an undriven or multiply driven
net), every unit and top-level test, and the SymbiYosys proofs, and closes
with a count of passed and failed checks. `.ci/run` installs the packages the
tests use and calls `make check`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator lint and slang, waivers in `rtl/lint/knp.vlt` |
| `make elab` | Yosys elaboration checks of `knp_ifu` |
| `make test` | Unit and top-level simulations |
| `make formal` | SymbiYosys proofs |
| `make test-NAME` | One test |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, equivalence proofs in `dv/mutants/equiv` |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, the Debian
package `gcc-riscv64-unknown-elf`, and Spike. Spike is not packaged by
Debian; the tests use the binary shipped in the PyPI package `spike`.

Repository layout: `rtl/` holds the design with its file list
`rtl/knp_ifu.f`, `dv/` the testbenches, reference model, programs
(`dv/tests/cases/`) and proofs, `doc/` the specification, `syn/` the
elaboration script and the macro wrapper list, and `sw/knp_regs.h` the
register header.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, protocols, reset and the outcome of colliding requests |
| `doc/uop.rst` | Micro-op format, legality and fusion rules |
| `doc/registers.rst` | Register map |
| `doc/design_review.rst` | Findings of the design review and their tests |
| `doc/verification.rst` | Testbench, programs and test plan |
| `doc/*.rst` | One design description per unit |

## Known issues

Each line is a feature not yet built, a missed target, a failing test or a
weakness found by a test, a proof or by reading the design.

| Item | Reason |
|---|---|
| Micro-op cache proof and unit testbench not written | `knp_uc` runs in every top-level test with `UC_EN` set after reset. The 7.0 micro-ops per cycle and 4-cycle redirect targets have no measurement test yet |
| `top_perf` fails with the micro-op cache on | In the miss loop commit waits on L1 BTB training, the FTQ fills, and one redirect took 9 cycles to its first micro-op against the limit of 8. Listed in `dv/known_failures` |
| Hashed perceptron (`knp_perc`) not built | S3 passes the S2 prediction through. The copy-40 accuracy target is not measured, and `THETA` has no effect |
| Indirect predictor and return-address stack (`knp_ind`) not built | Returns and indirect jumps are predicted from the L1 BTB target only. The RAS repair proof is not written |
| Paged translation and the PMP not built | `knp_itlb` serves Bare mode and M-mode only and reports a page fault for every access in Sv39 and Sv48, so the walker port stays idle. `top_sv39` fails for this reason and is listed in `dv/known_failures` |
| Fetch-directed prefetch not built | `PF_EN` has no effect |
| `CTRL` bits 2 to 6 have no effect | The units they enable are not built |
| Demand-miss stream at 0.915 beats per cycle, not 1.0 | Two attempts. With 8 IDs, one burst per ID and a first beat 31 cycles after the request, an ID turns over every 35 cycles, so 32 beats per 35 cycles is the ceiling against the test's slave |
| Coverage, synthesis, timing and layout not run | `make coverage`, `make synth` and `make pnr` do not exist yet, so no clock figure has been measured |
| Timing risks found by reading | The queue-to-I-cache ready chain is combinational, the aligner's unit estimate left almost no margin, and the MSHR release depends on the AXI R inputs in the same cycle |
| Unit models not independent | The unit models of the BTB, FTQ, aligner, I-cache, queue and registers share their origin with the RTL. The decoder and the top level are checked against independent models |
| Top level: no privilege or `satp` change in mid-run | `CAUSE_CSR` is specified but no program changes privilege after its start |
| Top level: interrupts return to the interrupted instruction | There is no handler, so the interrupt path is exercised only as a redirect |
| Mutant M09 survives | No test yet checks that a full L0 always replaces an entry, and the row is not equivalent (listed in `dv/known_failures`) |
| Queue proof uses an abstract FTQ | `knp_ftq` itself is not part of the exactly-once proof, and the four mutant equivalence proofs of the queue and MSHRs run at reduced sizes |
| Known failures do not fail `make check` | `dv/known_failures` lists each with its reason, and the closing count leaves them out |
