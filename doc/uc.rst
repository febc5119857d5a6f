Micro-op cache
==============

This is the specification of ``knp_uc``. The unit is not built yet, so the
queue's micro-op cache stream is tied off at the top level. The rules below
bind the design that will fill that port, and each names the case that led
to it in the design review table.

Organisation
------------

The cache has 64 sets (VA[10:5]) by 8 ways by 8 slots. A line holds the
micro-ops of the instructions that start in one aligned 32-byte window, from
an entry offset up to a predicted-taken control-flow instruction, the window
end or the end of the block that built it. A window may chain up to three ways
of its set. Slots use the ``knp_uc_slot_t`` encoding of the micro-op format
document, so a micro-op whose immediate does not fit takes a second slot.

A line is tagged with VA[47:11], its entry offset, the ASID, the privilege and
the translation mode. It records its end offset, whether its last instruction
straddles into the next window, and for every micro-op its first and last
parcel offsets, its control-flow class and whether it is fused.

Lookup
------

A block touches one or two windows. It hits when every window it touches has a
line whose window, entry offset, ASID, privilege and mode match, and which
reaches at least the block's end in that window. Micro-ops past the block's
end are dropped.

Two checks stand in for the aligner, which a hit bypasses:

* A block end that falls inside a fused micro-op (after its first instruction
  and before its last parcel) is a miss (SR-2).
* A predicted-taken block end that is not the last parcel of a control-flow
  micro-op in the line is corrected by an override to the line's fall-through,
  as the aligner does at predecode (SR-1). The same holds for a predicted
  fall-through that disagrees with the line's straddle bit (DR-1).

A block whose end moves at S2 or S3 is matched against the lines with its new
end, so the lookup reads the lines of the block's whole 34-byte span whatever
its predicted end (SR-4).

Building and invalidation
-------------------------

The builder collects decoder output for a block that missed and writes the
line after the block's last micro-op, unless the block was squashed or
faulted, or an invalidation happened since its fetch began.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - FENCE.I, ``FLUSH.UC``
     - Every valid bit is cleared in one cycle, and line builds are cancelled
   * - I-cache eviction of a line
     - Every micro-op cache line built from it, including a line whose last
       instruction straddles into it, is invalidated in the same cycle
   * - SFENCE.VMA
     - The tag array is swept one set per cycle for 64 cycles with lookups
       disabled. Lines of the named ASID are invalidated, or every line,
       including untranslated ones, when no ASID is named. An address operand
       does not narrow the sweep. A second SFENCE.VMA during a sweep restarts
       it at set 0 with scope "every line" unless both name the same ASID
       (DR-10)
