Fetch target queue
==================

``knp_ftq`` holds the fetch blocks that ``knp_bpu`` has predicted and the
back end has not yet committed. It hands blocks to fetch in order, gives the
aligner each block's current prediction, turns overrides and back-end
redirects into flushes and BPU restarts, and sends the training requests of
each committed block to the BTB, the perceptron and the indirect table.

Structure
---------

``knp_ftq`` keeps the pointer registers, the flop fields with their read
ports and write selects, the flush and the fetch request. The rest is placed
in modules of its own, each instantiated once.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``knp_ftq_redirect``
     - Cut of the entry that a back-end redirect names, and the direction
       source of the named branch
   * - ``knp_ftq_ckpt``
     - History rings (``knp_ftq_hist``, one for each history) and RAS
       checkpoints, with the restart read that both restarts share
   * - ``knp_ftq_start``
     - Block starts, with the fetch and prefetch files
   * - ``knp_ftq_ptr``
     - Next values of the write, fetch, final and commit pointers, the final
       pointer of the micro-op queue, the room offered to the BPU, and the
       prefetch pointer
   * - ``knp_ftq_state``
     - Written, final and fetch-started bits and the indirect mispredict bit
       of every entry
   * - ``knp_ftq_override``
     - Registered squash of a predecode or S3 override, and the registered
       trim of a started block with the wait for its refusal
   * - ``knp_ftq_commit``
     - Commit handshake, the training requests of the BTB, the perceptron
       and the indirect table, and the commit-side files (``knp_ftq_meta``)

Storage
-------

The queue has 32 entries, and all 32 can be live. Pointers carry two bits
above the index, so ``ptr_younger`` of ``knp_pkg`` compares ages exactly up
to a distance of 63, which covers a pointer one past a full queue.

Fields that the overrides or a redirect read in their own cycle are kept in
flops, and the two histories in rings of flops (History rings, below). Fields
that only commit and training read, and the starts that fetch and prefetch
read, are kept in 1R1W register files (``knp_rf_1r1w``), which are read a
cycle ahead (Commit-side files and Fetch and prefetch files, below).

The depth is the parameter ``FTQ_DEPTH``, which defaults to the package
constant of the same name (32). Only the formal proof and its simulation test
set it, to 4. The pointers keep the package type ``knp_ftq_ptr_t`` at every
depth, and elaboration stops when the index and two wrap bits do not fit in
it.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Written by
     - Storage
   * - Start PC
     - 48
     - S1
     - flops, and copies in the fetch, prefetch and S1 files
   * - ``bad`` (start not representable)
     - 1
     - S1
     - fetch and prefetch files
   * - Prediction (``knp_pred_t``)
     - 71
     - S1, S2, S3 override, predecode override, back-end redirect
     - flops, and a copy in the two prediction files
   * - Global history checkpoint
     - 128
     - S1
     - ring of 256 bits and an 8-bit position per entry
   * - Path history checkpoint
     - 16
     - S1
     - ring of 128 bits and a 7-bit position per entry
   * - L1 metadata (``knp_btb_meta_t``)
     - 26
     - S2 (zero when S2 leaves the prediction as it was)
     - S2 file
   * - Direction source of each listed branch (``knp_dir_src_e``, 2 each)
     - 4
     - S1, S2, S3 when the perceptron decided, back-end redirect
     - flops
   * - Perceptron valid bit
     - 1
     - S1, cleared by a predecode override of a block that is not final
     - flops
   * - Perceptron indexes (16 of ``knp_perc_idx_t``)
     - 128
     - S1
     - S1 file
   * - Perceptron sums (2 of ``knp_perc_sum_t``)
     - 20
     - S3
     - S3 file
   * - RAS checkpoint (``knp_ras_ckpt_t``: top-of-stack index, valid bit,
       top address)
     - 54
     - S2
     - flops
   * - Indirect metadata (``knp_ind_meta_t``: hit, index, tag)
     - 20
     - S2
     - S2 file
   * - Indirect mispredict
     - 1
     - cleared in S1, set by a back-end redirect
     - flops
   * - State: written, final, fetch started
     - 3
     - S1, S3, fetch, commit
     - flops

The checkpoints are the histories and the RAS state before the block. The
state bits mirror the pointers and are checked against them by assertions.
The RAS checkpoint, the L1 metadata and the indirect metadata are written
when the block leaves S2 alive (``i_s2_live``), also while the L1 BTB sweeps.

The direction sources follow the positions of the branch list. S1 marks
both positions ``L0``, S2 writes ``i_s2_src`` from the BPU, and S3 marks
both ``PERC`` when ``i_s3_perc`` is set. A predecode override keeps the
positions of the branches it keeps, so it leaves the sources unchanged. In
the cycle of a back-end redirect, ``o_redirect_src`` gives the source of
the listed branch whose offset equals the redirect's ``ofs``, or ``NONE``
when no listed branch is there. ``knp_regs`` counts it on a conditional
mispredict, and the rules are given with the register map.

