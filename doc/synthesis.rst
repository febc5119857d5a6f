Synthesis and timing
====================

The full-size design is synthesized on ASAP7 by the stock OpenROAD flow and
timed at the slow corner right after synthesis. ``make synth`` runs the flow
from ``syn/config.mk`` and ``syn/constraint.sdc``, which are the only design
inputs of the flow. The flow itself is taken from ``$FLOW_HOME``, and the
target fails when that variable is unset. Work, results, logs and reports are
placed under ``$(BUILD)/syn``. ``make synth`` is not part of ``make check``.

Flow
----

Yosys reads the design with the slang front end and ``SYNTHESIS`` defined,
which selects the macro tiling of ``knp_ram_sp`` (``knp_ram_tile`` and
``knp_ram_macro``). The design is flattened and mapped to the RVT cells at the
slow corner (WC, 0.63 V, 100 C) by ABC. ``syn/timing.tcl`` then loads the
netlist into OpenROAD, reads the SDC and writes
``knp_synth_timing.rpt`` with the totals, the worst path to each of the
200 worst endpoints and the worst endpoint of each unit, and ``knp_synth_paths.rpt`` with the ten worst paths in
full. ``syn/figures`` reads the first report and prints the figures. It
fails when a field is missing or a line does not parse, and when the worst
setup slack is negative.

Every array of more than 4,096 bits that is read through one port sits behind
``knp_ram_sp`` and is tiled onto the platform's fakeram macros (one port, no
write mask). Smaller arrays become flops. Two flop arrays are larger than
4,096 bits: the L0 BTB, whose 64 entries are compared at once, and the
micro-op queue, which takes 16 writes and 8 reads a cycle. No single-port
macro can serve either, so ``SYNTH_MEMORY_MAX_BITS`` is raised to 12,288 bits
for them.

Constraints
-----------

One clock, ``core_clock`` on ``i_clk``, has a period of 2,604 ps (384 MHz).
Every port other than the clock has its own maximum and minimum delay,
given as a fraction of the period.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum
     - Minimum
     - Reason
   * - ``i_redirect*``, ``i_commit*``, ``i_csr``, ``i_uop_ready``,
       ``i_boot_addr``
     - 30% input
     - 5% input
     - Back-end budget of the architecture. The boot address is static but
       enters the next-PC mux beside the redirect target
   * - ``o_uop*``, ``o_commit_ready``
     - 30% output
     - 5% output
     - Back-end budget of the architecture
   * - ``i_axi_*``, ``i_ptw_*``, ``i_apb_*``, ``i_rst_n``
     - 20% input
     - 5% input
     - The partner registers its side of the link, and the reset comes from a
       synchronizer flop
   * - ``o_axi_*``, ``o_ptw_*``, ``o_apb_*``
     - 20% output
     - 5% output
     - The partner registers its side of the link

Timing exceptions
-----------------

The SDC has no timing exception. The post-synthesis report adds one, a false
path from ``i_rst_n``. Before placement the reset is a single unbuffered net
that reaches every control flop, so its delay is meaningless until the placed
design buffers it. The reset paths are timed by the placed design.

Results
-------

``make synth`` prints each figure as a ``FIGURE synth`` line, then the worst
endpoint of each unit and the worst failing paths with their slack and logic
depth (every cell on the path, buffers included). The figures below were
measured with the settings of ``syn/config.mk`` on the revision before the
two aligner changes and the registered override squash described under worst
paths. No run of ``make synth`` on a later revision has finished, so the
figures of the registered squash and of the later changes are not known.
The last two runs were made side by side on the same revision. The flat
run of ``syn/config.mk`` spent about 25 minutes in the Yosys passes before
ABC. After 2 hours 49 minutes of ABC area mapping, ABC had grown to 14 GB
and was stopped by the machine's memory limit. A run with
``SYNTH_HIERARCHICAL=1 ABC_AREA=0``, which keeps each unit as a module and
maps it alone with the speed script, mapped every module but ``knp_uq`` in
about 50 minutes, and ``knp_uq``, whose 64 flop entries take 16 writes and
8 reads a cycle, was still being mapped 80 minutes later, when the run was
stopped. The queue then wrote its ring lane by lane, which gave each entry a
chain of 16 write muxes. Its write now gives each entry one lane mux,
selected by the entry's distance from the tail, and the queue alone then
synthesizes in about 13 minutes (Units alone, below). The whole design has
not been synthesized since.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Target
   * - Worst setup slack, slow corner
     - -962.6 ps
     - 0 ps
     - ``make synth``
   * - Total negative slack, slow corner
     - -7,199,551.5 ps
     - 0 ps
     - ``make synth``
   * - Standard cells
     - 469,885
     -
     - ``make synth``
   * - Macros
     - 40
     -
     - ``make synth``
   * - Area, cells and macros
     - 107,333.2 um2
     -
     - ``make synth``

