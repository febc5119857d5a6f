# Knifepoint-IFU

Knifepoint-IFU is the instruction front end of an 8-wide out-of-order RV64GC
core, written in SystemVerilog. A decoupled branch predictor writes one fetch
block per cycle into a 32-entry fetch target queue. Each block is served by
exactly one of two streams: the 4,096-micro-op cache, or the 64 KiB
instruction cache followed by the aligner and the 6-wide decoder. Both streams
fill a 64-entry micro-op queue that delivers up to 8 micro-ops per cycle to
the back end in program order.

```
  back end: redirect, commit, CSR state                         APB
        |                                                        |
  +-----v----------------------------------+          knp_regs: enables, flush,
  | knp_bpu   next PC, S0 to S3, history   |          threshold, event counters
  | knp_btb   L0 (64, flops), L1 (4,096)   |
  | knp_perc  hashed perceptron, 16 tables |
  | knp_ind   indirect table, 32-entry RAS |
  +-----+----------------------------------+
        | one block per cycle
  +-----v------+
  | knp_ftq 32 |  redirect, squash, commit training, prefetch pointer
  +-----+------+
        | fetch, joint handshake
        +----------------------------------+
  +-----v------+     +----------+    +-----v------+
  | knp_icache +-----> knp_itlb +--> walker port, Sv39 and Sv48, PMP
  | 64 KiB     |     +----------+    | knp_uc     |  64 sets, 8 ways, 8 slots,
  | 8 MSHRs    +-----> AXI4 read     | 4,096 uops |  lines built from the
  | prefetch   |  <-- served blocks -+--+------+--+  decoder stream
  +-----+------+                        |      |
        | 17 parcels, predecode, faults |      | up to 16 micro-ops
  +-----v------+  predecode override    |      |
  | knp_align  |  -> knp_ftq            |      |
  +-----+------+                        |      |
        | up to 6 instructions          |      |
  +-----v------+                        |      |
  | knp_dec    +------------------------+      |
  +-----+------+  RV64GC, RVC, fusion          |
        | up to 6 micro-ops                    |
  +-----v------+                               |
  | knp_uq 64  <-------------------------------+
  +-----+------+  in order, final blocks only
        | up to 8 micro-ops per cycle
     back end
```

## Features

| Unit | Function | Main storage |
|---|---|---|
| `knp_bpu` | Next-PC select, S0 to S3, speculative 128-bit global and path history with per-block checkpoints, S2, S3 and predecode overrides | flops |
| `knp_btb` | L0 BTB, 64 entries, fully associative, zero-bubble taken redirect. L1 BTB, 1,024 sets by 4 ways, two slots per block with targets in the block's own 2 MiB region or either neighbour, bimodal counters, trained by read-modify-write only when something changes with every queued access forced, a change that finds the 4-entry queue full dropped and counted | L0 flops, L1 `knp_ram_sp` |
| `knp_perc` | Hashed perceptron, 16 tables by 2 banks by 1,024 signed 6-bit weights, short disjoint history segments over the newest 128 branches, rows by start window and columns by branch position, bimodal hint as the input of table 0, two-cycle adder tree, S3 override outside a margin of the sum, commit-time training under `THETA` with a step of one in tables 0 to 2 and of 1 + |w| / 2 in tables 3 to 15, clear sweep | `knp_ram_sp` |
| `knp_ind` | Indirect target table, 1,024 entries indexed by PC and path history, trained at commit on a miss or mispredict. Return address stack, 32 entries, pushed and popped in S2, repaired from a per-block checkpoint | table `knp_ram_sp`, stack flops |
| `knp_ftq` | 32-entry fetch target queue, fetch held one entry short of full except for a redirect target, fetch bypass, back-end redirect with the keep bit, in-order commit, training of every predictor, prefetch pointer | flops, history rings, commit-only fields and fetch and prefetch starts in `knp_rf_1r1w` |
| `knp_itlb` | 48-entry fully associative ITLB with ASID, global, mode and split bits, 4 KiB, 2 MiB and 1 GiB pages, one walk at a time, execute permission checks, 16-entry PMP with a 64-byte granule | flops |
| `knp_icache` | 64 KiB, 4 ways, 64-byte lines, VIPT, predecode per parcel, two halves per access, 8 MSHRs, AXI4 wrapping bursts, FENCE.I marking, fetch-directed prefetch that runs up to 8 lines past a full FTQ, drop of blocks served by the micro-op cache | `knp_ram_sp` |
| `knp_align` | Instruction boundaries over 17 parcels, straddlers, three predecode overrides, fusion pairing, fault micro-ops | flops |
| `knp_dec` | 6-wide RV64GC with Zicsr and Zifencei, every compressed encoding, illegal encodings, LUI+ADDI, AUIPC+JALR and SLLI+SRLI fusion | none |
| `knp_uc` | Micro-op cache, 64 sets by 8 ways by 8 slots, lines of one 32-byte window chaining up to three ways, both windows of a block in one lookup, the aligner's end checks at a hit, builder from the decoder stream, one-cycle invalidation on FENCE.I, flush and I-cache eviction, 64-cycle SFENCE.VMA sweep | data and tags `knp_ram_sp`, valid and inclusion flops |
| `knp_uq` | Two input streams in block order, 64 entries, 8-wide output, final blocks only | flops |
| `knp_regs` | APB registers with no wait states, enables for every predictor, the micro-op cache and the prefetcher, three flushes, `THETA`, nineteen 64-bit event counters, conditional mispredicts also counted by the predictor that set the direction, dropped training requests | flops |

