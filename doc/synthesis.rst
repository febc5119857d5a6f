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
``knp_ram_macro``). The whole design keeps its module hierarchy
(``SYNTH_HIERARCHICAL``), and ABC maps one module at a time to the RVT cells
at the slow corner (WC, 0.63 V, 100 C) with the flow's speed script, because
the flattened design ran out of memory in ABC. The netlist is still timed as
a whole. A unit synthesized alone with ``SYN_TOP`` is flattened, except the
micro-op cache, which keeps its hierarchy as the whole design does because
it did not map flat within 85 minutes. ``syn/timing.tcl`` then loads the
netlist into OpenROAD, reads the SDC and writes ``knp_synth_timing.rpt``
with the totals, the worst path to each of the 200 worst endpoints and the
worst endpoint of each unit, and ``knp_synth_paths.rpt`` with the ten worst
paths in full. ``syn/figures`` reads the first report and prints the figures. It
fails when a field is missing or a line does not parse, and when the worst
setup slack is negative.

Every array of 4,096 bits or more that is read through one port sits behind
``knp_ram_sp`` and is tiled onto the platform's fakeram macros (one port, no
write mask). Smaller arrays become flops. Two flop arrays are larger than
4,096 bits: the L0 BTB, whose 64 entries are compared at once, and the
micro-op queue, which takes 16 writes and 8 reads a cycle. No single-port
macro can serve either, so ``SYNTH_MEMORY_MAX_BITS`` is raised to 12,288 bits
for them.

The FTQ keeps the fields that only commit reads, and the starts that fetch
and the prefetcher read, in ``knp_rf_1r1w`` files of 32 words, one read and
one write port each (Fetch target queue, Commit-side files and Fetch and
prefetch files). Under ``SYNTHESIS`` each file is a row of
``fakeregfile_32x46`` macros with the write mask tied high, whose LEF and
liberty are added to the flow beside the fakerams.

Constraints
-----------

One clock, ``core_clock`` on ``i_clk``, has a period of 2,604 ps (384 MHz).
Its setup uncertainty is 50 ps, made of 25 ps of cycle jitter (about 1% of
the period) and 25 ps of skew for the clock tree that a synthesis netlist
does not yet have. After clock tree synthesis the skew is propagated, and
the same 25 ps then stands for on-chip variation, which the flow does not
derate. The hold uncertainty is the 25 ps skew margin alone, because a hold
check launches and captures on the same edge and sees no jitter.

Every input other than the clock is driven by the platform's
``BUFx2_ASAP7_75t_R`` with a 20 ps edge at its input, the edge of a lightly
loaded flop output at the slow corner. Every output drives 2.5 fF, the data
inputs of four ``DFFHQNx1`` flops at the 0.62 fF of the fast-corner
liberty (0.52 fF at the slow corner). The wire beyond the port is covered by
the port budgets below.

Every port other than the clock has its own maximum and minimum delay. The
maximum is a fraction of the period.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum
     - Minimum
     - Reason
   * - ``i_redirect*``, ``i_commit*``, ``i_csr``, ``i_uop_ready``,
       ``i_boot_addr``
     - 30% input
     - 30 ps input
     - Back-end budget of the architecture. The boot address is static but
       enters the next-PC mux beside the redirect target
   * - ``o_uop*``, ``o_commit_ready``
     - 30% output
     - -25 ps output
     - Back-end budget of the architecture
   * - ``i_axi_*``, ``i_ptw_*``, ``i_apb_*``, ``i_rst_n``
     - 20% input
     - 30 ps input
     - The partner registers its side of the link, and the reset comes from a
       synchronizer flop
   * - ``o_axi_*``, ``o_ptw_*``, ``o_apb_*``
     - 20% output
     - -25 ps output
     - The partner registers its side of the link

Every partner registers its side of the link. An input therefore changes no
earlier than the shortest clock-to-output of the partner flop, 32 ps for
``DFFHQNx1`` at the fast corner with its smallest load, and the wire is
taken as zero. An output must hold only until the hold time of the partner
flop has passed, so its minimum delay is the wire, taken as zero, less that
hold time, which is 24.1 ps for ``DFFHQNx1`` at the slow corner with a
falling 20 ps data edge and a 40 ps clock edge. One SDC serves both corners,
so each figure is taken at the corner where it is the harder one.

Timing exceptions
-----------------

The post-synthesis report adds a false path from ``i_rst_n``. Before
placement the reset is a single unbuffered net that reaches every control
flop, so its delay is meaningless until the placed design buffers it. The
reset paths are timed by the placed design.

The SDC has two exceptions of its own, for the unit layouts. The outputs in
the table are a flop that resets to zero, ANDed with ``i_rst_n``
so that they are low in the first cycle of a reset. The unit that takes one
of them is reset by the same ``i_rst_n`` in that cycle, and when the reset
ends the flop is already low, so an edge of ``i_rst_n`` never passes the gate
into a flop that is out of reset. The path from ``i_rst_n`` to these outputs
is false. The reset arrives at 20% of the period, and the predecode redirect
must leave the aligner about 150 ps after the clock. The list is kept in
``syn/budgets``, which writes it into the budget table for the SDC, because
the derivation of the budgets must pass over these outputs too. Every other
output formed with ``i_rst_n`` keeps its reset path timed, among them the
ready outputs and ``o_fetch_open`` of the micro-op cache, which rise when
the reset ends. ``o_served_past`` of the micro-op cache
(``i_rst_n ? served_r : '0``, with ``served_r`` reset to zero) is on the
list by the same reasoning as the valid outputs. Its budget is no earlier
than the arrival of the reset through its gate (Unit constraints).

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
   * - ``knp_align``
     - ``o_grp_valid``, ``o_pd_redirect_valid``
   * - ``knp_icache``
     - ``o_blk_valid``, ``o_miss``
   * - ``knp_uc``
     - ``o_valid``, ``o_redirect_valid``, ``o_miss``, ``o_served_past``

The second exception covers monitor outputs, which testbenches read and
``knp_ifu`` leaves open. No path of the joined design ends at them, and
their budget rows give the whole cycle, which would time a path from a late
input through the unit against a full period. Every path to them is false.
The layout of ``knp_perc`` failed on them by up to 61.9 ps (``i_train`` to
``o_mon_train_valid``, ``i_s0_pc`` to ``o_mon_read_idx``) before the
exception.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
   * - ``knp_perc``
     - ``o_mon_*``
   * - ``knp_uc``
     - ``o_line_wr_valid``, ``o_line_wr``

Results
-------

``make synth`` prints each figure as a ``FIGURE synth`` line, then the worst
endpoint of each unit, the failing endpoints grouped by the units that their
worst path passes, and the worst failing paths with their slack and logic
depth (every cell on the path, buffers included). The figures below were
printed by ``make synth`` with the settings of ``syn/config.mk`` in
seventeen runs, each beside other jobs on an 8-core machine. The
seventeenth run is of this revision, and no endpoint fails. The micro-op
cache forms its C3 counts from prefix sums of the tag end flags at every end
offset, so the prediction only selects a count (``doc/uc.rst``), and the
I-cache, the aligner, the decoder and the micro-op cache compare pointers
against the FTQ's registered squash and take the back-end redirect from the
flush's ``all`` bit (``doc/ftq.rst``). Every flop input of the micro-op
cache, the C3 counts among them, has 450.1 ps or more left, and every one
of the I-cache, its wait queue among them, 170.3 ps or more (Worst paths).
The run also
holds the reset qualification of unit control outputs (Gate-level
simulation, Reset check). The sixteenth run is of the revision before this
one, whose RTL differs from the thirteenth run's only in the training step
of ``knp_perc`` (Hashed perceptron, Training). It fails on 71 endpoints in
two chains that do not pass ``knp_perc``:
``u_btb > u_bpu > u_uc`` (-73.5 ps, 9 endpoints, logic depth 54, from the
L1 BTB PC register to the micro-op cache's C3 counts) and
``top > u_ftq > u_icache`` (-55.1 ps, 62 endpoints, from ``i_redirect`` into
the I-cache wait queue, logic depth 42). The RTL of every unit on those
chains is unchanged, and the Yosys input of ``knp_uc_build`` differs from
the thirteenth run's only in the numbers of generated names, which shift
with the cells that the perceptron change adds earlier in the run. The
mapping of the unchanged units moved with them (``knp_uc_build`` 42,629
cells before and 41,909 now, ``knp_icache_queue`` 27,507 and 27,669), and
their paths with it. The fourteenth and fifteenth runs are of the revision
before the sixteenth run's, run again, the fifteenth on the machine of the sixteenth run, and
both give the thirteenth run's figures again (5.3 ps, 0 failing endpoints,
691,893 cells; the fifteenth took 42 minutes and 1.8 GB). The thirteenth
run is of that revision, the first with the present SDC (clock uncertainty,
driving cell, input transition and load on the ports, Constraints), and it
adds to the RTL of the twelfth run the fault of a page straddler's second
access across bit 47, the retry list shortened on a flush, the first block
after a flush ahead of fill writes, the follower rule of the hold register,
the direct-jump override at a micro-op cache hit and the perceptron column
offset. Its worst path runs from ``i_redirect`` through the FTQ's flush
decode and the I-cache's retry-list trim into the wait queue (logic depth
33, 5.3 ps with the 50 ps uncertainty). The same SDC applied to the netlist of
the twelfth run gives 2.5 ps. The twelfth run is of the
revision that takes the decoder's lane valids off the flush and forms the
perceptron direction in S2 (``doc/perc.rst``), whose RTL is that of this
revision. The eleventh run is of
the revision with the budget table derived from the tenth run, the
compressed parcels decoded beside the 32-bit decode (``doc/dec.rst``) and
the perceptron's training ready taken from its registers alone
(``doc/perc.rst``). The tenth run is of the
revision that joins the changes of the eighth and ninth runs and adds the
aligner's block ends prepared for each end offset and chosen late by the
prediction (``doc/align.rst``). The eighth and ninth
runs are of two revisions that each hold one change on top of the seventh,
and this text describes both changes joined. The ninth run is of the
revision with the shorter restart history read and the FTQ and the BPU split
into submodules (Back-end redirect into the perceptron), and the eighth run
of the revision in which the micro-op cache hit and the FTQ fetch valid were
taken off the I-cache wait queue, the ITLB request and the array enables.
The seventh run is of the revision before both changes, with the trim of
started blocks, training that never holds commit, the bimodal hint as a
perceptron input and the FTQ history rings and start files. The sixth run is
of the revision before those changes. The fifth run is of the
revision with the S3 override off the fetch offer, the S2 rewrite that the
micro-op cache takes without the restart, the FTQ register files, the split
I-cache, the registered line write of the micro-op cache and the queue flush
from the redirect port. The fourth run is of the revision with the S3
override off the fetch offer alone. The third run is of the revision before
both, the second of the revision before the registered hit operands and the
line register of the micro-op cache (Units alone), and the first of the
revision before those changes, the queue flush change and the first
micro-op cache timing changes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Seventeenth run
     - Sixteenth run
     - Thirteenth run
     - Twelfth run
     - Eleventh run
     - Tenth run
     - Ninth run
     - Eighth run
     - Seventh run
     - Sixth run
     - Fifth run
     - Fourth run
     - Third run
     - Second run
     - First run
     - Limit
     - Target
   * - Worst setup slack, slow corner
     - 109.0 ps
     - -73.5 ps
     - 5.3 ps
     - 52.5 ps
     - 67.7 ps
     - 59.2 ps
     - -291.2 ps
     - -128.8 ps
     - -358.6 ps
     - -156.7 ps
     - -424.0 ps
     - -312.7 ps
     - -566.7 ps
     - -1,099.2 ps
     - -2,123.8 ps
     - 0 ps
     - ``make synth``
   * - Total negative slack, slow corner
     - 0.0 ps
     - -2,614.5 ps
     - 0.0 ps
     - 0.0 ps
     - 0.0 ps
     - 0.0 ps
     - -147,865.7 ps
     - -1,923.7 ps
     - -245,033.0 ps
     - -66,213.5 ps
     - -446,248.1 ps
     - -129,193.6 ps
     - -826,964.9 ps
     - -5,886,669.0 ps
     - -18,682,480.0 ps
     - 0 ps
     - ``make synth``
   * - Failing endpoints
     - 0
     - 71
     - 0
     - 0
     - 0
     - 0
     - 2,134
     - 25
     - 2,787
     - 2,065
     - 3,159
     - 1,099
     - 6,071
     - not counted
     - not counted
     - 0
     - ``make synth``
   * - Standard cells
     - 681,704
     - 692,030
     - 691,893
     - 670,861
     - 663,516
     - 665,895
     - 660,737
     - 643,767
     - 644,505
     - 666,454
     - 660,454
     - 698,146
     - 698,751
     - 692,396
     - 695,660
     -
     - ``make synth``
   * - Flops
     - 75,889
     - 75,888
     - 75,888
     - 75,274
     - 75,278
     - 75,278
     - 75,173
     - 75,118
     - 75,109
     - 77,726
     - 77,505
     - 83,263
     - 83,263
     - 81,554
     - 81,521
     -
     - ``make synth``
   * - Macros
     - 360
     - 360
     - 360
     - 360
     - 360
     - 360
     - 360
     - 360
     - 360
     - 356
     - 356
     - 345
     - 345
     - 345
     - 345
     -
     - ``make synth``
   * - Macro bits
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,018,880
     - 2,012,992
     - 2,012,992
     - 1,996,800
     - 1,996,800
     - 1,996,800
     - 1,996,800
     -
     - ``make synth``
   * - Area, cells and macros
     - 175,960.1 um2
     - 175,557.6 um2
     - 175,692.6 um2
     - 173,286.5 um2
     - 173,042.8 um2
     - 173,347.8 um2
     - 173,132.5 um2
     - 171,526.0 um2
     - 170,866.8 um2
     - 173,021.6 um2
     - 172,329.3 um2
     - 176,016.5 um2
     - 176,740.1 um2
     - 174,665.3 um2
     - 174,752.7 um2
     -
     - ``make synth``
   * - Wall time and peak memory
     - 38 minutes, 2.1 GB
     - 42 minutes, 2.1 GB
     - 61 minutes, 2.1 GB
     - 34 minutes, 2.0 GB
     - 33 minutes, 2.0 GB
     - 31 minutes, 2.0 GB
     - 42 minutes, 2.0 GB
     - 39 minutes, 2.0 GB
     - 47 minutes, 2.0 GB
     - 43 minutes, 2.0 GB
     - 35 minutes, 2.0 GB
     - 44 minutes, 2.1 GB
     - 66 minutes, 2.1 GB
     - 73 minutes, 3.3 GB
     - 60 minutes, 3.3 GB
     - 2 hours, 20 GB
     - ``make synth``

The peak memory of each run is the largest that the flow printed for
its steps (in the third run Yosys 1.6 GB, the database step 2.1 GB), which leaves out the ABC
processes that Yosys starts.

Yosys spends about 15 minutes before ABC, and ABC then maps each module in
turn, the L0 BTB and the micro-op cache state taking longest. An older
revision, before the registered override squash, the banked queue, the
micro-op cache restructuring and the macro tags, gave -962.6 ps and 469,885
cells in a flat run with the area script.

Worst paths
-----------

In the seventeenth run no endpoint fails. Its worst paths (109.0 ps, logic
depth 44) start at the micro-op cache's C3 pointer register
(``u_uc.c3_ptr_r``), pass the trim compare and the lane valids of the C3
group, the queue's room check and its ready, and end at the chip enables of
the micro-op cache's data macros through the C2 stall. The worst flop input
of each unit and the start of its path are listed below. The rows take flop
inputs only, so the macro enables of the worst paths are not among them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
     - Start point
     - End point
   * - ``u_uq``
     - 153.4 ps
     - ``u_uc/c3_count0_r[0]``
     - ``u_uq/out_start_r[143]``
   * - ``u_icache``
     - 170.3 ps
     - ``u_btb.u_l1/o_l1_pc[36]``
     - ``u_icache/u_pf/reach_r[3]``
   * - ``u_ftq``
     - 254.0 ps
     - ``u_btb.u_l1/o_l1_pc[36]``
     - ``u_ftq/u_ckpt/u_phist/ring_r[13]``
   * - ``u_itlb``
     - 255.5 ps
     - ``u_btb.u_l1/o_l1_pc[36]``
     - ``u_itlb/c2_multi_r``
   * - ``u_perc``
     - 318.6 ps
     - ``i_redirect[157]``
     - ``u_perc/o_s1_idx[122]``
   * - ``u_ind``
     - 328.5 ps
     - ``u_btb.u_l1/o_l1_pc[36]``
     - ``u_ind.u_ras/entry_r[1055]``
   * - ``u_regs``
     - 440.4 ps
     - ``u_btb.u_l1/o_l1_pc[36]``
     - ``u_regs/inc_r[9][0]``
   * - ``u_bpu``
     - 442.0 ps
     - ``i_redirect[156]``
     - ``u_bpu/o_wr_ghist[1]``
   * - ``u_uc``
     - 450.1 ps
     - ``u_uc/c3_ptr_r[5]``
     - ``u_uc/u_build/ok_r[11]``
   * - ``u_btb``
     - 472.8 ps
     - ``u_btb.u_l1/o_l1_pc[36]``
     - L1 macro row select register
   * - ``u_dec``
     - 781.5 ps
     - ``u_ftq/u_override.o_trim[51]``
     - ``u_dec/o_uop[312]``
   * - ``u_align``
     - 880.3 ps
     - ``i_redirect_valid``
     - ``u_align/grp_r[271]``