The prediction has two write ports. S2 rewrites the block written in the
cycle before and has one of its own, which a refused trim also takes,
because the BPU offers no S2 rewrite in that cycle. A restart in the same
cycle wins over the refused trim, which is then not stored. The other port
takes, in this order, a back-end redirect, a predecode override, an S3
override or the S1 write. A restart never comes with an S1 write or an S2
rewrite. An S3 override can come with both, but both blocks are younger than
the overridden one and are dropped, so the S1 write gives way and is not
stored.

The flop fields are read at the redirect index, at the predecode override's
pointer and by the aligner and the micro-op cache. The predecode override
has a read port of its own for the start, which keeps the redirect index off
its path to the next PC. The histories and the RAS checkpoint have one read
port for both restarts, because their outputs are needed late in the cycle.
It reads at the override's pointer when ``i_pd_redirect_valid`` is set
without a back-end redirect, and at the redirect index otherwise. A stale
override (one that the pending squash removes) still moves the port, which
is harmless because nothing restarts then, and it keeps the squash compare
off the override's path. A back-end redirect reads only the branch list of
the prediction, as its cut replaces the rest (Overrides and redirects).

History rings
-------------

Each block's global history is the history before it shifted by one bit per
listed branch of its prediction, and its path history the one before it
shifted by two path bits when the block is taken. The BPU overrides the
block in S2 or S3 whenever that step changes (Branch prediction unit,
Overrides), and a restart or an S3 override drops every younger
block. Each history of every live entry is therefore a window into one
stream of bits, and ``knp_ftq_hist`` keeps that stream in a ring of flops
with a position per entry. Bit 0 of an entry's history, the newest, is at
its position, and bit ``i`` at the position plus ``i``, modulo the ring
size. The global ring has 256 bits, the path ring 128. A ring must hold one
window and two bits for each other entry, 128 + 62 + 2 and 16 + 62 + 2
bits at 32 entries, and elaboration stops when it does not.

The FTQ keeps the position and step of the youngest block. An S1 write
places its block at that position less that step and writes bits 0 and 1
of ``i_wr_ghist`` (or ``i_wr_phist``) at the new position and the next. When
the block added fewer than two bits, the second write falls on a bit of the
previous window with the same value. The youngest block is then the written
one, with the step of ``i_wr_pred``. An S2 override changes only the step, to
that of ``i_s2_pred``. An S3 override makes the overridden entry the
youngest, with the step of ``i_s3_pred``, a refused trim does the same with
the trimmed entry and ``i_trim_pred``, and a restart with the named entry
and its corrected prediction. The position of that entry is
read from the position array in the next cycle, which keeps the restart
valid off the position registers, and an S1 write cannot come earlier.
Reset clears the rings, the position and the step, which matches the
all-zero histories with which the BPU starts.

The restart index arrives late in the cycle, so the read does not rotate the
ring by the entry's position. The ring is rotated to the position of the
youngest entry from registers, and the distance of every entry's position
from that one is formed from registers as well. For a live entry the
distance is below 64 (two bits for each of at most 31 older entries), so the
restart index selects a 6-bit distance, which shifts the 191 ring bits that
follow the youngest position (79 for the path ring). The back-end redirect
and the predecode override each select their own distance, and the choice
between them, by ``i_pd_redirect_valid`` without a back-end redirect, comes
last. In simulation each ring has a
flop copy of every entry's history, and assertions compare the history in
the ring with the copy at every restart and with ``i_wr_ghist`` or
``i_wr_phist`` in the cycle after every write (``a_restart_hist``,
``a_write_hist``). A BPU that broke the step rule would be caught there.

Fetch and prefetch files
------------------------

``knp_ftq_start`` keeps the starts and ``bad`` bits that fetch and the
prefetcher read in two register files of 32 words and 49 bits, one for each
reader, each written at every S1 write. The flop copy of the starts serves
the restart reads.

Each file is read in every cycle at the entry after its reader's pointer
(the fetch pointer, or the prefetch base). In the next cycle the reader
takes the file's data when its pointer moved on by one, and otherwise the
start it gave in the cycle before, which a register keeps. Whether the
pointer moved is seen by comparing it with the registered pointer and read
index of the cycle before, so the ready signals, which arrive late, reach
neither the macro addresses nor these choices. Outside a cut either pointer
moves by at most one entry a cycle, because the prefetch base is the younger
of the fetch and prefetch pointers. An S1 write to the word read in the same
cycle leaves the file's data unknown, so the written start is forwarded from
a register, and an S1 write at the pointer itself replaces the kept start.

