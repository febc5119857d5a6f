Instruction TLB and PMP
=======================

``knp_itlb`` translates the fetch addresses of the instruction cache and
checks them against the page permissions and the PMP. It holds 48 fully
associative entries in flops and serves every I-cache access, including the
second access of a block whose last instruction straddles into the next page.
A miss sends one walk at a time to the page-table walker port while the
block retries. ``knp_pmp`` holds the 16-entry PMP check and is instantiated
inside ``knp_itlb``.

A lookup is requested in C1 and answered in C2, in step with the I-cache tag
read and tag compare. The answer carries a hit flag, the physical address and
two fault codes, one for the line addressed and one for the next line of the
same page, because an access that starts in the upper half of a line also
reads the following line.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_csr``
     - in
     - Privilege, ``satp`` and PMP state (``knp_csr_t``). Changes only in
       the cycle of a redirect
   * - ``i_req_valid``, ``i_req``
     - in
     - C1 lookup (``knp_tlb_req_t``): 48-bit virtual address, the ``bad``
       flag of an unrepresentable PC, and ``next_page``, set on the second
       access of a page straddler, whose address is the page after the block
       start's page
   * - ``o_resp``
     - out
     - C2 answer (``knp_tlb_resp_t``): ``hit``, ``paddr``, ``fault`` and
       ``fault_next``. ``hit`` = 0 asks the I-cache to retry the access. A
       cycle without a request in C2 answers no hit and no fault
   * - ``i_walk_ok``
     - in
     - The C2 lookup belongs to a live demand block, so a miss may start a
       walk
   * - ``o_ptw_req_valid``, ``i_ptw_req_ready``, ``o_ptw_req``
     - out, in, out
     - Walk request (VA[47:12], mode, ASID, root PPN)
   * - ``i_ptw_resp_valid``, ``i_ptw_resp``
     - in
     - Walk response, always accepted
   * - ``i_sfence_valid``, ``i_sfence_asid_valid``, ``i_sfence_asid``,
       ``i_sfence_addr_valid``, ``i_sfence_addr``
     - in
     - SFENCE.VMA from the back-end redirect, with its optional operands
   * - ``o_miss``
     - out
     - One pulse per walk request, counted as ``ITLB_MISS`` by ``knp_regs``

Translation applies when ``priv`` is below M and ``satp_mode`` is Sv39 or
Sv48. Otherwise the physical address equals the virtual address, the entries
are not consulted and only the PMP check applies.

Entries
-------

.. list-table:: Entry fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Reset to 0
   * - ``vpn``
     - 36
     - VA[47:12] of the access that caused the walk
   * - ``size``
     - 2
     - 4 KiB, 2 MiB or 1 GiB. Bits of ``vpn`` below the page size are not
       compared
   * - ``sv48``
     - 1
     - Translation mode the entry was built in. An entry hits only in that
       mode, because ``satp`` may switch between modes without SFENCE.VMA
   * - ``asid``, ``g``
     - 16, 1
     - An entry hits when ``g`` is set or ``asid`` equals the current ASID
   * - ``ppn``
     - 36
     - PA[47:12] of the leaf. Bits below the page size are taken from the
       virtual address
   * - ``u``, ``x``, ``a``
     - 1 each
     - Leaf permission bits checked at every lookup
   * - ``split``
     - 1
     - The entry is the 1 GiB region of an Sv48 512 GiB leaf

An Sv48 512 GiB leaf is installed as the 1 GiB region that holds the access,
with ``split`` set, and a later access to another region of the same leaf
walks again and installs its own region.

Replacement takes the lowest-numbered invalid entry. When every entry is
valid, a round-robin pointer names the victim and advances by one on each
such install.

Lookup
------

In C1 the virtual address is compared with every entry and with the fault
register, and the fields of the matching entry are read through an AND-OR
mux into the C2 register. The match vector is kept as well. In C2 the
physical address is assembled from the entry and the page offset, the
permission checks are applied, and the PMP check runs on the physical
address of the addressed line and of the next line.

A C2 lookup is a miss when no entry matched, when an entry that matched was
invalidated in between (by a fence or a multiple-hit drop), or when more than
one entry matched. Several entries can match one address only after software
changed a mapping without a fence. All of them are then invalidated in that
cycle, and the retry walks again.

Walks
-----

A miss of a live demand lookup (``i_walk_ok``) starts a walk when none is
outstanding. The request is registered, held until ``i_ptw_req_ready``, and
carries the ASID, mode and root PPN of that moment, with which the result is
installed. Other misses get ``hit`` = 0 and retry from the I-cache wait queue
until an entry covers them. A lookup that met an install in its C1 cycle does
not start a walk, because it may have missed the entry being written.

A response is dropped when an SFENCE.VMA arrived while the walk was
outstanding, including the cycle of the response. The waiting block then
misses again and starts a new walk. A redirect does not cancel a walk; its
result is installed.

A walk that ends in a fault installs nothing. Its fault is kept in a single
fault register, tagged with the page, mode and ASID, so that the retrying
block receives it. The register is replaced by the next faulting walk and
cleared by any SFENCE.VMA and by any change of ``priv`` or ``satp``.

.. list-table:: Walk results
   :header-rows: 1

   * - Response
     - Result
   * - ``access_fault``
     - Access fault kept in the fault register
   * - ``page_fault``, or a superpage whose PPN is not aligned to its size
     - Page fault kept in the fault register
   * - Leaf with PPN bits above PA[47:12] set
     - Access fault kept in the fault register
   * - Any other leaf
     - Installed

