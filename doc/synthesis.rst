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
``knp_synth_timing.rpt`` with the totals and the worst path to each of the
200 worst endpoints, and ``knp_synth_paths.rpt`` with the ten worst paths in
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

``make synth`` prints each figure as a ``FIGURE synth`` line, followed by
the worst failing paths with their slack and logic depth (every cell on the
path, buffers included).

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Target
   * - Worst setup slack, slow corner
     - not measured
     - 0 ps
     - ``make synth``
   * - Total negative slack, slow corner
     - not measured
     - 0 ps
     - ``make synth``
   * - Standard cells, macros, area
     - not measured
     -
     - ``make synth``

No full-size run has completed at this revision. Yosys reaches ABC mapping of
the flattened netlist after about 8 minutes, and ABC had not finished after
more than 60 CPU minutes with the flow's speed script, nor after more than
30 CPU minutes with its area script (``ABC_AREA=1``), on a shared machine.
Running ABC on each large module (``SYNTH_HIERARCHICAL=1``) is the next step.

Worst paths
-----------

No path has been measured on the full design. One path was removed by
reading the design. The ready of the micro-op queue ran combinationally
through the decoder and the aligner into the I-cache output stage, its C2
block decision and its MSHR requests. The aligner now asserts
``o_blk_ready`` from its own held slot alone, so that chain ends in the
aligner's registers and costs no cycle (the redirect to the first micro-op
on an I-cache hit stays at 7 cycles in ``make test-top_perf``).

The paths named as risks by the architecture remain to be timed: the S1
next-PC loop through the L0 BTB compare, the redirect input through the
next-PC mux to the RAM addresses, the MSHR release on the AXI R inputs of the
same cycle, the 16-in 8-out queue and the I-cache tag compare behind the
macro read.