A restart, an S3 override or a refused trim can move either pointer
anywhere. In the next cycle each file is read at the pointer itself, and its
data is used from the cycle after. This costs no cycle, because after a
back-end redirect or a predecode override fetch is offered only the block
being written, whose start bypasses the files, the prefetch base equals the
write pointer, and after an S3 override or a refused trim the registered
squash holds both offers for a cycle.

In simulation every start that fetch or the prefetcher is offered from the
files is compared with a flop copy of the entries, and must not come from a
stale read (``a_fetch_read``, ``a_pf_read``).

Commit-side files
-----------------

The commit-side files are placed in a module of their own, ``knp_ftq_meta``,
together with their write registers, the read at the next commit index, the
forwards and the assembly of the commit record. ``knp_ftq_commit``
instantiates it once and forms the training requests from its record.

Each stage that writes commit-only fields has register files of its own, so
that no file takes more than one write in a cycle. In an L0 chain S1, S2 and
S3 write three different blocks in the same cycle. Every file has 32 words
and one read and one write port. Under ``SYNTHESIS`` a file is a row of
``fakeregfile_32x46`` macros side by side, and at any other depth (the
proofs) it is a flop array.

.. list-table::
   :header-rows: 1

   * - File
     - Fields
     - Bits
     - Written
     - Macros
   * - S1 file
     - Start PC, perceptron indexes
     - 176
     - S1, from the ports (``i_wr_valid``)
     - 4
   * - S2 file
     - L1 metadata, indirect metadata
     - 46
     - S2 while alive (``i_s2_live``), from the ports
     - 1
   * - S3 file
     - Perceptron sums
     - 20
     - One cycle after S3, from a register
     - 1
   * - Prediction file
     - Prediction
     - 71
     - One cycle after a write of the queue's shared prediction port (S1
       write, S3 override, predecode override or back-end redirect), from a
       register
     - 2
   * - S2 prediction file
     - Prediction
     - 71
     - S2 rewrite (``i_s2_valid``), from the ports
     - 2

The sums come from the perceptron's adder tree late in S3, so they reach the
macro pins only from a register. The other prediction writers share one file,
which takes the write of the flops' shared port (Storage, above) from a
register in the next cycle, so the predecode and redirect valids stay off
the macro pins. A refused trim reaches it in the same way, with the trimmed
entry's index and ``i_trim_pred``, which hold into that cycle. A flag per entry, reset
to 0, chooses the S2 prediction file at commit. It is set by an S2 rewrite
and cleared by any other prediction write, one cycle after the write, in
step with the first file.

Every file is read in every cycle at the index of the next commit pointer
(the commit pointer, plus one when a commit fires), and the commit uses the
read data in the next cycle. The macros give read data only in the cycle
after a read, and nothing defined when the word read is written in the same
cycle. The read-ahead meets a write to its entry as follows.

* S1 and S2 files: the read data is unknown and never used. A block written
  in S1 or S2 cannot commit in the next cycle, because it becomes final no
  earlier than its S3 or a restart after its S2, and the read of that next
  cycle sees the write. This is asserted (``a_commit_after_s2``).
* S3 file and prediction file: the data written in the cycle of the read is
  forwarded from a register to the commit of the next cycle. A write still
  in the write register when its entry commits is taken from that register.
  Commit therefore always sees the fields as they would be in flops after
  the writes of every earlier cycle.

Simulation checks the commit record against a flop copy of every field in
every cycle with a commit (``a_commit_record``). The simulation model of
``knp_rf_1r1w`` returns unknown data (X, or new random data in Verilator) in
every cycle that does not follow a read and for a read of the word written
in the same cycle, so a missing forward is caught.

Pointers
--------

Pointers are ``knp_ftq_ptr_t`` (index and two wrap bits) and reset to 0.

.. list-table::
   :header-rows: 1

   * - Pointer
     - Meaning
   * - write
     - Next entry the BPU writes in S1
   * - fetch
     - Next entry offered to fetch
   * - prefetch
     - Next entry offered to the I-cache prefetcher
   * - final (``o_final_ptr``)
     - Every entry older than it is final
   * - commit
     - Oldest live entry

Age order is commit, final and fetch (in either order), then write. The
prefetch pointer lies between fetch and write. An entry at the prefetch
pointer is offered on ``o_pf_valid`` and ``o_pf`` (``knp_fetch_req_t``), and
``i_pf_ready`` moves the pointer on. A pointer left behind by fetch is read
as the fetch pointer, and every restart or S3 override sets it to the fetch
pointer, so the offered entry may change or be withdrawn without a handshake.

Normal operation
----------------