The register header is `sw/knp_regs.h`. The ports, protocols and register map
are specified in `doc/interface.rst` and `doc/registers.rst`.

## Measured results

Every figure below is printed as a `FIGURE` line by the make target named in
its row, with seed 1. Limits are the specification's.

| Figure | Measured | Limit | Target |
|---|---|---|---|
| Hot loop from the micro-op cache, micro-ops per cycle, body at window offsets 0, 4, 16 and 28 | 7.714 at each | at least 7.0 | `make test-top_uc_perf` |
| Share of those micro-ops from the micro-op cache | 1.000 at each | at least 0.95 | `make test-top_uc_perf` |
| Back-end redirect to first micro-op, micro-op cache hit, worst case | 4 cycles | 4 | `make test-top_uc_redirect` |
| The same with the first block missing the L0 and corrected at S2 | 4 cycles | 4 | `make test-top_uc_redirect_l0off` |
| The same with redirects sent again 0 to 2 cycles apart while predictor training is forced | 4 cycles | 4 | `make test-top_uc_b2b` |
| The same for a redirect to an older entry 1 to 4 cycles after a younger one | 4 cycles | 4 | `make test-top_uc_ooo_latency` |
| The same for a redirect to the oldest entry of a full FTQ after a younger one | 4 cycles | 4 | `make test-top_uc_ooo_full` |
| Back-end redirect to first micro-op, micro-op cache hit, miss loop | 4 cycles | 4 | `make test-top_perf` |
| Back-end redirect to first micro-op, I-cache hit, worst case | 6 cycles | 8 | `make test-top_perf_nouc` |
| The same for a redirect to an older entry 1 to 4 cycles after a younger one | 7 cycles | 8 | `make test-top_uc_ooo_latency_nouc` |
| Redirect back to a hot loop after redirects away from code that missed on every MSHR, micro-op cache hit, worst of 120 | 4 cycles | 4 | `make test-top_squash_latency` |
| The same with `UC_EN` clear, I-cache hit | 7 cycles | 8 | `make test-top_squash_latency_nouc` |
| Direct jumps at the end of a micro-op cache hit with the BTBs off, delivered not taken (C.J in parcel 15, JAL in parcels 14 and 15, JAL in parcels 15 and 16) | 0, 0 and 0 | 0 | `make test-top_uc_pd_jump`, `make test-top_uc_pd_jump_jal`, `make test-top_uc_pd_jump_straddle` |
| Redirect on the youngest fetched block while commit has stalled 200 cycles with the FTQ full, micro-op cache hit | 4 cycles | 4 | `make test-top_commit_stall` |
| The same on an I-cache hit | 6 cycles | 8 | `make test-top_commit_stall_nouc` |
| Cycles in which a commit record was refused, in those runs and on cold code with a full-rate back end | 0, 0 and 0 | 0 | `make test-top_commit_stall`, `make test-top_commit_stall_nouc`, `make test-top_cold_btb` |
| Cold code, 1,500 new blocks run twice, micro-ops per cycle | 0.526 | | `make test-top_cold_btb` |
| Back-end redirect to first micro-op, first block cut at S3 (end moved later), micro-op cache hit, worst case | 4 cycles | 4 | `make test-top_s3_redirect` |
| Back-end redirect to first micro-op, first block trimmed at S3 (end moved earlier), micro-op cache hit, worst case | 4 cycles | 4 | `make test-top_s3_redirect` |
| Back-end redirect to first micro-op, first block cut at S3 (end moved later), I-cache hit, worst case | 6 cycles | 8 | `make test-top_s3_redirect_nouc` |
| Back-end redirect to first micro-op, first block trimmed at S3 (end moved earlier), I-cache hit, worst case | 6 cycles | 8 | `make test-top_s3_redirect_nouc` |
| Taken branches hitting the L0, blocks per cycle | 1.000 | 1.0 | `make test-top_perf` |
| Taken branches hitting the L0 with a call and return in one window, blocks per cycle | 1.000 | 1.0 | `make test-top_perf` |
| Copy-40 branch accuracy after warm-up, 39 random branches between, branch sites 16 bytes apart, seeds 1 to 5 | 1.000, 1.000, 0.996, 1.000, 1.000 | at least 0.99 | `make test-top_copy40 SEED=n` |
| Copy-40 branch accuracy after warm-up, one branch at the start of every 32-byte window, seeds 1 to 5 | 1.000, 1.000, 0.998, 0.998, 1.000 | at least 0.99 | `make test-top_copy40_window SEED=n` |
| The window loop closed by a JAL, random outcomes drawn with seed n, 500 predictions after 400 executions, seeds 1 to 8 | 1.000, 1.000, 1.000, 1.000, 0.998, 1.000, 1.000, 1.000 | at least 0.99 | `make test-top_copy40_window_jal SEED=n` |
| Branch sites 16 bytes apart in a loop closed by a JAL, random outcomes drawn with seed n, 500 predictions after 1,000 executions, seeds 1 to 8 | 0.994, 0.984, 0.998, 0.990, 0.990, 0.986, 0.998, 0.988 | at least 0.99 | `make test-top_copy40_jal SEED=n` |
| Copy-40 branch accuracy after warm-up, 39 fixed branches between | 1.000 | | `make test-top_copy40_fixed` |
| 2,048-branch program in 70 KiB, predictable branches after warm-up, accuracy with the perceptron, seeds 1 to 5 | 0.7098, 0.7081, 0.7039, 0.7075, 0.7068 | above the bimodal hint | `make test-top_large SEED=n` |
| The same with the bimodal hint alone (`PERC_EN` clear), seeds 1 to 5 | 0.7048, 0.7018, 0.7026, 0.7033, 0.7026 | | `make test-top_large_bim SEED=n` |
| Return mispredicts after warm-up, calls no deeper than 32 | 0 | 0 | `make test-top_ras_nested` |
| Indirect jump through a table selected by a path pattern, accuracy | 1.000 | | `make test-top_ind_pattern` |
| Return mispredicts after warm-up, calls and returns between code 4 MiB apart (the stack model expects 0) | 0 | | `make test-top_far_targets` |
| Indirect jumps to code 4 MiB away, wrong targets after warm-up (the target model expects 0) | 0 | | `make test-top_far_targets` |
| Jumps, calls and branches across a 2 MiB boundary, overrides at predecode and mispredicts after warm-up | 0 and 0 | | `make test-top_far_targets` |
| Demand-miss stream into the I-cache alone, R beats per cycle, 32 beats in flight at peak | 0.915 | 1.0 (8 fills cover a 30-cycle L2 hit) | `make test-icache_stream` |
| Demand-miss stream at the top level, 256 KiB of straight-line 32-bit code, `UC_EN` clear, `PF_EN` set, first beat 30 cycles after AR, R beats per cycle over 12,000 cycles | 0.914 | 1.0 (8 fills cover a 30-cycle L2 hit) | `make test-top_stream_miss` |
| Code larger than the I-cache, back end committing 40 to 80 cycles after delivery, micro-ops per cycle with prefetch off and on | 2.806 and 3.131 | on not below off | `make test-top_stream_pf` |
| Demand misses of those passes, prefetch off and on | 2,286 and 2,014 | | `make test-top_stream_pf` |
| The same code behind the default back end, micro-ops per cycle with prefetch off and on | 4.258 and 4.298 | on not below off | `make test-top_stream_pf_fast` |
| Demand misses of those passes, prefetch off and on | 1,885 and 1,873 | | `make test-top_stream_pf_fast` |
| Micro-op queue, 16-micro-op blocks on the cache stream, micro-ops per cycle | 8.000 | 8 peak | `make test-uq` |
| Worst setup slack after synthesis, slow corner, 384 MHz, 50 ps clock uncertainty, loaded ports | 109.0 ps | 0 ps | `make synth` |
| Total negative slack after synthesis, slow corner | 0.0 ps (0 endpoints) | 0 ps | `make synth` |
| Standard cells after synthesis, and macros | 681,704 and 360 | | `make synth` |
| Micro-op queue synthesized alone, standard cells and worst setup slack against the unit port budgets of an earlier table and SDC | 94,994 and 13.7 ps | 0 ps | `make synth SYN_TOP=knp_uq` |
| `knp_dec` laid out alone, setup slack at the slow corner and hold slack at the fast corner | -7.1 ps and 3.8 ps | 0 ps | `make pnr-knp_dec` |
| `knp_dec` laid out alone, router DRC violations and unrouted nets | 0 and 0 | 0 | `make pnr-knp_dec` |
| `knp_align` laid out alone, setup slack at the slow corner and hold slack at the fast corner | -35.5 ps and 6.9 ps | 0 ps | `make pnr-knp_align` |
| `knp_align` laid out alone, router DRC violations and unrouted nets | 0 and 0 | 0 | `make pnr-knp_align` |
| `knp_ind` laid out alone, setup slack at the slow corner and hold slack at the fast corner | -109.9 ps and 6.1 ps | 0 ps | `make pnr-knp_ind` |
| `knp_ind` laid out alone, router DRC violations and unrouted nets | 0 and 0 | 0 | `make pnr-knp_ind` |
| `knp_bpu` laid out alone, setup slack at the slow corner and hold slack at the fast corner | -302.7 ps and -3.3 ps | 0 ps | `make pnr-knp_bpu` |
| `knp_bpu` laid out alone, router DRC violations and unrouted nets | 0 and 0 | 0 | `make pnr-knp_bpu` |
| `knp_perc` laid out alone, setup slack at the slow corner and hold slack at the fast corner | -169.9 ps and 2.1 ps | 0 ps | `make pnr-knp_perc` |
| `knp_perc` laid out alone, router DRC violations and unrouted nets | 0 and 0 | 0 | `make pnr-knp_perc` |
| `knp_regs` laid out alone, setup slack at the slow corner and hold slack at the fast corner | -23.5 ps and 9.9 ps | 0 ps | `make pnr-knp_regs` |
| `knp_regs` laid out alone, router DRC violations and unrouted nets | 0 and 0 | 0 | `make pnr-knp_regs` |