ABC maps the flattened design with the flow's area script. The speed script
had not finished after more than 60 CPU minutes and was stopped, so its
results are not known.

Worst paths
-----------

Every one of the 200 worst endpoints fails, and each of their worst paths
starts at the registered PC of the L1 BTB (``u_btb.u_l1.o_l1_pc``). The
cell and net names of the flattened netlist do not show the logic between,
so the following reading comes from the RTL. That register feeds the S2
override, whose squash reaches every unit as the flush, and the flush then
gates counters, pointers and wide load enables in the I-cache and the
micro-op queue.

.. list-table::
   :header-rows: 1

   * - End point
     - Slack
     - Logic depth
   * - ``u_icache.count_r``
     - -962.6 ps
     - 103
   * - ``u_uq.head_out_r``
     - -939.4 ps
     - 105
   * - ``u_icache.u_mshr.marked_r``
     - -872.0 ps
     - 85
   * - ``u_uq.o_uop``
     - -863.1 ps
     - 93
   * - ``u_icache.u_mshr.o_ar_addr``
     - -846.6 ps
     - 85
   * - ``u_icache.u_mshr.state_r``
     - -830.0 ps
     - 84
   * - ``u_uq.out_count_r``
     - -822.6 ps
     - 102
   * - ``u_icache.queue_r``
     - -821.2 ps
     - 86

The worst endpoint of each unit is listed below. Every failing one is reached
from the same start point.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
     - Start point
     - End point
   * - ``knp_icache``
     - -962.6 ps
     - ``u_btb.u_l1.o_l1_pc``
     - ``u_icache.count_r``
   * - ``knp_uq``
     - -939.4 ps
     - ``u_btb.u_l1.o_l1_pc``
     - ``u_uq.head_out_r``
   * - ``knp_align``
     - -261.4 ps
     - ``u_btb.u_l1.o_l1_pc``
     - ``u_align.o_grp`` (group register)
   * - ``knp_dec``
     - -40.2 ps
     - ``u_btb.u_l1.o_l1_pc``
     - ``u_dec.o_uop``
   * - ``knp_btb``
     - 256.9 ps
     - ``i_redirect_valid``
     - L1 BTB macro row select
   * - ``knp_bpu``
     - 368.3 ps
     - ``i_redirect_valid``
     - ``u_bpu.o_pc_hi``
   * - ``knp_ftq``
     - 503.3 ps
     - ``u_btb.u_l1.o_l1_pc``
     - ``u_ftq.o_wr_ptr``
   * - ``knp_regs``
     - 1,714.5 ps
     - ``i_apb_paddr``
     - ``u_regs.o_theta``

Two changes in the aligner followed from these paths and from reading the
design, and neither adds a cycle. The aligner asserts ``o_blk_ready`` from
its own held slot alone, so the ready of the micro-op queue no longer runs
through the decoder and the aligner into the I-cache output stage. The group
and held-block registers load without the flush, and only their valid bits
wait for it, which takes the flush off the wide load enable of
``u_align.o_grp``.

The flush itself was then taken off the prediction compare. The S2 override
drives no flush, because its block is the youngest one written and no fetch
unit holds a younger block. The FTQ registers the squash of a predecode or S3
override and drives it one cycle later, and it offers no fetch request in the
override cycle nor in the flush cycle. Only the back-end redirect still
reaches the fetch units in its own cycle, from the port. The micro-op queue's
stream ready and survivor count, the I-cache queue count and the other flush
compares therefore start at a register or at ``i_redirect*``. The BPU keeps
its bubbles (one for an S2 override, two for an S3 override), and fetch of
the corrected block starts one cycle later after a predecode or S3 override.
The redirect latencies and the L0 taken rate are unchanged (``make
test-top_perf``, ``make test-top_perf_nouc``, ``make test-top_uc_redirect``).

Units alone
-----------