The BPU writes block B at the write pointer at the end of S1 (``i_wr_valid``)
and the pointer advances. ``o_room`` tells the BPU whether a block leaving S0
in this cycle will find a free entry at its S1. It counts the block in S1 as
written even when S2 squashes it, to keep the L1 compare out of the S0
enable, and it uses the write pointer after a restart of this cycle, so a
redirect never waits for room that the redirect itself frees. A back-end
redirect finds no room only when it names the entry before the commit
pointer, and the FTQ compares the port index with that entry's index rather
than counting from the rebuilt pointer.

Fetch takes the block at the fetch pointer with valid/ready
(``o_fetch_valid``, ``o_fetch``, ``i_fetch_ready``). When the fetch pointer
equals the write pointer, the block being written in S1 is offered in the
same cycle, so a redirected block reaches the I-cache in the cycle after the
redirect even with older entries live. The fetch units take it in that cycle
also during an I-cache line fill write, which often follows a redirect that
squashed a path with misses. No block is offered in the cycle of a
restart nor in a cycle with a flush. An S3 override does not withdraw the
offer, because the perceptron sums that decide it arrive too late for the
fetch units. The block offered in that cycle may be taken and is removed by
the squash in the next cycle.

Prediction may fill all 32 entries, but fetch stops one entry short. The
block at the fetch pointer is not offered while the fetch pointer is 31 or
more entries past the commit pointer (both as registered), unless it is the
target block of the latest back-end redirect and no commit or predecode
override has come since that redirect. The back end can therefore name only
an entry that has at least one entry behind it, and because a back-end
redirect frees every entry younger than the one it names, its target always
finds room in S0, even while commit has stalled with all 32 entries live. The
prefetcher still walks every written entry. The one case left is a redirect
that names the target block of an earlier redirect, which fetch took as the
32nd entry. Its own target then waits for the next commit.

In S2 the BPU rewrites the entry with the S2 prediction and the L1 metadata.
The block becomes final when it leaves S3 (``i_s3_valid``), its perceptron
sums are stored, and the final pointer moves past it. The aligner reads any entry's prediction through
``i_pred_rd_ptr`` and ``o_pred_rd``, which is combinational from the array
and includes every S2 rewrite of earlier cycles.

Overrides and redirects
-----------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Entry named
     - Flush
     - Write and fetch pointers
     - Final pointer
   * - S3 override (``i_s3_override``)
     - B in S3
     - next cycle, ``all`` 0, ``inclusive`` 0, ``ptr`` B
     - write B + 1, fetch B + 1 when B is trimmed
     - B + 1
   * - Refused trim (``i_trim_fail``)
     - B of the last taken trim
     - next cycle, ``all`` 0, ``inclusive`` 0, ``ptr`` B
     - B + 1
     - B + 1
   * - S2 override (``i_s2_override``)
     - B in S2
     - none
     - unchanged (S1 is not written)
     - unchanged
   * - Predecode override (``i_pd_redirect``)
     - P, already fetched
     - next cycle, ``all`` 0, ``inclusive`` 0, ``ptr`` P
     - P + 1
     - P + 1
   * - Back-end redirect (``i_redirect``)
     - E, live
     - same cycle, ``all`` 1, ``ptr`` E
     - E + 1
     - E + 1

A back-end redirect wins over a predecode override in the same cycle, both
win over a refused trim, which wins over an S3 override, and that wins over an
S2 override. An S3 override stores the final prediction in entry B and never
fetches B again.

B's fetch has started when the fetch pointer is past B (``o_s3_started``, from
registers alone), and the BPU then trims B (``i_s3_trim``). B keeps what fetch
has taken of it, so the flush is exclusive of B and the fetch pointer moves to
B + 1. In the next cycle (the trim cycle) ``o_trim_valid`` and ``o_trim``
(``knp_trim_t``) come from a register:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ptr``
     - B
   * - ``end_ofs``
     - End of the final prediction
   * - ``taken``
     - Direction of the final prediction
   * - ``target``
     - Target of the final prediction

When the override moves the end earlier, or makes a not-taken end taken, the
final prediction is the perceptron's. When it passes the taken branch that
ends B's S2 prediction, the final prediction keeps that end with the branch
not taken and a zero target, and the BPU goes on at the next parcel as a new
block. Every fetch unit that holds micro-ops of B decided with the S2
prediction hides the lanes whose ``ofs`` is past ``end_ofs`` and gives the
lane whose ``ofs`` equals ``end_ofs`` the trim's ``taken`` as ``pred_taken``
and its ``target`` as ``pred_target``. Lanes before it are unchanged. A
block that fetch takes in the override cycle reads the final prediction in
the fetch units and needs no trim.