`make synth` keeps the module hierarchy, maps one module at a time with
the speed script and times the netlist as a whole. The SDC gives the clock
50 ps of setup and 25 ps of hold uncertainty, drives every input from an
ASAP7 BUFx2 with a 20 ps edge and loads every output with 2.5 fF
(`doc/synthesis.rst`, Constraints). On this revision `make synth` took 38
minutes and 2.1 GB beside another synthesis, and no endpoint fails. The
worst path runs from the micro-op cache's C3 pointer register through the
queue's ready back into the enables of the micro-op cache's data macros.
The micro-op cache selects its C3 counts from prefix sums made before the
prediction arrives, and the fetch units compare pointers against the FTQ's
registered squash, so every flop input of the micro-op cache keeps 450.1 ps
or more and every one of the I-cache 170.3 ps or more.
`doc/synthesis.rst` gives the worst paths, the earlier runs with their
failing paths grouped by the units they pass, the figures of each unit
synthesized alone and the paths estimated across units.

`make gate-top` passes on the whole-design netlist of `make synth` of this
revision. In Icarus Verilog, started from unknown state, every control
output is known in reset and for the 1,200 checked cycles after it, and 8
read requests are accepted; `top_smoke` matches Spike's trace (858
instructions, 90 mispredict redirects, 1,041 cycles) in Verilator after
Yosys has flattened the cells into the unit modules. Each valid, lane
valid, ready, hit or fault bit that leaves a unit is formed from reset
flops or qualified by a reset valid inside that unit (`doc/synthesis.rst`,
Reset check).

