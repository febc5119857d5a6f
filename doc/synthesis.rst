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
two aligner changes described under worst paths. The design has not been
synthesized again since those changes.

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
design, and neither adds a cycle (the redirect to the first micro-op on an
I-cache hit stays at 7 cycles in ``make test-top_perf``). The aligner now
asserts ``o_blk_ready`` from its own held slot alone, so the ready of the
micro-op queue no longer runs through the decoder and the aligner into the
I-cache output stage. The group and held-block registers now load without
the flush, and only their valid bits wait for it, which takes the flush off
the wide load enable of ``u_align.o_grp``. The decoder's output register
loads on the queue's ready, which contains the flush, so its endpoint is
left to a fix in the queue. Paths that still fail belong to the predictor,
the FTQ, the I-cache and the queue. The usual fix is to register the S2
override squash before it is broadcast and to keep the flush out of the
ready outputs, but neither has been made or timed.

Place and route
---------------

At 469,885 cells the design is far past what the flow can lay out in one run,
so ``make pnr`` lays out each of the eleven units alone at its full size. The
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
stops fails the unit as well. ``make pnr`` goes on through every unit and the
gate-level check below when one of them fails, and fails at the end if any
did.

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

Each figure below is printed by ``make pnr-UNIT`` for the unit in its row,
which was run with ``PNR_CORES=1``. Cells are standard cells without tap and
filler cells. The same run prints a setup slack of 966.0 ps at the fast
corner and a hold slack of 30.3 ps at the slow corner.

Only ``knp_regs`` has been laid out to the end. The layout of ``knp_align``
was started beside it and had not finished detailed routing when the results
were collected, and the other nine units have not been started. Among them
is every unit with RAM macros, so macro placement has not been tried either.
``make pnr`` as a whole has therefore not been run.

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

Gate-level check
~~~~~~~~~~~~~~~~

``make gate`` synthesizes ``knp_regs`` with the same configuration and runs
the netlist in Icarus Verilog with the platform's RVT cell models. Every flop
starts unknown. The testbench holds reset for four cycles and from the first
cycle after it checks on every cycle that each output of the block is known.
It then reads ``ID``, ``CTRL``, ``THETA`` and an unmapped address, writes
``THETA`` and ``CTRL`` and reads them back, and compares the results and the
``o_ctrl`` and ``o_theta`` outputs with the register map. ``make gate``
prints ``PASS regs_gate`` on the netlist of the layout above. Only this unit
is run at gate level, and no top-level test has been run on a netlist.