A taken end must lie on a conditional branch, which the L1 BTB slot that the
perceptron chose cannot promise when it is stale. The unit that holds the
micro-op of B that ends at ``end_ofs``, or that reaches past it, checks that
micro-op. When it is missing or is not a conditional branch, the unit changes
nothing and asserts ``i_trim_fail`` from a register, one cycle after it
decides. The FTQ then overrides B as a predecode override does, with the S2
prediction that the BPU kept (``i_trim_pred``): entry B gets that prediction
back, the flush is exclusive of B, the pointers move to B + 1, and
``o_trim_fail`` restarts S0 from the next PC and history of that prediction,
which the BPU holds in registers of its own, so no FTQ read is added to the
predecode restart. Fetch is not held in the cycle of a refusal, because its
squash in the next cycle also removes a block taken then. The FTQ takes ``i_trim_fail`` after a trim with ``taken``
set and until the first restart. The queue may offer B's micro-ops in the
trim cycle, so B can commit in the cycle of a refusal that the queue sends.
The squash then names a block that has left, and it still removes exactly
the blocks after it, which the refusal must remove. The micro-op cache can decide a block that
its C2 holds only when it reaches C3, so its refusal can come later than the
cycle after the trim cycle, but before any younger block is fetched.

A predecode override of B in the trim cycle comes from the aligner or a
micro-op cache hit that used the S2 prediction, and the group it sent ends
where the override says. The unit that sends it leaves the trim alone. The
override is taken, because the exclusive flush does not hit B, and it
replaces the final prediction.

The BPU does not hold back its S1 write or its S2 rewrite for an S3
override, because both reach the fetch units in the same cycle (the S1 block
through the fetch bypass, the S2 prediction in the micro-op cache). In the
override cycle ``i_wr_valid`` may name B + 2 and ``i_s2_valid`` B + 1. The
FTQ drops both: the S1 block is not marked written, the write pointer moves to
B + 1, and the S2 rewrite lands in an entry that the override frees. Whatever the
fetch units take of B + 1 or B + 2 in that cycle is removed by the squash.

The flush of a predecode or S3 override is registered and driven in the next
cycle, which keeps the prediction compare and the predecode checks out of the
flush logic of the fetch units. The pointers and the BPU restart change in the
cycle of the override. Fetch offers no block in the flush cycle nor in the
cycle of a predecode override, so every block in the fetch units that the
flush hits was taken no later than the override cycle. A back-end redirect
in the flush cycle replaces the pending flush on ``o_flush``, while
``o_squash`` keeps showing the register. The I-cache, the aligner, the
decoder, the micro-op cache and the micro-op queue test their pointers
against ``o_squash`` and take the redirect from ``o_flush.all``, so the
redirect pointer, which the FTQ forms from ``i_redirect``, stays off their
flush compares. A predecode
override that the pending flush hits comes from a squashed block and is
ignored. An S2 override drives no flush, because
B is the youngest entry (S1 is not written in that cycle) and no fetch unit
holds a younger block.

The delay leaves one case to the micro-op queue. When B's fetch had started,
B becomes final in the S3 override cycle and its micro-ops can load into the
queue's output register in that cycle, where the queue applies the trim.

A predecode override of a block that is not yet final clears its perceptron
valid bit, because its sums will never arrive.
The full pointer of a redirect is rebuilt from its 5-bit index relative to the
commit pointer.

A predecode override stores the aligner's corrected prediction in entry P.
A back-end redirect cuts entry E at the named instruction, whose last parcel
is ``ofs``:

* ``keep`` = 1 (mispredict, FENCE.I, SFENCE.VMA): ``end_ofs`` = ``ofs``,
  ``taken``, ``cfi`` and the low 48 target bits come from the redirect. The
  branch list keeps the entries before ``ofs``, and a conditional branch
  adds its own bit. When two earlier branches already fill the list, the
  instruction's own bit is not recorded.
* ``keep`` = 0 (exception, interrupt): ``end_ofs`` = ``ofs`` with ``taken``
  0 and ``cfi`` none, and only the branches before ``ofs`` stay. The named
  instruction is not part of the block. Whether the block is empty is known
  from the commit record. The target also comes from the redirect. No unit
  reads the target of a prediction that is not taken, and the cut then
  needs only the entry's branch list.

Both restart the BPU in the same cycle (``o_restart_valid``): the BPU restores
the histories and the RAS from the entry's checkpoints, applies the new
prediction and starts at the redirect target or at the next start the
corrected prediction gives. A back-end redirect reads its entry at the port
index ``ftq_idx``, which equals the low bits of the rebuilt pointer, and
gives the cut prediction with the checkpoints (``o_restart_*``). A predecode
override reads the start at its own pointer and passes its prediction on
(``o_pd_restart_*``), so no read behind the redirect index reaches the
override's next start. The checkpoints of both come from the shared read
port (Storage), and ``o_pd_restart_ghist``, ``o_pd_restart_phist`` and
``o_pd_restart_ras`` equal their ``o_restart_*`` counterparts. A back-end redirect with ``keep`` set, cause mispredict and
``cfi`` ``CFI_JUMP_IND`` or ``CFI_CALL_IND`` sets the entry's indirect
mispredict bit.