The design is too large to lay out whole, so `make pnr` lays out each unit
alone at its full size, from the configuration and SDC of `make synth`. With the
present SDC `knp_perc`, `knp_dec`, `knp_regs`, `knp_align` and `knp_bpu`
have been laid out to the end on this revision, and `knp_ind`, unchanged
since, on an earlier one. Each fails setup on a port budget of a path
between units. The layouts of `knp_itlb` and `knp_uq` on this revision, and
of `knp_btb`, `knp_uc`, `knp_ftq` and `knp_icache` on earlier revisions,
stopped before detailed routing had ended, and fail setup at the stage
they reached (`doc/synthesis.rst`, Layout results).

| Proof | Result | Target |
|---|---|---|
| Every fill matched to exactly one MSHR, no line held by two unmarked MSHRs | proved, abc pdr, unbounded | `make formal-mshr` |
| Queue delivers every block's micro-ops exactly once and in order across stream switches and squashes (depth 8, 2 and 4 input lanes, 2 output lanes, abstract FTQ) | proved, k-induction | `make formal-uq` |
| FTQ and queue together deliver the micro-ops of final blocks that are not squashed in program order, with none skipped or repeated, across stream switches, overrides and back-end redirects, and nothing of a squashed or non-final block (4 FTQ entries, queue depth 8, 2 and 4 input lanes, 2 output lanes) | proved, k-induction, unbounded | `make formal-ftquq` |
| With the back end ready at least once in every 2 cycles of valid output, each stream offering a group at least once in every 2 cycles, fetch refusing at most one offer between two fetches and a delivered block at the commit pointer committed at least once in every 2 cycles, a block that becomes final gets a step toward delivery at least every 6 cycles until it is delivered or leaves the FTQ by a squash, so that counting steps bounds its delivery at 61 cycles (2 FTQ entries, queue depth 4, blocks of 1 or 2 micro-ops) | proved, k-induction, unbounded | `make formal-delivery` |
| RAS repair restores the checkpointed top index and value, plus the redirecting instruction's push or pop (4 entries) | proved, abc pdr, unbounded | `make formal-ras` |
| The micro-op cache never serves a block from a line after its invalidation, in the first window of a block or the second, including the eviction of a straddler's spill line (4 sets, 3 ways, 2 slots) | proved, k-induction, unbounded | `make formal-uc` |

`make coverage` and `make mutants` report line and branch coverage and the
50-row mutant table; `doc/verification.rst` gives their results and what they
leave out.

## Building and testing

The test command is `make check`. It runs `lint` (Verilator `-Wall` and slang
on the simulation and synthesis views), `elab` (Yosys reads the whole design
and fails on a latch, a combinational loop or an undriven or multiply driven
net), every unit and top-level test, the SymbiYosys proofs, the mutant table
and the coverage run, and closes with a count of passed and failed checks.
Targets listed in `dv/known_failures` are run and reported but left out of the
count. `.ci/run` installs the packages the tests use and calls `make check`.
`JOBS` sets the jobs of one build and `TEST_JOBS` the checks run at once; both
default to the number of cores (`nproc`). Every test binary carries coverage,
so `make check` builds and runs each test once.

| Target | What it runs |
|---|---|
| `make lint` | Verilator lint and slang, waivers in `rtl/lint/knp.vlt` |
| `make elab` | Yosys elaboration checks of `knp_ifu` |
| `make test` | Unit and top-level simulations |
| `make test-NAME` | One test |
| `make formal` | SymbiYosys proofs |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, equivalence proofs in `dv/mutants/equiv` |
| `make coverage` | Line and branch coverage of every test, exclusions in `dv/coverage/exclusions` |
| `make synth` | ASAP7 synthesis and timing at the slow corner (`syn/config.mk`, `syn/constraint.sdc`), outside `make check` |
| `make pnr` | ASAP7 layout of each unit alone, from the same config and SDC, then `make gate` and `make gate-top`, outside `make check` |
| `make pnr-UNIT` | Layout of one unit, such as `make pnr-knp_regs` |
| `make pnr-stopped-UNIT` | Cells and slack of a stopped layout, read from the database of `PNR_STAGE` (`5_1_grt` by default) |
| `make gate` | The synthesized `knp_regs` netlist in Icarus Verilog, started from unknown state |
| `make gate-align` | The aligner unit test on the synthesized `knp_align` netlist, in Verilator |
| `make gate-top` | The `knp_ifu` netlist of `make synth`: reset from unknown state in Icarus Verilog, then `top_smoke` in Verilator after Yosys flattens the cells into the unit modules |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible,
the Debian packages `gcc-riscv64-unknown-elf` and `device-tree-compiler`, and
Spike. Spike is not packaged by Debian; the tests use the binary shipped in
the PyPI package `spike`. `make synth` and `make pnr` also need
OpenROAD-flow-scripts, found through `FLOW_HOME`, and `make gate` and
`make gate-top` need Icarus Verilog.

