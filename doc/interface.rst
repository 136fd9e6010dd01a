Interface specification
=======================

This page specifies everything seen at the ports of ``cu_ifu``: the signals,
the timing of each handshake, the registers, and the outcome wherever two
requests meet on one address or resource. It is written to be verified from.
Types are those of ``cu_pkg``. The micro-op fields are specified in
:doc:`uop_format`.

Clock, reset and build options
------------------------------

There is one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. The L2, the page walker and the back end share the reset. The
block has no reset synchronizer. ``rst_ni`` may be asserted at any time, but
it must be released synchronously to ``clk_i``, from a flop clocked by
``clk_i``, within the input delay of the constraints (see Constraints in
:doc:`synthesis`), because the layout times recovery and removal against
that delay.

While ``rst_ni`` is low every valid output and every ready output is low, so
no port accepts a transfer. When ``rst_ni`` is low from power-up, the outputs
are undefined until the first rising edge of ``clk_i``, so reset must span
at least one rising edge and the other side must ignore the ports until then.
Reset returns the block to its initial state: caches, ITLB, predictors and
queues empty, privilege M, ``satp`` Bare, the control register at its reset
value and the counters at zero. After reset the unit fetches from
``reset_pc_i``, which must be stable while ``rst_ni`` is low and in cycle 0
below.

No output is driven from ``rst_ni`` itself. A ready output comes from a flop
that reset clears and that the first rising edge of ``clk_i`` with ``rst_ni``
high sets, and a valid output is logic of flops that reset clears. We number the
cycles after reset by the rising edge that ends them, so cycle 0 ends at the
first rising edge with ``rst_ni`` high, and a transfer belongs to the cycle
whose closing edge takes it.

=======================  ======================================================
Port                     First cycle after reset
=======================  ======================================================
``csr_ready_o``          high from cycle 1, so the first handshake is in cycle 1
``inval_ready_o``        high from cycle 1, so the first handshake is in cycle 1
``m_axi_rready_o``       high from cycle 1, so the first handshake is in cycle 1
``csr_resp_valid_o``     cycle 2 at the earliest, answering an access of cycle 1
``deliver_valid_o``      cycle 1 at the earliest
``trace_valid_o``        cycle 1 at the earliest
``ptw_req_valid_o``      cycle 1 at the earliest
``m_axi_arvalid_o``      cycle 1 at the earliest
``be_redirect_valid_i``  taken from cycle 0, acted on one cycle later
``commit_valid_i``       taken from cycle 0, acted on one cycle later
``deliver_ready_i``      taken from cycle 0
``ptw_resp_valid_i``     taken from cycle 0
``reset_pc_i``           taken in cycle 0
=======================  ======================================================

A request raised on the register or invalidation port in cycle 0 is held until
cycle 1. A redirect or a commit may name a micro-op (a commit through its
block) from the cycle after the one that delivered it, and not earlier. A walk
response must not come before a walk request. No lane is valid in cycle 0, but
``cuidle`` counts that cycle when ``deliver_ready_i`` is high.

Every unit inside the block is reset by the same ``rst_ni``, so the rule on
ready outputs applies to the block's ports and not between its units. Inside,
every valid output is low in reset, so nothing is transferred, but a unit may
show a ready output high, and a one-port RAM behind a wrapper is neither reset
nor gated by it.

==================  =======  ===============================================
Parameter           Default  Effect
==================  =======  ===============================================
``UOP_CACHE_EN``    1        micro-op cache and its fill unit present
``PREFETCH_EN``     1        fetch-directed prefetcher present
``INDIRECT_EN``     1        indirect target table present
==================  =======  ===============================================

Ports
-----