SFENCE.VMA
----------

A fence takes effect at the end of its redirect cycle and invalidates every
matching entry in that cycle.

.. list-table::
   :header-rows: 1

   * - Operands
     - Entries dropped
   * - none
     - every entry
   * - ASID
     - non-global entries of that ASID
   * - address
     - entries whose page holds the address, in any ASID, and every split
       entry
   * - ASID and address
     - non-global entries of that ASID whose page holds the address, and the
       non-global split entries of that ASID

A split entry is dropped by every address-specific fence of its ASID, because
the fence covers the whole 512 GiB leaf and the other regions of the leaf may
be held in other entries.

Checks
------

The result of a lookup is the first row that applies.

.. list-table::
   :header-rows: 1

   * - Condition
     - ``fault`` and ``fault_next``
   * - Untranslated and ``bad`` (PC beyond 48 bits), or ``next_page`` at
       VA 0
     - Access fault
   * - Translated and ``bad``, ``next_page`` at VA 2\ :sup:`47`, or an Sv39
       address whose bits 47:38 are not all equal
     - Page fault
   * - Translated and the fault register matches
     - Its fault
   * - Translated entry with ``x`` = 0, ``a`` = 0, ``u`` = 0 in U-mode or
       ``u`` = 1 in S-mode
     - Page fault
   * - PMP denies the addressed line
     - Access fault in both
   * - PMP denies the next line
     - Access fault in ``fault_next`` only
   * - otherwise
     - none

The I-cache applies ``fault`` to the parcels of the addressed line and
``fault_next`` to the parcels of the next line, so a 32-bit instruction that
crosses into a denied line faults in its upper half with the address of that
half. The second access of a page straddler is a lookup of its own.

The I-cache forms the page of a second access by adding one to VA[47:12],
which can wrap. A ``next_page`` address of 0 has carried out of bit 47.
Untranslated, that is a physical address beyond 48 bits. In a paged mode it
is the step from the top of the upper half to address 0 and is translated as
usual. A ``next_page`` address of 2\ :sup:`47` in a paged mode has carried
into bit 47 from the lower half and is not canonical, although the same 48
bits reached by a jump stand for the canonical address 0xFFFF_8000_0000_0000.

PMP
---

The PMP has 16 entries with a granule of 64 bytes, so one check covers a
line. The check compares PA[47:6] with ``pmpaddr`` bits 53:4.

.. list-table::
   :header-rows: 1

   * - ``pmpcfg.A``
     - Match
   * - OFF (0) and NA4 (2)
     - never
   * - TOR (1)
     - ``pmpaddr[i-1]`` to ``pmpaddr[i]``, from 0 for entry 0, with the low 4
       bits of both taken as 0
   * - NAPOT (3)
     - ``pmpaddr`` with its low 3 bits taken as 1, so the smallest region is
       64 bytes

The lowest-numbered matching entry decides. A matching entry allows the fetch
when its X bit is set, or in M-mode when its L bit is clear. When no entry
matches, M-mode is allowed and S-mode and U-mode are denied.

``knp_pmp`` registers the decoded regions (base, care mask, mode, X, L) one
cycle after ``i_csr``. The CSR state changes only with a redirect, which
squashes every access in C1 and C2, and the first lookup after it reaches C2
two cycles after the change. The assertion ``a_csr_settled`` checks that no
live lookup is in C2 in the cycle after a change.

Timing
------

The named timing risks are the 48-entry CAM with its AND-OR read in C1, and
the I-cache tag compare in C2. The CAM compares 36 bits per entry under a
size mask and feeds 41 bits of leaf fields through the mux. The CAM input
comes from the I-cache C1 source mux. The ``next_page`` check compares the
same 36 address bits with two constants, in parallel with the CAM and
shallower than it, and ends in the C2 register of ``bad``. The FTQ's fetch
valid reaches that mux late, after the BPU's S2 check, so in the I-cache it
only chooses between the fetch block and a prefetch probe at the end of the
mux. For the same reason
every C2 register except ``c2_valid_r`` takes the lookup of every cycle
instead of waiting for ``i_req_valid``. The test for more than one match is
taken in C1 from a balanced tree over the match vector. C2 starts from
registers: the physical address is a size-controlled mux of the stored PPN
and the virtual address, and the PMP check is 16 magnitude compares and 16
masked equality compares of 50 bits per line, followed by a 16-way priority
select. No synthesis or timing run of ``knp_itlb`` has been made.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_walk_in_order``
     - A walk request is valid only while a walk is outstanding
   * - ``a_walk_req_stable``
     - The walk request holds its payload until it is taken
   * - ``a_resp_after_req``
     - A walk response arrives only after its request was taken
   * - ``a_walks_only_paged``
     - Walks start only in a paged mode
   * - ``a_install_one``
     - A response either installs an entry or sets the fault register
   * - ``a_install_leaf_sv48``
     - A 512 GiB leaf comes only from an Sv48 walk
   * - ``a_csr_settled``
     - No live lookup in C2 in the cycle after a CSR change
   * - ``a_multi_count``
     - The several-match test agrees with a count of the match vector
   * - ``a_victim_in_range``
     - The install index names an entry
   * - ``a_machine_open`` (``knp_pmp``)
     - Without locked entries every M-mode fetch is allowed