A unit can be synthesized and timed alone at full size with the same flow,
clock and SDC, for example ``make synth SYN_TOP=knp_icache``. The results are
placed under ``$(BUILD)/syn`` in a folder named after the unit. A port whose
name matches a port pattern of the SDC keeps that budget (``i_axi_*`` on the
I-cache, ``i_ptw_*`` and ``i_csr`` on the ITLB, and ``o_uop`` of the micro-op
cache, which feeds the queue but is held to the back-end budget). Every other
port faces a flop or the logic of a neighbouring unit. The figures below
were measured when such ports had no delay, before the unit budgets of the
place-and-route section were added to the SDC, so a path that crosses units
is seen in them only in part. The paths of a unit that the S2
override path of the full design hides can be found this way.

The table gives the worst setup slack of each unit at the slow corner, as
printed by the ``make synth`` command in the first column, before and after
the changes described below, with the worst path before them.

.. list-table::
   :header-rows: 1

   * - Command
     - Before
     - After
     - Worst path before
   * - ``make synth SYN_TOP=knp_btb``
     - 1,032.8 ps
     - not changed
     - ``u_l0.valid_r`` to ``u_l0.pc_r`` (write enable of the free entry)
   * - ``make synth SYN_TOP=knp_bpu``
     - 1,081.4 ps
     - not changed
     - ``i_csr`` to ``hold_pc_r``
   * - ``make synth SYN_TOP=knp_itlb``
     - 960.9 ps
     - 798.2 ps
     - ``i_csr`` to ``u_pmp.region_r``
   * - ``make synth SYN_TOP=knp_icache``
     - -204.6 ps
     - 368.1 ps
     - ``i_axi_rvalid`` to ``u_mshr.marked_r``
   * - ``make synth SYN_TOP=knp_align``
     - 1,362.3 ps
     - not changed
     - ``i_blk`` to ``o_grp``
   * - ``make synth SYN_TOP=knp_uc``
     - not measured
     - not measured (see below)
     -

After the changes the worst path of the ITLB runs from ``i_csr`` through the
match count into ``c2_multi_r``. The worst path of the I-cache still starts
at the AXI read channel (``i_axi_rid`` to ``u_mshr.marked_r``).

The micro-op cache did not map alone within 70 minutes, with about 545,000
generic gates entering ABC. Most of them came from indexed reads and writes
of the per-way state, which elaborated into chains of multiplexers over the
whole arrays, and from the compaction, in which every lane scanned all 48
slots of both windows for its micro-op and for the slot after it. After the
restructuring described in the micro-op cache chapter, the modules hold the
generic gates and flops below. They were counted with Yosys
(``synth -run :fine``, ``techmap`` and ``opt -fast`` with the hierarchy
kept), which no make target runs, so the 16 tag arrays are not included.

.. list-table::
   :header-rows: 1

   * - Module
     - Generic gates
     - Flops
   * - ``knp_uc`` (chain data select, C2 and C3 registers)
     - 72,329
     - 4,106
   * - ``knp_uc_build``
     - 66,769
     - 3,514
   * - ``knp_uc_compact``
     - 53,527
     - 0
   * - ``knp_uc_state``
     - 49,297
     - 11,298
   * - ``knp_uc_array`` (write data and address selects)
     - 15,138
     - 0
   * - ``knp_uc_lookup``
     - 5,585
     - 0
   * - Total
     - 262,645
     - 18,918

Each tag array is 32 rows of 128 bits, which is exactly the 4,096 bits that
``knp_ram_tile`` still keeps in flops, so the flow adds 16 arrays of 4,096
flops each with their row enables and read selects. The data arrays are
tiled on 224 ``fakeram_32x46`` macros (329,728 bits). ``make synth
SYN_TOP=knp_uc`` of this revision reached ABC after 23 minutes of Yosys and
was still mapping when this section was written, so the unit's cells, worst
slack and the arrival of ``o_served`` are not known.