=========================  ===  ==============  ====================================
Port                       Dir  Type            Meaning
=========================  ===  ==============  ====================================
``clk_i``                  in   logic           clock
``rst_ni``                 in   logic           asynchronous reset, active low
``reset_pc_i``             in   [47:0]          first fetch address after reset
``deliver_valid_o``        out  [7:0]           lanes holding a micro-op
``deliver_uop_o``          out  uop_t [7:0]     micro-ops, lane 0 oldest
``deliver_ready_i``        in   logic           back end takes every valid lane
``be_redirect_valid_i``    in   logic           back-end redirect
``be_redirect_i``          in   redirect_t      redirect record
``commit_valid_i``         in   logic           block commit
``commit_i``               in   commit_t        youngest committed FTQ entry
``m_axi_arvalid_o``        out  logic           AXI4 AR valid
``m_axi_arready_i``        in   logic           AXI4 AR ready
``m_axi_ar_o``             out  axi_ar_t        id, addr, len, size, burst, prot
``m_axi_rvalid_i``         in   logic           AXI4 R valid
``m_axi_rready_o``         out  logic           AXI4 R ready
``m_axi_r_i``              in   axi_r_t         id, data, resp, last
``inval_valid_i``          in   logic           line invalidation request
``inval_ready_o``          out  logic           invalidation accepted
``inval_addr_i``           in   [47:0]          physical address in the line
``ptw_req_valid_o``        out  logic           walk request
``ptw_req_ready_i``        in   logic           walker accepts the request
``ptw_req_o``              out  ptw_req_t       virtual page number, mode, ASID
``ptw_resp_valid_i``       in   logic           walk response
``ptw_resp_i``             in   ptw_resp_t      leaf or fault
``csr_valid_i``            in   logic           register access
``csr_ready_o``            out  logic           access accepted
``csr_i``                  in   csr_req_t       address, write, write data
``csr_resp_valid_o``       out  logic           read data valid
``csr_resp_o``             out  csr_resp_t      read data, error
``trace_valid_o``          out  logic           a block's final prediction
``trace_o``                out  pred_trace_t    the block and the predictor state
                                                before it
=========================  ===  ==============  ====================================

All outputs are driven from registers or from logic of the current cycle.
Valid-ready handshakes follow the AXI rule: a transfer happens in a cycle with
both high, and a valid that is not taken stays high with its payload stable.
The back end's delivery, redirect and commit ports have no ready on the
unit's side.

Delivery to rename
------------------

