ITLB and register unit
======================

The instruction TLB (``cu_itlb``) translates the start page of every
predicted block and, when the block runs into the next page, that page too.
It has 48 fully associative entries in flops, searched in one cycle. Misses
go to the external page walker one page at a time, and the result is
installed before the held request is answered. Every answer also carries
the PMP result of the block's start line and the line after it, checked by
two copies of ``cu_pmp``. The register unit (``cu_csr``) holds the shadows of
``satp``, of the PMP registers and of the privilege that the ITLB translates
and checks with, the ``cuctrl`` control register and the event counters.

Entry format
------------

====================  =====  =========================================================
Field                 Bits   Content
====================  =====  =========================================================
``entry_valid_q``     1      entry holds a translation
``entry_vpn_q``       36     virtual page number (VA bits 47:12) of the walked address
``entry_level_q``     2      page size: 0 is 4 KiB, 1 is 2 MiB, 2 is 1 GiB
``entry_huge_q``      1      made from a 512 GiB Sv48 leaf
``entry_asid_q``      16     ASID of the walk
``entry_global_q``    1      G bit of the leaf
``entry_ppn_q``       36     physical page number of the leaf
``entry_exec_q``      1      X bit of the leaf
``entry_user_q``      1      U bit of the leaf
``entry_accessed_q``  1      A bit of the leaf
``entry_used_q``      1      recently used, for replacement
====================  =====  =========================================================

An entry matches a page when its valid bit is set, the VPN fields at and
above its level are equal (bits 35:0 for 4 KiB, 35:9 for 2 MiB, 35:18 for
1 GiB) and the entry is global or its ASID equals ``satp.ASID``. The mode is
not part of the key, because the privileged architecture asks software to
fence after any change of the tables an ASID uses. The physical page is the
entry's PPN with the fields below the page level taken from the virtual page.
R, W and D are not kept, since only execute permission is checked here.

Only the valid and used bits are reset. The rest of the entry is written at
install and never read while the entry is invalid.

A new entry goes into the lowest free entry or, when all are valid, into the
lowest entry whose used bit is clear. Used bits are set for the entries that
answer a request and for the entry just installed. When every valid entry
would be marked used, the bits are cleared except for those being set in that
cycle.

At install we also drop every entry that a lookup could hit together with
the new one: the VPN fields from the coarser of the two levels upwards are
equal, and either entry is global or the ASIDs are equal. This can only
happen when the page tables were changed without a fence, but it keeps the
hit vector one-hot, which the and-or mux of the PPN relies on.

Lookup and walk
---------------

The predictor presents ``req_valid_i`` and ``req_i`` in the cycle the block
moves from P1 into P2. We search the block while it is in P1, from
``req_i`` (the start page, the next page as start VPN plus one, and the
canonical checks of both), run the PMP checks on the result and register the
whole answer. At P2 the answer leaves from these registers, so nothing
between the ``satp`` and PMP shadows and the FTQ's enqueue is combinational.
The search key is chosen from registers: while the held request still waits
for its answer it is searched again, and otherwise the block presented on
``req_i``. A search is dropped, and made again in the next cycle, when it ran
in a cycle with a walker response or an ``sfence.vma``, because it may miss
an entry being installed or hit one being removed. It is also dropped when
its key was the held request and a new request or ``flush_i`` arrived, or
when its key was ``req_i`` and ``req_valid_i`` stayed low.

On a hit of every needed page, ``resp_valid_o`` is high in the cycle after
the request, as in this example.

=====  ===============================  =========================================
Cycle  Input                            Output
=====  ===============================  =========================================
0      ``req_valid_i``, start 0x4000F0  (search of 0x4000F0 registered)
1      next request may be presented    ``resp_valid_o``, ``ppn0`` of page 0x400
=====  ===============================  =========================================

The answer is latched the first time it is complete and is held, unchanged,
until the next ``req_valid_i`` or ``flush_i``. A request and the answer to the
previous one can share a cycle. ``flush_i`` drops the held request, and
``req_valid_i`` wins if both come in one cycle.

On a miss, ``ev_miss_o`` pulses once for the request, and a walk is sent for
the start page if it misses, otherwise for the next page. No walk is started
in a cycle with ``flush_i``. The walk request is
registered, so ``ptw_req_valid_o`` rises in the cycle after the miss and stays
with a stable payload until ``ptw_req_ready_i``. It carries the page's VPN and
``satp.MODE`` and ``satp.ASID`` at the time of the miss. Only one walk is in
flight. The walker may answer in the handshake cycle or any later cycle.