The queue was synthesized alone after the change of its write, with the
unit budgets of the place-and-route section in the SDC (40% of the period on
each port that faces another unit). ``make synth SYN_TOP=knp_uq`` took about
13 minutes and printed the figures below. Every one of
the 200 worst endpoints fails, and every path among the 20 worst starts at
``i_flush``. The worst end at ``o_lane_valid`` and ``o_valid``, through the
hiding of squashed lanes in the output register, and at ``head_out_r``
(depth 39). The next is ``i_uc_lane_valid`` to ``o_uc_ready``. Each of these
paths crosses units, so the budgets on both of its ends decide it, and its
slack in the joined design is not known.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - Worst setup slack, slow corner
     - -363.6 ps
     - ``make synth SYN_TOP=knp_uq``
   * - Total negative slack, slow corner
     - -105,727.9 ps
     - ``make synth SYN_TOP=knp_uq``
   * - Standard cells
     - 191,189
     - ``make synth SYN_TOP=knp_uq``

A path that crosses units is estimated from two runs. The arrival at the
output of the first unit is taken from its run and set as the input delay of
the second unit in its run. The S1 loop of the predictor and the read of the
L1 BTB are added up from the runs of ``knp_btb`` and ``knp_bpu``. No make
target prints these estimates. They were read from OpenSTA reports on the
netlists of the unit runs, with the input delays set by hand.

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - After
   * - ITLB response (``u_itlb.c2_*``) through the I-cache tag compare into
       the MSHR allocation (``u_mshr.marked_r``)
     - -610.7 ps
     - 197.6 ps
   * - S1 PC through the L0 BTB compare and the next-PC adder back to the S1
       PC (594.1 ps in the L0 BTB, 939.1 ps in the BPU)
     - 1,048.7 ps
     - not changed
   * - S1 PC through the L0 BTB and the next-PC mux to the L1 BTB macro
       address (594.1 ps, 928.9 ps and 816.4 ps, each the worst of its unit)
     - at least 214.6 ps
     - not changed

The ITLB response arrived at the I-cache at 820.1 ps (physical address),
563.7 ps (hit) and 1,213.3 ps (fault), and the I-cache needed 2,371.2 ps more
from the physical address. Three changes, none of which adds a cycle, bring
this path and the AXI read path of the I-cache to a positive slack. After
them the worst path of the estimate starts at the fault field of the
response.

* The MSHRs compare every request address with the entries and with the
  other requests at once. The n-th new request of a cycle takes the n-th free
  entry, found from the free entries directly. Only single-bit terms pass
  from one request to the next, where the address compares and the search for
  a free entry used to be repeated in a chain of four requests.
* The ITLB counts the matching entries in C1 and keeps the count in a
  register. It forms the physical address in C2 from the entry read in C1
  before the hit is known, so the address reaches the I-cache at 560.3 ps
  and the hit at 409.0 ps. A response without a hit or with a fault carries
  no address, and the I-cache and the prefetcher read the address only with
  a hit and no fault.
* The second line of a block (line b) is requested only within the page of
  the first, so only the six line bits of the page offset are incremented.
  The full 42-bit increment had been mapped as a ripple chain of about
  1,000 ps behind the translated address.

With these changes ``make test-icache``, ``make test-icache_stream``,
``make formal-mshr``, ``make lint``, ``make elab`` and ten top-level tests
pass (``top_smoke``, ``top_perf``, ``top_perf_nouc``, ``top_uc_perf``,
``top_uc_redirect``, ``top_uc_redirect_l0off``, ``top_sv39``, ``top_sv48``,
``top_vm_walk`` and ``top_vm_fault``). Their latency and throughput figures
equal those given in the README. The rest of the suite was not run on them.

The redirect input of the back end is not on a failing path. In the full
design before these changes its worst paths had 256.9 ps (L1 BTB macro row
select) and 368.3 ps (``u_bpu.o_pc_hi``) of slack, as listed above. The
perceptron index, which the S1 prediction reaches through the history
update, was not timed alone. The I-cache needs 1,463.5 ps from
``i_uc_served`` to the MSHRs after the changes (1,838.8 ps before), so the
path from the micro-op cache lookup meets timing if the served flags arrive
before 1,121.5 ps. Their arrival is not known without a run of ``knp_uc``.

The full design was not synthesized to the end after these changes. Two
attempts were stopped when the machine ran out of memory, before mapping,
and a third, on the merged revision with every change above, was still in
the ABC mapping after 70 minutes when the results were collected. The S2
override path therefore remains the worst path known, and the slack after
the changes is not known.

Place and route
---------------