Back-end redirects need not arrive oldest first. A redirect for an entry
older than the previous redirect's entry squashes that entry with the rest,
so the entry and every block predicted from its target are freed without a
commit record. A redirect for an earlier instruction in the same entry cuts
the entry again at that instruction, as if the first cut had not happened.
Both restore the histories and the RAS from the entry's own checkpoints,
which no later redirect changes. Entries below the RAS top that the wrong
paths overwrote are not restored.

Commit and training
-------------------

The back end commits one block per cycle, in order, at the commit pointer
(``i_commit_valid``, ``o_commit_ready``). The entry is freed and, unless the
record is ``empty``, a training request goes to the BTB and, when the entry's
perceptron valid bit is set, one to the perceptron in the same cycle. Training
never slows commit. The BTB takes every request and drops a change that finds
its queue full, and the perceptron does the same outside its clear sweep.
``o_commit_ready`` is high when the record is ``empty`` or
``i_perc_train_ready`` is high, which is low for every record that is not
``empty`` while the queue is full during the sweep. The BTB request is offered
only while the perceptron is ready, so both take the block in the same cycle
or neither does. ``o_commit_ready`` depends on ``i_commit`` in the same cycle.

An indirect training request is formed for a non-empty record whose taken
instruction is ``CFI_JUMP_IND`` or ``CFI_CALL_IND`` when the entry's indirect
metadata missed or its indirect mispredict bit is set. Returns never train
the table. The request (``knp_ind_train_t``: the stored metadata, the
mispredict bit, ``target_ok`` and target bits 47:0) is loaded into a
one-entry register when the commit fires and is offered from it
(``o_ind_train_valid``) until ``i_ind_train_ready``. A request formed while
the register is full and the table is not ready in the same cycle is
dropped, and ``o_ind_train_drop`` is asserted with the commit. The register
keeps its older request.

For the perceptron request, ``exec[s]`` is set when the stored L1 metadata
hit and has a conditional branch in slot *s* at an offset no later than the
committed ``last_ofs``, and ``taken[s]`` when the commit record's taken
offset equals that slot's offset.

.. list-table::
   :header-rows: 1

   * - Training field
     - Source
   * - ``start``, ``meta``, ``pred``
     - The entry, as it stands at commit
   * - ``taken``, ``taken_ofs``, ``cfi``, ``last_ofs``
     - The commit record
   * - ``target``
     - Commit target bits 47:0
   * - ``target_ok``
     - Commit target bits 63:47 all equal in a paged mode below M, bits
       63:48 zero in Bare or M-mode

Reset
-----

