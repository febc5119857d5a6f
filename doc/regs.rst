Control registers (knp_regs)
============================

``knp_regs`` is the APB slave of the front end. It holds the control
registers, turns writes of ``FLUSH`` into one-cycle flush requests and keeps
the nineteen event counters. The offsets, fields and the rules that software
sees are given in the register map.

APB access
----------

Every transfer completes in its access phase. ``o_pready`` equals
``i_rst_n``, so it is high in every cycle out of reset, including the first,
and low in reset. The address is decoded in the access phase only, and
``o_prdata`` and ``o_pslverr`` are combinational from the address, the
register contents and ``i_flush_pred_busy``. Outside a read access
``o_prdata`` is 0, and ``o_pslverr`` is high only in an access phase.

A transfer whose access phase waits through a reset completes in the first
cycle after it, with the registers at their reset values. The setup phase is
not used, so such a transfer needs no setup phase after the reset.

A write to ``CTRL`` or ``THETA`` appears at ``o_ctrl`` or ``o_theta`` in the
cycle after its access phase. A write of 1 to a ``FLUSH`` bit raises the
matching output for exactly the cycle after the access phase. Because APB
puts a setup phase between two access phases, two requests are never in
consecutive cycles.

``FLUSH`` bit 2 reads ``i_flush_pred_busy``. The predictor must raise it in
the cycle after ``o_flush_pred`` and keep it high until the sweep ends, so a
read that follows the write, at least two cycles later, already returns 1.
An assertion checks this at the ports.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_clk``, ``i_rst_n``
     - 1, 1
     - in
     - Clock and synchronous reset, active low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - 1 each
     - in
     - APB control
   * - ``i_paddr``
     - ``APB_ADDR_W`` (12)
     - in
     - Byte address
   * - ``i_pwdata``, ``o_prdata``
     - 32, 32
     - in, out
     - Write and read data
   * - ``o_pready``, ``o_pslverr``
     - 1, 1
     - out
     - Ready, and error for an unmapped or unaligned address or a write to
       a read-only register
   * - ``o_ctrl``
     - 7
     - out
     - ``CTRL`` bits 6:0
   * - ``o_flush_uc``, ``o_flush_ic``, ``o_flush_pred``
     - 1 each
     - out
     - Flush requests, one cycle each
   * - ``i_flush_pred_busy``
     - 1
     - in
     - The predictor sweep is running
   * - ``o_theta``
     - 8
     - out
     - Perceptron training threshold
   * - ``i_uop_fire``
     - 1
     - in
     - The back end takes the output group
   * - ``i_uop_lane_valid``, ``i_uop_src_uc``
     - ``OUT_WIDTH`` (8) each
     - in
     - Valid lanes of the group, and per lane whether it came from the
       micro-op cache
   * - ``i_redirect_valid``, ``i_redirect``
     - 1, ``knp_redirect_t``
     - in
     - Back-end redirect, of which only ``cause`` and ``cfi`` are used
   * - ``i_redirect_src``
     - ``knp_dir_src_e``
     - in
     - Direction source of the branch that the redirect names, from the FTQ
       in the same cycle. Counted only with ``cfi`` ``CFI_BRANCH``
   * - ``i_ic_miss``, ``i_uc_miss``, ``i_itlb_miss``
     - 1 each
     - in
     - One-cycle miss events
   * - ``i_btb_train_drop``, ``i_perc_train_drop``, ``i_ind_train_drop``
     - 1 each
     - in
     - A commit record's BTB, perceptron or indirect training was dropped

Event counters
--------------

The event inputs are sampled in every cycle and reduced to one increment per
counter: 0 to 8 micro-ops for ``UOPS_UC`` and ``UOPS_DEC``, and 0 or 1 for
the others. The increments are registered, which keeps the popcount and the
late ``i_uop_fire`` out of the add. A clear or a set freeze bit zeroes the
increments as they enter this register.