In the twelfth run no endpoint fails. Its worst path runs from the C3
pointer register of the micro-op cache (``u_uc.c3_ptr_r``) to the end
register of the queue (``u_uq.end_r``) with 52.5 ps.

In the eleventh run no endpoint fails either. Its worst paths start at the
L1 BTB's registered PC (``u_btb.u_l1.o_l1_pc[36]``), pass 39 cells and end
at the write enables of the 16 perceptron macros (67.7 ps) and at the write
data of the L1 BTB macros (71.6 ps).

In the tenth run no endpoint fails, so no path between units exceeds the
period on the hierarchical netlist. The worst endpoint of each unit is
listed below, with the start of its path. The eighth run met the groups
through the I-cache that fail in the ninth, the ninth met the redirect
group into the perceptron that fails in the eighth, and the tenth, which
joins both changes, meets both. The
spread of the mapping between runs (about 200 ps on the same paths, see the
ninth run) is larger than the margin of 59.2 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst endpoint
     - Start point
     - Slack
   * - ``u_icache``
     - ``u_pf.reach_r[2]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 59.2 ps
   * - ``u_uc``
     - ``c3_count1_r[2]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 92.8 ps
   * - ``u_itlb``
     - ``c2_leaf_r[14]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 104.9 ps
   * - ``u_uq``
     - ``head_out_r[5]``
     - ``u_uc.c3_data_r[1619]``
     - 212.7 ps
   * - ``u_ftq``
     - ``u_ckpt.u_ghist.last_pos_r[0]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 265.6 ps
   * - ``u_perc``
     - ``o_s1_idx[121]``
     - ``i_redirect[156]``
     - 329.8 ps
   * - ``u_ind``
     - ``u_ras.entry_r[1102]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 402.4 ps
   * - ``u_btb``
     - ``u_l1.g_way[0].u_ram.u_tile.g_macros.row_sel_r[0]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 404.3 ps
   * - ``u_dec``
     - ``o_uop[308]``
     - ``u_ftq.u_override.o_trim[53]``
     - 424.2 ps
   * - ``u_regs``
     - ``inc_r[9][0]``
     - ``u_btb.u_l1.o_l1_pc[36]``
     - 443.7 ps
   * - ``u_align``
     - ``grp_r[305]``
     - ``i_redirect[156]``
     - 463.5 ps
   * - ``u_bpu``
     - ``o_wr_ghist[124]``
     - ``i_redirect[156]``
     - 491.7 ps

In the ninth run 2,134 endpoints fail, in three groups. The redirect group
into the perceptron is gone, and every row address of the perceptron has
171.7 ps or more, the worst now on the S3 override into the next-PC mux.
The two groups of the micro-op cache through the queue start at the
register of its C3 override (``u_uc.c3_ptr_r``) and pass neither the FTQ
nor the BPU, whose source is the only one that changed. Their modules were
mapped differently all the same. ``report_checks`` from ``u_uc.c3_ptr_r``
to ``u_icache.u_pf.reach_r[3]`` gives -82.4 ps on the seventh run's
database and -273.1 ps on the ninth, with other cells in the prefetcher
and 97 ps more in the micro-op cache and the queue. The same start into
``u_itlb.c2_multi_r`` gives -250.7 ps and -227.6 ps, and those endpoints
were counted in the second group of the seventh run behind a worse path
from the L1 BTB. The spread of the mapping between runs is therefore about
200 ps on these paths.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing endpoints
     - Worst slack
     - Worst path
   * - ``u_btb``, ``u_bpu``, ``u_uc``, ``u_icache``
     - 2,066
     - -291.2 ps
     - The L1 BTB's registered PC through the BPU's S2 prediction into the
       micro-op cache hit decision and the I-cache wait queue
       (``u_icache.u_queue.queue_r``)
   * - ``u_uc``, ``u_uq``, ``u_uc``, ``u_icache``
     - 12
     - -273.1 ps
     - The micro-op cache's C3 override through the queue and back through
       the micro-op cache into the prefetcher (``u_icache.u_pf.reach_r``)
   * - ``u_uc``, ``u_uq``, ``u_uc``, ``u_icache``, ``u_itlb``
     - 56
     - -227.6 ps
     - The same start through the I-cache request into the ITLB C2
       registers (``u_itlb.c2_multi_r``)

In the eighth run 25 endpoints fail, in one group. The three groups of the
seventh run that ended in the I-cache and the ITLB no longer fail, and the
worst endpoints of ``u_icache`` and ``u_itlb`` have 108.7 ps and 165.6 ps of
slack, both now on paths from ``i_redirect`` or the L1 BTB that do not cross
the micro-op cache hit. The remaining group has the same RTL as in the seventh
run, but its worst path is 50.6 ps slower. On the endpoint that is worst in
the eighth run, the same path of the seventh run's netlist arrives at
2,632.2 ps and the eighth run's at 2,682.8 ps, and the difference lies in
the mapping of ``u_ftq`` (the buffer trees of the redirect and the history
select). Why that mapping moved was not analysed.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing endpoints
     - Worst slack
     - Worst path
   * - port, ``u_ftq``, ``u_bpu``, ``u_perc``
     - 25
     - -128.8 ps
     - ``i_redirect`` through the FTQ's history select and the BPU into the
       row address of perceptron tables 13 to 15 and one bit of table 2 (the
       ``addr_in`` pins of their macros)

In the seventh run 2,787 endpoints fail, in four groups. A run of the
revision with the trim of started blocks alone gave -212.9 ps and
-59,960.9 ps in total, with the first group at 320 endpoints and -212.9 ps,
the second at 47 endpoints and -187.8 ps (from the back-end redirect, as in
the sixth run), the redirect into the I-cache at 5 and -57.9 ps and the C3
override group at 1,600 and -3.7 ps. The changes that followed it lengthened
the BPU's S2 prediction (from 612 ps to 672 ps on the worst path) and the
micro-op cache hit decision (from 380 ps to 425 ps), and the I-cache part of
the path takes about 1,200 ps in both runs.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing endpoints
     - Worst slack
     - Worst path
   * - ``u_btb``, ``u_bpu``, ``u_uc``, ``u_icache``
     - 2,677
     - -358.6 ps
     - The L1 BTB's registered PC through the BPU's S2 prediction, which the
       micro-op cache takes for the block in its C2, into the hit decision
       and the I-cache wait queue (``u_icache.u_queue.queue_r``)
   * - ``u_btb``, ``u_bpu``, ``u_uc``, ``u_icache``, ``u_itlb``
     - 85
     - -281.8 ps
     - The same path through the I-cache request into the ITLB C2 registers
       (``u_itlb.c2_multi_r``)
   * - port, ``u_ftq``, ``u_bpu``, ``u_perc``
     - 24
     - -78.2 ps
     - ``i_redirect`` through the FTQ and the BPU into the row addresses of
       perceptron tables 13 to 15 (Back-end redirect into the perceptron)
   * - ``u_uc``, ``u_uq``, ``u_uc``, ``u_icache``
     - 1
     - -72.9 ps
     - From the micro-op cache through the queue and back through the
       micro-op cache into the I-cache (not listed by the run)

In the sixth run 2,065 endpoints fail, in four groups.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing endpoints
     - Worst slack
     - Worst path
   * - port, ``u_ftq``, ``u_uc``, ``u_icache``, ``u_itlb``
     - 51
     - -156.7 ps
     - ``i_redirect`` through the FTQ into the micro-op cache's fetch
       handshake and the I-cache request, ending in the ITLB C2 registers
       (``u_itlb.c2_multi_r``)
   * - ``u_btb``, ``u_bpu``, ``u_uc``, ``u_icache``
     - 320
     - -124.3 ps
     - The L1 BTB's registered PC through the BPU's S2 prediction, which the
       micro-op cache takes for the block in its C2, into the hit decision
       and the I-cache wait queue (``u_icache.u_queue.queue_r``)
   * - port, ``u_ftq``, ``u_uc``, ``u_icache``
     - 14
     - -70.5 ps
     - ``i_redirect`` through the FTQ and the micro-op cache into the
       I-cache's own registers
   * - ``u_uc``, ``u_ftq``, ``u_bpu``, ``u_btb``
     - 1,680
     - -16.1 ps
     - The micro-op cache's C3 override (``u_uc.c3_ptr_r``) through the FTQ's
       predecode restart and the BPU's next-PC mux into the row select of the
       L1 BTB macros

In the fifth run 3,159 endpoints fail, in four groups. None of them starts
at the perceptron any more, and the micro-op cache line write and the
queue's output head meet timing (121.6 ps and 431.5 ps of slack at their
worst endpoints). Every group starts at the back-end redirect port, which
the SDC places at 781.2 ps.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing endpoints
     - Worst slack
     - Worst path
   * - port, ``u_ftq``, ``u_uc``, ``u_icache``
     - 3,012
     - -424.0 ps
     - ``i_redirect`` (the FTQ index) through the FTQ's flush pointer, which
       leaves the FTQ at 1,325.9 ps, into the flush compare of the micro-op
       cache's C2 block and its served flags (1,853.4 ps), and on through
       the I-cache miss decision and the MSHR match into the wait queue
       (``u_icache.u_queue.queue_r``)
   * - port, ``u_ftq``, ``u_bpu``, ``u_ftq``, ``u_icache``, ``u_itlb``
     - 118
     - -337.1 ps
     - ``i_redirect_valid`` through the FTQ restart into the BPU, whose S1
       write gates the FTQ's fetch bypass, and on through the I-cache request
       into the ITLB C2 registers (``u_itlb.c2_multi_r``)
   * - port, ``u_ftq``, ``u_bpu``, ``u_ftq``, ``u_icache``
     - 28
     - -214.4 ps
     - The same path into the I-cache's own registers
   * - port, ``u_ftq``, ``u_btb``, ``u_ftq``, port
     - 1
     - -68.2 ps
     - ``i_redirect`` through the FTQ and the BTB and back through the FTQ
       to an output port of ``knp_ifu``

Two changes followed from these paths, and the sixth run includes them. The micro-op cache shows a hit of its C2 block as served whether
or not a flush hits the block, because the I-cache drops a flushed block
whatever the flag says, so the flush pointer no longer reaches the served
flags. The BPU gives the FTQ the S1 block for the fetch bypass without the
restart (``o_wr_fetch_valid``), because the FTQ withholds its fetch offer in
a restart cycle from its own restart term, so the restart no longer runs
through the BPU into the fetch offer.

In the fourth run 1,099 endpoints failed, in five groups: the back-end
redirect through the FTQ restart into the BPU's S2 rewrite and the micro-op
cache C3 counts (20 endpoints, -312.7 ps), the I-cache wait queue (962,
-280.8 ps) and the ITLB C2 registers (80, -273.0 ps), the micro-op cache
line write alone (36, -267.9 ps), and the redirect through the FTQ and BTB
back to an output port (1, -68.3 ps). The S2 rewrite has since been given to
the micro-op cache without the restart (``o_s2_fetch_valid``).

In the third run 6,071 endpoints fail, in six groups by the units that
their worst path passes (``chain`` lines of ``make synth``). The arrival
times are those of the worst path of each group, at the point where it
enters each unit.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing endpoints
     - Worst slack
     - Worst path
   * - ``u_perc``, ``u_bpu``, ``u_uc``, ``u_icache``
     - 5,714
     - -566.7 ps
     - S3 direction register (``u_perc.o_mon_pred``) to the I-cache wait
       queue (``u_icache.queue_r``, now ``u_icache.u_queue.queue_r``). The
       BPU is reached at 911.5 ps, the
       micro-op cache at 1,674.0 ps and the I-cache at 1,981.7 ps
   * - ``u_perc``, ``u_bpu``, ``u_uc``, ``u_icache``, ``u_itlb``
     - 149
     - -501.3 ps
     - The same start to the ITLB C2 registers (``u_itlb.c2_multi_r``),
       which the I-cache request reaches at 2,430.8 ps
   * - port, ``u_ftq``, ``u_uc``
     - 36
     - -318.1 ps
     - ``i_redirect_valid`` (781.2 ps, the back-end budget) through the FTQ
       flush (820.4 ps) into the micro-op cache builder (1,314.3 ps) and the
       request pins of the way-7 arrays
   * - ``u_perc``, ``u_bpu``, ``u_uc``
     - 18
     - -288.3 ps
     - S3 direction register to the micro-op cache C3 counts
       (``u_uc.c3_count1_r``)
   * - port, ``u_ftq``, ``u_bpu``, ``u_ftq``, ``u_uq``
     - 4
     - -57.3 ps
     - ``i_redirect_valid`` to the queue's output head (``u_uq.head_out_r``)
       through the FTQ, the BPU and the FTQ again, reaching the queue at
       1,771.4 ps
   * - ``u_perc``, ``u_bpu``, ``u_ftq``, ``u_uc``
     - 150
     - -18.4 ps
     - S3 direction register through the FTQ fetch offer to the request pins
       of the micro-op cache arrays

The two groups that start at ``i_redirect_valid`` were changed after the
third run, and the fifth run shows both meeting timing. The
micro-op cache builder now decides each line write one cycle ahead and
registers the decision with the chosen ways, so the flush reaches only that
register and the array pins start at flops (Micro-op cache, Write timing).
The queue takes the redirect valid from the port of ``knp_ifu``, and the
FTQ forms the final pointer that the queue reads from the S3 valid before
the restart gate (``o_s3_full``), so the redirect no longer reaches the
queue's output head through the FTQ and the BPU.

Every group but the two that start at ``i_redirect_valid`` begins at the
S3 direction of the perceptron. The path leaves the perceptron's sum
compare at 852 ps and takes 763 ps in the BPU to decide the S3 override,
which cancels the S2 block in the same cycle. It leaves the BPU at
``o_s2_valid`` and enters the micro-op cache, whose lookup of the block and
served flags then reach the I-cache, which places the block in its wait
queue when the micro-op cache does not serve it. After these runs the S3
override was taken off the S2 valid, the S1 write and the fetch offer, and
the blocks that fetch takes in the override cycle are dropped a cycle later
with the registered squash (Fetch target queue, Overrides and redirects).
The whole design has not been synthesized again since. The worst endpoint
of each unit is listed below as ``make synth`` prints it, for the three
runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Third run
     - Start point
     - End point
     - Second run
     - First run
   * - ``knp_icache``
     - -566.7 ps
     - ``u_perc.o_mon_pred``
     - ``u_icache.queue_r``
     - -1,099.2 ps
     - -2,070.2 ps
   * - ``knp_itlb``
     - -501.3 ps
     - ``u_perc.o_mon_pred``
     - ``u_itlb.c2_multi_r``
     - -1,058.5 ps
     - -2,123.8 ps
   * - ``knp_uc``
     - -288.3 ps
     - ``u_perc.o_mon_pred``
     - ``u_uc.c3_count1_r``
     - -478.7 ps
     - -1,729.6 ps
   * - ``knp_uq``
     - -57.3 ps
     - ``i_redirect_valid``
     - ``u_uq.head_out_r``
     - -68.4 ps
     - -302.6 ps
   * - ``knp_regs``
     - 66.0 ps
     - ``u_perc.o_mon_pred``
     - ``u_regs.inc_r`` (event counter increments)
     - -466.6 ps
     - -1,567.5 ps
   * - ``knp_ftq``
     - 235.4 ps
     - ``u_perc.o_mon_pred``
     - ``u_ftq.pf_ptr_r``
     - -320.2 ps
     - -1,478.2 ps
   * - ``knp_bpu``
     - 367.8 ps
     - ``i_redirect``
     - ``u_bpu.o_ras_restore_addr``
     - 357.2 ps
     - 346.2 ps
   * - ``knp_perc``
     - 391.5 ps
     - ``u_perc.o_mon_pred``
     - ``u_perc.o_s1_idx``
     - 345.7 ps
     - 345.7 ps
   * - ``knp_btb``
     - 430.2 ps
     - ``u_perc.o_mon_pred``
     - L1 BTB macro row select
     - 402.5 ps
     - 402.5 ps
   * - ``knp_ind``
     - 508.3 ps
     - ``u_perc.o_mon_pred``
     - ``u_ind.u_ras.valid_r``
     - 461.2 ps
     - 526.8 ps
   * - ``knp_align``
     - 543.2 ps
     - ``i_redirect``
     - ``u_align.o_grp`` (group register)
     - 482.0 ps
     - 148.8 ps
   * - ``knp_dec``
     - 852.8 ps
     - ``i_redirect_valid``
     - ``u_dec.o_uop``
     - 826.0 ps
     - 302.4 ps