Reset clears every pointer and state bit, the prediction file flags, the
valid bits of the file write and forward registers, the record of the
latest redirect target, and the history rings with their youngest position
and step. ``o_fetch_valid``,
``o_commit_ready`` and ``o_btb_train_valid`` are low while ``i_rst_n`` is
low. Entry payloads are not reset and are read only once written.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_csr``
     - in
     - Privilege and ``satp`` mode, for ``target_ok``
   * - ``i_redirect_valid``, ``i_redirect``
     - in
     - Back-end redirect, at most one per cycle
   * - ``i_commit_valid``, ``o_commit_ready``, ``i_commit``
     - in, out, in
     - Commit record of the oldest entry
   * - ``o_fetch_valid``, ``o_fetch``, ``i_fetch_ready``
     - out, out, in
     - Fetch request (pointer, start, ``bad``)
   * - ``o_pf_valid``, ``o_pf``, ``i_pf_ready``
     - out, out, in
     - Entry at the prefetch pointer (pointer, start, ``bad``)
   * - ``i_pred_rd_ptr``, ``o_pred_rd``
     - in, out
     - Prediction read port of the aligner
   * - ``i_pd_redirect_valid``, ``i_pd_redirect``
     - in
     - Predecode override
   * - ``o_final_ptr``
     - out
     - Final pointer
   * - ``o_final_ptr_nxt``
     - out
     - Final pointer as it will be in the next cycle. The micro-op queue
       compares against it, so a block can load into the queue's output
       register in the cycle in which its S3 makes it final. While a
       back-end redirect is valid it is formed as if there were none, from
       the predecode override and ``i_s3_full``, because the queue drops
       every block in that cycle and the redirect would otherwise reach the
       queue's refill through the FTQ and the BPU
   * - ``o_flush``
     - out
     - Flush of the fetch pipeline, the back-end redirect in its own cycle
       and the override squash one cycle late
   * - ``o_squash``
     - out
     - The registered override squash alone, never with ``all``. It equals
       ``o_flush`` whenever no back-end redirect is valid
   * - ``o_btb_train_valid``, ``o_btb_train``, ``i_btb_train_ready``
     - out, out, in
     - Training request
   * - ``o_perc_train_valid``, ``o_perc_train``, ``i_perc_train_ready``
     - out, out, in
     - Perceptron training request (``knp_perc_train_t``)
   * - ``o_ind_train_valid``, ``o_ind_train``, ``i_ind_train_ready``
     - out, out, in
     - Indirect training request (``knp_ind_train_t``)
   * - ``o_ind_train_drop``
     - out
     - The commit of this cycle formed an indirect request that found the
       register busy, and the request was dropped
   * - ``i_wr_*``, ``o_wr_ptr``, ``o_room``
     - in, out, out
     - Block write from S1 of the BPU
   * - ``i_s2_*``, ``i_s3_*``
     - in
     - Entry update and override from S2, the live S2 block's RAS checkpoint
       and indirect metadata, final block, its S3 override, trim
       (``i_s3_trim``) and sums from S3. ``i_s3_full`` is set while S3 holds
       a block, before a restart removes it
   * - ``o_s3_started``
     - out
     - The fetch pointer is past the block in S3
   * - ``o_trim_valid``, ``o_trim``
     - out
     - Trim of a started block overridden in S3 in the previous cycle
       (``knp_trim_t``), from a register
   * - ``i_trim_fail``
     - in
     - A fetch unit refused the last trim, from a register
   * - ``o_trim_fail``, ``i_trim_pred``
     - out, in
     - Restart of the BPU after a refused trim, and the S2 prediction that
       the BPU kept for it
   * - ``o_restart_*``
     - out
     - BPU restart after a redirect or predecode override, with the target,
       the named entry's start, cut prediction, history checkpoints and RAS
       checkpoint (``o_restart_ras_ckpt``) of a back-end redirect. The
       checkpoints are those of the predecode override's entry when no
       back-end redirect is valid
   * - ``o_pd_restart_*``
     - out
     - Start, corrected prediction, history checkpoints and RAS checkpoint
       (``o_pd_restart_ras``) of the entry named by a predecode override.
       The checkpoints are the same read as those of ``o_restart_*``

Assertions
----------

The modules assert the pointer order and the occupancy limit, that the BPU
writes only with room, that a redirect names a live written entry, that a
predecode override names a fetched entry, that a commit names the entry at
the commit pointer and that entry is final, that no entry is written twice in
one cycle, that S2 names the youngest entry and S3 the oldest non-final one,
that branch lists are packed from slot 0, that fetch offers only written
entries and keeps its request stable until accepted, restarted or flushed,
that no block is offered during a flush, that an S2 override comes with no
block write and names the youngest entry, that the registered squash never
has ``all`` set, that ``o_final_ptr_nxt`` equals the final pointer's next
value whenever no back-end redirect is valid, and that ``i_s3_valid`` is
``i_s3_full`` without a restart. A trim must name a started block and never
move its end later, and a refused trim must name a live final entry. They also assert that the RAS checkpoint is
written only for the youngest entry and never in a restart or S3 override
cycle, that every S2 rewrite is of a live block, that every restart names an
entry whose RAS checkpoint has been written, that a refused indirect request
is held stable, and that an indirect request is loaded only into a free
register. They assert that only a perceptron that is not ready holds a
commit, that the BTB is ready for every request, that fetch offers an entry
31 or more past the commit pointer only as the target of the latest
redirect, and that a redirect naming a fetched entry finds room for its
target unless it names that target. The room offered to the BPU is checked against the occupancy after
the restart, and the port index of a redirect against its rebuilt pointer.
A back-end redirect's cut lists no branch after the named instruction, a
cut drops only written entries, a refusal follows only a trim that ended
taken, the restart read follows the restart that is taken, and the distance
of a restarting entry from the youngest one fits the select
(``a_restart_near``). For the commit-side files they assert that a committed entry has left S2
alive, that no entry commits in the cycle after its S1 or S2 write, and that
every commit record equals a flop copy of the same fields, which is kept in
simulation only. The history rings and the fetch and prefetch files are
checked against flop copies in the same way (History rings, Fetch and
prefetch files).

Verification
------------

