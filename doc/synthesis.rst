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
paths. A run of ``make synth`` on the revision with the registered squash was
still in the ABC mapping after 58 minutes, on a machine shared with other
synthesis runs, and did not finish in the time available. The figures of
that revision are therefore not known.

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