In the first run each of the 200 worst paths started in the line write
buffer of the micro-op cache builder and ran through the valid bits and the
lookup of the micro-op cache to ``o_fetch_ready``, then through the fetch
handshake of the FTQ into the I-cache and the ITLB C2 registers. In the
second run 98 of the 200 worst paths started at the set index of the block
in C2 of the micro-op cache (``u_uc.c2_start_r``) and reached the I-cache
wait queue through the served flags, which the registered hit operands took
off (Units alone). The others started at the perceptron's S3 direction
register.

To see what failed outside the micro-op cache, the netlist of the first run
was timed again with OpenSTA with every path that starts or ends in a flop
or macro of ``knp_uc``, or passes through one of its outputs, set false. No
make target runs this analysis, and it was not repeated on the later runs.
The worst slack was then -302.6 ps and the total negative slack
-21,255.8 ps, over 191 endpoints in two groups.

.. list-table::
   :header-rows: 1

   * - Start point
     - End points
     - Failing endpoints
     - Worst slack
   * - ``i_redirect``
     - ``u_uq.head_out_r``, ``u_uq.out_count_r``, ``u_uq.end_r``,
       ``u_uq.o_count``
     - 110
     - -302.6 ps
   * - ``u_perc.o_mon_pred`` (S3 direction register)
     - ``u_itlb.c2_multi_r``, ``c2_leaf_r``, ``c2_any_r``, ``c2_match_r``,
       ``c2_fault_hit_r``, ``u_icache.u_pf.reach_r``,
       ``u_icache.u_data.o_valid_a`` and ``o_valid_b``
     - 81
     - -258.5 ps

The back-end redirect entered at 781.2 ps (the back-end budget), spent about
600 ps in the FTQ forming the flush and 230 ps in the decoder, whose held
group was masked by the flush, and 1,230 ps in the queue to the output head
and the block ends. The queue now decides the flush from the flush-all bit
and the registered override squash, and takes the decoder's lane valids
before the flush mask (Micro-op queue).

In the older run every failing path started at the registered PC of the L1
BTB, through the S2 override and its squash into the I-cache and the queue.
Two changes in the aligner followed from those paths and from reading the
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
cycle of a predecode override nor in the flush cycle. Only the back-end redirect still
reaches the fetch units in its own cycle, from the port. The micro-op queue's
stream ready and survivor count, the I-cache queue count and the other flush
compares therefore start at a register or at ``i_redirect*``. The BPU keeps
its bubbles (one for an S2 override, two for an S3 override), and fetch of
the corrected block starts one cycle later after a predecode or S3 override.
The redirect latencies and the L0 taken rate are unchanged (``make
test-top_perf``, ``make test-top_perf_nouc``, ``make test-top_uc_redirect``).

Back-end redirect into the perceptron
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 24 endpoints of the third group of the seventh run are the eight row
address pins of perceptron tables 13 to 15, whose history bytes fold 27
history bits each. A second ``make synth`` of the same revision gave the
seventh run's figures again, and ``report_checks`` on its database gives the
worst of them as follows. The back-end redirect index enters at 781.2 ps.
The FTQ selects the entry's position in the global history ring and
rotates the 256-bit ring by it, and the restart history leaves the FTQ at
2,059 ps, of which 767 ps are spent in ``knp_ftq_hist``, most of it in
buffer trees on the position bits. The BPU applies the history step of the
cut block in the next-PC mux and passes the history to the perceptron at
2,317 ps. The fold, four XOR levels, and the address select bring it to the
macro at 2,632 ps, against 2,554 ps required (-78.2 ps). ``make synth
SYN_TOP=knp_perc`` on this revision, whose perceptron is unchanged, gives
-21.7 ps on the same pins against the unit budgets and -177.0 ps worst on
the unit.

The restart read of ``knp_ftq_hist`` now rotates the ring to the position
of the youngest entry from registers, and forms the distance of every
entry from it ahead, also from registers. The late index selects only a
6-bit distance, which shifts 191 ring bits (FTQ, History rings). The
perceptron, its hash and the cycle at which a redirect reaches it are
unchanged.

``make synth`` of this revision (eighth run) leaves 171.7 ps or more on
every row address of the perceptron, where the worst path now starts at
the S3 direction register and runs through the S3 override into the
next-PC mux. The whole design has 16,232 more cells (2.5%) and 2,265.7 um2
more area (1.3%) than in the seventh run. Of the area, the FTQ accounts for
1,265 um2 in the unit runs below, of which 1,116 um2 are in the two history
ring modules, with their early rotation and the distances of every entry.

The FTQ alone was mapped as the whole design maps it, one module at a
time, by the flow of ``make synth SYN_TOP=knp_ftq`` with
``SYNTH_HIERARCHICAL=1``, and the slack of the ports below was read from
the database with ``report_checks`` against the unit budgets. The restart
history moved by 260 ps, and of the ports read none lost more than 12 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - Restart read
     - Restart read and module split
   * - ``o_restart_ghist``
     - -67.3 ps
     - 100.4 ps
     - 193.0 ps
   * - ``o_pd_restart_ghist``
     - -20.9 ps
     - 143.3 ps
     - 237.0 ps
   * - ``o_restart_phist``
     - 83.6 ps
     - 290.3 ps
     - 290.3 ps
   * - ``o_flush`` (worst of the unit)
     - -168.6 ps
     - -151.2 ps
     - -169.7 ps
   * - ``o_pd_restart_start``
     - -0.3 ps
     - -0.3 ps
     - -12.3 ps
   * - Total negative slack
     - -7,538.3 ps
     - -411.0 ps
     - -1,022.2 ps
   * - Area of ``knp_ftq``
     - 8,551.1 um2
     - 9,820.4 um2
     - 9,816.2 um2

The flat ``make synth SYN_TOP=knp_ftq`` of the restart read alone gave
-705.7 ps worst (``i_redirect`` to ``o_flush``) and 67,996 cells, against
-293.8 ps and 57,346 cells before, because the flat mapping drove the
redirect index through a chain of 11 buffers to all of its loads. The flat
run is not how the whole design is mapped, and it was not repeated on the
split modules. The same hierarchical flow on ``knp_bpu`` gave
-7.7 ps on ``o_perc_s0_ghist`` and -105.5 ps on ``o_s2_pred`` with the
split BPU, against -53.9 ps and -226.4 ps before, all against the unit
budgets.

With these changes ``make lint``, ``make elab``, ``make formal-ftquq``,
``make formal-delivery``, ``make formal-ras``, ``make test-ftq_random``,
``make test-ftq_directed``, ``make test-ftq_uq``, ``make test-btb``, ``make
test-ind`` and the top-level tests ``top_smoke``, ``top_branches``,
``top_copy40``, ``top_copy40_fixed``, ``top_perc_theta``,
``top_perc_toggle``, ``top_perc_flush``, ``top_large``, ``top_ras_nested``,
``top_ras_backend_ooo``, ``top_random``, ``top_random_ooo``,
``top_commit_stall``, ``top_cold_btb`` and ``top_s3_redirect`` pass. The
copy-40 figures (0.990 at seed 1 and 1.000 with fixed branches) and the
large-footprint figure (0.7121) are those of the revision before, and
``make test-ftq_random`` prints the same counts as before. The mutants whose
lines moved (M01 to M06) were run again with ``dv/mutants/run``, and five
are killed and M02 stays waived. The rest of the suite was not run on these
changes.

Units alone
-----------

A unit can be synthesized and timed alone at full size with the same flow,
clock and SDC, for example ``make synth SYN_TOP=knp_icache``. The results are
placed under ``$(BUILD)/syn`` in a folder named after the unit. The ports
of a unit are budgeted as described under Unit constraints, below. The
figures of the table below were measured with the earlier budgets, which gave
every port that faces another unit 40% of the period, so logic between a
flop and such a port had 1,562.4 ps, and a path that entered and left the
unit without a flop had 520.8 ps.

``make synth`` prints the cell and flop counts and the bits of the RAM
macros that the unit instantiates (``FIGURE synth flops`` and ``FIGURE synth
macro bits``). The flops are the sequential cells of the netlist, and the
macro bits are read from the fakeram and fakeregfile names (words by bits).
The table gives the figures of each unit as printed by its ``make synth SYN_TOP=`` run, on
the revision with the changes described under paths across units. Where a
unit was changed, the figures before the change are given as well. The
micro-op queue is given in its own table below. The perceptron row is of
the revision that this text describes, and so is the micro-op cache row,
with the run before the registered line write in parentheses.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Flops
     - Macro bits
     - Worst slack
     - Worst path
   * - ``make synth SYN_TOP=knp_bpu``
     - 10,483 (9,382 before)
     - 1,274
     - 0
     - -483.4 ps (-516.9 ps before)
     - ``i_l1_hit`` to ``o_perc_s0_phist``
   * - ``make synth SYN_TOP=knp_btb``
     - 49,906
     - 8,749
     - 524,288
     - -200.4 ps
     - ``i_s1_pc`` to ``o_l0_pred``
   * - ``make synth SYN_TOP=knp_ftq``
     - 56,603 (93,294 and 136,797 before)
     - 7,317 (10,985 and 17,811 before)
     - 22,080 (16,192 and 0 before)
     - not timed (10.6 ps and -42.4 ps before)
     - stops at the SDC (``i_pd_redirect`` to ``o_pd_restart_ghist`` and
       ``i_pd_redirect`` to ``o_room`` before)
   * - ``make synth SYN_TOP=knp_icache``
     - 109,118 (108,892 before)
     - 11,258 (11,255 before)
     - 720,896
     - 0.7 ps (-520.5 ps before)
     - ``i_fetch_valid`` to ``o_tlb_req`` (``i_tlb_resp`` to ``o_pf_used``
       before)
   * - ``make synth SYN_TOP=knp_itlb``
     - 31,835
     - 6,700
     - 0
     - 342.0 ps
     - ``i_walk_ok`` to ``o_miss``
   * - ``make synth SYN_TOP=knp_align``
     - 13,968
     - 1,016
     - 0
     - 304.4 ps
     - ``i_blk`` to ``o_grp`` (group register)
   * - ``make synth SYN_TOP=knp_dec``
     - 12,340
     - 1,152
     - 0
     - 120.7 ps
     - ``i_flush`` to ``o_lane_valid``
   * - ``make synth SYN_TOP=knp_ind``
     - 14,781
     - 1,980
     - 65,536
     - 471.1 ps
     - ``i_s0_redirect`` to ``o_s0_block``
   * - ``make synth SYN_TOP=knp_regs``
     - 6,483
     - 1,114
     - 0
     - 886.8 ps
     - ``i_flush_pred_busy`` to ``o_prdata``
   * - ``make synth SYN_TOP=knp_perc``
     - 18,249 (18,756 in an earlier run)
     - 2,716 (2,536 in that run)
     - 262,144
     - -200.8 ps with the unit port budgets in force before ``make
       synth-budgets`` derived them again (43.3 ps in that run)
     - ``o_s3_sum``, the S3 sum path that the budget table lists. The row
       hash meets the budgets: the path history reaches the macro addresses
       of tables 1 and 2 with 6.1 ps to spare (3 levels), and ``i_s0_pc``
       reaches ``o_mon_read_idx`` through the whole hash with 211.3 ps
       (11 levels)
   * - ``make synth SYN_TOP=knp_uc``
     - 196,085 (191,840 before)
     - 19,696 (19,664 before)
     - 423,936
     - -12.7 ps (-239.6 ps before)
     - tag array to ``o_served`` (line register to the request of a way 7
       data array before)

Every unit has more than four cells per flop: the decoder 10.7, the aligner
13.7, the I-cache 9.7, the BPU 8.2, the FTQ 7.7, the register block 5.8,
the BTB 5.7, the ITLB 4.8 and the indirect predictor 7.5. Every unit mapped
well within an hour. The Yosys step took from 38 seconds (``knp_ind``) to
4 minutes 50 seconds (``knp_itlb``), 18 minutes 40 seconds for the I-cache and
42 minutes for the BTB, whose run shared the machine with several other
syntheses and used the processor for 23 of those minutes.

The aligner row above predates the present budgets. With them, the FTQ
prediction read (``i_pred_rd``) arrives at 1,175 ps (915 ps of input delay
on the I/O clock with 260 ps of latency), and ``make pnr-knp_align`` of the
revision before the late choice of the block end (Aligner, Timing) failed
setup at the slow corner on 40 endpoints of the group register, by up to
42.8 ps, all reached from ``i_pred_rd``, as its slow-corner setup report
gives. Its worst setup slack, -450.5 ps, is on the reset gate of an output
(``i_rst_n`` to ``o_pd_redirect_valid``), which this change leaves as it
was. The table gives ``make synth
SYN_TOP=knp_align`` with the present budgets on that revision and on the
present one. The arrival times were read with ``report_checks -from
[get_ports i_pred_rd*]`` on the netlist of each run, with ideal clocks and
no wires, so they are earlier than after layout. No layout of the present
revision was run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - Present revision
   * - Standard cells
     - 15,592
     - 16,367
   * - Flops
     - 1,017
     - 1,017
   * - Worst setup slack, slow corner
     - 4.4 ps (clock to ``o_pd_redirect``)
     - 4.6 ps (the same path)
   * - Latest arrival from ``i_pred_rd``
     - 2,315.6 ps (``grp_r``, a raw bit of lane 0)
     - 1,984.3 ps (``grp_r``, ``pred_target``)
   * - Latest arrival from ``i_pred_rd`` at a lane of ``grp_r``
     - 2,315.6 ps
     - 1,972.9 ps
   * - Latest arrival from ``i_pred_rd`` at the valid lanes of ``grp_r``
     - 2,238.1 ps
     - 1,885.2 ps
   * - Latest arrival from ``i_pred_rd`` at ``held_r``, ``base_r`` or the
       override register
     - 2,226.2 ps
     - 1,962.5 ps

The logic from ``i_pred_rd`` to the group register is 331.3 ps shorter at
its worst endpoint and 342.7 ps shorter at the lanes. After the change the
worst path from ``i_pred_rd`` ends in ``pred_target``, through the override
decision and the target select.

The FTQ row is of the revision that keeps the histories in rings, reads the
starts of fetch and prefetch from register files and shares one restart read
of the histories and the RAS checkpoint (Fetch target queue, Storage, History
rings and Fetch and prefetch files). The figures before it are of the
revision with the commit-only fields in 11 ``fakeregfile_32x46`` macros, and
of the one before that. The cell and flop counts of this revision are those
of the Yosys statistics of ``make synth SYN_TOP=knp_ftq``, which then stops
when it reads the SDC, because the unit budget table has no row for nine FTQ
ports that later changes added (``i_s3_full``, ``i_s3_trim``,
``i_wr_fetch_valid``, ``i_trim_fail``, ``i_trim_pred``, ``o_s3_started``,
``o_trim_valid``, ``o_trim``, ``o_trim_fail``). ``make synth-budgets`` would
derive them from a whole-design run, which was not made for this revision.

To compare the timing, the same flow was run on a copy of the tree whose
budget table gave those nine ports the earlier 40% budget, once on this
revision and once on the revision before it (with the S3 trim, before the
history rings). Both runs predate the merge of the perceptron hint, which
adds one bit per bank to ``o_perc_train``. The rows below are the figures
that ``make synth SYN_TOP=knp_ftq`` printed for the two copies. The copied
rows are not part of the tree.