Repository layout: `rtl/` holds the design with its file list
`rtl/knp_ifu.f`, `dv/` the testbenches, reference models, programs
(`dv/tests/cases/`), proofs and mutant scripts, `doc/` the specification,
`syn/` the elaboration and synthesis scripts, and `sw/knp_regs.h` the
register header.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, protocols, reset and the outcome of colliding requests |
| `doc/uop.rst` | Micro-op format, legality and fusion rules |
| `doc/registers.rst` | Register map |
| `doc/design_review.rst` | Findings of the design review and their tests |
| `doc/verification.rst` | Testbenches, tests, proofs, coverage and mutants |
| `doc/synthesis.rst` | Synthesis flow, constraints, timing results and the layout of each unit |
| `doc/*.rst` | One design description per unit |

## Known issues

Each line is a missed target, a failing check, a feature not built yet or a
weakness found by a test, a proof or by reading the design. The failing
checks are listed in `dv/known_failures`.

| Item | Reason |
|---|---|
| Training still dropped on cold code | Commit is never held for training. The L1 BTB forces every queued training access except in a back-end redirect cycle, and a change that still finds the 4-entry queue full is dropped and counted in `DROP_BTB`. The engine finishes at most one change in four cycles (three when nothing is written), so commits that change the BTB in consecutive cycles still overflow the queue. On `top_cold_btb` (1,500 new blocks run twice behind a back end that commits at full rate) 113 of 3,006 commits dropped their change, 808 conditional branches were mispredicted and the run took 17,276 cycles. Before the accesses were forced (one forced access after 8 refused cycles), the same program dropped 1,503 changes with 1,455 mispredicts in 20,295 cycles, and the revision where a full queue held the commit gave 751 mispredicts in 17,217 cycles |
| Last FTQ entry taken by a redirect target | Fetch stops one entry short of a full FTQ except for the target of the latest back-end redirect. A redirect that names that target while it sits in the 32nd entry has no room for its own target until the next commit. On the revision before this one `top_commit_stall` measured it once at 58 cycles on a micro-op cache hit and `top_commit_stall_nouc` once at 101 cycles on an I-cache hit, printed without a limit. On this revision neither run meets the case at seed 1 (0 redirects on the last entry) |
| Copy-40 accuracy below the limit with branch sites 16 bytes apart | `top_copy40_jal` (branch sites 16 bytes apart, a loop closed by a JAL, 1,000 warm-up executions) measures 0.984, 0.986 and 0.988 at seeds 2, 6 and 8, where the limit is 0.99, and 0.990 to 0.998 at seeds 1, 3, 4, 5 and 7; `make check` runs seed 1. The copy branch is looked up as slot 0 of the block after branch 39 and as slot 1 of the block after branch 38, with branch 39 not taken. The second way is taken in a small share of the executions (157 of 1,797 at seed 2), has its own bank and history alignment and so its own entries, and held every wrong prediction after warm-up at seed 2; the two slots of a block read one row per table, so the two ways cannot share entries. `doc/perc.rst` gives the figures |
| Perceptron little above the bimodal hint on large code | On the 2,048-branch program of `top_large` the perceptron measures 0.7098 on predictable executions after warm-up at seed 1 and the bimodal hint alone 0.7048 (`top_large_bim`), a lead of 124 of 24,768 predictions, and at seed 3 the lead is 0.0013. 8,361 of the 20,910 conditional mispredicts are of branches the L1 BTB did not hold, which also leave gaps in the global history, each table takes up to 16 patterns of each of the 2,048 branches into 1,024 weights of a bank, and each branch runs only 32 times. `doc/perc.rst` gives the figures |
| Prefetch not always faster on the fast stream | `top_stream_pf_fast` measures 4.298 micro-ops per cycle with prefetch on and 4.258 off at seed 1, a margin of about 1%. With the follower rule of the hold register alone, before the retry list was shortened on a flush, the check failed at seeds 4 and 10 of 1 to 10 (0.5% and 0.3% slower). Earlier revisions failed it at seeds 1 and 2 or at seed 9, so the gap lies within the spread across seeds |
| Unit syntheses alone predate the present budget table | The budget table was derived by `make synth-budgets` from the thirteenth `make synth`, of an earlier revision, and the `i_squash` rows of `knp_align`, `knp_dec`, `knp_icache` and `knp_uc` from the seventeenth, of this revision, which added those ports; the other rows are kept. The unit syntheses of `doc/synthesis.rst` (Units alone and Units measured with the budgets) were run with earlier tables and revisions; the unit layouts of this revision synthesize each unit again with the present table |
| Unit port budgets leave narrow windows to paths that cross a unit | The ports that face another unit are budgeted from the joined timing of `make synth` with 50 ps for each wire between units and 50 ps of clock uncertainty for each unit on the path, and every I/O path of a unit is timed against a flop of the unit's own clock tree (`doc/synthesis.rst`, Unit constraints). Outputs that `i_rst_n` reaches through a unit's own logic are budgeted no earlier than the reset's arrival through its gate. The slack left after them is shared in proportion to the delay before each boundary plus 150 ps for each unit segment, which is shared but not reserved. 50 of the 352 timed rows lie on joined paths with less slack than their wires and uncertainties, 16 of them with less than the wires alone, so some unit on each of these paths must fail its layout (`doc/synthesis.rst`, Unit constraints, lists them). `knp_regs` (-23.5 ps on `i_itlb_miss`) and `knp_align` (-35.5 ps on `o_pd_redirect`) fail on such paths, and `knp_ind` (-109.9 ps on `i_ras_push_addr`) on a path whose 89 ps beyond its wires and uncertainties is less than its layout adds. A path that crosses a unit without a flop gets only the window between its input's arrival and its output's required time, and `knp_bpu` fails on one by 302.7 ps (`i_l0_hit` to `o_s0_pc`, 742 ps between the budgets) and `knp_uq` by 320.9 ps after global routing (`i_uc_lane_valid` to `o_uc_ready`, 278 ps). All bits of a port that face another unit share one time |
| FTQ margin on paths through the unit | `knp_ftq` met the earlier budget of 40% on each port that faces another unit by 10.6 ps (`i_pd_redirect` through the 32-entry checkpoint reads to `o_pd_restart_ghist`). A run of the same storage one revision earlier gave -34.1 ps on these paths, so the margin lies within the spread of the mapping |
| FTQ alone misses its unit budgets | `make synth SYN_TOP=knp_ftq` maps 56,603 cells and 7,317 flops against a budget of 60,000 cells (93,294 and 10,985 before the history rings, the fetch and prefetch start files and the shared restart read) and then stopped at the SDC, because the budget table of the seventh run had no row for nine ports that later changes added (`i_s3_full`, `i_s3_trim`, `i_wr_fetch_valid`, `i_trim_fail`, `i_trim_pred`, `o_s3_started`, `o_trim_valid`, `o_trim`, `o_trim_fail`). The table derived from the tenth run has rows for them, and the unit has not been synthesized with it. With those nine ports at the earlier 40% in a copy of the table, before the merge of the perceptron hint, the unit gives -238.6 ps worst (`i_commit` to `o_btb_train`) and -4,237.8 ps in total over 70 endpoints, against -238.6 ps and -4,255.1 ps over 85 on the revision before, all in groups that failed before. `i_redirect_valid` to `o_restart_valid` (-107.2 ps, -227.8 ps before) moved by up to 94 ps between variants of the change that differ only in the select of the restart read |
| FTQ sums forward not reached in simulation | A commit in the cycle after its block's S3 takes the perceptron sums from their write register. No test commits that early (`c_sums_in_register` stays at 0 in `ftq_random` and `ftq_uq`), so that forward is checked by reading the design only |
| Micro-op queue above its cell budget | `make synth SYN_TOP=knp_uq` gives 94,994 cells after two restructurings (eight banks, per-block PC and target records, one write candidate per entry), against a budget of 60,000. It meets timing with 13.7 ps of slack. ABC's speed script adds 10,979 buffers |
| Every unit above four cells per flop | Synthesized alone, the units have 4.8 (ITLB) to 13.7 (aligner) cells per flop, the queue 8.5 and the micro-op cache 10.0 (`doc/synthesis.rst`, Units alone). The queue and the micro-op cache were restructured to cut wide selects (banks, per-block records, per-position compaction, masked row selects, tags on macros) and every unit now maps alone within an hour. The other units were not restructured, and which of their selects could move behind banking or into RAM has not been analysed |
| Micro-op cache served flags miss the unit budget | `make synth SYN_TOP=knp_uc` gives -12.7 ps worst setup slack and -263.1 ps in total, on 28 bits of `o_served`, whose path runs from a tag macro through the lookup and the hit gate and arrives at 1,575.1 ps against the 1,562.4 ps of an output facing another unit. The RTL of that path did not change since the run before, where it met the budget by 24.4 ps. The line write, which missed by 239.6 ps through the round-robin way choice in that run, is now decided a cycle ahead and no longer fails |
| Micro-op cache proof fixes the I-cache way of each line | The proof's I-cache places each line in a way fixed by its address, so a line refilled into another way, for instance while a block built from it is in flight, is checked only in simulation (`make test-uc`). The proof also takes the aligner's bounds on decoder offsets as assumptions |
| Prefetch gains little on a miss stream | Demand fetch already looks up every FTQ block, so only the run-ahead past the youngest block adds fills. Behind a back end that commits 40 to 80 cycles after delivery the gain is 11.6% at seed 1 (`top_stream_pf`), capped by the C1 cycles that demand leaves free for probes. Behind the default back end demand misses keep every MSHR busy, and `top_stream_pf_fast` gains 0% to 2.5% at seeds 1 to 5 |
| Missed prefetch line kept between cycles | A prefetched line that misses in the tags and gets no MSHR keeps its physical line and asks the MSHRs in every cycle, and no other line is probed meanwhile. It is never fetched twice only because it also asks in the RLAST cycle and the write cycle of any fill of the same line, where the MSHRs merge it as completed. This rests on reading the design and on the simulation assertions (`a_no_duplicate`, `a_one_way_per_line`). The MSHR proof treats the prefetch port as a free input and does not model the held line |
| Conditional mispredicts up on six programs | With the start-window index, mispredicts per 1,000 conditional branches rose by more than 5% on `top_vm_switch` (113.1 to 138.3), `top_vm_perm`, `top_illegal`, `top_noncanon`, `top_alu_fp` and `top_alu_fp_nouc`. The byte row hash kept `top_vm_perm`, `top_noncanon` and `top_alu_fp` level and lowered `top_vm_switch` and `top_illegal` (`top_alu_fp_nouc` was not run). Two branches less than 16 bytes apart that both start blocks in the same window still share their weights in tables 1 to 15 |
| Conditional mispredicts up on three programs with the hint input | Against the same revision without the hint input, mispredicts per 1,000 conditional branches rose on `top_vm_switch` (151.1 to 171.0), `top_illegal` (597.8 to 630.4, 3 mispredicts) and `top_far_targets` (14.2 to 15.0, 3 mispredicts). How the rise divides between the hint input, the reset weight of table 0 and the margin was not measured |
| RAS checkpoint holds the top entry only | An entry below the top that a wrong path overwrote is not restored, so a later return can mispredict |
| Coverage counts procedural code only | Verilator places no line or branch point in continuous assignments, instances or package functions |
| Delivery progress proved at reduced sizes only | `make formal-delivery` proves, at 2 FTQ entries, a queue of 4 and blocks of at most 2 micro-ops, that a final block gets a step toward delivery at least every 6 cycles while no stall of the back end, a stream or fetch reaches 2 cycles or refused offers. The 61-cycle delivery bound follows from the step bound by counting steps and is checked directly only in simulation (`ftq_uq`, 4 entries, a queue of 8). The wait starts when a block becomes final, so how soon the BPU makes blocks final is not covered |
| `make pnr` not passed | With the present SDC six units route with no DRC violation and fail setup, all on paths between units whose joined slack does not cover their wires, uncertainties and layout growth. Laid out on this revision: `knp_perc` by 169.9 ps (`i_s0_ghist` through the index hash to a macro address; hold passes), `knp_dec` by 7.1 ps (`i_grp` into the `o_uop` register), `knp_regs` by 23.5 ps (`i_itlb_miss`), `knp_align` by 35.5 ps (registered `o_pd_redirect`) and `knp_bpu` by 302.7 ps (`i_l0_hit` to `o_s0_pc` through the unit, hold by 3.3 ps on a wire from `i_perc_s1_idx` to `o_wr_perc_idx`); `knp_ind`, unchanged since an earlier revision, by 109.9 ps (`i_ras_push_addr` into the return stack). `knp_itlb` passed global routing on this revision (-253.5 ps after it) and was stopped for memory in detailed routing at 13.0 GB beside the `knp_perc` layout. `knp_uq`, laid out alone on this revision, passed global routing (-320.9 ps after it, `i_uc_lane_valid` to `o_uc_ready` through the unit) and was stopped for memory in detailed routing at 24.4 GB. `knp_btb` (-302.8 ps after global routing, stopped for memory at 16.9 GB), `knp_ftq` (-312.3 ps after global routing, up to 19.1 GB) and `knp_icache` (-490.8 ps, 21.2 GB at 30% of the first pass) were stopped in detailed routing on earlier revisions, and `knp_uc` (-908.6 ps after clock tree synthesis, `i_trim_valid` to `o_uop`) in global routing after 279 minutes; `knp_uc` and `knp_icache` changed on this revision and were not laid out on it. On this 24 GB machine each of the large units must run alone, and the detailed routing of `knp_uq` outgrows the machine even then. `make gate` passes on this revision. Figures are in `doc/synthesis.rst` |
| Unit layouts made with the earlier SDC | The SDC now sets a clock uncertainty, a driving cell, an input transition and a load on the ports, minimum delays of 30 ps on inputs and -25 ps on outputs, and times unit ports against the unit's own clock tree. The figures of `knp_perc`, `knp_uq`, `knp_btb`, `knp_icache`, `knp_uc`, `knp_ftq`, `knp_bpu` and `knp_itlb` in the first table of `doc/synthesis.rst`, Layout results, were made with the earlier SDC (a virtual I/O clock 260 ps late, minimum delays of 130.2 ps on every port, no uncertainty, drive or load) and earlier revisions |
| Unit layouts do not time the joined design | Each unit is timed against port budgets derived from the joined timing before layout, which leave 50 ps of wire at each boundary. The wires and clock trees of a joined layout are not known. `make synth` times the units joined on the hierarchical netlist before layout and groups its failing endpoints by the units that their worst path passes. On this revision no endpoint fails, so no path between units exceeds the period on the hierarchical netlist, but no joined timing after layout exists |
| Control fields of data read from unreset storage | The prediction fields (`taken`, `br_valid`) of FTQ entries that the aligner and the micro-op cache read, the trim record, the override records of the aligner and the micro-op cache, the I-cache block and the micro-op payloads come from registers or register files that reset does not set. Each receiver reads them only under a valid of its own, and `make gate-top` finds every control output known after reset on this revision's netlist, but the mapping of a receiver could let an unknown value through. `o_commit_ready` reads the payload bit `empty` of the commit port without `i_commit_valid`, so a back end must drive a known payload while idle |
| Netlist test checks at the ports only | `make gate-top` runs reset from unknown state in Icarus Verilog, then `top_smoke` in Verilator against Spike's trace. The perceptron, direction source and micro-op cache monitors read signals inside the design and are left out of the netlist run, and no other program runs on the netlist. The target takes 25 minutes and 8.3 GB with 4 jobs, most of it in Verilator |
| Micro-op cache hits decided in the I-cache's C2 start fills | The I-cache drops a block that the micro-op cache serves one cycle after the hit when the block was taken from the FTQ in the cycle of the hit decision, because the hit arrives too late for its wait queue and MSHR requests. Lines that such a block missed are fetched and installed like prefetched ones, and a refused line stays in the retry list until an MSHR takes it or a flush shortens the list. The walk is still cancelled. A hit implies that the lines the micro-op cache line was built from are present, so these fills are rare, but how many the tests make was not counted |
| Translated random programs check less than the directed ones | For a micro-op cache line written between a page-table store and the next SFENCE.VMA, the model accepts either translation without checking which one the block was fetched with. Faults and remaps are made on 4 KiB pages only, and there is no PMP or accessed-bit fault |
| Unit models not independent | The unit models of the BTB, FTQ, aligner, I-cache, queue and registers share their origin with the RTL. The decoder, the micro-op cache, the indirect predictor and RAS, and the top level are checked against independent models. In the top-level perceptron model, the checks that a training request waits only during the sweep while four updates are queued, and that a request is dropped exactly when it finds four queued, were written from `doc/perc.rst` together with the RTL changes they check. The BTB unit test's model of forced training accesses was likewise written from `doc/btb.rst` together with the RTL change it checks. The I-cache tests `icache_edge` and `icache_redirect` were written by the designers of the changes they check, after reading the RTL |
| Refused trim not reached at the top level | A trim whose taken end lies on no conditional branch is refused, and the FTQ then restores the S2 prediction and restarts the BPU from its trim registers. The refusal is driven and checked in `make test-uq`, `make test-align` and `make test-uc`, and the FTQ's squash and pointers after a refusal from the queue run in `ftq_uq` and the FTQ and queue proofs, but no top-level run counted one (`top_s3_redirect`, `top_s3_redirect_nouc` and `top_copy40` report 0 in the S3 monitor). The BPU restart from the trim registers, the RAS repair and the prediction written back are therefore checked by their assertions and by reading only. The entry keeps the perceptron as the direction source of its branches after a refusal, so a later mispredict there is counted as the perceptron's |
| Trim proofs keep the end | `make formal-ftquq` and `make formal-delivery` model every trim as one that keeps the block's end, because their micro-ops carry no branch, and refusals only from the queue. Trims that hide lanes and refusals from the aligner and the micro-op cache are checked in simulation only |
| Micro-op cache refusal can come late | A decision that C2 holds in the trim cycle is checked when it reaches C3, so its refusal reaches the FTQ later than the cycle after the trim cycle. The FTQ waits for it until the next restart. Fetch is held while C2 holds the block, so no younger block can be trimmed meanwhile. This was found by reading the design and is not covered by a proof |
| Burst for a line that only squashed blocks needed | Before the merge of the trim of started blocks, `top_s3_squash` with the hint input failed at seed 1: an S3 override squashed a block that S1 wrote in the override cycle, the only block that needed its line, and five cycles later a burst for that line left on the AR channel, although the monitor saw neither fetch nor the prefetcher take the block. Where the request came from was not found. On this revision the test passes at seeds 1 to 5 |
| Cut blocks are new blocks to the predictors | The block that continues after an S3 cut starts in the middle of a window, so its first visits miss the L0 and L1 BTB and the micro-op cache, and a taken branch after the cut point is mispredicted until the BTB has learned the new start. The L0 keeps the uncut prediction, so a block is cut only when S3 overrides it again. No run measures the accuracy lost |
| BTB training reads a cut as a fall-through | A cut block commits with a not-taken end before its nominal last parcel. The L1 BTB trainer learns the straddle bit from any committed block that ends not taken, so a cut of a block whose fall-through holds a straddler clears that bit, as a back-end redirect at a not-taken branch already does. This was found by reading the trainer and is not covered by a test |
| Aligner overrides a cut block | The aligner's fall-through check rejects a not-taken end before the nominal last parcel. A started block that is cut and then reaches the aligner after its S3 cycle is therefore overridden at predecode to its fall-through end, which squashes the block that continues the cut. The result is correct, and the cut gains nothing on that path |
| Miss stream below one R beat per cycle | `top_stream_miss` measures 0.914 R beats per cycle at seed 1 against the limit of 1.0 and is listed in `dv/known_failures`, and `icache_stream` measures 0.915. Against the testbench L2 a burst holds its ID for 35 cycles (first beat 31 cycles after the AR handshake, RLAST 3 cycles later, the next AR one cycle after RLAST), so 8 IDs carry at most 32 beats in 35 cycles, and the stream keeps all 8 IDs busy in 77% of cycles with no cycle in which an ID is free and ARVALID low. Before the follower rule of the hold register the top level measured 0.787 |
| Fill register drops a line | The first block after a flush takes C1 ahead of a fill write, and the line due in that cycle waits one cycle in a one-line fill register. When two such blocks fall into one run of back-to-back completions, the held line is dropped, and the blocks that merged with it miss and fetch it again. Nothing is lost but a refetch. `icache_redirect` made this 9 times at seed 1 (counted with a probe that was not kept), and no top-level test counts it |
| Squash-latency tests seldom reach the slow case | `top_squash_latency` and `top_squash_latency_nouc` follow the redirect pattern of the defect they check, but on the revision before the mend only 1 to 5 of their 120 redirects a seed exceeded the limit, and the I-cache variant passed at seeds 2, 4 and 6. `icache_redirect` drives the case directly at the unit |
| Top block below 2^48 may be prefetched past | `top_space_end` does not forbid an AXI read of line 0 after the block at the top of the Bare address space, because the specification does not say whether the fall-through successor of that block may be prefetched |
| Two modules above the split guideline | `rtl/icache/knp_icache.sv` and `rtl/uq/knp_uq.sv` hold 678 and 680 lines that are neither blank nor comments, ports and assertions included, against the style's guide of about 600 lines of logic. Neither was split in this revision |
| Interrupts return to the interrupted instruction | There is no handler, so the interrupt path is exercised only as a redirect |