A leaf response is installed at the end of the response cycle. The search of
that cycle is dropped, so the held request finds the new entry in the search
of the next cycle and is answered two cycles after the response. A crossing
block that misses both pages therefore takes two walks, the second one
starting after the first is installed. A walker fault is not installed. It
is recorded for the page of the held request and answered two cycles after
the response, provided the walk was made for that request and ``satp`` has
not changed since. A walk whose request was flushed still completes and
installs, so a request that misses while another walk is in flight waits for
it and then searches again.

A 512 GiB Sv48 leaf (``level`` 3) is installed as the 1 GiB page that holds
the walked address. Its PPN takes VA bits 38:30 in bits 26:18, and
``entry_huge_q`` is set. Another 1 GiB piece of the same leaf misses and is
walked and installed on its own.

Checks
------

Each page is checked in the order below. The first rule that applies gives
the result.

=====================================================  ===============================
Condition                                              Result
=====================================================  ===============================
M privilege or ``satp.MODE`` Bare, VA bit 47 set or    ``FaultAccess``
``noncanonical``
M privilege or ``satp.MODE`` Bare, otherwise           PPN is VA bits 47:12
``noncanonical``, or Sv39 with VA bits 47:38 not all   ``FaultPage``, no walk
equal
walker fault recorded for the page                     that fault
hit, leaf without X or without A                       ``FaultPage``
hit, U set at S privilege or U clear at U privilege    ``FaultPage``
hit, otherwise                                         PPN of the entry
miss                                                   walk
=====================================================  ===============================

S mode never executes from U pages, whatever ``sstatus.SUM`` says. The next
page inherits ``noncanonical`` from the start, and it is also non-canonical
when the start page is the last one below VA bit 47 (VPN 0x7_FFFF_FFFF),
because the 64-bit address there carries into bit 47 instead of sign
extending. A block that starts in the last page of the address space wraps to
page zero, as the 64-bit address does.

The PPN is zero for a faulting page. When the start page faults, the block
ends at its first instruction, so the next page is not translated. A crossing
block then answers with ``fault1`` equal to ``fault0`` and ``ppn1`` zero, so
that the slow path does not fetch from it. For example, a block at
0x300FF0 that crosses into an unmapped page 0x301 answers with ``fault0``
``FaultNone``, the PPN of page 0x300, and ``fault1`` ``FaultPage``.

``satp_i`` and ``priv_i`` are read in every search, so a change applies to
every search from the cycle it is seen, and to the answers of the cycle
after. An answer given in the cycle of a change still comes from the
search before it.

Physical memory protection
--------------------------

PMP is checked on the physical address of every search, in the same cycle,
and the result is registered with the translation, so the bits enter the FTQ
with it at P2. ``cu_pmp`` checks one 64-byte line against the 16 entries,
and the ITLB uses two copies.

=============  ==============================================================
Bit            Line checked
=============  ==============================================================
``pmp_deny0``  the line holding the block start, on page 0
``pmp_deny1``  the next line: on page 0 unless the start line is the last of
               its page, and then the first line of page 1
=============  ==============================================================

A bit is 0 when its line lies in a faulting page, because the page fault is
raised first. ``pmp_deny1`` is also 0 when the next line is on page 1 and the
request does not cross, and when the block starts in the lower half of its
line (start bit 5 clear). The ITLB does not know the block's final length,
but no block reaches the next line from there: 32 bytes and the second parcel
of a straddling instruction end at byte 64 at the latest. For example, a
block starting at offset 0x1E of a line can never touch the next line, while
one starting at 0x20 can, so only the second gets the next line's result. A
block from the upper half that ends before a denied next line still carries
``pmp_deny1``. The slow path turns a denied line into an access fault at the
first instruction with a byte in it.