.. list-table::
   :header-rows: 1

   * - Figure
     - This revision
     - Revision before
   * - Standard cells
     - 56,601
     - 91,010
   * - Flops
     - 7,317
     - 11,047
   * - Worst setup slack
     - -238.6 ps (``i_commit`` to ``o_btb_train``)
     - -238.6 ps (the same path)
   * - Total negative slack
     - -4,237.8 ps
     - -4,255.1 ps
   * - Failing endpoints among the 400 reported
     - 70
     - 85
   * - ``i_redirect_valid`` to ``o_restart_valid``
     - -107.2 ps
     - -227.8 ps
   * - ``i_redirect`` to ``o_flush``
     - -170.0 ps
     - -154.5 ps
   * - ``i_pd_redirect`` to ``o_pd_restart_start``
     - 98.5 ps
     - -11.2 ps
   * - ``i_fetch_ready`` to the fetch and prefetch pointers
     - 27.6 ps
     - 52.9 ps

Every failing group of this revision also fails on the revision before. The
``o_btb_train`` group (63 endpoints, -238.6 ps) is the port whose bits have no
common window (Unit constraints), and the others lie on the joined paths that
fail. The mapping moves these paths by more than their differences. Before
the trim was merged, variants of this change that differ only in the select
of the restart read port gave between -211.4 ps and -305.3 ps from
``i_redirect_valid`` to ``o_restart_valid``. That path has two gates, and its
delay is set by where ABC places it in the input's buffer tree, because no
port delay reaches ABC.

Most of the cells went with the 32-to-1 reads and with the flops and their
write logic. A run without the 48-bit read of the prefetch start mapped 2,717
fewer cells, about 56 for each bit of a read. The
global history checkpoints (4,096 flops and two 128-bit reads) became a ring
of 256 bits, 32 positions of 8 bits and one rotation. The path history
became a ring in the same way. The histories and the RAS checkpoint share
one read for both restarts. Fetch and prefetch read the starts from two
register files of two macros each, the redirect's cut reads only the branch
list of the prediction, and the prediction takes its restart, S3 and S1
writes through one port. The flops left are the prediction (2,272), the RAS
checkpoint (1,728), the start for the restart reads (1,536) and the two rings
with their positions (864).

The micro-op cache did not map alone within 70 minutes before its
restructuring, with about 545,000 generic gates entering ABC. Most of them
came from indexed reads and writes of the per-way state, which elaborated
into chains of multiplexers over the whole arrays, and from the compaction,
in which every lane scanned every slot of both windows. The runs below
follow the restructuring described in the micro-op cache chapter. Each tag
array (32 rows of 128 bits) is tiled on three ``fakeram_32x46`` macros and
the data arrays on 240 of them.

.. list-table::
   :header-rows: 1

   * - Revision
     - Cells
     - Flops
     - Macros
     - Worst slack
     - Total negative slack
     - Run time
   * - Tags on macros, two slots for a long micro-op
     - 225,103
     - 18,918
     - 272
     - -2,145.9 ps
     - -8,198,749 ps
     - 60 min
   * - One micro-op per slot, eviction judged a cycle late
     - 185,642
     - 17,955
     - 288
     - -969.8 ps
     - -1,368,984.1 ps
     - 23 min
   * - The same with no array access in a reset cycle
     - 184,948
     - 17,955
     - 288
     - -885.3 ps
     - -915,194.9 ps
     - 29 min
   * - Hit operands registered per parity, line register before the arrays
     - 191,840
     - 19,664
     - 288
     - -239.6 ps
     - -7,459.3 ps
     - 32 min
   * - Line write decided a cycle ahead, with the reset gating of the reads
     - 196,085
     - 19,696
     - 288
     - -12.7 ps
     - -263.1 ps
     - 29 min

In the first run every one of the 200 worst paths started at
``i_evict_way`` and ran through the builder's eviction compare, the
invalidation and the read valid into the lookup and out to
``o_fetch_ready``, ``o_served``, ``o_miss`` and the data macro addresses,
about 2,670 ps of logic. The lookup then compared the valid bits as they
stood at the start of the cycle, and the builder judged an eviction a cycle
later, so in the second and third runs no worst path started at an input.
Two groups still failed in the third run:

.. list-table::
   :header-rows: 1

   * - Start point
     - End points
     - Endpoints among the 200 worst
     - Worst slack
   * - ``c2_start_r`` (set index of the block in C2)
     - ``o_served``, ``o_fetch_ready``
     - 33
     - -885.3 ps
   * - ``u_build.wb_count_r`` (write buffer count)
     - data macro addresses
     - 167
     - -798.1 ps

On the first group the set index drove a buffer tree of about 430 ps into
the select of the valid bits of both sets, and the chain match, the chain
check, the end checks and the served decision of ``knp_uc_lookup`` took
about 1,500 ps more, against the 1,041.6 ps output budget of a port facing
another unit. On the second group the path spent about 1,250 ps in the
builder and 740 ps in the way choice of ``knp_uc_state``.

The lookup now compares each array parity against its own registered key
and valid bits, and the line write passes a line register (Micro-op cache,
Timing). The fourth run, on the revision just before the reset gating of the
array reads, gives the figures of the table of units. That gate sits on the
reset, which the timing script does not time. The total negative slack is
-7,459.3 ps on 36 endpoints, all request pins of way 7 (30 data, 6 tag) of
either parity. Their path leaves the line register, reaches the end of the
round-robin way choice at 1,550 ps and ends in two nets of fanout 20 and 15
that synthesis leaves unbuffered (1,067 ps together). ``o_served`` meets the
unit budget with 24.4 ps of slack, so it arrives at 1,538.0 ps, and its
worst path starts at ``i_flush``. The unit has 9.8 cells per flop.

The fifth run is of the revision that decides each line write one cycle
ahead and registers the chosen ways (Micro-op cache, Write timing), and it
includes the reset gating of the array reads. No path into an array pin
fails. The worst request pins are reached from a tag macro through the
re-read of a stalled C2 block and have 376.5 ps of slack, and no path from
the line register, the way choice or an input reaches a request pin among
the 200 worst endpoints. 28 endpoints fail, all bits of ``o_served``, by up
to 12.7 ps and by 263.1 ps in total. Their path starts at a tag macro
(218.0 ps from the clock to its output), takes 883.6 ps through the key
compare and the chain and end checks of ``knp_uc_lookup`` and 473.5 ps
through the hit gate and the served decode,
and arrives at 1,575.1 ps against the 1,562.4 ps of an output facing another
unit. The RTL of that path is the same as in the fourth run, where
``o_served`` met the budget with 24.4 ps and its worst path started at
``i_flush``. The unit has 10.0 cells per flop. The run took 29 minutes with
``SYN_CORES=2`` beside other jobs, 27 of them in Yosys.

In the failing runs every endpoint among the 200 worst is an output reached
from an input, a path that enters and leaves the unit without a flop and
has 520.8 ps. These paths are timed across units below. In the BTB it is the L0 lookup (721 ps from ``i_s1_pc`` to
``o_l0_pred``), and in the BPU the S2 and S1 next-PC select, from the L1
answer or the L0 answer to the S0 outputs (1,025 ps from ``i_l1_hit`` and
804 ps from ``i_l0_hit`` to ``o_s0_pc``). In the FTQ it is the predecode
override to the room flag of the BPU (563 ps from ``i_pd_redirect`` to
``o_room``).

The queue was synthesized alone with the unit budgets of the
place-and-route section in the SDC (40% of the period on each port that
faces another unit). The first revision in the table below gave each entry
one lane mux behind the write and read the output from the ring after that
write. Its 20 worst paths all started at ``i_flush``, through the hiding of
squashed lanes in the output register, ``head_out_r`` and ``i_uc_lane_valid``
to ``o_uc_ready``. The banked queue (Micro-op queue, Storage) reads the ring
as it stood at the start of the cycle with a separate bypass, keeps PC and
target once per block, and counts the flush survivors from the recorded
block ends. The last row is the current RTL.

.. list-table::
   :header-rows: 1

   * - Revision
     - Standard cells
     - Flops
     - Worst setup slack, slow corner
     - Total negative slack
   * - Ring with one lane mux per entry, 64-to-1 read after the write
     - 191,189
     - not recorded
     - -363.6 ps
     - -105,727.9 ps
   * - Banked ring with two write candidates per entry and a bypass of whole
       micro-ops per lane
     - 106,941
     - 10,775
     - -405.6 ps
     - -3,744.6 ps
   * - One write candidate per entry, bypass per bank, PC added at the port,
       survivors from the block ends
     - 94,063
     - 10,967
     - 4.7 ps
     - 0 ps
   * - Flush compares on the FTQ's registered squash (``i_squash``)
     - 92,727
     - 10,967
     - 2.8 ps
     - 0 ps
   * - Redirect valid from the port (``i_redirect_valid``)
     - 94,994
     - 10,967
     - 13.7 ps
     - 0 ps

Each row was measured with ``make synth SYN_TOP=knp_uq SYN_CORES=2``, which
took 35 to 40 minutes for the banked revisions on a shared machine, except
the fourth, which ran with ``SYN_CORES=1`` in about 20 minutes. The last row
is the current RTL, and its run took about 14 minutes, 11 of them in Yosys.
Its worst path runs from ``i_dec_uop`` through the block start of the bypass
to ``out_start_r``. In the fourth row the worst path from ``i_squash``
reached ``o_lane_valid`` with 4.2 ps, and in the last it does so with
32.9 ps. ``i_redirect_valid`` has the back-end budget in this run, and read
with OpenSTA from its netlist (no make target prints these) it reaches
``head_out_r`` with 595.5 ps of slack and ``out_count_r`` with 707.0 ps, so
the queue needs it by 1,376.7 ps. From ``i_final_ptr`` the queue needs
1,695.8 ps to ``head_out_r``. The cell count is above the 60,000 that the
queue was given. Of the 92,727 cells of the fourth row, 10,967 are flops and
10,837 are buffers that the speed script of ABC inserts, and of the 94,994
of the last row, 10,967 are flops and 10,979 are buffers (``BUFx2`` to
``BUFx6f`` in the cell statistics of the run). The
netlist has no multiplexer cell, and AND2, AO21 and OA211 cells make up most
of the logic. The report does not split the cells by function. Counted from
the select widths of the RTL, the ring write and read, the block record read
and the output register hold most of the selects.

Paths across units
------------------

A path that crosses units is estimated from the unit runs. The arrival at
the output of the first unit, with its real input delays, is set as the
input delay of the next unit in its run, and the slack is taken at the flop
or macro pin where the path ends. No make target prints these estimates.
They were read from OpenSTA reports on the netlists of the ``make synth
SYN_TOP=`` runs in the table above, with the input delays set by hand. They
include no wire between units.

.. list-table::
   :header-rows: 1

   * - Path
     - Arrival at each unit boundary
     - Slack
   * - S1 loop: S1 PC through the L0 lookup and the next-PC select back to
       the S1 PC
     - ``o_s1_pc`` 110.8 ps, ``o_l0_pred`` 832.0 ps
     - 902.1 ps
   * - S1 PC through the L0 lookup and the next-PC select to the L1 BTB
       macro address and enable
     - ``o_l0_pred`` 832.0 ps, ``o_s0_pc`` 1,636.0 ps, ``o_s0_valid``
       1,635.8 ps. The BTB needs 658.7 ps from ``i_s0_pc`` and 816.8 ps
       from ``i_s0_valid`` to the macro pins, setup included
     - 309.3 ps (address), 151.4 ps (enable)
   * - S2 override: L1 tag compare through the override to the L1 BTB macro
       address and enable
     - ``o_l1_hit`` 693.7 ps, ``o_l1_meta`` 721.3 ps, ``o_l1_target``
       808.3 ps, ``o_s0_pc`` 1,718.3 ps, ``o_s0_valid`` 1,721.7 ps
     - 227.0 ps (address), 65.5 ps (enable)
   * - Back-end redirect through the FTQ into the I-cache flush
     - ``i_redirect`` 781.2 ps (the back-end budget), ``o_flush``
       1,276.5 ps
     - 106.9 ps
   * - Back-end redirect through the FTQ into the micro-op queue state
     - ``o_flush.valid`` 802.6 ps, ``o_flush.all`` 1,056.4 ps,
       ``o_flush.ptr`` 1,287.7 ps. The queue needs its flush valid and
       ``all`` by 1,303.4 ps and the pointer by 2,328.7 ps
     - 247.0 ps (``head_out_r``). Before the change ``make synth`` of the
       whole design gave -302.6 ps at ``head_out_r``, through the redirect
       pointer and the decoder's flush mask
   * - Back-end redirect through the FTQ and the next-PC select to the L1
       BTB macro address and enable
     - ``o_restart_target`` 802.6 ps, ``o_restart_valid`` 922.1 ps,
       ``o_room`` 1,433.8 ps, ``o_s0_pc`` 1,697.0 ps, ``o_s0_valid`` 1,617.9 ps
     - 248.3 ps (address), 169.3 ps (enable). Before the change
       -332.9 ps and -460.8 ps, through ``o_restart_start`` at 1,475.4 ps
   * - Back-end redirect through the FTQ checkpoint read to the S0 histories
       of the perceptron
     - ``o_restart_ghist`` 1,464.8 ps, ``o_restart_pred`` 1,360.9 ps,
       ``o_perc_s0_ghist`` 1,683.5 ps (1,475.4 ps at ``o_restart_ghist``
       before)
     - not estimated, the perceptron was not part of these runs
   * - ITLB response through the I-cache tag compare into the MSHRs
     - ``o_resp`` 1,006.7 ps (every field taken at the latest one)
     - 167.8 ps

The back-end redirect used to fail in this estimate. Its worst path ran from
the redirect index through the FTQ read of the redirected block's start and
the fall-through adder of the BPU to the S0 PC, although the BPU takes that
sum only for a predecode override. The predecode override now has read ports
of its own at its pointer (``o_pd_restart_*``), so the back-end redirect
reaches S0 only through its target, its valid and the selects, and the start
of a back-end redirect reaches only the path history and the RAS repair
register. The FTQ reads the redirected entry at the port index, which equals
the low bits of the pointer that it rebuilds from the commit pointer, so no
adder sits before the 32-entry reads of the prediction and the histories.
The reads are still late (``o_restart_ghist`` at 1,464.8 ps), because the
index drives every read and the room compare through a wide buffer tree.
The room flag compares the port index with the entry before the commit
pointer. The S0 valid was late for the same reason as the PC, through the
flag of an unrepresentable next start, which needs the carry of the 48-bit
fall-through sum, and through the room flag counted from the rebuilt
pointer. It now follows the restart valid (922.1 ps at the FTQ output,
695.8 ps more to ``o_s0_valid``), the representability check of the target
and the room flag. In the BTB, ``i_s0_valid`` also chooses between the
training address and the lookup address in front of the macro address pins,
which is why it needs 816.8 ps there against 658.7 ps from ``i_s0_pc``.

The queue used to test its flush against ``o_flush``, whose pointer the FTQ
rebuilds from the redirect index, and it took the decoder stream after the
decoder's own flush compare. It now takes the redirect valid from the port
of ``knp_ifu`` (781.2 ps, the back-end budget, against 802.6 ps and
1,056.4 ps for ``o_flush.valid`` and ``o_flush.all`` in the table), compares
its pointers with ``o_squash``, which comes from a flop, and takes the
decoder valids before the mask (Micro-op queue, Timing). The FTQ figures of that row were read from a ``knp_ftq`` netlist
of the flow of ``make pnr-knp_ftq`` on the revision before the change,
whose flush outputs the change leaves as they were. The queue figures were
read with OpenSTA from the netlist of the ``make synth SYN_TOP=knp_uq`` run
in the table above, as the latest arrival on each input group for which
every path into a flop still meets setup. ``o_final_ptr_nxt`` now carries
neither the redirect pointer nor the redirect valid. It is formed from
``i_pd_redirect``, the FTQ's squash register and the BPU's S3 registers, and
its arrival was not measured. The queue needs it by 1,639.4 ps, and the FTQ
of the earlier revision gave 1,281.3 ps from ``i_redirect_valid``.

The predecode override reaches S0 through its own read. From
``i_pd_redirect`` the FTQ needs 483.2 ps to ``o_pd_restart_start`` and
388.3 ps to ``o_restart_valid``, and the BPU needs 698.6 ps from
``i_pd_restart_start`` and 754.1 ps from ``i_pd_restart_pred`` to
``o_s0_pc``. The path meets the macro address and enable if
``i_pd_redirect`` arrives at the FTQ by 703.1 ps. It comes from registers in
``knp_align`` and ``knp_uc`` through the choice of the older override in
``knp_ifu``, whose delay is not estimated here.