``deliver_valid_o`` is contiguous from lane 0 (``8'b0000_0111`` is legal,
``8'b0000_0101`` is not). In a cycle with ``deliver_ready_i`` high, every valid
lane is taken. With ``deliver_ready_i`` low nothing is taken; the lanes may
then change only by gaining micro-ops at the top, or by being cleared by a
redirect. Micro-ops leave in program order of the predicted path: FTQ order,
and within a block in address order, the two halves of a cracked AMO in
order. After a micro-op of class ``UcFault`` nothing more is delivered until
the next back-end redirect.

Back-end redirect
-----------------

A redirect is presented for one cycle. It names the FTQ entry (``ptr``) and
the parcel offset (``offset``) within that block of the instruction that
resolves, that is, the micro-op's ``ftq`` and ``offset`` fields. ``target`` is
the address to fetch next. The unit registers the redirect and acts on it one
cycle later: at the end of the cycle after the redirect cycle it drops every
undelivered micro-op and every block younger than ``ptr``. Micro-ops taken in
the redirect cycle itself still belong to the old path, and the back end
discards them. In the cycle after the redirect cycle no lane is valid. The
first micro-op delivered after the redirect cycle has ``pc == target``, unless
``target`` bits 63:48 are not all equal to bit 47. That micro-op is then the
fault (see Translation and fetch faults), its ``pc`` is ``target`` bits 47:0
sign-extended, and the back end takes the trap value from its own target.

========================  ======================================================
Field                     Meaning
========================  ======================================================
``ptr``                   FTQ entry of the resolving instruction
``offset``                parcel offset of the resolving instruction in its block
``cause``                 ``CauseMispredict``, ``CauseException`` (a trap),
                          ``CauseTrapReturn``, ``CauseFenceI``,
                          ``CauseSfenceVma``, ``CauseCsrWrite``
``br_type``               control-transfer type of the resolving instruction
                          (``BrNone`` when it is not one, or for a trap)
``rvc``                   the resolving instruction is 16 bits
``taken``                 the resolving control transfer was taken
``target``                next fetch address, 64 bits
``priv_valid``, ``priv``  new privilege, applied to blocks fetched afterwards
``sfence_*``              sfence.vma operands: ``vaddr`` when ``rs1`` is not
                          ``x0``, ``asid`` when ``rs2`` is not ``x0``
========================  ======================================================

The back end must redirect after any instruction that changes fetch: a
taken or not-taken branch the front end got wrong, a jump to another target,
an instruction the front end predicted taken that is not a taken control
transfer, a trap, ``mret`` or ``sret``, ``fence.i``, ``sfence.vma``, and a
write to ``satp`` or to a PMP register (through the register port, before
the redirect). In the last three cases ``target`` is the next instruction,
so that younger blocks are fetched, translated and checked again. The back
end may also redirect at any other delivered instruction (a flush, for
example), with ``br_type`` ``BrNone`` and ``taken`` clear. A redirect must not
name an instruction that the back end has committed past.

Effects at the end of the cycle after the redirect cycle:

* ``CauseFenceI`` clears the instruction cache, marks every outstanding line
  request stale and drops all fills in progress.
* ``CauseSfenceVma`` removes ITLB entries as the RISC-V privileged
  architecture specifies for ``sfence.vma``. With no ``vaddr`` and no ``asid``
  all entries go. With only ``asid``, non-global entries of that ASID go.
  With ``vaddr``, every entry that translates ``vaddr`` goes, including
  entries made from a 512 GiB Sv48 leaf that holds ``vaddr``. With ``asid``
  as well, only non-global entries of that ASID go. A walk in flight when an
  ``sfence.vma`` arrives is not installed.
* ``priv_valid`` sets the privilege for blocks fetched after the redirect.

Predictor state after a redirect
--------------------------------

The trace port reports each block at its final prediction, one cycle after
it enters the FTQ, with the predictor state before the block.

====================  ========================================================
Field                 Meaning
====================  ========================================================
``ptr``, ``start``    the block's FTQ entry and start address
``len``               length in parcels
``slots``             branch slots (valid, parcel offset, type, 16-bit).
                      Valid slots fill from slot 0 in rising offset order.
``taken``             ends with a predicted-taken transfer in ``taken_slot``
``target``            predicted next block start
``ghist_ptr``         number of global history bits so far, modulo 512
``ghist_recent``      the newest 16 history bits, newest in bit 0
``path``              path history
``ras_depth``         return-stack depth, 0 to 32
``ras_top``           return address on top of the stack (undefined at depth 0)
====================  ========================================================

A block adds to the history one bit for each valid conditional slot up to
and including its taken slot (all of them when it falls through): 1 for the
taken slot, 0 for the others. When it ends in a taken transfer at address
``b``, ``path`` becomes ``{path[14:0], 1'b0} ^ b[16:1]``. A call pushes
``b + size`` and a return pops. So the next block's reported state is the
previous block's plus that block's effect, unless a redirect or an override
came between. The first block after reset reports ``ghist_ptr``,
``ghist_recent``, ``path`` and ``ras_depth`` as zero.

After a back-end redirect naming entry ``p`` at offset ``k``, the first block
traced afterwards must report the state of ``p`` plus the resolved outcome:
one 0 bit for each valid conditional slot of ``p`` with offset below ``k``,
then the ``taken`` bit if ``br_type`` is ``BrCond``. ``path`` changes with
``b`` = the resolving instruction's address if ``taken`` is set and
``br_type`` is not ``BrNone``. A ``BrCall`` or ``BrIndCall`` pushes ``b``
plus 2 or 4 (``rvc``), and a ``BrRet`` pops. The slots of ``p`` used here are
those of its last trace record. This is invariant three.

Early redirects (from predecode or the fast path) and the queue's continuity
check restart prediction as well, and the blocks that they drop are traced
again. After an early redirect, the first block traced reports the state of
the named entry plus its outcome up to the resolving instruction, formed as
above, except that a false slot (one on no control transfer of its type) adds
no bit. After the continuity check, the refused block is traced again at its
own start, with the state of its earlier record.

A push with depth 32 leaves the depth at 32 and loses the oldest entry. A pop
at depth 0 leaves it at 0.

Block commit
------------

``commit_i.ptr`` names the youngest block that the back end has finished: all
its micro-ops retired, or discarded by a redirect. Commit is cumulative and
names entries in order; naming the same entry twice is allowed. The committed
blocks train the predictors in order. No redirect may name a block after the
cycle of its commit, but a commit may name the entry of a redirect presented
in the same cycle. Like the redirect, a commit is registered and takes effect
one cycle after its handshake, so a redirect and a commit keep the order in
which they were presented.

AXI4 read master
----------------

Every request is one line: ``len`` 1 (two beats), ``size`` 5 (32 bytes),
``burst`` INCR, ``prot`` 3'b100 (instruction), ``addr`` the line address
(bits 5:0 zero). ``id`` is the index of the line request (0 to 15); at most 16
are outstanding and no two outstanding requests share an id or a line
address. Beat 0 carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63,
``last`` on beat 1. Responses of different ids may come in any order and
interleave beat by beat. ``m_axi_rready_o`` is high in every cycle from
cycle 1.

Requests are demand misses or prefetches of lines that the FTQ holds ahead of
the slow path, and nothing at the port tells them apart. A prefetch is never
sent for a line in a faulting page or a PMP-denied line, and at most 12
prefetches are outstanding, so that four ids are always left for demand
misses. A line that the cache holds is never requested.

A response with ``resp`` not OKAY on either beat faults the whole line, and
the line is not installed. The fetch waiting on the request delivers an
instruction access fault micro-op for its first instruction with a byte in
that line, and so does a fetch of the line that the cache accepts in the
cycle of the last beat or in the cycle after it. A fetch of the line
accepted later either takes the same fault or requests the line again. It
requests the line again whenever, in the cycle after the last beat, no other
line had both beats in and was still waiting for the cache to take it.

Line invalidation
-----------------

``inval_addr_i`` names a physical line (bits 5:0 ignored). At the handshake
the line is removed from the instruction cache, the micro-op cache windows of
the line are killed, and an outstanding request for the line is marked
stale. A stale request still completes on the AXI side, but its data is never
installed. When an invalidation and a fill of the same line meet in one
cycle, the invalidation wins and the line is not valid afterwards.
``inval_ready_o`` depends on registers only. Apart from reset and cycle 0 it
is low in single cycles, those in which the cache hands the slow path bytes of
a line that has been removed since they were read.

The handshake cycle orders every fetch of the line. The slow path reads the
cache for one block at a time, in FTQ order, and each read is accepted by the
cache in one cycle. What a block may deliver depends on when its read was
accepted, or for a micro-op cache hit, when the block was steered:

==============================================  ================================
Block                                           Bytes of the line it delivers
==============================================  ================================
read accepted before the handshake cycle or     the old bytes may be delivered
in it, hitting the line
read accepted before the handshake cycle,       the old bytes may be delivered,
waiting for a request of the line               taken once from the stale
                                                request
micro-op cache hit steered before the           the old micro-ops may be
handshake cycle or in it                        delivered, because the tag
                                                compare reads the valid bits
                                                that the kill clears at the
                                                end of the cycle
read accepted in the handshake cycle or later,  the new bytes: the read waits
missing the line                                until the stale request has
                                                completed and requests the line
                                                again
read accepted after the handshake cycle         the new bytes
micro-op cache hit steered after the            the new micro-ops, because the
handshake cycle                                 windows are gone
==============================================  ================================

Old bytes never enter the micro-op cache, so a block that is steered after the
handshake never delivers them, whichever path it takes. A stale request
serves at most one block, the one whose read was waiting for it at the
handshake, because the slow path has one read open at a time. That block needs
no further response, so a line that is invalidated during every one of its
fills is still fetched, one block per fill. A request outstanding at fence.i
serves no block: the waiting read requests the line again and gets the new
bytes. A prefetch whose line is invalidated while it is outstanding installs
nothing.

Page walker
-----------

One walk is outstanding at a time. The request carries the virtual page
number (address bits 47:12), the mode (Sv39 or Sv48) and the ASID. The
response comes any number of cycles after the request handshake and carries
either a leaf (``ppn``, ``level``, R, W, X, U, G, A, D) or a fault
(``FaultPage`` or ``FaultAccess``). The walker must answer every request. A
512 GiB Sv48 leaf (``level`` 3) is installed as the 1 GiB page that holds the
address. A non-leaf or otherwise malformed PTE is the walker's concern and
comes back as a fault.

Translation and fetch faults
----------------------------

In Bare mode, and always in M mode, the physical address is the virtual
address, and a fetch address with bit 47 set, or any of bits 63:48 set in a
redirect target, raises an instruction access fault. In Sv39 and Sv48 an
address whose bits 63:39 (Sv39) or 63:48 (Sv48) do not all equal bit 38 or 47
raises an instruction page fault. A leaf without X, without A, with U set in
S mode, or with U clear in U mode raises an instruction page fault. A walker
page fault or access fault is raised as such. Faults are recorded per page,
so a block whose first instructions lie in a good page delivers them and then
one fault micro-op for the first instruction with a byte in the faulting page.
Its ``pc`` is the instruction's address and ``fault_second`` is set when the
faulting part is its second half, whose address (``pc + 2``) is then the trap
value.

Physical memory protection
--------------------------

Every block is checked against the 16 PMP entries on the physical address of
the line holding its start and of the line after it, with a grain of 64
bytes (G = 4), so a line is wholly allowed or wholly denied. The
lowest-numbered matching entry decides. In M mode an unlocked matching entry
allows the fetch, a locked one allows it when X is set, and a fetch that
matches no entry is allowed. In S and U mode the X bit of the matching entry
decides, and a fetch that matches no entry is denied. The registers are
legalized at the grain (see Register port), and the check uses them exactly
as a read returns them, so no entry is NA4 and a NAPOT region is at least 64
bytes. A TOR region runs from pmpaddr(i-1) to pmpaddr(i) with bits 3:0 of
both taken as zero, so its bounds are multiples of 64 bytes. A denied line is
reported as an instruction access fault on the first instruction with a byte
in it, whose ``fault_second`` is set when that byte is in its second half. A
page fault on the same page takes precedence. Reset leaves every entry OFF,
so S and U mode fetch nothing until an entry allows it.

Register port
-------------

An access is accepted at its handshake and answered in the next cycle with
``csr_resp_valid_o``. Writes answer too, with ``rdata`` zero. An address that
is not listed, and a write to a read-only register, answer with ``error`` set
and change nothing. The unit keeps
only shadows: the back end owns the architectural registers and writes them
here. A write applies to blocks translated after it, and the back end
redirects to the next instruction after a write to ``satp`` or to a PMP
register.

=========  ========================  ======  ======================================
Address    Name                      Access  Meaning
=========  ========================  ======  ======================================
``0x180``  ``satp``                  RW      shadow of satp: MODE (63:60, Bare, Sv39
                                             or Sv48; other values leave MODE
                                             unchanged), ASID (59:44), PPN (43:0)
``0x3A0``  ``pmpcfg0``               RW      shadow of pmpcfg0, entries 0 to 7, one
                                             byte each: R (0), W (1), X (2), A (4:3),
                                             L (7). Bits 6:5 read 0. A byte written
                                             with A = NA4 stores A = OFF and the
                                             other fields as written. A locked byte
                                             ignores writes until reset.
``0x3A2``  ``pmpcfg2``               RW      the same for entries 8 to 15
``0x3B0``  ``pmpaddr0``              RW      shadow of pmpaddr0: physical address
                                             bits 55:2 in bits 53:0, bits 63:54 read
                                             0. Keeps every written bit 53:0, but
                                             bits 2:0 read as ones while entry 0 is
                                             NAPOT and bits 3:0 as zeros while it is
                                             OFF or TOR. Ignores writes while entry
                                             0 is locked or entry 1 is a locked TOR
                                             entry.
``0x3B1``  ``pmpaddr1`` to           RW      the same for entries 1 to 15 at
           ``pmpaddr15``                     ``0x3B1`` to ``0x3BF``
``0x7C0``  ``cuctrl``                RW      bit 0 micro-op cache enable, bit 1
                                             prefetch enable. Reset: the build
                                             options. A bit whose unit is not in
                                             the build reads 0 and ignores writes.
                                             Bits 63:2 read 0 and ignore writes.
``0xFC0``  ``cublocks``              RO      blocks written into the FTQ,
                                             including those that an override or a
                                             redirect drops later
``0xFC1``  ``cuoverrides``           RO      P3 overrides
``0xFC2``  ``curedirects``           RO      redirects taken (all sources)
``0xFC3``  ``cuicmiss``              RO      instruction cache demand misses: the
                                             lines a fetch misses on, counted in the
                                             cycle after its handshake (a line sent
                                             again because its fill went stale is
                                             not a new miss)
``0xFC4``  ``cuuops``                RO      micro-ops delivered
``0xFC5``  ``cuitlbmiss``            RO      translations that missed the ITLB on
                                             one or both of their pages, one count
                                             per translation
``0xFC6``  ``cuearly``               RO      early redirects of predecode and of
                                             the fast path that took effect
``0xFC7``  ``cuidle``                RO      cycles with the back end ready and no
                                             micro-op delivered
``0xFC8``  ``cuucblocks``            RO      blocks allocated by the micro-op cache
                                             path
``0xFC9``  ``cupathswitch``          RO      delivered micro-ops whose path
                                             (``from_uc``) differs from that of the
                                             micro-op delivered before them
``0xFCA``  ``cuicstall``             RO      demand-miss stall cycles: cycles in
                                             which the instruction cache holds a
                                             fetch that waits for a missing line
``0xFCB``  ``cupfreq``               RO      prefetch line requests sent
``0xFCC``  ``cupfdrop``              RO      prefetch candidates dropped because
                                             the line was present, outstanding,
                                             queued or recently probed
``0xFCD``  ``cupmpdeny``             RO      translations whose start line PMP
                                             denies
=========  ========================  ======  ======================================

``0xFCE`` and ``0xFCF`` read as zero, and a write to either answers with
``error``, as for the counters. Of the counters, ``cuicmiss`` counts at most
two a cycle, ``cupfdrop`` at most three, ``cuuops`` at most eight and the
others at most one. A read in handshake cycle h returns the events counted
before cycle h. ``cuuops`` and ``cuidle`` count in the cycle of the delivery,
and ``cupathswitch`` in the cycle after it.

The C header ``sw/cu_ifu_regs.h`` gives these addresses and fields.

Requests that meet
------------------

==========================================  ===============================================
Meeting                                     Outcome
==========================================  ===============================================
back-end redirect and commit in one cycle   both apply one cycle later; the commit must not
                                            name an entry younger than the redirect's
redirect and delivery in one cycle          the lanes of that cycle are taken and
                                            discarded by the back end
delivery in the cycle after a redirect      no lane is valid
two redirects                               impossible at the port (one record a cycle)
invalidation and fill of one line           the invalidation wins
invalidation and a fetch of the line        see Line invalidation
fence.i and a fill in progress              the fill is not installed and no
                                            fetch takes it
prefetch and demand miss on one line        one request, the fetch waits for it
sfence.vma and a walk in flight             the walk's result is not installed
satp write and blocks already translated    those blocks keep the old translation;
                                            the back end's redirect refetches them
PMP write and blocks already translated     those blocks keep the old PMP result;
                                            the back end's redirect refetches them
CSR write and read of one register          accesses complete in handshake order
two outstanding misses on one line          merged into one request
fence.i and micro-op cache hits in flight   the hits are squashed by the fence.i
                                            redirect and the cache is cleared in
                                            that cycle
invalidation of a line the micro-op cache   the line's windows are killed in the
holds                                       invalidation's handshake cycle; a block
                                            steered before it or in it may deliver
                                            the old micro-ops
``cuctrl`` bit 0 written to 0               the micro-op cache is emptied and stays
                                            empty until the bit is set again
==========================================  ===============================================