The grain is 64 bytes (G = 4 in the privileged architecture's terms), so
every region is a whole number of lines and a line is either wholly allowed
or wholly denied. The checker gets the registers as a read returns them (see
Register unit below), so no entry is NA4 and a NAPOT region is at least one
line.

===========  =================================================================
Mode         A line matches when
===========  =================================================================
``OFF``      never
``TOR``      pmpaddr(i-1) bits 53:4 <= line address < pmpaddr(i) bits 53:4,
             with zero below entry 0. A top at or below the base matches
             nothing.
``NAPOT``    the line lies in the region
===========  =================================================================

The lowest-numbered entry that matches decides, in every privilege mode. In
M mode an entry allows the fetch when its L bit is clear, and otherwise when
its X bit is set. In S and U mode the X bit decides. When no entry matches, M
mode is allowed and S and U mode are denied. For example, entry 2 is an
unlocked NAPOT region of 4 KiB without X, and entry 5 is a locked NAPOT
region of 8 KiB with X that contains it. A fetch from the 4 KiB region is
denied in S and U mode and allowed in M mode, both by entry 2. A fetch from
the other half of the 8 KiB region is allowed in every mode by entry 5.

``cfg`` and ``pmpaddr`` come from the register shadows, ``pmpaddr`` in its
read view, and ``priv_i`` from the privilege register. All three are read in
every search. A PMP write therefore applies to the searches from the cycle it
is seen, and so to the answers of the cycle after. ``ev_pmp_deny_o`` pulses
in the cycle of the first complete answer to a request whose start line is
denied.

The check adds two 50-bit comparisons per entry and a 16-way priority select
behind the PPN mux of the search. Both run in P1 and end in the answer
registers, so the PMP bits are the latest inputs of those registers. The
ITLB's timing alone with its port delays is given in :doc:`synthesis`,
"Results".

sfence.vma
----------

Recovery presents ``sfence_valid_i`` for one cycle, and the entries go at the
end of that cycle.

==============  ============  =================================================
``vaddr``       ``asid``      Entries removed
==============  ============  =================================================
not given       not given     all
not given       given         non-global entries of that ASID
given           not given     entries that translate ``vaddr``, of any ASID,
                              global or not
given           given         non-global entries of that ASID that translate
                              ``vaddr``
==============  ============  =================================================

An entry translates ``vaddr`` when the VPN fields at and above its level
match. For an entry made from a 512 GiB leaf only VA bits 47:39 are compared.
For example, the leaf for 0x0080_0000_0000 to 0x00FF_FFFF_FFFF may be held as
two entries, one for 0x0080_4000_0000 and one for 0x0080_8000_0000. A fence by
0x00FF_0000_0000 lies in neither 1 GiB piece but must remove both, because
both come from the leaf it names.

A walk that is waiting for its handshake or its response when an sfence.vma
arrives is marked and its result is neither installed nor recorded as a fault.
An sfence.vma in the response cycle itself discards the result too. The held
request then misses again and walks again.

Register unit
-------------

The registers, their addresses and the access rules are specified in Register
port of :doc:`interface`. ``csr_ready_o`` is a flop that reset clears and the
first rising clock edge with ``rst_ni`` high sets, so the earliest handshake
is one cycle after that edge. We keep ``rst_ni`` itself out of the port
because the reset net is not buffered before placement.

Each counter is 64 bits, reset to zero, and adds its 4-bit ``event_inc_i``
entry every cycle. The privilege register resets to M and is written by
``priv_valid_i``.

The PMP registers have the RV64 layout. Each configuration byte holds R
(bit 0), W (bit 1), X (bit 2), A (bits 4:3) and L (bit 7). Bits 6:5 read as
zero, and the other fields are kept as written, because only X, A and L
matter for fetch and the back end owns the architectural register. The one
exception is A = NA4, which cannot be selected at a 64-byte grain, so a byte
written with NA4 stores OFF. pmpaddr keeps every written bit 53:0, and bits
63:54 read as zero. A read shows the address at the grain, as the privileged
architecture describes for G = 4: bits 2:0 read as ones while the entry is
NAPOT, and bits 3:0 read as zeros while it is OFF or TOR. The stored bits
come back when A changes again. ``cu_pmp`` gets exactly this view, so a
region that software reads back is the region checked. For example, pmpaddr
0x2000_0401 written to a NAPOT entry reads 0x2000_0407, a 64-byte region at
0x8000_1000, and while the entry is TOR it reads 0x2000_0400.

Reset clears every byte and address, so after reset every entry is OFF and S
and U mode cannot fetch until software sets an entry up. Writes follow the
privileged architecture's lock rules:

* a configuration byte with L set ignores writes until reset, while the
  other bytes of the same register are written,
* ``pmpaddr(i)`` ignores writes while entry i is locked, or while entry i+1
  is a locked TOR entry, whose base it is.

Assertions
----------

``cu_itlb`` checks that one walk is outstanding at most, that a walker
response comes only while a walk is outstanding, that an sfence.vma during a
walk marks it and that nothing is installed after one, that the walk request
holds until accepted, that the hit vector of each page is one-hot or zero,
and that an answer holds until the request is replaced or flushed.
``cu_csr`` checks that every access is answered in the next cycle, that
``satp.MODE`` only holds a supported mode, that a ``cuctrl`` bit of an
absent unit stays zero, that the reserved PMP bits stay zero, that no entry
holds NA4 and that a locked entry and a locked address do not change.
``cu_pmp`` checks that it is never given an NA4 entry.