These figures were read from ``make synth SYN_TOP=knp_ftq`` and ``make synth
SYN_TOP=knp_bpu`` runs on the revision with this change, with
``i_redirect`` at the back-end budget in the FTQ and the FTQ output arrivals
added to the delays of the BPU from its inputs. The BTB figures are from the
earlier ``make synth SYN_TOP=knp_btb`` run, and the BTB was not changed
since. The S1 loop, L0 and S2 override rows were not estimated again on the
changed BPU. ``make test-top_uc_redirect``, ``make test-top_uc_redirect_l0off``,
``make test-top_uc_b2b`` and ``make test-top_perf_nouc`` give the redirect
latencies of the README, and ``make test-top_perf`` 1.000 blocks per cycle on
L0 taken branches.

The S2 override also sets the S0 histories (``o_perc_s0_ghist``,
``o_perc_s0_phist``, 1,731.4 ps at the BPU output) from which the perceptron
forms its indexes, and the perceptron was not part of these runs, so that
path is not estimated here. The BPU output for the indirect table
(``o_ind_s0_*``) is at 1,706.2 ps.

The micro-op cache served flags (``i_uc_served``) need 1,005.4 ps in the
I-cache to the latest flop, a wait-queue entry, and 788.9 ps to the MSHRs
(1,463.5 ps to the MSHRs before the change). The I-cache therefore meets
timing if the flags arrive at its port by 1,579.5 ps. ``make synth
SYN_TOP=knp_uc`` gives their arrival at the ``knp_uc`` port as 1,538.0 ps.

Changes
~~~~~~~

The changes below add no cycle. ``make test-top_perf`` and ``make
test-top_perf_nouc`` give 1.000 blocks per cycle on L0 taken branches,
``make test-top_uc_redirect``, ``make test-top_uc_redirect_l0off`` and
``make test-top_uc_b2b`` give 4 cycles from a redirect to the first micro-op
on a micro-op cache hit and 6 on an I-cache hit, as before.

* The next PC of a block that falls through is its start plus its length. The
  length comes from the L0 or L1 answer, so the BPU adds it to the low six
  bits only and uses the carry to choose the upper bits or their increment,
  which are formed from the registered start.
* In S2 and S3 the fall-through and both slot targets are each compared
  with the next PC that the stage before guessed, ahead of the direction.
  The direction then selects the candidate and its compare, so neither the
  adder nor the 49-bit compare waits for the L1 hit or the perceptron sum.
  A simulation assertion checks each choice against the full computation.
* A miss in C2 reaches the MSHRs without the served flag and the flush, and
  the MSHRs take a kill for each request at the end of the cycle. A killed
  request is placed like any other, and only its outputs and its entry are
  dropped, so the entry stays free and a later request of the same cycle
  that merges into its line is refused. ``make formal-mshr`` proves the MSHR
  properties with the kill inputs free.
* The I-cache counts the survivors of a flush in its wait queue from the
  head to the first flushed entry, because the flushed entries form the
  young end of the queue. The 32-input adder tree that added up the flushed
  entries behind the flush pointer is gone. A simulation assertion checks
  the new count against the old one.
* The I-cache miss and prefetch-use events leave the I-cache from registers,
  one cycle late, which takes the tag compare off the event counters.

With these changes ``make lint``, ``make elab``, ``make test-icache``, ``make
test-icache_stream`` (0.915 R beats per cycle, as before), ``make
formal-mshr``, ``make test-ftq_random``, ``make test-ftq_directed``, ``make
test-ftq_uq`` and the top-level tests ``top_smoke``, ``top_perf``,
``top_perf_nouc``, ``top_uc_redirect``, ``top_uc_redirect_l0off``,
``top_uc_b2b``, ``top_branches``, ``top_calls``, ``top_random``,
``top_random_nouc`` and ``top_sv39`` pass. The rest of the suite was not run
on them.

Earlier changes, measured on the earlier revision, brought the ITLB response
path into the I-cache from -610.7 ps to 197.6 ps. The MSHRs compare every
request address with the entries and with the other requests at once, and
the n-th new request of a cycle takes the n-th free entry. The ITLB counts
the matching entries in C1 and forms the physical address in C2 from the
entry read in C1 before the hit is known, and a response without a hit or
with a fault carries no address. Line b of a block is requested only within
the page of line a, so only the six line bits of the page offset are
incremented.

The full design was not synthesized to the end after these changes. Two
attempts were stopped when the machine ran out of memory, before mapping,
and a third, on the merged revision with every change above, was still in
the ABC mapping after 70 minutes when the results were collected. The slack
of the whole design after the changes is therefore not known.

Place and route
---------------

At 469,885 cells the design is far past what the flow can lay out in one run,
so ``make pnr`` lays out each of the twelve units alone at its full size. The
units are listed in ``PNR_UNITS`` in ``syn/syn.mk``, and ``make pnr-UNIT``
runs one of them. Every unit is read from the same file list, configuration
and SDC as ``make synth``, with ``KNP_UNIT`` naming the top module. A table
in ``syn/config.mk`` gives each unit its core utilization and placement
density. Work, results, reports and one log per unit are placed under
``$(BUILD)/pnr``, and ``PNR_CORES`` (``JOBS`` by default) sets the threads of each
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

Every unit starts from a core utilization of 40% and a placement density of
0.60, or 0.55 for the units with macros. A unit gets other figures in
``KNP_FLOORPLANS`` where these do not lay it out. The BPU is set to 17%
because its 3,727 port bits need a die perimeter of 358 um at the pin
spacing of the flow (two tracks on M4 and M5), and the I/O placer stopped
at 40%, where the perimeter is 245 um. Its core is therefore 91 um square
for 1,720 um2 of cells. Macros are placed by the flow's macro placer with a
halo of 2 um on each side (``MACRO_PLACE_HALO``), and the indirect
predictor, the first unit with a macro to be laid out, needed no floorplan
of its own. Its one 256x256 macro was placed at the left edge of the core.

The macro placer ends by pushing each group of macros against the nearest
core edges, and it did so on the perceptron's floorplan even with its fence
set 20 um inside the core. The pins on those edges are then left behind the
macros. A unit listed in ``KNP_MACRO_GRIDS`` in ``syn/config.mk`` therefore
has its macros placed by ``syn/pnr_macro_grid.tcl`` before the macro placer
runs, and the placer leaves fixed macros where they are. The script places
the macros in the given number of rows of column pairs. The two columns of a
pair stand back to back (R0 and MY), so the pins of each column face a
channel. The pairs are spread evenly across the core and the rows are
centred. Macros are spaced by the two halos plus 0.1 um, because
``place_macro`` moves each macro by up to one routing track to put its pins
on the track grid. The perceptron has its 16 macros in 3 rows of 3 pairs,
the BTB its 16 in 2 rows of 4 pairs, and the micro-op cache its 288 in 16
rows of 9 pairs.

A unit whose macros differ in size has them grouped by master, and each
group is placed as a block of its own rows of column pairs. The blocks are
stacked up the core with the largest macro at the bottom. The entry gives
the rows of each block in that order (``knp_icache:2,1,1``), and a single
count applies to every block. The pairs of each block are spread evenly
across the core, and the channels above and below every block are of equal
height. A unit with one master has a single block, centred as above. The
script fails with the space that a block needs when its pairs do not fit
the core width, or the blocks the core height, with channels of at least
the two halos plus 0.1 um. It then reads the placed macros back and fails
if two halos overlap or a halo leaves the core.

Timing repair after clock tree synthesis and after global routing uses the
flow's default cap of 20% new buffers. The earlier layouts timed unit inputs
against the clock at the port, while the clock tree of a unit reaches its
flops later, so every input that feeds a flop without logic needed hold
buffers. The ITLB, whose 16 PMP region
registers load every cycle from ``i_csr``, needed 6,793 of them and stopped
at the cap with hold still failing by 95.2 ps, and the cap was raised to
100% for those layouts. With the partner flops on a virtual clock 260 ps
late and a minimum input delay of 130.2 ps, ``make pnr-knp_itlb`` at the
default cap found no hold violation to repair after clock tree synthesis nor
after global routing, so the raised cap was removed. The present SDC
(Unit constraints, below) launches an input 30 ps after a flop of the unit's
own tree, so every input that feeds a flop without logic again needs a hold
buffer of about the flop's hold time and its skew to that flop.

Detailed routing stops after ten iterations (``DETAILED_ROUTE_END_ITERATION``)
instead of the flow's 64. A violation still open at that point fails the
unit. The limit bounds the run time, because each iteration takes minutes
even on a small unit. The layout of ``knp_regs`` in the results below had two
M1 spacing violations left after its third iteration and cleared them in its
fifth.

Unit constraints
~~~~~~~~~~~~~~~~

A unit's ports that are also ports of ``knp_ifu`` keep the budgets of the
table above, and so does the APB port of ``knp_regs`` (``i_psel``,
``i_paddr``, ``o_prdata`` and the rest), which is the top-level APB port under
its unit names. A port driven straight from a top-level port under another
name (``i_s0_redirect``, ``i_sfence_*``, ``i_ready`` of the queue) takes the
budget of that port, 781.2 ps. Every other port faces another unit and has
its own budget in the table of the SDC, which is derived from the joined
timing of ``make synth``. The whole design (``knp_ifu``) reads none of it,
and its constraints are those of the table above.

For each port the worst path through it in the joined netlist gives the
arrival at the port (*a*), the slack of the path (*s*), the number of unit
boundaries that the path crosses (*k*) and the position of this boundary on
it (*j*). The joined slack already carries the setup uncertainty of the
whole-design SDC once (*u*\ :sub:`j`, read from the SDC of the run, 50 ps),
so the path has *s* + *u*\ :sub:`j` before any uncertainty. Every boundary is
given 50 ps (*m*) for the wire between the units, and every unit that the
path passes is given the 50 ps setup uncertainty of the clock (*u*), because
each unit applies it to its part of the path. The slack left after the wires
and the uncertainties is shared along the path in proportion to the delay
before each boundary plus 150 ps (*g*) for each of the *k* + 1 unit segments
of the path. *g* stands for what a layout adds to a segment that the joined
netlist does not have: the clock-to-output delay into a placed load, the
buffers and the wire between a flop and the unit's pin, so that a
registered output, whose arrival is only its clock-to-output delay, gets a
share of the slack. The boundary time is

    *t* = *a* + *j* *u* + (*j* - 1) *m* + (*s* + *u*\ :sub:`j` - *k* *m* - (*k* + 1) *u*) (*a* + *j* *g*) / (2,604 - *s* - *u*\ :sub:`j` + (*k* + 1) *g*)

The driving unit must deliver the port by *t*, which is its output's required
time (the output delay is 2,604 ps less *t*), and the receiving unit sees the
port at *t* + *m*, which is its input delay. The two budgets of a boundary
therefore leave exactly the wire's 50 ps of the period, and a path that meets
the budgets of every unit that it passes meets the period when the units are
joined. A path with less slack than its wires and uncertainties fails in at
least one of the units. One time serves all bits of a port that face another
unit, and the bits of an output that reach only ``knp_ifu`` ports take the
budget of that port in a row of their own (``o_uop`` of the queue, whose
valid bits also reach the event counters). The time is moved,
where it can be, into the window from the latest arrival of any bit plus *u*
to the earliest required time of any bit plus *u*\ :sub:`j` less the wire
and *u*. An input fed
by several outputs, or through logic in ``knp_ifu``, takes the latest of
their times plus the wire and the delay of that logic. Input times are
rounded up and required times down to 1 ps. A port that no path crosses is
read by no other unit or reads nothing. Such an output has no output delay
and such an input has its minimum delay as its maximum. The minimum delays
are those of the top level (30 ps on an input, -25 ps on an output), and
the SDC stops with an error when a unit has a port without a budget, so a
port added to a unit needs a row.