At 469,885 cells the design is far past what the flow can lay out in one run,
so ``make pnr`` lays out each of the twelve units alone at its full size. The
units are listed in ``PNR_UNITS`` in ``syn/syn.mk``, and ``make pnr-UNIT``
runs one of them. Every unit is read from the same file list, configuration
and SDC as ``make synth``, with ``KNP_UNIT`` naming the top module. A table
in ``syn/config.mk`` gives each unit its core utilization and placement
density. Work, results, reports and one log per unit are placed under
``$(BUILD)/pnr``, and ``PNR_CORES`` (2 by default) sets the threads of each
run.

Each unit goes through every step of the stock flow: synthesis, floorplan,
placement, clock tree synthesis, global and detailed routing and the final
report. ABC maps the units with the flow's speed script, which only the
whole design is too large for. ``syn/pnr_report.tcl`` then loads the final
database with the parasitics extracted from the routed wires and writes
``knp_pnr.rpt``. It gives the worst setup and hold slack at both corners
(WC at 0.63 V and 100 C, BC at 0.77 V and 25 C), the nets of two or more
pins that carry no wire, and the cell and macro counts. The paths behind each
slack are written next to it (``knp_pnr_setup_WC.rpt`` and the like).
``syn/pnr_figures`` reads that report and the router's violation report
(``5_route_drc.rpt``), whose count must agree with the router's own metric.
It prints the figures of the unit as ``FIGURE pnr`` lines and fails the unit
on a missing report, a line it does not parse, negative setup or hold slack
at either corner, a router DRC violation or an unrouted net. A flow step that
stops fails the unit as well. ``make pnr`` then runs ``make gate`` and
``make gate-top`` (Gate-level simulation below). It goes on through every
unit and both gate-level runs when one of them fails, and fails at the end
if any did.

Detailed routing stops after ten iterations (``DETAILED_ROUTE_END_ITERATION``)
instead of the flow's 64. A violation still open at that point fails the
unit. The limit bounds the run time, because each iteration takes minutes
even on a small unit. The layout of ``knp_regs`` in the results below had two
M1 spacing violations left after its third iteration and cleared them in its
fifth.

Unit constraints
~~~~~~~~~~~~~~~~

A unit's ports that are also ports of ``knp_ifu`` keep the budgets of the
table above. The APB port of ``knp_regs`` (``i_psel``, ``i_paddr``,
``o_prdata`` and the rest) is the top-level APB port under its unit names and
gets the link budget. Every other port faces another unit and has a maximum
delay of 40% (1,041.6 ps) and the usual minimum of 5% (130.2 ps). Each side
of a path between two units then gets 60% of the period, and a path that
crosses a unit without a flop gets the remaining 20% (520.8 ps). Such paths
exist by design: ``knp_align`` passes the FTQ pointer of its input block
straight to ``o_pred_rd_ptr``, and the decoder's ``o_grp_ready`` follows the
ready of the queue. An even split of 50% would leave them no time at all.
Unit ports whose names match a top-level pattern, such as ``i_redirect`` and
``i_csr`` on ``knp_ftq``, take the back-end budget even where another unit
drives them. Budgets are checked per unit
only, so a path that meets them on both sides can still fail once the units
are joined.

Layout results
~~~~~~~~~~~~~~

Each figure below is printed by ``make pnr-UNIT`` for the unit in its row.
Cells are standard cells without tap and filler cells. ``knp_regs`` was run
with ``PNR_CORES=1`` and ``knp_dec`` with ``PNR_CORES=2``. The same runs
print a setup slack at the fast corner of 966.0 ps for ``knp_regs`` and
309.4 ps for ``knp_dec``, and a hold slack at the slow corner of 30.3 ps and
23.4 ps.

``knp_regs`` and ``knp_dec`` have been laid out to the end, and both pass.
The router left 5,788 violations on ``knp_dec`` after its first pass, 1,291
after its third and none after its fifth, with each of the early passes
taking about ten minutes beside other runs on the machine. The whole run took
62 minutes. The worst setup path of ``knp_dec`` runs from ``i_flush`` to
``o_lane_valid`` without a flop, so it is timed against the 520.8 ps that
the port budgets leave to a path crossing a unit, and it meets them by
57.1 ps. Its worst hold path at the slow corner starts at the ``i_grp``
input.