``make formal-ftquq`` proves, with 4 entries and a queue of 8, that the FTQ
hands out blocks in order and that the FTQ and ``knp_uq`` together deliver
the micro-ops of final blocks that are not squashed in program order, with
none skipped or repeated (Verification, FTQ and queue proof). Yosys reads
none of the module's assertions, which are left out under ``FORMAL``, so the
harness checks the same input rules itself. ``make formal-delivery`` checks
the same pair at 2 entries and a queue of 4 for a bound on the time from a
block becoming final to its delivery when every stall of the back end, the
streams, fetch and commit is bounded (Verification, FTQ and queue delivery bound).
``ftq_uq`` runs the harness in simulation.

``ftq_random`` and ``ftq_directed`` (``dv/unit/ftq``) run ``knp_bpu``,
``knp_ftq`` and ``knp_btb`` against a synthetic program. A behavioural
fetch pipeline and aligner apply the predecode checks, and a back-end model
executes the program, sends mispredict, exception and fence redirects and
commit records, and checks that every delivered block lies on the executed
path. A prediction model written from this manual checks every block
written in S1 (pointer, start, history checkpoint), every S2 override
decision, every flush (the predecode squash one cycle after the override),
every fetch request, and every training request
against its own copy of the entries, and checks each committed block's
checkpoint against the history of the committed stream. The random test
covers both ``keep`` values, unrepresentable targets, overrides, commit
backpressure, a full queue, a fetch offer of the 32nd entry, a predecode
override in the cycle of a back-end redirect and reset in mid-traffic, and
fails if any of them did not occur.
The directed test also checks the representability rules of Bare, Sv39 and
Sv48 for redirect targets and for sequential starts, and ``o_pc_hi`` at every
bad block.

Both tests run without the perceptron (``i_perc_en`` low) and fail on any
perceptron lookup, S3 override or perceptron training request. The
perceptron's training ready is driven low at random in some phases of
``ftq_random``, in place of a sweep, so that commit backpressure still
occurs.
They include ``knp_ind`` with the table and the RAS target disabled, so
every L1 target stands and the prediction model is unchanged, while the
lookups, forced training accesses, pushes, pops and repairs run with their
assertions. The model checks that ``o_commit_ready`` follows the
perceptron's ready (ignored for an ``empty`` record), that the BTB request
follows it and is never refused, that ``o_ind_train_drop`` is asserted
exactly for a committed indirect jump or call that finds the register
waiting, that fetch offers an entry 31 or more past the commit pointer only
as the target of the latest back-end redirect with no commit or predecode
override since, and checks every indirect training request that was not dropped
(index and tag from the block start and the path-history checkpoint with the
formulas of the indirect manual, target, ``target_ok``, no hit) against the
committed indirect jumps and calls, in order. ``ftq_random`` fails without an
indirect training request. RAS targets, repair results and indirect hits are
checked only by the top-level tests and ``make test-ind``.
The S3 override, the trim and perceptron training run only in the top-level
tests, and ``ftq_uq`` runs trims that keep the end and refusals from the
queue. There the S3 override
monitor of the ``top_s3_*`` tests checks each override decision and the lines and micro-ops of the squashed
blocks (Verification, S3 override monitor), and no model checks the flush
itself.

Every test that includes the FTQ runs ``a_commit_record``, which compares the
fields read from the commit-side files in every commit cycle with a flop copy
written as the files are. In the same way every such test runs the checks of
the history rings and of the fetch and prefetch files against their flop
copies (``a_restart_hist``, ``a_write_hist``, ``a_fetch_read``,
``a_pf_read``). At seed 1 ``ftq_random`` restores the rings at 7,779
back-end redirects and 3,138 predecode overrides, and ``ftq_uq`` moves a
ring position at 467 refused trims. A ring position moved by an S3 override
is reached only in the top-level tests. The cover properties on the forwards were read from
the coverage data of one run each at seed 1. In ``ftq_random`` a commit took
the prediction from the write register 516 times and from the forward
register 714 times, and in ``ftq_uq`` the sums came from the forward
register 500 times. No test commits an entry in the cycle after its S3
(``c_sums_in_register`` stays at 0), so the sums are never taken from their
write register in simulation.

.. list-table::
   :header-rows: 1

   * - Measurement (``ftq_directed``)
     - Limit
   * - Blocks per cycle on a warm L0 chain of taken jumps
     - 1.0
   * - Blocks per cycle with a call block and its return continuation in
       one window
     - 1.0
   * - Fall-through after a trained straddler in branch-free code
     - start + 34
   * - Bytes in a block cut at the page end
     - 10 for a start 10 bytes before it
   * - Cycles from a redirect with older entries live to the target's fetch
       request
     - 1
   * - The same for a redirect that names the youngest fetched block with 30
       older entries live, commits coming up to 400 cycles late
       (``stall_redirect_to_fetch_cycles``)
     - 1
   * - Cycles from a redirect to the successor's fetch request after an S2
       override of the target
     - 3
   * - First fetch request after reset
     - 1 cycle