An output formed with ``i_rst_n`` (``o_fetch_open = i_rst_n && ...``,
``o_served_past = i_rst_n ? served_r : '0``) is also budgeted on its path from
the reset, except the outputs whose reset path is false (Timing
exceptions). The reset enters every unit at its own budget of 20%
(520.8 ps), so its arrival at such an output is 520.8 ps plus the delay of
the gate in the joined netlist (*r*). With the slack *s*\ :sub:`r` that the
joined required time leaves after *r*, and the *k*\ :sub:`r` boundaries
from this one onwards, the output takes the later of *t* and

    *r* + *u* + (*s*\ :sub:`r` - *k*\ :sub:`r` *m* - (*k*\ :sub:`r` + 1) *u*) *r* / (2,604 - *s*\ :sub:`r`)

and the latest arrival of the window includes *r*. ``syn/budgets`` fails when
such an output would still be due before *r*, and the reason of its row
gives *r* and *s*\ :sub:`r`. The joined design itself times no reset path
before placement, so these paths are checked only in the unit layouts.

The table is ``syn/knp_budgets.tcl``, which ``syn/constraint.sdc`` reads
for a unit, and ``make synth-budgets`` writes it from the results of the last
whole-design ``make synth`` in the same build folder. The target fails when
those results are missing. The flow rebuilds a unit's synthesized database
when the SDC changes but not when the table does, so ``make synth`` of a unit
and ``make pnr-UNIT`` remove a database that is older than the table. ``syn/budgets`` lists every unit port bit with its
net, from the netlist for a unit that synthesis kept as a module and from the
elaborated design for one that it dissolved (``u_btb`` and ``u_ind``).
``syn/budget_paths.tcl`` then loads the netlist and SDC of the run in
OpenROAD and writes, for every port bit, the worst arrival of its drivers and
the earliest required time of its loads, the units on the worst path through
the worst bit of each port (``find_timing_paths -through``), and the unit
outputs that reach an input through logic in ``knp_ifu``. It then times the
reset again, with every net between units cut at its loads, and writes the
delay from ``i_rst_n`` to every unit output that the reset reaches through
the unit's own logic. ``syn/budgets`` applies the rules above to these
figures.

The table was derived by ``make synth-budgets`` from the thirteenth run
under Results, whose SDC is that of this revision. The ``i_squash`` rows of
``knp_align``, ``knp_dec``, ``knp_icache`` and ``knp_uc``, whose ports came
later, are taken from ``make synth-budgets`` on the seventeenth run, and
every other row is kept, so the budgets of the ports that both runs have
are those of the thirteenth. Its reasons
give the units on the worst path through each port and that path's joined
slack as the run reports it, and for an output formed with ``i_rst_n`` the
reset's arrival and slack. 352 of its 393 rows are timed on a joined path.
50 of these paths have less slack than their wires and uncertainties, and
16 less than their wires alone, so the units that these paths pass cannot
all meet their budgets.

.. list-table::
   :header-rows: 1

   * - Joined path
     - Slack
     - Wires and uncertainties
     - Rows on it
   * - ``btb bpu ftq icache``, L1 hit to the fetch valid
     - 22 ps to 108 ps
     - 350 ps
     - 10
   * - ``btb bpu ftq uc``, fetch valid
     - 236 ps
     - 350 ps
     - 1
   * - ``btb bpu ftq icache itlb``, to the translation request
     - 53 ps
     - 450 ps
     - 2
   * - ``btb bpu uc icache itlb``, served flags and walk result
     - 317 ps to 342 ps
     - 450 ps
     - 4
   * - ``btb bpu uc icache itlb regs``, ITLB miss event
     - 365 ps
     - 550 ps
     - 2
   * - ``btb bpu btb``, ``btb bpu perc``, ``btb bpu uc``, S0 and S2
     - 47 ps to 188 ps
     - 250 ps
     - 9
   * - ``port ftq bpu perc``, ``uc ftq bpu perc``, ``align ftq bpu perc``, restart history
     - 66 ps to 258 ps
     - 250 ps to 350 ps
     - 12
   * - ``ind bpu ftq icache``, RAS checkpoint
     - 51 ps
     - 350 ps
     - 2
   * - ``ftq uc uq``, ``uc uq``, trim and lane valids
     - 38 ps to 97 ps
     - 150 ps to 250 ps
     - 6
   * - ``port ftq icache``, flush
     - 5 ps
     - 150 ps
     - 2

The first column names the units in the order the path passes them. The
slack is the joined slack as the run reports it, after the 50 ps setup
uncertainty of the whole-design SDC, and a path is short when that slack
plus 50 ps is less than its wires and the uncertainties of its units.

The launching or capturing flop of a unit's partner sits on the same clock
tree as the unit's own flops once the units are joined. The trees of the
unit layouts reach their flops from about 50 ps (``knp_regs``, 53 ps to
117 ps at the slow corner) to over 500 ps (units with macros) after the
clock port, and every tree is faster at the fast corner. No fixed latency
of a virtual clock therefore stands for the partner in every unit and at
both corners. The SDC of a unit times every port against ``core_clock`` at
the clock pin of one of the unit's own flops, the first in name order
(``-reference_pin``), so the partner is clocked with the unit's tree at each
corner. The clock uncertainty then places the partner late for setup and
early for hold by its skew margin.

.. list-table::
   :header-rows: 1

   * - Check
     - Input
     - Output
   * - Setup
     - Launched at the reference flop, captured 50 ps early
     - Launched at the unit's flop, captured 50 ps before the reference
       flop
   * - Hold
     - Launched at the reference flop with 30 ps, captured 25 ps late
     - Held until 25 ps after the reference flop plus the 25 ps hold time
       of the partner

Before clock tree synthesis every clock pin is at the clock edge, so the
synthesis timing of a port path is its budget less the uncertainty. After clock tree synthesis
the skew of the unit's flops to the reference flop is propagated. A path
between two units is checked in both, each with the whole uncertainty,
which the budgets allow for. The output hold check of the driving unit keeps
its outputs until 50 ps after the reference flop, more than the 30 ps that
the receiving unit assumes. The trees of a joined layout may differ from
those of the units, and the budgets must then be derived again from its
timing.

Units measured with the budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three units were timed with the budgets of an earlier derivation of the
table and with the still earlier budgets of 40% on every port that faces
another unit. Each pair of runs
times the same netlist, because Yosys and ABC read no port delay (the flow
passes ABC no clock period from this SDC). The run with the new budgets is
``make synth SYN_TOP=knp_bpu SYN_CORES=2`` and the same for the BTB and the
FTQ. The run with the earlier budgets is the same netlist timed by the same
steps of the flow with the earlier SDC. The BPU and the FTQ were run on the
revision with the FTQ register files, after the table was derived, and the
BTB, whose RTL that revision left as it was, on the revision before.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack, earlier budgets
     - Worst slack, joined budgets
     - Total negative slack, earlier and joined
     - Worst paths with the joined budgets
   * - ``knp_bpu``
     - -466.7 ps, ``i_l1_meta`` to ``o_perc_s0_phist``
     - -175.0 ps
     - -112,572.0 ps, -3,996.0 ps
     - ``i_perc_s3_sum`` to ``o_s3_override`` and ``i_l1_hit`` to
       ``o_s2_pred`` (-123.6 ps), both on paths that fail joined.
       ``i_pd_restart_start`` to ``o_s0_valid`` (-145.9 ps), whose joined
       slack of 96.6 ps is less than its three wires
   * - ``knp_btb``
     - -312.0 ps, ``i_train`` to ``o_train_ready``
     - -196.9 ps
     - -11,017.0 ps, -5,549.2 ps
     - L1 answer register to ``o_l1_meta``, ``o_l1_hit`` (-118.4 ps) and
       ``o_l1_target`` (-80.7 ps), on the S2 override paths that fail
       joined. ``i_s0_valid`` to the macro address (-11.7 ps), whose joined
       slack of 76.5 ps is less than its two wires. The L0 lookup meets its
       budget by 60.9 ps
   * - ``knp_ftq``
     - 10.6 ps, ``i_pd_redirect`` to ``o_pd_restart_ghist``
     - -238.6 ps
     - 0 ps, -4,465.1 ps
     - ``i_commit`` to ``o_btb_train``. The bits of ``o_btb_train`` arrive at
       the BTB from 780.3 ps to 991.7 ps joined, and the BTB needs some of
       them by 779.3 ps, so the one time of the port holds the later bits to
       the earliest need. ``i_redirect_valid`` to ``o_restart_valid``
       (-227.5 ps) and ``i_redirect`` to ``o_flush`` (-184.8 ps) fail joined

On the revision before the FTQ register files the same pairs of runs gave
-402.5 ps and -150.3 ps for the BPU and -46.7 ps and -238.2 ps for the FTQ.
The earlier budgets of the table under Units alone (-483.4 ps, -200.4 ps and
-42.4 ps) are of older revisions. The budgets of the FTQ and the BPU come
from the joined netlist before their change, and the joined design was not
synthesized again. Of the 353 rows, 62 give a unit less time than the joined
netlist uses, by the estimate above. Most lie on the joined paths that fail,
and the others on paths with less slack than their wires, on ports whose bits
have no common window (``o_btb_train`` of the FTQ, ``o_uop`` of the micro-op
cache and ``i_flush`` of the I-cache), or fall short by rounding. A unit
synthesized alone is also mapped flat, while the joined netlist maps each
module in turn, so its delays differ. Before this change the BTB alone took
721 ps from ``i_s1_pc`` to ``o_l0_pred`` where the joined netlist took about
690 ps. The other units were not synthesized with the new budgets, and no
layout was run with them.

Layout results
~~~~~~~~~~~~~~

The first table gives the layouts made with the SDC of the revision before
the present constraints: the budget table derived from the tenth
whole-design run, ports timed against a virtual clock 260 ps late with
minimum delays of 130.2 ps, no clock uncertainty and no port drive or load,
the monitor exception (Timing exceptions) and a hold margin of 20 ps in the
units with macros (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). The layouts
of this revision with the present SDC are in the table after it. Each
figure is printed by
``make pnr-UNIT`` for the unit in its row, and cells are standard cells
without tap and filler cells. The RTL of each unit in the table is that of
earlier revisions. The run time is the wall-clock time of ``make pnr-UNIT``,
with ``PNR_CORES`` given in the row, on a machine shared with other layouts
and a whole-design synthesis.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Utilization
     - Setup slack, WC
     - Hold slack, BC
     - Setup slack, BC
     - Hold slack, WC
     - DRC violations
     - Run time
     - Result
   * - ``knp_dec``
     - 12,163
     - 40%
     - 32.3 ps
     - 9.2 ps
     - 147.8 ps
     - 102.5 ps
     - 0
     - 52 min, 2 cores
     - Pass
   * - ``knp_regs``
     - 7,423
     - 40%
     - -132.5 ps
     - -0.7 ps
     - -158.6 ps
     - 84.7 ps
     - 0
     - 38 min, 1 core
     - Fail, setup on an event input, hold by 0.7 ps
   * - ``knp_align``
     - 16,289
     - 30%
     - 23.3 ps
     - 13.7 ps
     - 69.3 ps
     - 95.3 ps
     - 0
     - 58 min, 2 cores
     - Pass
   * - ``knp_perc``
     - 25,361
     - 40%
     - -69.4 ps
     - 10.4 ps
     - -49.0 ps
     - 56.9 ps
     - 0
     - 60 min, 3 cores
     - Fail, setup on the row index from ``i_s0_ghist``
   * - ``knp_uq``
     - 103,578 after clock tree synthesis
     - 40%
     - -985.0 ps after clock tree synthesis, -923.5 ps in the repair after global routing
     - no violation after global routing
     - not timed
     - not timed
     - not routed
     - stopped at 85 min, 2 cores
     - Fail, setup on ``o_uop``, stopped after global routing

The table below gives the layouts with the present SDC and the budget table
derived from the thirteenth whole-design run, with the ``i_squash`` rows of
the seventeenth (Unit constraints), by ``make pnr-UNIT PNR_CORES=2`` on a
clone of the revision. The rows of ``knp_dec``, ``knp_align``, ``knp_bpu``,
``knp_regs``, ``knp_perc``, ``knp_itlb`` and ``knp_uq`` are of this revision, laid out
three or two at a time beside tests, ``knp_perc`` with 3 cores and
``knp_itlb`` with 1.
``knp_regs`` is unchanged and gave the figures of the revision before
again. The ``knp_itlb`` layout passed global routing and was stopped by the
machine for memory in detailed routing, beside the ``knp_perc`` layout, and
``knp_uq``, run alone with 4 cores after the others, passed global routing
and was stopped for memory in detailed routing at 24.4 GB. The rows of ``knp_ind``, ``knp_btb``, ``knp_uc``, ``knp_ftq``
and ``knp_icache`` are of earlier revisions. ``knp_ind``, ``knp_btb`` and
``knp_ftq`` are unchanged since, with the same budget rows, SDC and
configuration. ``knp_uc`` and ``knp_icache`` changed on this revision and
were not laid out on it, because each of their earlier layouts ran for
hours and was stopped in routing. A run that the machine stopped for
memory is given as stopped.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Utilization
     - Setup slack, WC
     - Hold slack, BC
     - Setup slack, BC
     - Hold slack, WC
     - DRC violations
     - Run time, peak memory
     - Result
   * - ``knp_dec``
     - 12,461
     - 40%
     - -7.1 ps
     - 3.8 ps
     - 112.7 ps
     - 13.0 ps
     - 0
     - 45 min, 5.1 GB
     - Fail, setup from ``i_grp`` into the ``o_uop`` register
   * - ``knp_regs``
     - 7,421
     - 40%
     - -23.5 ps
     - 9.9 ps
     - 17.7 ps
     - 18.6 ps
     - 0
     - 17 min, 3.2 GB
     - Fail, setup on the event input ``i_itlb_miss``
   * - ``knp_align``
     - 16,179
     - 30%
     - -35.5 ps
     - 6.9 ps
     - 39.8 ps
     - 32.4 ps
     - 0
     - 46 min, 6.4 GB
     - Fail, setup on the registered output ``o_pd_redirect``
   * - ``knp_ind``
     - 17,968 and 1 macro
     - 40%
     - -109.9 ps
     - 6.1 ps
     - 24.8 ps
     - 55.3 ps
     - 0
     - 51 min, 7.5 GB
     - Fail, setup from ``i_ras_push_addr`` into the return stack
   * - ``knp_bpu``
     - 14,654
     - 17%
     - -302.7 ps
     - -3.3 ps
     - -23.1 ps
     - 11.3 ps
     - 0
     - 47 min, 7.7 GB
     - Fail, setup from ``i_l0_hit`` to ``o_s0_pc`` through the unit, hold
       by 3.3 ps from ``i_perc_s1_idx`` to ``o_wr_perc_idx`` and setup at
       the fast corner by 23.1 ps from ``i_restart_phist`` to
       ``o_ind_s0_phist``
   * - ``knp_itlb``
     - 36,287 after global routing
     - 30%
     - -253.5 ps after global routing
     - 3.0 ps after global routing
     - -29.4 ps after global routing
     - 3.0 ps after global routing
     - not routed
     - stopped at 79 min in detailed routing, 13.0 GB
     - Fail, setup from ``i_req`` to ``c2_multi_r``, stopped for memory
       beside the ``knp_perc`` layout
   * - ``knp_btb``
     - 55,673 and 16 macros after global routing
     - 40%
     - -302.8 ps after global routing
     - 11.1 ps after global routing
     - 65.9 ps after global routing
     - 77.4 ps after global routing
     - not routed
     - stopped at 101 min, 16.9 GB in detailed routing
     - Fail, setup from the L1 answer register to ``o_l1_hit``, stopped for
       memory
   * - ``knp_uq``
     - 101,660 after global routing
     - 40%
     - -320.9 ps after global routing
     - 12.0 ps after global routing
     - -11.5 ps after global routing
     - 26.5 ps after global routing
     - not routed
     - stopped at 142 min in detailed routing, 24.4 GB, alone on the
       machine with 4 cores
     - Fail, setup from ``i_uc_lane_valid`` to ``o_uc_ready`` through the
       unit, stopped for memory
   * - ``knp_uc``
     - 234,551 and 288 macros after clock tree synthesis
     - 40%
     - -908.6 ps after clock tree synthesis
     - 20.0 ps after clock tree synthesis
     - -250.0 ps after clock tree synthesis
     - 41.8 ps after clock tree synthesis
     - not routed
     - stopped at 279 min in global routing, 7.2 GB
     - Fail, setup from ``i_trim_valid`` to ``o_uop``, stopped after 15 of
       30 congestion iterations of global routing
   * - ``knp_ftq``
     - 70,695 and 15 macros after global routing
     - 40%
     - -312.3 ps after global routing
     - 7.3 ps after global routing
     - -55.8 ps after global routing
     - 11.8 ps after global routing
     - 23,271 after the router's first pass
     - stopped five times in detailed routing, the last at 49 min in its
       second pass at 19.1 GB
     - Fail, setup from ``i_pd_redirect`` to ``o_pd_restart_start`` through
       the unit, stopped for memory and time
   * - ``knp_icache``
     - 122,072 and 24 macros after global routing
     - 40%
     - -490.8 ps after global routing
     - -2.4 ps after global routing
     - -139.7 ps after global routing
     - 72.5 ps after global routing
     - 8,210 at 30% of the router's first pass
     - stopped three times in detailed routing, the last at 21.2 GB
     - Fail, setup from ``i_fetch_valid`` into the prefetcher, stopped for
       memory and time
   * - ``knp_perc``
     - 29,387 and 16 macros
     - 40%
     - -169.9 ps
     - 2.1 ps
     - 58.9 ps
     - 46.8 ps
     - 0
     - 53 min with 3 cores, 14.1 GB
     - Fail, setup from ``i_s0_ghist`` to the macro address of table 15

``knp_dec`` fails by 7.1 ps on the path from ``i_grp``, budgeted to arrive
at 1,553 ps on the joined path ``ftq align dec`` with 826 ps of slack, into
its ``o_uop`` register. The path from ``i_flush`` through the flush mask to
``o_valid`` crosses the unit without a flop, and the budgets leave it 340 ps
between the input at 1,507 ps and the output at 1,897 ps less the
uncertainty.

``knp_regs`` fails on ``i_itlb_miss`` into its event counter (``inc_r[9]``),
whose joined path (``btb bpu uc icache itlb regs``) has 365 ps of slack,
less than its five wires and six uncertainties, so the input arrives at
2,502 ps.

``knp_align`` fails on ``o_pd_redirect``, which leaves a flop. Its joined
path (``align ftq bpu perc``) has 215 ps of slack, less than its three wires
and four uncertainties, and the row gives the output 156 ps after the clock,
106 ps once the uncertainty is counted.

``knp_ind`` fails on ``i_ras_push_addr`` into the return stack entries. The
joined path (``btb bpu ind``) has 289 ps of slack, 89 ps more than its two
wires and three uncertainties, so the input arrives at 2,401 ps. The stack
part of the path, which the joined netlist times at about 140 ps, takes
226 ps placed, with a buffer for the fan-out to the 32 entries.

``knp_bpu`` fails on ``i_l0_hit`` to ``o_s0_pc``, through the next-PC
select without a flop. The budgets leave the path 742 ps between the input
at 1,013 ps and the output at 1,805 ps less the uncertainty, and the placed
path takes 1,045 ps. At the fast corner setup fails by 23.1 ps from
``i_restart_phist`` to ``o_ind_s0_phist``, and hold by 3.3 ps from
``i_perc_s1_idx`` to ``o_wr_perc_idx``, a wire through the unit without a
cell, because the units without macros repair hold to no margin.

The ITLB's global routing ends at 30% utilization and 0.50 density
(``syn/config.mk``) without congestion, in 19 minutes. Its detailed routing
was stopped by the machine for memory at 13.0 GB after 44 minutes, beside
the ``knp_perc`` layout, so the figures are those of ``make
pnr-stopped-knp_itlb PNR_STAGE=5_1_grt``. Its worst path runs from ``i_req`` into the lookup
register (``c2_multi_r``), on the joined path ``btb bpu ftq icache itlb``
with 53 ps of slack, less than its four wires.

``knp_btb``, ``knp_uq`` and ``knp_uc`` were stopped when the machine ran
short of memory or of time, and their figures are those of ``make
pnr-stopped-UNIT`` at the stage named in the table. The queue's global
routing took 52 minutes and its detailed routing grew past the 24 GB of the
machine within 21 minutes. The BTB's worst path
leaves the L1 answer register for ``o_l1_hit`` (joined ``btb bpu ftq
icache``, 22 ps of slack). The queue's worst path runs from
``i_uc_lane_valid`` to ``o_uc_ready`` through the unit (joined ``uc uq``,
38 ps), where the budgets leave 278 ps between the input at 1,276 ps and the
output at 1,604 ps less the uncertainty, and ``o_uop`` no longer fails, because its bits that reach only the
back end take that port's budget. The micro-op cache's worst path runs
from ``i_trim_valid`` at 196 ps through the lane mask to ``o_uop``, due at
807 ps, on the joined path ``ftq uc uq`` with 97 ps of slack, and takes
about 1,470 ps after clock tree synthesis. Its global routing had done the
pin access of its 288 macros in 35 minutes and 15 of 30 iterations against
overflow when it was stopped. The FTQ's worst path runs from
``i_pd_redirect`` to ``o_pd_restart_start`` through the unit, on the joined
path ``uc ftq bpu perc`` with 191 ps of slack, less than its three wires and
four uncertainties. Its detailed routing took 28 minutes for the first pass
and up to 19.1 GB. The I-cache's worst path runs from ``i_fetch_valid`` into
the prefetcher's reach register, on the joined path ``btb bpu ftq icache``
with 31 ps of slack, less than its three wires; its clock tree reaches the
reference flop 650 ps after the clock port, and its detailed routing held
21.2 GB at 30% of the first pass.

``knp_perc`` is the first unit with more than one macro routed to the end.
Its router left 6,667 violations after the first pass, 704 after the
second, 373 after the third and none after the fourth, in 34 of its 53
minutes, at 14.1 GB with 3 threads. Its worst setup path runs from
``i_s0_ghist``, due at 2,220 ps on the joined path ``port ftq bpu perc``
with 68 ps of slack, through the index hash to the address pins of the
table-15 macro. Hold passes at both corners.

The paths of these failures have less joined slack than their wires, their
uncertainties and what a layout adds to each segment, which the segment
allowance of the derivation shares but does not reserve.

The paragraphs below are of the layouts in the first table, with the
earlier SDC.

``knp_dec`` passes. Compressed parcels are now decoded beside the 32-bit
decode instead of being expanded in front of it (``doc/dec.rst``), and the
lane valids leave the output register without the flush mask. A first run
with the flush mask still on the lane valids failed setup after global
routing by 4.4 ps on 6 endpoints, from ``i_flush`` to ``o_lane_valid``
without a flop (344 ps between the two budgets), and was stopped. In the
second run the router left 6,609 violations after its first pass, 1,373
after its third, 70 after its fourth and none after its eighth, at a peak of
4.7 GB, and detailed routing took 43 of the 52 minutes. Clock tree synthesis
and the repair after global routing found no setup or hold violation.

``knp_align`` passes with the block ends prepared for each end offset and
chosen late by the prediction (``doc/align.rst``). Its worst setup path
starts at ``i_flush``. Clock tree synthesis and the repair after global
routing found no hold violation. The router left 8,961 violations after its
first pass, 2,079 after its second, 75 after its fourth and none after its
sixth, at a peak of 6.5 GB, in 47 of the 58 minutes. A run of the revision
before the budget table of the tenth run, with the table of the seventh,
passed as well (0.7 ps setup at the slow corner, 14.0 ps hold at the fast
corner, 16,276 cells, 36 minutes with 3 cores).

``knp_perc`` fails setup on its row index. The worst path runs from
``i_s0_ghist[116]``, which the budget table gives an arrival of 2,230 ps,
through the index hash and the address select to the address pins of the
macros (-69.4 ps at the slow corner, -49.0 ps at the fast corner). The
macros' clock pins are reached about 380 ps after the clock pin. Three
changes went into this run. The training ready no longer depends on
``i_train`` (``doc/perc.rst``), the monitor outputs are false paths, and
hold is repaired to 20 ps. Together they cleared the earlier failures on
paths through the unit and at the macro write data (hold now 10.4 ps at the
fast corner). The direction is formed in S2 and selected by the hint in
S3, which cleared a failure of up to 475.8 ps on ``o_s3_dir`` that a run
with the budget table of the tenth run and the direction still formed in S3
showed after clock tree synthesis. That run was stopped in detailed routing
and a first run of this revision was stopped by the machine in the first
pass of the router when memory ran out beside three other layouts. The
layout was continued from its global routes. The router left 5,230
violations after its first pass, 542 after its second and none after its
seventh, at a peak of 13.7 GB, in 38 minutes. This is the second run of the
unit against its setup failures, and the index path is listed as a known
issue.

``knp_uq`` was laid out for the first time. Synthesis took 4 minutes and
gave 102,982 cells. After clock tree synthesis and its repair, setup failed
on 1,033 endpoints, the worst by 985.0 ps at ``o_uop[1465]``, and hold
passed after 41 hold buffers. The failing paths leave the output register
and pass a carry chain that forms the micro-op fields which the queue adds
after its register, and they end at ``o_uop``. The budget table gives every
bit of ``o_uop`` the required time of 575 ps of its worst joined path, which
ends in the event counters of ``knp_regs`` (joined slack 2,036 ps), while
the bits that the carry chain forms go to the back-end port only. The timing
repair after global routing left 1,154 failing endpoints, the worst by
923.5 ps at ``o_uop[1451]``, with no hold violation, and the run was stopped
there when the time set for these runs ended, so its figures are those that
the repair printed and the unit has no routed database. The RTL and the
budget table were left unchanged.

``knp_regs`` fails as it did in its earlier run (-132.4 ps). Its one failing
setup path runs from ``i_itlb_miss`` through a buffer and an AND gate into
the event register (``inc_r``). The budget table gives that input an
arrival of 2,547 ps, because the joined slack of its path (435 ps) is shared
in proportion to arrival time and the event register is the last stage of
the path. The register block's clock tree reaches its flops 126 ps after the
clock pin, 134 ps earlier than the 260 ps of the I/O clock, and setup at
those flops loses the difference. Hold at the fast corner fails by 0.7 ps,
because the units without macros repair hold to no margin. The RTL was left
unchanged, and this is the second run of the unit with the same setup
result.

The second table gives the earlier layouts, made with earlier budget tables
and configurations. Each figure of a finished run is printed by ``make
pnr-UNIT`` for the unit in its row, and cells are standard cells without
tap and filler cells. A run that was stopped printed no figures. Its cells
and slack are read from its last database by ``make pnr-stopped-UNIT
PNR_STAGE=...`` (``syn/pnr_stopped.tcl``), which routes a database saved
after global routing (``5_1_grt``) globally again, because the flow keeps no
parasitics of the global routes. An earlier database is timed with wires
estimated from placement, and with an ideal clock if no clock tree has been
built (``3_place``). The run time is the wall-clock time of ``make pnr-UNIT``. ``knp_regs`` was
run with ``PNR_CORES=1``, the last runs of ``knp_perc`` and
``knp_align`` with ``PNR_CORES=3`` and every other unit with
``PNR_CORES=2``, on a machine shared with a whole-design synthesis and test
builds. A run is
stopped when the router still has more than 1,000 violations after its fifth
iteration or when the run passes 100 minutes (75 minutes for the BPU, no
time limit for the last run of the ITLB). A run is also stopped when the
available memory of the machine falls below 3 GB (2.5 GB for the runs with
``PNR_CORES=3`` and the last run of the ITLB). For a run stopped in clock tree synthesis, the figures that the
timing repair printed last are given beside those of the placed database.

.. list-table::
   :header-rows: 1

   * - Unit
     - Target
     - Cells
     - Utilization
     - Setup slack, WC
     - Hold slack, BC
     - DRC violations
     - Run time
     - Result
   * - ``knp_regs``
     - ``make pnr-knp_regs``
     - 5,007
     - 40%
     - 723.0 ps
     - 42.3 ps
     - 0
     - not recorded
     - Pass
   * - ``knp_dec``
     - ``make pnr-knp_dec``
     - 12,988
     - 40%
     - 57.1 ps
     - 50.6 ps
     - 0
     - 62 min
     - Pass
   * - ``knp_bpu``
     - ``make pnr-knp_bpu``
     - 13,255 after global routing
     - 17%
     - -573.9 ps after global routing
     - 25.4 ps after global routing
     - 2,362 at 80% of the first pass
     - stopped at 75 min
     - Fail, stopped in detailed routing
   * - ``knp_ind``
     - ``make pnr-knp_ind``
     - 18,057
     - 40%
     - 414.5 ps
     - 32.5 ps
     - 0
     - 83 min
     - Pass
   * - ``knp_itlb``
     - ``make pnr-knp_itlb``
     - not read
     - 40%
     - -378.6 ps after global routing
     - no violation after global routing
     - 8,997 after the first pass, 1,291 after the second
     - 116 min, stopped
     - Fail, setup on a joined path, stopped in detailed routing for memory
   * - ``knp_ftq``
     - ``make pnr-knp_ftq``, ``make pnr-stopped-knp_ftq PNR_STAGE=3_place``
     - 123,880 after placement
     - 40%
     - -209.7 ps after placement, -108.4 ps in clock tree repair
     - 51.5 ps after placement, -292.5 ps in clock tree repair
     - not routed
     - stopped at 100 min
     - Fail, stopped in clock tree synthesis
   * - ``knp_perc``
     - ``make pnr-knp_perc``
     - 24,082
     - 40%
     - -62.3 ps
     - -6.4 ps
     - 0
     - 61 min
     - Fail, setup on paths that cross the unit, hold at macro write data
   * - ``knp_align``
     - ``make pnr-knp_align``
     - 15,564
     - 30%
     - -450.5 ps, -42.8 ps without the reset path
     - 16.4 ps
     - 0
     - 75 min
     - Fail, setup on the prediction read
   * - ``knp_icache``
     - ``make pnr-knp_icache``
     - 109,488 after synthesis
     - 40%
     - not timed
     - not timed
     - not routed
     - stopped at 21 min
     - Fail, stopped in macro placement
   * - ``knp_btb``
     - ``make pnr-knp_btb``
     - 50,321 after synthesis
     - 40%
     - not timed
     - not timed
     - not routed
     - stopped at 21 min
     - Fail, stopped in macro placement

The ``knp_align`` row is the run with the budget table of the seventh
whole-design run, before the reset exception of Timing exceptions was added.
The router left 7,274 violations after its first pass, 183 after its fourth
and none after its eighth, at a peak of 6.7 GB, and detailed routing took 46
minutes. A first detailed routing of the same placement was stopped in its
second pass when the available memory of the machine fell below 2.5 GB, and
the 75 minutes leave it out. The worst path runs from ``i_rst_n`` to
``o_pd_redirect_valid`` (-450.5 ps), and the run was timed again with the
exception (``set_false_path`` read on the final database), which leaves 40
endpoints failing, every one from ``i_pred_rd`` into the group register
(``grp_r``), worst -42.8 ps. That input arrives at 1,175 ps and its path
passes 23 cells. The fast corner gives -413.7 ps setup on the reset path and
none on the others, and the slow corner a hold slack of 95.7 ps.

In their earlier runs ``knp_regs`` and ``knp_dec`` passed. Those runs printed a setup slack at the
fast corner of 966.0 ps for ``knp_regs`` and 309.4 ps for ``knp_dec``, and
a hold slack at the slow corner of 30.3 ps and 23.4 ps. The router left
5,788 violations on ``knp_dec`` after its first pass, 1,291 after its third
and none after its fifth, with each of the early passes taking about ten
minutes. The worst setup path of ``knp_dec`` runs from ``i_flush`` to
``o_lane_valid`` without a flop, so it is timed against the 520.8 ps that
the port budgets leave to a path crossing a unit, and it meets them by
57.1 ps. Its worst hold path at the slow corner starts at the ``i_grp``
input.

The BPU fails timing on paths that cross it without a flop, as it did after
synthesis (-483.4 ps), and on nothing else. After global routing 378
endpoints fail at the slow corner, every one of them an output reached from
an input, with a total negative slack of -154,668 ps. The flop-to-flop and
input-to-flop paths meet timing. At the fast corner the worst setup slack is
-39.2 ps, from ``i_l1_hit`` to ``o_perc_s0_ghist`` again, and at the slow
corner the worst hold slack is 17.9 ps. The
worst path to each group of outputs is listed below.

.. list-table::
   :header-rows: 1

   * - Start point
     - End point
     - Slack, WC
   * - ``i_l1_hit``
     - ``o_perc_s0_ghist``
     - -573.9 ps
   * - ``i_l1_hit``
     - ``o_s0_pc``
     - -570.9 ps
   * - ``i_l1_hit``
     - ``o_s0_valid``
     - -568.1 ps
   * - ``i_l1_hit``
     - ``o_perc_s0_valid``
     - -567.0 ps
   * - ``i_l1_hit``
     - ``o_ind_s0_valid``
     - -565.8 ps
   * - ``i_l1_hit``
     - ``o_ind_s0_phist``
     - -562.5 ps
   * - ``i_l1_hit``
     - ``o_perc_s0_phist``
     - -561.7 ps
   * - ``i_l1_hit``
     - ``o_ras_push_addr``
     - -542.1 ps
   * - ``i_perc_en``
     - ``o_ras_pop``
     - -511.1 ps
   * - ``i_perc_en``
     - ``o_wr_valid``
     - -507.4 ps
   * - ``i_perc_en``
     - ``o_ras_push``
     - -504.2 ps
   * - ``i_perc_en``
     - ``o_s2_live``
     - -480.9 ps
   * - ``i_l1_hit``
     - ``o_s2_override``
     - -448.1 ps
   * - ``i_perc_en``
     - ``o_s3_override``
     - -444.3 ps
   * - ``i_perc_en``
     - ``o_s2_valid``
     - -374.9 ps
   * - ``i_perc_s3_sum``
     - ``o_l0_wr_valid``
     - -335.8 ps
   * - ``i_l1_hit``
     - ``o_s2_pred``
     - -271.0 ps
   * - ``i_btb_ready``
     - ``o_wr_pred``
     - -172.0 ps
   * - ``i_l1_hit``
     - ``o_s2_src``
     - -137.2 ps
   * - ``i_perc_en``
     - ``o_s3_pred``
     - -60.2 ps
   * - ``i_perc_en``
     - ``o_l0_wr_pred``
     - -45.4 ps

The slack is about 90 ps worse than after synthesis. The worst path passes
26 cells, five of them buffers added in placement. The flow's timing repair spent 20 minutes
after clock tree synthesis and 22 minutes after global routing on these
endpoints and moved the worst slack by less than 100 ps. Global routing left
no overflow (15.5% of the routing resources used). The router's first pass
had reached 80% with 2,362 violations when the run passed 75 minutes and was
stopped, 16 minutes into detailed routing. The BPU RTL and the port budgets
were left unchanged.

``knp_ind`` passes. The macro placer put its 256x256 macro at the left edge
of the core in 9 minutes, clock tree synthesis added 748 hold buffers, and
the repair after global routing added none. The router left 5,444
violations after its first pass, 848 after its second, 591 after its third
and none after its eighth, and detailed routing took 59 of the 83 minutes.
The worst setup path runs from the top-of-stack pointer of the return
address stack (``u_ras.o_tos``) to ``o_ras_ckpt``. The worst hold path at
the fast corner runs from the row register of the clear sweep to the
address pins of the macro. The same run prints a setup slack at the fast
corner of 473.3 ps and a hold slack at the slow corner of 28.1 ps.

The ITLB row is the run with the SDC of Unit constraints and the flow's
default cap on repair buffers, with the budget table derived from the
revision before the I-cache split (the ITLB's RTL has not changed since).
Its repair after clock tree synthesis (19 minutes) found no hold violation
and left setup failing by 323.8 ps at the multi-hit register of C2
(``c2_multi_r``). That input's budget comes from the back-end redirect
through the FTQ, the micro-op cache handshake and the I-cache request, a
path that fails in ``make synth`` as well. After global routing the worst
setup slack was -378.6 ps over 253 endpoints, with no hold violation. The
router left 8,997 violations after its first pass and 1,291 after its
second, at a peak of 11.8 GB, and the run was stopped in the third pass when
the available memory of the machine fell below 2.5 GB beside a whole-design
synthesis and test builds.

Earlier runs of ``knp_itlb``, with inputs timed against the clock at the
port, stopped in clock tree synthesis at the default cap after 6,793 hold
buffers, then met setup (0.1 ps) and hold after global routing with the cap
raised and 8,373 hold buffers, and were stopped three times in detailed
routing for memory at about 10.5 GB.

``knp_ftq`` was stopped at 100 minutes, 63 minutes into clock tree
synthesis, so it has neither global routes nor a routed database. Placed
and timed with an ideal clock, it fails setup only on paths that cross it
without a flop. The worst runs from ``i_pd_redirect`` to
``o_pd_restart_start`` (-209.7 ps, -49,116 ps in total), the path that
synthesis had already found failing into ``o_room`` (-42.4 ps). Hold meets
timing at both corners with the ideal clock. The clock tree reaches 17,594
flops. The setup repair after it left 711 of its 939 failing endpoints, the
worst at -108.4 ps into ``o_pd_restart_start``. Hold then failed on 16,792
endpoints by up to 370.3 ps, the worst at the ``o_ind_train`` flops, which
load the commit target straight from ``i_commit``. When the run was stopped, the hold
repair had brought the worst to -292.5 ps and the total to -91,242 ps, and
had grown the cell area by 5.8%.

``knp_perc`` first stopped after 10 minutes in clock tree synthesis,
because detailed placement could not place 28 of the 1,830 hold buffers
that the repair had added. The macro placer had put the 16
``fakeram_256x64`` macros in two groups of columns against the left and
right edges of the core (187 um square), 4 um to 5 um apart and about 2 um
from the core edge, so the halos of 2 um closed or nearly closed every
channel beside a macro. The 28 buffers belonged to input pins on the left
edge behind these macros, and detailed placement found no free site within
its limit of 500 sites across and 100 rows up or down.

With the macro grid described above, at the same utilization of 40% and
with the same halos, the three column pairs stand 18 um apart and 18 um
from the left and right core edges, and the rows leave 25 um to the top and
bottom edges. Clock tree synthesis then added 3,640 hold buffers and placed
every one of them, and the repair after global routing added 321 more.
Global routing left no overflow (8.7% of the routing resources used). The
router left 4,849 violations after its first pass, 671 after its second, 29
after its fourth and none after its seventh. Detailed routing took 42 of
the 61 minutes and peaked at 12.9 GB. Every net is routed.

The layout fails timing in two ways. Setup fails at the slow corner on 68
endpoints (-1,887.0 ps in total), and every one of them is an output
reached from an input without a flop, timed against the 520.8 ps that the
budgets leave to such a path:

.. list-table::
   :header-rows: 1

   * - Start point
     - End point
     - Endpoints
     - Slack, WC
   * - ``i_train``
     - ``o_train_ready``
     - 1
     - -62.3 ps
   * - ``i_train``
     - ``o_mon_train_valid``
     - 1
     - -61.9 ps
   * - ``i_s0_pc``
     - ``o_mon_read_idx``
     - 64
     - -49.1 ps
   * - ``i_train``
     - ``o_mon_train``
     - 2
     - -33.6 ps

The worst path passes 15 cells, 5 of them buffers. Hold fails at the fast
corner on 67 write-data pins of four macros (tables 4, 5, 7 and 8) by up to
6.4 ps (-160.2 ps in total). Each of these paths runs from an
``o_mon_write`` flop through one AND gate to the macro, against the 50 ps
hold time of the macro's liberty. The flow repairs timing after clock tree
synthesis and after global routing, and the report after global routing
still counted 2 hold violations. On the wires extracted from the routed
layout 67 endpoints fail, and no repair follows detailed routing. The same run prints a setup slack at the
fast corner of 241.6 ps and a hold slack at the slow corner of 57.4 ps.
The RTL, the budgets and the halos were left unchanged.

``knp_icache`` and ``knp_btb`` were started together after the ITLB had
been stopped, and both were stopped after 21 minutes in macro placement,
when the available memory of the machine fell below 3 GB again. The I-cache
had spent 8 minutes in synthesis and 10 minutes in the macro placer with its
24 macros on a die 334 um square. The BTB spent 14 minutes in synthesis,
most of it in ABC, and was 2 minutes into placing its 16 macros on a die
275 um square. Neither reached placement, so neither has been timed.

With the macro grid, the BTB, the I-cache and the micro-op cache were each
run alone through the flow of ``make pnr-UNIT`` as far as the floorplan,
and the BTB on through placement. The macro positions were read back from
``2_floorplan.odb``. The table gives the channels as placed, measured
between macro edges. In every unit the macros of a pair stand 4.1 um apart
and the rows of a block 4.06 um to 4.11 um apart, every pin edge faces a
channel of at least the width given, and no two macros overlap.

.. list-table::
   :header-rows: 1

   * - Unit
     - Die
     - Macros
     - Between pairs and at the side edges
     - Above and below each block
   * - ``knp_btb``
     - 275.2 um square
     - 16 ``fakeram_256x128``, 2 rows of 4 pairs
     - 24.6 um
     - 50.4 um
   * - ``knp_icache``
     - 335.0 um square
     - 8 ``fakeram7_256x256``, 2 rows of 2 pairs
     - 63.9 um
     - 24.2 um
   * - ``knp_icache``
     - 335.0 um square
     - 8 ``fakeram_256x64``, 1 row of 4 pairs
     - 36.6 um
     - 24.2 um
   * - ``knp_icache``
     - 335.0 um square
     - 8 ``fakeram7_128x64``, 1 row of 4 pairs
     - 36.6 um
     - 24.2 um
   * - ``knp_uc``
     - 335.3 um square
     - 288 ``fakeram_32x46``, 16 rows of 9 pairs
     - 18.7 um
     - 46.2 um

The BTB took 9 minutes in synthesis, 1 minute in the floorplan (5 seconds
of it in macro placement) and 9 minutes in placement. Global placement
stopped at an overflow of 0.098 at a target density raised from 0.55 to
0.566 by its timing mode. Its routability mode kept the iteration of least
congestion (1.081 weighted), which did not reach its own target, with 0.56%
of the routing tiles overflowed. Detailed placement placed every cell, at
most 20.3 um from its global position. With an ideal clock and wires
estimated from placement, the worst setup slack was -351.0 ps. The I-cache
took 7 minutes in synthesis and 4 minutes in the floorplan, and the
micro-op cache 7 minutes and 12 minutes. Macro placement took 5 seconds and
9 seconds of these. These floorplans were run on the budget table
derived from the seventh run, which had no budget for ``i_uc_open``,
``i_uc_ready`` and ``i_uc_served_past`` of the I-cache nor for
``o_fetch_open`` and ``o_served_past`` of the micro-op cache, so those ports
were left unconstrained there and neither unit was timed. The table of the
tenth run has rows for them.

``knp_align`` was started twice on an earlier configuration (40% and 0.60)
and stopped in detailed routing both times. In the second of those runs
the first pass of the router had reached 90% after 42 minutes with 5,955
violations, and global routing had left no overflow. The aligner is now
laid out at 30% and 0.50, on a die 76 um square. Clock tree synthesis added
61 hold buffers. After global routing (no overflow, 19.7% of the routing
resources used) the flow's own report gave a worst setup slack of 170.8 ps,
from ``i_blk`` to the held block register, a worst hold slack of 14.6 ps at
the slow corner, no setup or hold violation at either corner and 14,168
instances, tap and end cells included. These figures were not read again
with ``make pnr-stopped-knp_align``. The first run was stopped after 14
minutes at 50% of the router's first pass with 1,773 violations, when the
available memory of the machine fell below 2.5 GB while a Verilator
netlist build ran beside it. The router itself used about 4 GB. The layout
was continued from its global-routed database. The router left 8,039
violations after its first pass, 2,560 after its second, 2,278 after its
third, 73 after its fourth and 8 after its fifth, mostly end-of-line keepout
and spacing on M2 in the early passes. The run was stopped at the end of
the time set for these runs, 40 minutes after it was continued, during the
sixth pass, so the aligner has no routed database and no final figures.

An earlier run of ``knp_uq`` was stopped after 18 minutes while ABC was
still mapping it. ``knp_uc`` and ``knp_icache`` have been run only as far
as the floorplan (above). ``make pnr`` as a whole has not been run.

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
     - Icarus, then Yosys and Verilator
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
build and is never committed. For the whole design these models are
flattened into the unit modules before Verilator reads the netlist (Top-level
test on the netlist).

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
   * - ``knp_ftq``
     - Five commit-side register files
     - Read again in every cycle at the next commit index. A write that
       meets the read is forwarded from a register (sums and prediction) or
       cannot meet a commit (S1 and S2 fields)
     - 93

Of these, only the micro-op cache had used read data after its cycle. Its
chain data select read the data arrays in every cycle that a hit waited in
C2, and under this model ``top_random``, ``top_uc_collide`` and
``top_copy40`` failed in the micro-op cache model until the re-read was
added. A register after the way select would have cost 3,696 flops (two
windows of 24 slots of 77 bits). The re-read costs none and changes neither
throughput nor the redirect latencies.

``test-fakeram`` (part of ``make test``, Verilator) and ``make
gate-fakeram`` (Icarus) run each of the nine macro models through
``knp_ram_macro`` with random reads and writes, and the model of
``fakeregfile_32x46`` directly with a random read and write in each cycle.
A register file read of the word written in the same cycle must read as X in
Icarus and is only counted in Verilator. They compare the read data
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

Every valid, lane valid, ready, hit or fault bit that leaves a unit is
formed from reset flops or qualified by a reset valid inside the unit that
drives it. The whole-design synthesis maps each unit apart, so a receiver
that ignores a bit while its valid is low need not hold an unknown value of
it back in its own mapping. The outputs below carry the qualification.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Known after reset through
   * - ``knp_uc``
     - ``o_lane_valid``
     - ANDed with ``o_valid``, the C3 valid
   * - ``knp_align``
     - ``o_grp.lane_valid``
     - ANDed with ``o_grp_valid``
   * - ``knp_uq``
     - ``o_dec_ready``, ``o_uc_ready``
     - High while the stream's valid is low, so the pointer compare of an
       empty group is not read
   * - ``knp_itlb``
     - ``o_resp.hit``, ``o_resp.fault``, ``o_resp.fault_next``
     - No hit and no fault without a request in C2
   * - ``knp_perc``
     - ``o_s3_dir``
     - Zero unless S2 held a lookup, from a reset flag
   * - ``knp_bpu``
     - ``o_ras_restore_push``, ``o_ras_restore_pop``, ``o_ras_restore_undo``
     - ANDed with ``o_ras_restore``
   * - ``knp_bpu``
     - ``o_l0_wr_keep``
     - ANDed with the S3 valid
   * - ``knp_bpu``
     - ``o_s2_ptr``, ``o_s3_ptr``
     - Reset registers, which the FTQ's ``o_s3_started`` compares
   * - ``knp_icache``
     - ITLB request address and tag valid read of an idle cycle
     - The prefetcher's line registers are reset, because an idle cycle
       reads line 0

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
options of ``top_smoke`` with the Makefile's seed. The netlist also gives
the stack model no predecode override and the redirect counters no forced
training, because both are read inside the design.

Verilator inlines every cell instance of a netlist into its parent, one
instance at a time, and on a netlist this pass takes most of the
verilation. The netlist of ``knp_ftq`` alone (129,043 cells) took 11 minutes
48 seconds to verilate, 502 seconds of it in inlining. The target therefore
has Yosys flatten the cell models into the unit modules first. The
synthesized netlist keeps ``keep_hierarchy`` on every unit module and RAM
macro wrapper, so only the cell instances are flattened, and the fakeram
macros are read as black boxes (``syn/knp_fakeram_stubs.sv``). Yosys runs
``proc``, ``flatten`` and ``opt_clean -purge`` and writes the ``knp_``
modules back. ``opt_clean`` removes only wires and cells that drive nothing,
such as the second flop of each ``DFFHQx4`` model, which feeds the unused
inverted output. No logic is remapped or optimized. To bound the memory of
Yosys, the netlist is cut at module ends into parts of about 20 MB
(``GATE_TOP_PART_BYTES``), and each part is flattened in its own run. The
netlist lists its modules by name, so a part may hold a module without its
parent, and Yosys first removes the top attribute of ``knp_ifu``, because
``flatten`` drops every module of a part that the top module does not reach.

Verilator's preprocessor takes at most 40,000 tokens a line, and Yosys
writes each wide port connection as one concatenation, so the target then
breaks every line longer than 10,000 characters after each comma between
escaped names. The testbench and the flattened netlist are verilated with
``-O1 -fno-dfg``, ``--x-assign unique`` and ``--x-initial unique``, and the
run has ``+verilator+rand+reset+2``, so every flop of the netlist starts at
a random value and only the reset brings it to a known one. The C++ is
compiled with ``-O0`` by a separate ``make`` of the generated makefile,
after Verilator has exited, because ``--build`` keeps the verilation's
memory while the compilers run. The steps run in this order.

.. list-table::
   :header-rows: 1

   * - Step
     - Tool
     - Wall time
     - Peak memory
   * - Reset check, build
     - Icarus ``iverilog``
     - 1 minute 30 seconds
     - 7.1 GB
   * - Reset check, run of 1,206 cycles
     - Icarus ``vvp``
     - 3 minutes 57 seconds
     - 2.5 GB
   * - Cell flattening, 4 parts
     - Yosys
     - 5 minutes 20 seconds
     - 3.7 GB
   * - Verilation
     - Verilator
     - 10 minutes 5 seconds
     - 8.3 GB
   * - C++ build, 4 jobs
     - gcc
     - 3 minutes 45 seconds
     - 7.7 GB for the 4 jobs together
   * - ``top_smoke``
     - Verilator binary
     - 11 seconds
     - 79 MB

The times were measured by ``make gate-top JOBS=4`` beside other jobs on
an 8-core machine with 24 GB. The whole target took 24 minutes 49 seconds,
and its largest process took 8.3 GB (``/usr/bin/time -v``). The memory of
each step is that of its largest process from ``/usr/bin/time -v`` on the
step run alone, except for the verilation, which is that of the whole
target, and for the C++ build, which is the sum of the compilers sampled
every 10 seconds.

The other builds measured are listed below. The first three used the
``knp_ftq`` module of the netlist of the second run under Results, above,
and the next three the whole of that netlist. The last two used the netlist
of the present revision through ``make gate-top JOBS=4``.

.. list-table::
   :header-rows: 1

   * - Build
     - Result
   * - ``knp_ftq`` as synthesized
     - Verilation in 11 minutes 48 seconds, 2.8 GB
   * - ``knp_ftq`` as synthesized, ``-fno-inline``
     - Stopped after 7 minutes at 2.3 GB, still verilating
   * - ``knp_ftq``, cells flattened
     - Verilation in 2 minutes 22 seconds, 1.7 GB
   * - Whole design, cells flattened in one Yosys run
     - 6 minutes 9 seconds, 10.2 GB
   * - Whole design, cells flattened, ``-O1`` and ``--build``
     - Verilation and C++ build in 23 minutes 15 seconds, 9.0 GB.
       ``top_smoke`` passes
   * - Whole design, cells flattened, ``-fno-dfg``
     - Verilation in 10 minutes 47 seconds, 7.9 GB
   * - ``make gate-top`` with DFG and C++ at ``-O1``
     - Verilation in 10 minutes 24 seconds, 9.5 GB, and 282 MB of C++
       compiled in 8 minutes 52 seconds. 30 minutes 34 seconds in all.
       ``PASS gate_top``
   * - ``make gate-top`` with ``-fno-dfg`` and C++ at ``-O1``
     - Verilation in 10 minutes 28 seconds, 8.3 GB, and 385 MB of C++
       compiled in 17 minutes. 38 minutes 10 seconds in all.
       ``PASS gate_top``

DFG is Verilator's data-flow optimizer. Without it the verilation takes
1.2 GB less and the C++ is larger. At ``-O0`` that C++ compiles in 3 minutes
45 seconds instead of 17 minutes, and ``top_smoke`` runs for 11 seconds
instead of 4.

Hierarchical verilation (``--hierarchical`` with a ``hier_block`` per unit)
was not run on the netlist. Each unit would still inline its own cells, and
Verilator gives every child verilation the full list of source files, so
each one would parse the whole netlist again. Verilator held 4.9 GB after
parsing the flattened netlist and the testbench.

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
   * - ``make gate-top``, reset in Icarus
     - ``knp_ifu`` of the present revision
     - ``PASS ifu_gate``: every control output known in reset and for the
       1,200 checked cycles after it, 8 read requests and no walk accepted
   * - ``make gate-top``, ``top_smoke`` in Verilator
     - ``knp_ifu`` of the present revision
     - ``PASS``: the 858 committed instructions of Spike's trace matched
       as micro-ops, 151 blocks committed, 90 mispredict redirects,
       1,041 cycles. The target ends with ``PASS gate_top``

The netlist of the ``make gate-top`` runs is that of the whole-design ``make
synth`` on the present revision (seventeenth run). ``make gate-top JOBS=2``
took 24 minutes beside two unit layouts. ``top_smoke`` also passed on the
netlist of the second run under Results, above, which is of the revision
before the registered hit operands and the line register of the micro-op
cache. That netlist was flattened in one Yosys run and built with
``--build``. The testbench of ``make gate-top`` was also built with
``KNP_NETLIST`` defined and the RTL in place of the netlist, and
``top_smoke`` passes in that build, which shows that the testbench runs and
passes without the monitors that it leaves out.