``knp_align`` was started earlier beside ``knp_regs`` and had not finished
detailed routing when its results were collected. ``knp_uq`` was started
after ``knp_dec`` and was stopped when the results were collected, 18 minutes
in, while ABC was still mapping it. ``knp_ftq`` and ``knp_bpu`` have not
been started, because the units are laid out one at a time to leave memory
for other runs on the machine. The
units with RAM macros have not been started either, so macro placement has
not been tried. ``make pnr`` as a whole has therefore not been run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup slack, WC
     - Hold slack, BC
     - DRC violations
     - Unrouted nets
     - Result
     - Target
   * - ``knp_regs``
     - 5,007
     - 723.0 ps
     - 42.3 ps
     - 0
     - 0
     - Pass
     - ``make pnr-knp_regs``
   * - ``knp_dec``
     - 12,988
     - 57.1 ps
     - 50.6 ps
     - 0
     - 0
     - Pass
     - ``make pnr-knp_dec``

Gate-level simulation
---------------------

Netlists are simulated with the platform's cell models in Icarus Verilog,
where every flop and RAM word starts unknown, and with functional cell models
in Verilator, where they start at random values. The RAM macros have only LEF
and liberty views in the platform, so ``dv/gate/fakeram`` holds a behavioural
model of each macro that ``knp_ram_macro`` can select, with the pin names of
the macros.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Simulator
     - What runs
   * - ``make gate``
     - ``knp_regs``, synthesized by the target
     - Icarus
     - Reset from unknown state, every output known after reset, register
       reads and writes against the register map
   * - ``make gate-align``
     - ``knp_align``, synthesized by the target
     - Verilator
     - The aligner unit test (``test-align``) on the netlist
   * - ``make gate-top``
     - ``knp_ifu`` of a previous ``make synth``
     - Icarus, then Verilator
     - The RAM models, reset from unknown state with the inputs idle, then
       ``top_smoke`` through the top-level testbench

Cell and RAM models
~~~~~~~~~~~~~~~~~~~

Icarus uses the platform's RVT models (``verilog/stdcell``), whose flops are
UDP tables that keep X. Verilator 5.052 accepts these models as well when it
is run with ``--timing``, and the aligner unit test passes on them, but the
functional models below ran the same test in less than half the time.
Verilator therefore uses cell models that Yosys builds from the slow-corner
RVT liberty files (``read_liberty`` without ``-lib``, which turns each cell's
``function`` and ``ff`` groups into logic and flops). The clock-gate cells
have no function in the liberty and are left out, so a netlist that used one
would not build. The model file is written to ``$(BUILD)/gate`` on each
build and is never committed.

Every fakeram macro is one port with no write mask. Its liberty times
``rd_out`` from the rising clock only, so the model registers read data.
A read (``ce_in`` high, ``we_in`` low) loads ``rd_out`` from the addressed
word, and a write stores ``wd_in``. A word never written reads as X in
Icarus. An unknown ``ce_in``, ``we_in`` or address in a cycle that may
access the macro makes the read data unknown and, where a write may happen,
the addressed word or the whole array unknown.

Read data is valid only in the cycle after a read. The platform's own model
drives ``rd_out`` to X while ``ce_in`` is low, and the liberty says nothing
about it. The model here makes ``rd_out`` unknown in every cycle without a
read, after a write as well, where the platform's model returns the word
before the write. Unknown is X in Icarus and new random data in every such
cycle in Verilator, from a generator inside each model, so that the
testbench's own random sequence does not change. ``knp_ram_sp`` behaves the
same way in RTL simulation, in every test, and the flop arrays of
``knp_ram_tile`` return free data under ``FORMAL``, so the micro-op cache
proof (``make formal-uc``) covers it too.

The design therefore uses read data only in the cycle after its read. Where
a value is needed later, it is loaded into a register in that cycle or read
again. The table lists every RAM user. The flop counts are those added for
this rule.

.. list-table::
   :header-rows: 1

   * - Unit
     - Arrays
     - Use of read data
     - Added flops
   * - ``knp_icache``
     - Tags, data and predecode of each way
     - Hit compare, way select and block assembly in C2, the cycle after the
       C1 read. The block goes into the output register
     - 0
   * - ``knp_btb`` (L1)
     - One per way
     - Row registered in S2 after a lookup or training read
       (``s2_row_r``)
     - 0
   * - ``knp_ind``
     - One table
     - Tag compare in S1 into ``s2_hit_r`` and ``s2_target_r``, and the
       training row into ``row_r``
     - 0
   * - ``knp_perc``
     - 16 tables
     - Weights registered after the column select (``s2_weight_r``), and the
       updated training row into ``wr_row_r``
     - 0
   * - ``knp_uc``
     - Tags and data, one per set parity and way
     - Lookup in C2. The decision is kept in ``c2_result_r``, and a hit that
       waits in C2 for C3 reads its two rows again in every cycle of the
       wait, while fetch, the sweep and line writes are held off anyway
     - 0