Each counter is split into a low and a high half of 32 bits with a carry flop
between them. The low half adds the registered increment, and its carry out
is registered and added to the high half in the next cycle. The longest add
in any cycle is therefore 32 bits wide. The count is the two halves plus the
pending carry at the bottom of the high half, and the carry flop is never
lost: a freeze stops the increments but lets a pending carry reach the high
half.

A clear zeroes both halves, the carry and the registered increments in the
cycle of the write. The events sampled in that cycle and in the one before
it are dropped, which matches the rule that a clear removes every event
sampled up to its own cycle.

A read of a low word returns the low half directly. The same access copies
the high half plus the pending carry of that counter into the 32-bit shadow,
so the pair is consistent even when the low half has just wrapped and the
high half has not yet taken the carry. High-word reads of every counter
return the shadow.

Timing
------

Both counter adds run from flop to flop. The low half adds a registered
increment of at most 4 bits, and the high half adds a registered carry. The
longest path of the unit starts at ``i_paddr`` and runs through the address
decode, the counter select and the 32-bit increment into the shadow. The
outputs ``o_prdata`` and ``o_pslverr`` are combinational from the APB inputs,
and ``o_pready`` from ``i_rst_n``, so the port delays at the top level must
leave room for these paths through the unit.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``COUNTER_LOW_W``
     - 32
     - Width of the low half, at least 4 and at most 32
   * - ``COUNTER_HIGH_W``
     - 32
     - Width of the high half, at most 32

The shipped build uses the defaults, so every counter is 64 bits wide and
the low word and high word of the map are the two halves. With smaller
values a low-word read returns the low half zero-extended, a high-word read
returns the high half zero-extended, and the counter wraps at
2^(``COUNTER_LOW_W`` + ``COUNTER_HIGH_W``). The unit testbench uses smaller
halves to reach the carry, the high word and the wrap within its run.

Reset
-----

Reset sets ``CTRL`` to 0x7F and ``THETA`` to 0x0C, and clears the freeze bit,
the flush outputs, the shadow, every counter half, every carry and every
registered increment. Nothing depends on initial values. In reset
``o_pready`` is low, no write takes effect and events are not counted.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Property
   * - ``a_apb_setup``
     - An access phase follows a setup phase or an access phase that waited
   * - ``a_apb_stable``
     - Address, direction and, for a write, the data are stable from the
       setup phase into the access phase
   * - ``a_error_in_access``
     - ``o_pslverr`` is high only in a completing access phase
   * - ``a_flush_pulse``
     - No flush output is high in the cycle after a flush request
   * - ``a_pred_busy``
     - ``i_flush_pred_busy`` is high in the cycle after ``o_flush_pred``

Verification
------------

The unit testbench (``make test-regs``) drives three instances from the same
inputs: the shipped build, one with halves of 4 and 6 bits and one with
halves of 7 and 9 bits. A model written from the register map checks every
instance in every cycle: ``o_pready``, ``o_pslverr``, the read data of each
access, ``o_ctrl``, ``o_theta`` and the flush outputs. The APB master issues
random reads and writes to mapped, unmapped and unaligned addresses, writes
to read-only registers, low-then-high counter pairs and high reads after a
low read of another counter. Events are random in every cycle, with a phase
of every event in every cycle. The direction source of a redirect is random
too, and the model adds a conditional mispredict to ``MISP_COND`` and to the
counter of its source. A model of the predictor raises
``i_flush_pred_busy`` after reset and after each ``o_flush_pred``.

Resets of 1 to 4 cycles land in mid-traffic. The master either drops its
transfer, then often starts a setup phase in the first cycle after reset, or
keeps the access phase waiting, so that the access completes in the first
cycle after reset. A cycle limit stops the run. The test fails unless it has
seen each register kind read and written, errors of every kind, counter
pairs, clears, frozen events, every flush output, a busy read, resets in a
transfer, both kinds of first access after reset, low reads with a carry
pending, a wrap of both small instances, every mispredict kind and a
conditional mispredict of every direction source.

The shipped build never carries into its high half in simulation, because
that takes 2^32 events. Its carry path is the same RTL as in the small
instances. The wrap at 2^64 is likewise reached only at the smaller widths.