Of these, only the micro-op cache had used read data after its cycle. Its
chain data select read the data arrays in every cycle that a hit waited in
C2, and under this model ``top_random``, ``top_uc_collide`` and
``top_copy40`` failed in the micro-op cache model until the re-read was
added. A register after the way select would have cost 3,696 flops (two
windows of 24 slots of 77 bits). The re-read costs none and changes neither
throughput nor the redirect latencies.

``test-fakeram`` (part of ``make test``, Verilator) and ``make
gate-fakeram`` (Icarus) run each of the nine macro models through
``knp_ram_macro`` with random reads and writes. They compare the read data
of the cycle after each read with a reference array and check every other
cycle: in Icarus the read data must be X, and in Verilator at most 1% of those
cycles may return the word read last. The Icarus run also checks that a
never-written word reads as X. The 64x28 macro is modelled and tested,
although the tiling of ``knp_ram_tile`` never selects it, because an array
of at most 28 bits and fewer than 128 words stays in flops.

Reset check
~~~~~~~~~~~

``dv/gate/tb_ifu_gate.sv`` runs the netlist in Icarus from unknown state. It
holds reset for six cycles and then runs 1,200 cycles (``+cycles=N``), past
the 1,024-cycle clear sweep of the predictor RAMs. The inputs are idle: no
redirect, commit, read data, walker response or APB transfer, the partners'
ready inputs high, machine mode and the boot address 0x8000_0000. From the
second cycle of reset it checks on every cycle that the control outputs are
known and, in reset, that no valid or ready is asserted. The control outputs
are the following.

.. list-table::
   :header-rows: 1

   * - Port
     - Also checked
   * - ``o_uop_valid``, ``o_uop_lane_valid``
     -
   * - ``o_commit_ready``
     -
   * - ``o_axi_arvalid``
     - Address, ID, length, size, burst and protection known while it is
       asserted
   * - ``o_axi_rready``
     -
   * - ``o_ptw_req_valid``
     - Request known while it is asserted
   * - ``o_apb_pready``, ``o_apb_pslverr``
     -

The run fails if no read request is issued after reset, because fetch would
then not have started. Icarus does not elaborate the packages, so the
testbench gives the port widths of ``knp_ifu`` itself, and the build fails
when one of them differs from the netlist.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` builds the top-level testbench (``dv/top/tb_top.sv``) with
``KNP_NETLIST`` defined, in which the netlist takes the place of the RTL. The
netlist keeps the port names of ``knp_ifu`` as flat vectors of the same
widths, and the testbench's packed structs connect to them directly. The
monitors that read signals inside the design (the perceptron model, the
direction source model and the micro-op cache model) are left out, so the
run checks at the ports only: the back-end model compares the delivered
micro-ops with the expansion of Spike's committed stream, and the AXI, walker
and APB models check their protocols. The run uses the program, trace and
options of ``top_smoke`` with the Makefile's seed. Verilator builds the
netlist with ``-O1``.

``make gate-top`` fails with a ``FAIL gate_top`` line when the netlist of
``make synth`` is missing (``GATE_TOP_NETLIST`` names another one), and
``make pnr`` runs it after ``make gate``, so ``make synth`` must have run
before.

Results
~~~~~~~

The table lists the runs made on the current revision.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
   * - ``make gate``
     - ``knp_regs``
     - ``PASS regs_gate``
   * - ``make test-fakeram``, ``make gate-fakeram``
     - none, RAM models only
     - ``PASS fakeram`` in Verilator and in Icarus
   * - ``make gate-align``
     - ``knp_align``
     - ``PASS align``, the unit test passes on the netlist
   * - ``make gate-top``
     - ``knp_ifu``
     - Not run. The synthesis of this revision had not written its netlist
       when the results were collected

The testbench of ``make gate-top`` was also built with ``KNP_NETLIST``
defined and the RTL in place of the netlist, and ``top_smoke`` passes in
that build, which shows that the testbench runs and passes without the
monitors that it leaves out.
