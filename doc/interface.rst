Isiolo-TLB interface specification
==================================

Isiolo-TLB translates the virtual addresses of eight RV64 cores. Each core has a
request channel for translations, a fence channel and a PMP channel. Page-table reads
leave on one AXI4 master, and software reaches the registers, error logs and error
injection through an APB4 slave. This page specifies everything that can be seen at
those ports, which is what the testbench checks. Types and widths are those of
``ist_pkg``, and the sizes are the parameters of ``ist_top``.

Builds
------

Two builds share the RTL and the ports. The native build (``rtl/ist_native.f``) has one
stage of translation, Sv39 and Sv48, Svade, and issues no AXI writes. The full build
adds two-stage translation, VMIDs and hardware A/D updating (Svadu). Everything below
describes the native build unless it says otherwise.

Clock and reset
---------------

The block has one clock ``i_clk`` and one synchronous active-low reset ``i_rst_n``, so
a reset always resets the whole block. A reset abandons every accepted request and
fence. No response and no fence done is given for them, and the core issues again what
it still needs. The AXI partner must be reset with the block, as AMBA requires,
because responses to reads issued before the reset must not arrive afterwards.

While ``i_rst_n`` is low, and afterwards until initialization ends, ``o_core_init`` is
high and ``o_core_req_ready`` is low for every core. Initialization ends for a core in
the first cycle in which the slices have cleared their arrays (256 cycles after reset)
and the core has answered its PMP resynchronization (below). A request presented in the
first cycle after ``o_core_init`` falls is accepted and served, unless a condition of
``o_core_req_ready`` given below holds. Fences are accepted during initialization, so
that condition is usually a blocking fence or an SFENCE.INVAL.IR of the core, accepted in
that cycle or earlier and not yet done (see Core fence channel). APB accesses are served
from the first cycle after ``i_rst_n`` rises.

The IOMMU invalidation channel has a synchronous reset input of its own,
``i_iommu_rst_n``, so that the system IOMMU can be reset alone. It affects only that
channel and is described under IOMMU invalidation channel.

Core translation channel
------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``i_core_req_valid[c]``, ``o_core_req_ready[c]``, ``i_core_req[c]``
     - in, out, in
     - one request per cycle, accepted when valid and ready are high together
   * - ``o_core_rsp_valid[c]``, ``o_core_rsp[c]``
     - out
     - one response per cycle, no backpressure
   * - ``o_core_init[c]``
     - out
     - the port is in reset or initializing

A request (``ist_core_req_t``) carries a tag chosen by the core, the 64-bit VA, the
access type, the effective privilege, V, the core's satp, vsatp and hgatp, and the
status bits that translation reads (``ist_status_t``). The core computes the effective
privilege (MPRV and the like are its business). A tag must not be reused until its
response has been given. Every accepted request is answered exactly once, with its tag,
in any order relative to other requests.

``o_core_req_ready`` does not depend on ``i_core_req_valid``, but it can depend on the
offered request. It is low during reset and initialization, while the core's blocking
fence or SFENCE.INVAL.IR is outstanding (see fences), while the port's miss queue (16 entries) could not
take a request that misses, while the offered request would need a fifth set of root
pointers (below), and for one cycle when a miss response has waited two cycles for the
answer slot or the port's response buffer is full. The core must keep a request stable
while it waits for ready.

The port holds the satp, vsatp and hgatp of its open requests that need translation,
at most four distinct sets of them. An open request is one that was accepted and not
yet answered. A request that needs translation and matches none of the held sets is
refused while four sets are held. In the native build only satp counts, and a request
in M-mode or with translation off needs no set.

A request that hits in the core's L1 TLB is answered exactly two cycles after it was
accepted. A response's L1 fill serves requests accepted from the second cycle after the
response. ACC_FETCH requests use the ITLB and every other access type uses the DTLB.

Each L1 TLB is fully associative, with 32 entries in the ITLB and 48 in the DTLB. A
response that fills an L1 replaces every entry whose page overlaps its own, and
otherwise takes a free entry, or the pseudo-LRU victim when every entry is valid.
Replacement reaches every entry. In a full L1 with no retired entry, N fills of new
pages in a row, with no hit and no fence in between, replace N different entries, N
being the size of that L1. For example, a core that loads 48 new pages into an empty
DTLB and then 48 other new pages, with nothing else in between, misses on every one of
the first 48 when it loads them again. Which entry a fill replaces is otherwise not
specified.

The response (``ist_core_rsp_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tag``
     - the request's tag
   * - ``fault``, ``cause``
     - set for an exception, with its RISC-V exception code
   * - ``pa``
     - physical address of the access when ``fault`` is clear, zero otherwise
   * - ``size``
     - size of the page that produced ``pa`` (``SZ_4K`` for untranslated requests)
   * - ``pbmt``
     - PBMT of the leaf, passed through (zero for untranslated requests)
   * - ``gpa``, ``implicit_access``, ``implicit_write``
     - guest-page faults of the full build, zero in every other response

Translation
-----------

A request is not translated when its privilege is M, or when satp.MODE is neither Sv39
(8) nor Sv48 (9). satp is WARL and cores that use this block hold no other mode, so
every other value is treated as Bare. An untranslated request answers ``pa = va[55:0]``,
or an access fault of its access type when ``va[63:56]`` is not zero. In the native
build V, vsatp and hgatp are ignored and every request is treated as V = 0.

A translated request follows the privileged specification's "Virtual Address
Translation Process" with the extensions below. The root table is ``satp.PPN``, and
the ASID is ``satp.ASID`` (16 bits).

* A VA that is not canonical for the mode (Sv39: bits 63:39 equal to bit 38; Sv48:
  bits 63:48 equal to bit 47) takes a page fault.
* Each PTE is read as an 8-byte S-mode read, checked by the walking core's PMP
  entries and by the PMA table (below) before it is read. A denial, or an AXI SLVERR or
  DECERR on the read, is an access fault of the request's access type.
* A page fault of the request's access type is taken for: V = 0; W = 1 with R = 0;
  any of bits 60:54 set; PBMT = 3; PBMT not zero while menvcfg.PBMTE is clear; N set
  on a non-leaf PTE, or on a leaf that is not at level 0, or with PPN[3:0] other than
  ``1000``; a non-leaf PTE with D, A or U set; a non-leaf PTE at level 0; a misaligned
  superpage; A clear; a store or AMO with D clear; and a permission failure of the
  leaf. The native build always follows Svade for A and D. The full build does too
  where ADUE is clear, and updates A and D in memory where it is set (below).
* Leaf permissions: a fetch needs X, a load needs R (or X with sstatus.MXR), an HLVX
  read needs X, and a store or AMO needs W. A U-mode access needs U = 1. An S-mode
  fetch needs U = 0. An S-mode load or store to a page with U = 1 needs sstatus.SUM.
* Page sizes are 4 KiB, 2 MiB, 1 GiB and, in Sv48, 512 GiB, plus 64 KiB pages of
  Svnapot. The response's ``size`` is the leaf's size (``SZ_64K`` for a NAPOT leaf), and
  ``pa`` combines the leaf PPN above the page size with the VA below it.

In the full build a request with V = 1 is translated in two stages, following the
hypervisor chapter of the privileged specification (two-stage address translation).
vsatp selects the VS stage (Bare, Sv39 or Sv48, ASID ``vsatp.ASID``) and hgatp the G
stage (Bare, Sv39x4 or Sv48x4, VMID ``hgatp.VMID``). The root of the G stage is
``hgatp.PPN`` with its two low bits taken as zero, because the root table is 16 KiB.
A V = 1 request with vsatp and hgatp both Bare is not translated and is answered as an
untranslated request above.

* Every VS table address is a GPA and is translated by the G stage before it is read.
  The G stage checks that access as an implicit U-mode load, which needs R in the
  G-stage leaf. MXR does not apply, because the hypervisor chapter of the privileged
  specification makes execute-only pages readable through MXR for explicit loads only.
  A VS table page whose G-stage leaf has X without R therefore takes a guest-page fault
  (``implicit_access`` = 1) whatever mstatus.MXR holds. The G-stage rules are those of the
  first stage above, except that the G bit is ignored, every leaf needs U = 1, PBMT is
  enabled by menvcfg.PBMTE, and a load may use X only through sstatus.MXR (vsstatus.MXR
  does not apply). VS-stage PBMT is enabled by henvcfg.PBMTE, and VS-stage SUM and MXR
  are those of vsstatus.
* A GPA with bits set above bit 40 (Sv39x4) or bit 49 (Sv48x4) takes a guest-page fault.
* The VS leaf is checked for the requester's access before its GPA goes to the G stage,
  so a VS permission failure is a page fault whatever the G stage holds.
* A failure in the G stage is a guest-page fault of the request's access type. The
  response's ``gpa`` is the faulting guest physical address: the PTE address for an
  implicit VS table access (``implicit_access`` = 1), or the final GPA, whose low 12
  bits are those of the VA. A G-only request (vsatp Bare) whose VA does not fit the G
  stage answers ``gpa`` = 0. ``implicit_write`` is set only for the implicit store
  of a VS-stage A/D update (below).
* The response's ``size`` is the smaller of the two leaves, and ``pbmt`` is the VS-stage
  PBMT when it is not zero, or the G-stage PBMT otherwise.

The exception codes are those of the privileged specification:

.. list-table::
   :header-rows: 1

   * - Access
     - Access fault
     - Page fault
     - Guest-page fault (full build)
   * - ACC_FETCH
     - 1
     - 12
     - 20
   * - ACC_LOAD, ACC_HLVX
     - 5
     - 13
     - 21
   * - ACC_STORE, ACC_AMO
     - 7
     - 15
     - 23

A walk that runs longer than the watchdog limit (a register, 4096 cycles after reset)
ends with an access fault of the request's access type. That only happens when memory
stalls.

The PMA table of the native configuration (``ist_cfg_pkg``) has two memory regions.
Addresses from 0 to ``0x7F_FFFF_FFFF`` are memory with atomics, addresses from
``0x80_0000_0000`` to ``0xBF_FFFF_FFFF`` are memory without atomics, and every other
address is I/O, where a page-table read takes an access fault.

Hardware A/D updating
~~~~~~~~~~~~~~~~~~~~~

The full build sets A and D bits in memory with AXI AtomicCompare transactions
instead of faulting, in each stage whose enable is set. The enables arrive with every
request in ``ist_status_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - CSR bit
     - Stages it enables
   * - ``status.m_adue``
     - menvcfg.ADUE
     - the first stage of V = 0 requests, and the G stage
   * - ``status.h_adue``
     - henvcfg.ADUE
     - the VS stage

The core presents the bits as its CSRs hold them, so ``h_adue`` is already zero when
``m_adue`` is zero. The native build ignores both. A stage whose enable is clear
follows Svade: a leaf with A clear, or a store or AMO to a leaf with D clear, takes a
page fault (a guest-page fault in the G stage) and nothing is written.

A walk makes the updates that one access needs, its own access, which is the access
type, privilege and status bits of the request that started the walk. The walk also
takes its ADUE bits from that request, as it does PBMTE and MXR, so a core that
changes ADUE must fence as the privileged specification requires before every request
sees the new value. The updates follow the privileged specification's translation
process for the own access:

* A is set on every leaf that the walk reaches and that passes the PTE checks (V, W
  without R, reserved bits, PBMT, NAPOT encoding, superpage alignment, and U = 1 in the
  G stage). The R, W, X, U and SUM permissions of the own access do not matter for A,
  because the specification allows A to be set speculatively. A G-stage leaf of a VS
  table page must also allow the implicit load (R, as described above). Otherwise
  the walk takes its guest-page fault and writes nothing.
* D is set exactly. The S or VS leaf gets D when the own access is a store or AMO that
  the leaf permits (W, and the U and SUM rules of its privilege). The G-stage leaf of
  the final GPA gets D when the own access is a store or AMO that the VS leaf permits
  (always so in a G-only walk) and the G-stage leaf has W.
* In a nested walk the write of the VS leaf is itself an implicit store to the page
  that holds the VS leaf, so the G-stage leaf of that table page must have W and gets
  D before the VS leaf is written.

Each PTE update is one AtomicCompare, and a walk has at most one outstanding. A and D
of one PTE are set in the same AtomicCompare when both are due at the same point. The
updates come in walk order:

1. Each VS table address of a nested walk, root first, is translated by the G stage.
   When its G-stage leaf is read from memory with A clear, A is set before the VS PTE
   is read.
2. When the VS leaf of a nested walk needs A or D, the walk translates the GPA of that
   VS PTE again, now as an implicit store. A GPA-to-HPA cache hit is used only if it
   shows W and D. Otherwise the G-stage leaf is read again from memory. A leaf without
   W, or with D clear while ``m_adue`` is clear, ends the walk with a guest-page fault
   (below). A leaf with D clear gets D (and A, if another agent cleared it). The walk
   then reads the VS leaf PTE again at its host address and checks it afresh, without
   repeating this step.
3. The S or VS leaf gets A, and D when the own access needs it.
4. The G-stage leaf of the final GPA (in a nested or a G-only walk) gets A, and D when
   the own access needs it. A GPA-to-HPA cache hit lacks D only when its PTE had D
   clear when it was read, so a hit that lacks a needed D is ignored and the leaf is
   read from memory.

A leaf from the GPA-to-HPA cache always has A set, so step 1 and the A of step 4 only
happen for leaves read from memory. A nested walk therefore issues at most one
AtomicCompare per VS level in step 1 and one each in steps 2, 3 and 4, which is six
for Sv39 and seven for Sv48 over the G stage. A G-only walk issues at most one, and a
first-stage walk of V = 0 at most one.

For example, a V = 1 store (VS Sv39, G Sv39x4, both ADUE bits set, empty walk caches)
to a page whose VS leaf and every G-stage leaf have A and D clear issues these
AtomicCompares: A on the G leaf of the VS root table page, A on the G leaf of the
level-1 table page, A on the G leaf of the level-0 table page, D on that same G leaf,
A and D on the VS leaf, and A and D on the G leaf of the final GPA. Between the fourth
and the fifth, the walk reads the VS leaf PTE a second time.

The compare value of each AtomicCompare is the 64-bit PTE exactly as the walk read it,
and the swap value is that PTE with bit 6 (A), and bit 7 (D) where due, set. When the
original value returned on R equals the compare value, the update is done and the walk
goes on with the swap value. Otherwise another agent changed the PTE, and the walk
restarts from the root (using the walk caches again, and keeping its merged
requesters), as the privileged specification requires.

The block sets no limit on these restarts. A walk that gave up would have to answer
with A or D clear in memory, which Svadu does not allow, or take a fault that the
specification does not define for this case. Each failed compare costs the walk's
requesters one more walk. The block's own updates only set A and D, so they can fail a
walk's compares on one PTE at most twice, and every further failure needs a write to
that PTE by another agent between the walk's read and its AtomicCompare. A restart for a
failed compare does not restart the watchdog count, so a PTE that keeps changing for
longer than the watchdog limit ends in the watchdog's access fault.

Before each AtomicCompare the PTE address is checked as an 8-byte S-mode write: the
walking core's PMP entry must grant W, and the address must lie in a PMA region with
atomics. A denial is an access fault, and no AXI transaction is issued. In the PMA
table of both configurations the region from ``0x80_0000_0000`` to
``0xBF_FFFF_FFFF`` is memory without atomics, so page tables there can be read but
not updated. SLVERR or DECERR on the R beat or the B response of an AtomicCompare is
an access fault. After either, the walk fills nothing, and memory may or may not hold
the update.

A guest-page fault of step 2 reports ``gpa`` as the GPA of the VS leaf PTE, with
``implicit_access`` and ``implicit_write`` set. A guest-page fault of an implicit VS
table read (step 1, or a table read without the update) has ``implicit_write``
clear. The cause is the guest-page fault of the request's own access type in both
cases.

A NAPOT leaf is updated in the PTE that the walk read, which is the PTE of the requested
4 KiB piece. The translation that the walk caches answers every piece of the 64 KiB
range, so a later access to another piece can be answered from it while the PTE of
that piece keeps its own A and D, as Svnapot allows. Software that needs the state of
such a page reads all sixteen PTEs. A G-stage NAPOT leaf in the GPA-to-HPA cache
behaves the same way. For example, a store to piece 3 of a clean NAPOT page sets A and D
in the PTE of piece 3. A store to piece 5 that then hits the core's L1 entry is answered
from it and leaves the PTE of piece 5 clean, while one that misses walks and updates the
PTE of piece 5.

Every cached leaf, in an L1, a slice or the giant array, has A set, because a leaf
with A clear is never filled. A store or AMO that finds D clear in a cached entry,
where the leaf permits it and the stage's enable of that request is set, is not
answered from the entry. It is sent to the walker as a walk of its own, which sets D.
With the enable clear it takes its page fault (or guest-page fault) as under Svade.

Each requester merged into a walk is checked against the walk's result with its own
access type, privilege and status bits, first against the S or VS leaf and then
against the G-stage leaf. Because a walk sets D for its own access only, a store or AMO
with either ADUE bit set merges only into a walk started by a store or AMO with the
same privilege, V and status bits. Such a walk sets D wherever the merged store needs
it, so the store is answered from that walk or takes the same fault. When the walks of
its page were started by loads, fetches or stores with other bits, the store starts a
walk of its own beside them. For example, a load and a store of one core miss on the
same page with A set and D clear, the load first. The load's walk reads the leaf and
answers the load without an update. The store's walk runs at the same time, sets D
with one AtomicCompare and answers the store. Had the page been clean, both walks would
update the leaf, and whichever compare came second would fail once and start its walk
again (below). Loads and fetches still merge into a store's walk.

When the walk ends in a guest-page fault or an access fault after its S or VS leaf has
been read, a requester that fails the check of that leaf takes its page fault. Every
other requester, and every requester of a G-only walk, takes the walk's fault only if
its own access needed the step that failed. A read of the final GPA's G-stage tables is
needed by every requester. A failed A/D update (a PMP or PMA write denial, SLVERR or
DECERR on the R beat or the B response, or a fault of step 2 or of the second read of
the VS leaf, which belong to the update of the VS leaf) is needed by a requester when the update sets A, or when it sets a D that the requester's own access
needs under its own ADUE bits. A requester that did not need the update is answered as
a walk of its own would answer it. In a single-stage walk it gets the leaf as read, with
D clear. In a nested or G-only walk, whose final translation is not known at that
point, it is walked again.

For example, a V = 0 store and a load merged behind it reach a leaf with A set and D
clear, and memory answers the AtomicCompare with SLVERR. The store takes access fault
7 and the load gets its translation. Had A been clear, the load would have taken
access fault 5 as well. Likewise a V = 1 load behind a store whose step 2 finds the
G-stage leaf of the VS leaf's page without W is walked again and translates, while the
store takes guest-page fault 23 with ``implicit_write`` set. A walk started by a store
may already have set the VS leaf's D (step 3) when the final GPA faults, which is the
order of the privileged specification.

Which answer is correct
~~~~~~~~~~~~~~~~~~~~~~~

The block caches translations, so a response may reflect memory as it stood earlier.
Every response must equal the walk of memory, as described above, at some point
between the completion of the last fence that covers the request (issued by the
requesting core, or covering every core) and the response. A fence covers a request
under the rules of the privileged specification for SFENCE.VMA: a fence with an
address covers requests to that page, a fence with an ASID covers non-global
translations of that ASID, and a fence without either covers everything. A walk reads
each PTE at some point during the walk, so changes that software makes to page tables
while a request is outstanding may or may not be seen by it. Software that changes a
NAPOT mapping must fence every 4 KiB region of the range (or fence without address), as
the Svnapot extension requires, before the old translation is certain to be gone from
every region. PMP and PMA checks apply to the PTE reads that a walk makes; the block
may answer from a translation cached under older PMP settings until the core fences
with neither address nor ASID, as the privileged specification allows.

Hart-local and global modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

ASIDs are local to a hart in the privileged specification. In hart-local mode, the
reset state, a translation walked for one core is never used for another core, even
when both run the same ASID with the same page tables. Software that gives out ASIDs
across the whole cluster may set global mode (CTRL.GLOBAL). In global mode, cores
running the same ASID share translations, so they must use the same page tables and
agree on the PMP settings that cover page-table memory. The mode changes what is
shared, never whether a response is correct for the core that receives it.

The PBMT enables are not shared. Every request is checked with its own
menvcfg.PBMTE (first stage of V = 0, and the G stage) and henvcfg.PBMTE (VS stage), in
both modes. A request whose enable is clear is never answered through a leaf with PBMT
not zero in a stage that the bit governs, even when another core walked that
translation with the bit set. It takes the page fault, or the guest-page fault with its
GPA, that its own walk of memory gives. For example, in global mode core 0 with
menvcfg.PBMTE set loads a page whose leaf has PBMT = 1 and gets the translation, and
core 1 with the same satp and menvcfg.PBMTE clear then loads the same page and takes a
load page fault (cause 13). A core that changes either bit must still fence, as the
privileged specification requires, before translations cached from its own requests
follow the new value.

In hart-local mode a local fence only has to remove the translations of the core that
issued it, and the block removes no more than that where it can (see Merging in the
architecture). A translation that another core walked from other page tables may
therefore still be cached when software sets global mode. So a CTRL write that sets
GLOBAL while the block is in hart-local mode does not take effect at once. The fence
sequencer first runs one operation that removes every translation of every core and
every stage from the L1s, the slices, the giant-page array and the walk caches, and
marks every walk in flight no-fill as a local fence would. Global mode takes effect in
the cycle after that operation completes. The operation waits only for the operation
that is running when the write arrives, and it goes ahead of every queued local fence
and broadcast command. Until global mode takes effect the block serves every request in
hart-local mode, which is always correct, so software needs no fence and no wait of
its own. A translation that was walked for core B before the CTRL write is never used
for another core. A translation walked for a request accepted after the CTRL write,
while the flush runs, may be kept and used for any core once global mode takes
effect. Software must therefore share page tables among the cores of an ASID from the
CTRL write on, as it must in global mode.

A CTRL write that clears GLOBAL takes effect for requests accepted after the write
completes, with no flush. Entries walked in global mode keep the core whose request
caused the walk, and each core then uses only its own. If GLOBAL is cleared while the
flush of a switch to global mode runs, the flush no longer counts, and setting GLOBAL
again starts a new one.

Core fence channel
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``i_core_fence_valid[c]``, ``o_core_fence_ready[c]``, ``i_core_fence[c]``
     - in, out, in
     - one fence per transfer
   * - ``o_core_fence_done[c]``
     - out
     - one pulse per accepted fence, in the order the core's fences were accepted

A fence (``ist_core_fence_t``) names the instruction, an optional address (the VA, or
for the G forms the guest physical address itself, not shifted), an optional ASID and
an optional VMID. For HFENCE.VVMA and HINVAL.VVMA the core gives hgatp.VMID in
``vmid``, and ``has_vmid`` is ignored. SFENCE.VMA, and in the full build HFENCE.VVMA and
HFENCE.GVMA, are blocking. From the cycle the fence is accepted until the cycle before its done pulse, the
core's request channel is not ready. The channel is ready again in the cycle of the done
pulse, and a request accepted in that cycle or later is answered as one accepted after
the fence (see Which answer is correct). SINVAL.VMA, HINVAL.VVMA, HINVAL.GVMA and
SFENCE.W.INVAL are acknowledged in the cycle after they are accepted. The first three
are carried out later, in order with the core's other fences. SFENCE.INVAL.IR is
acknowledged once every earlier operation of that core has been carried out, so it plays
the role of the blocking fence for a batch of SINVAL operations and holds the request
channel in the same way until it is acknowledged. The core must hold SINVAL batches with
an SFENCE.INVAL.IR before it relies on them. In the native build the H forms are
accepted and affect nothing that is cached, because every translation is a V = 0
translation. They are acknowledged in the cycle after they are accepted, do not hold the
request channel and never reach the sequencer.

Fences from different cores are carried out one at a time, in an order that is free,
or together when one covers the others (see Merging in the architecture). A fence that
runs together with others is acknowledged exactly as it would be alone.
A request that was accepted before a covering fence may be answered with the old or
the new translation. A local fence orders only the issuing core's translations, so
another core may keep using a cached translation until it fences itself. In hart-local
mode the block keeps the translations of other cores wherever it compares the core of
an entry (walks in flight, slice address and ASID fences, the giant-page array and the
walk caches), while a fence with neither address nor ASID clears the slices for every
core. A fence that covers more than the instruction requires is allowed.

Broadcast invalidation
----------------------

Software invalidates a translation on every core at once by queuing a broadcast
command over APB, in place of sending each core an interrupt to run its own fence. The
block carries the command out on every L1 TLB, every slice, the giant-page array, the
walk caches and every walk in flight, for requests of every core and in both
hart-local and global mode. Each accepted command gets a sequence number, commands
complete in the order they were accepted, and completion shows in BCAST_COMPLETED and,
when the command asks for it, on ``o_irq_shoot``.

Issuing a command
~~~~~~~~~~~~~~~~~

Software writes the operands to BCAST_ADDR_LO, BCAST_ADDR_HI and BCAST_ID and then
writes BCAST_CMD, which queues the command. The queue holds eight commands, counting
the one being carried out. A BCAST_CMD write that finds it full gets PSLVERR, queues
nothing, leaves BCAST_ISSUED as it was and counts one in BCAST_REFUSED, and software
tries again later. The next access after an accepted write reads the command's number
in BCAST_ISSUED, so harts that share the queue hold a lock from the BCAST_CMD write to
that read.

Command n is complete when ``(int32_t)(BCAST_COMPLETED - n) >= 0``. At most eight
commands are outstanding, so this comparison never wraps. A command with IRQ set sets
IRQ_STATUS.BCAST in the cycle after BCAST_COMPLETED takes its number, and
``o_irq_shoot`` is high while IRQ_STATUS.BCAST and IRQ_ENABLE.BCAST are both set. A
handler writes one to IRQ_STATUS.BCAST and then reads BCAST_COMPLETED, so it never
misses a completion.

A typical unmap on one core looks like this:

1. Store the new PTE and execute a FENCE that orders the store before the APB write.
2. Write the VA to BCAST_ADDR_LO and BCAST_ADDR_HI and the ASID to BCAST_ID.
3. Write BCAST_CMD with FORM 0, ADDR, ASID and IRQ, and read BCAST_ISSUED.
4. Wait for the interrupt or poll BCAST_COMPLETED, then free the old page.

What a command covers
~~~~~~~~~~~~~~~~~~~~~

A command covers what the named instruction with the same operands covers under the
privileged specification, for every core. ADDR, ASID and VMID each narrow the command,
and a command with none of them covers everything of its form.

.. list-table::
   :header-rows: 1

   * - FORM
     - Covers
     - ADDR
     - ASID
     - VMID
   * - 0 (SFENCE.VMA)
     - first-stage translations of V = 0
     - one VA page
     - non-global translations of one ASID
     - ignored
   * - 1 (HFENCE.VVMA)
     - VS-stage and two-stage translations
     - one guest VA page
     - non-global translations of one guest ASID
     - one VMID, otherwise every VMID
   * - 2 (HFENCE.GVMA)
     - G-stage translations, and without ADDR the VS leaves of two-stage translations
     - one guest physical page
     - ignored
     - one VMID, otherwise every VMID

A FORM 2 command goes further than HFENCE.GVMA, because the slices keep two-stage
translations whole. Without ADDR it also covers the VS leaf of every two-stage
translation (G stage not Bare) of its VMID, or of every VMID, so a changed VS leaf is
read again after its completion as it would be after a FORM 1 command. VS-stage table
entries hold guest physical addresses and are not covered. A changed VS non-leaf PTE
needs FORM 1. With ADDR, FORM 2 covers only the G-stage translations of that guest
physical page. For example, software that remaps a guest page by changing its VS leaf
and then sends FORM 2 with VMID 5 and no ADDR gets the new page on every core from the
completion on.

The common cases are one address (FORM 0 with ADDR), one ASID (FORM 0 with ASID), one
address in one ASID (FORM 0 with ADDR and ASID), one VMID (FORM 1 or 2 with VMID) and
everything (FORM 0 with none). In the native build commands of FORM 1 and 2 are
accepted and complete but remove nothing, because every translation is a V = 0
translation.

Guarantee at completion
~~~~~~~~~~~~~~~~~~~~~~~

From the cycle in which BCAST_COMPLETED first reads n, every response to any core for
a translation that command n covers equals a walk of memory whose PTE reads were all
made after the BCAST_CMD write of command n. This holds for requests that were
accepted before the command as well as after it, and for walks that were in flight.
A response given before that cycle may carry the old or the new translation. Memory
stores that software makes visible before the BCAST_CMD write are therefore seen by
every later response. A command may invalidate more than it covers, and a request
then simply walks again.

How a command is carried out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The command runs through the same three phases as a local fence, as an
``ist_fence_op_t`` with ``broadcast`` set, and matches entries of every core in both
modes. Phase 1 marks every walk in flight that the command covers: the walk fills
nothing, answers nobody unless its watchdog expires first, and gives up its walker once
its outstanding reads have returned. Its requests then wait for a walker again, behind
every request that was waiting already, and walk from the root. A request walks again
once for each covering command, a stream of covering commands never keeps a walker
from a request that none of them covers, and no command or fence ever waits for a walk to end. A FORM 2 command
with ADDR covers a two-stage walk only when the walk has used a G-stage translation
that contains the named guest physical page, for one of its VS table pages or as its
final GPA. Phase 2 reads and writes the 4 KiB and 2 MiB sets of a
first-stage address command once in each slice, writes every word invalid without reading for a
command with neither address nor ASID (256 cycles), and reads and writes every set for
a first-stage ASID command (up to 512 cycles). A VVMA or GVMA command reads no slice,
whatever its operands. In the full build it retires that VMID's slot when it names a
VMID, and every live slot when it does not (see VMID slots below). The native build
keeps no guest translations, so there it retires nothing. The slices acknowledge in
the next cycle in both builds, so its phase 2 takes no longer than that of a
first-stage address command, and every form of command meets the address and all-ASID
targets. Local fences use the same
slice operations. A slice keeps answering probes and taking fills while it sweeps, at
one cycle in eight, so with a probe for it in every cycle a sweep takes at most 589
cycles and a blind sweep at most 296. Phase 3 invalidates the covered entries of every
L1, and every covered miss in flight at any port drops a response that was read before
the command reached the state it came from, whenever that response arrives, and probes
again. A response from a walk that started after phase 1 began or that phase 1 found
not covered, or from a slice read after that slice finished phase 2, is kept. Each request is still
answered exactly once.

VMID slots
~~~~~~~~~~

The full build tags guest translations in the slices with one of 32 VMID slots, so
that a fence of one VMID can drop all of them at once. Slots are invisible to software
and to the cores except in timing. Every response is the one that the same requests
and fences would get without them, and a VMID keeps its translations as long as no
fence covers them and its slot is not taken for another VMID.

The timing effects are these:

* An HFENCE.VVMA or HFENCE.GVMA, local or broadcast, with or without an address, ASID
  or VMID, completes within the bound of a first-stage address fence. The slice entries
  of the named VMID are dropped whatever the address, and a fence without a VMID drops
  the slice entries of every VMID, which is allowed over-invalidation.
* After a fence without a VMID every guest miss needs a new slot. Slots that were free
  before the fence are mapped within a few cycles. The retired ones come back together
  once every slice has finished one sweep pass, or two when a pass was already running
  at the fence. With all 32 slots live, the first guest was mapped again 270 cycles after
  the fence with idle slices and 1,147 cycles after it with a probe for each slice in
  every cycle, and 423 cycles when a pass was already running (unit testbench, 256 sets).
* A guest miss whose VMID has no slot waits for one before it looks in the slices. A
  free slot is mapped within a few cycles. When all 32 are live, the least recently
  used slot that no core is running is taken, and its slice entries are dropped. The
  miss then waits until every slice has swept that slot, which takes 256 sweep reads
  per slice and, with a probe for the slice in every cycle, about four times as long.
* A slot that a fence retired is reused only after every slice has swept it and
  every miss in flight that carried it has been answered. A miss that still carries a
  retired slot keeps only that slot from coming back.

With more than 32 VMIDs in use at once, guests therefore walk more often, but no
request is refused or answered for another VMID.

Sharing the sequencer
~~~~~~~~~~~~~~~~~~~~~

Local fences, broadcast commands from APB and commands from the IOMMU channel share one
sequencer that runs one operation at a time. A local operation is one core's fence
together with the queued fences of other cores that it covers, and an APB or IOMMU
command likewise takes the queued local fences it covers. A command of one source never
merges with a command of the other, because each has its own completion. Merged fences
add no time to an operation, because phases 1 and 2 run once and phase 3 starts every
port in any case, so the bounds below count operations and T_L is the longest single
local fence.

The three kinds of waiting work take turns. When the sequencer is free it starts the
first waiting kind in the order local, APB, IOMMU that follows the kind it started last,
so each kind waits for at most one operation of each other kind besides the one running.
A command waits when it is at the head of its queue (and, for APB, BCAST_CTRL.HOLD is
clear). An IOMMU request with a reserved FORM never reaches the sequencer.

Let T_L, T_B and T_I be the durations of the longest local fence, APB command and IOMMU
command, each counted from the cycle of its phase-1 start to the cycle of its last port
done. An IOMMU command runs exactly as the APB command with the same operands, so
T_I = T_B for the same mix of commands. Two operations start at least T + 2 cycles
apart, where T is the duration of the first, and exactly T + 2 apart when work is
waiting. The start bounds are these:

.. list-table::
   :header-rows: 1

   * - Waiting work
     - Arrives in cycle
     - Starts by cycle
     - Idle sequencer, empty queue
   * - APB command with k commands ahead of it in its queue
     - A, the BCAST_CMD access phase
     - A + 3 + (k + 1)(T_L + 2) + (k + 1)(T_I + 2) + k(T_B + 2)
     - A + 3
   * - IOMMU command with k requests ahead of it in its queue
     - R, the cycle of acceptance
     - R + 2 + (k + 1)(T_L + 2) + (k + 1)(T_B + 2) + k(T_I + 2)
     - R + 2
   * - local fence at the head of its core's queue, with j fences of other cores
       waiting
     - F, its first cycle at the head
     - F + 1 + (j + 1)(T_L + 2) + (j + 1)(T_B + 2) + (j + 1)(T_I + 2)
     - F + 1

The k commands ahead include the one running, and for the IOMMU they include requests
with a reserved FORM. A command completes T + 1 cycles after its start at most, T being
its own duration. An ASID-wide local fence is the longest operation and spends up to
515 cycles in its slice sweep, or up to 589 cycles while probes reach its slices in every
cycle. With T_L, T_B and T_I near 600 cycles, an APB command with three commands ahead
of it therefore starts within about 6,600 cycles of its BCAST_CMD write, however many
cores have fences queued and while the IOMMU keeps its queue full. These bounds assume
that CTRL.GLOBAL does not change. Each CTRL write that sets GLOBAL in hart-local mode
adds one flush operation ahead of the waiting work, which takes as long as a local fence
with no operands (T_F). Every flush that is running when the work arrives, is due then,
or starts before the work does adds T_F + 2 cycles to the work's bound.

Where a command meets other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A command and a local fence wait together
     - They run one after the other in turn. The order is otherwise free.
   * - A command that covers a local fence at the head of its core's queue
     - The fence runs with the command and is acknowledged at its completion.
   * - A local fence and a command on the same address
     - Both complete and each gives its own guarantee. Which runs first is free.
   * - A request accepted before the command, answered before its completion
     - Old or new translation.
   * - A request of any core, answered after the completion
     - New translation, by a walk that read memory after the BCAST_CMD write.
   * - A covered walk in flight, for example a nested walk waiting on a G-stage read
     - It is abandoned once the read returns, and its requests wait for a walker and
       walk again from the root, once per covering command. They are answered only from
       the new walk. No fence or command waits for it.
   * - A covered miss whose response is on its way
     - The response is dropped and the probe reissued when it was read before the
       command reached its source, and kept otherwise. The request is answered once.
   * - The new walk of a request that the command covered answers before phase 3
       reaches the port
     - The answer is kept, because the new walk read memory after the BCAST_CMD
       write. The command costs the request this one walk.
   * - A FORM 2 command with ADDR and a two-stage walk of its VMID that has not used a
       G-stage translation of that page
     - The walk goes on and its answer is kept. An answer of that VMID read before
       the command and still on its way to the port is dropped, and the request
       probes again.
   * - A walk fill presented before the command
     - It is written before phase 2 and removed there, so it never survives the
       completion.
   * - A probe for a covered page while its slice runs phase 2
     - Old or new translation, depending on whether the probe reads the set before or
       after the slice writes it. The miss is covered, so phase 3 drops an old answer
       still on its way and reissues the probe.
   * - A walk fill written while its slice runs phase 2
     - The fill comes from a walk that phase 1 did not mark. It stays if it is written
       after the slice read its set, and may be removed if it is written before.
   * - A BCAST_CMD write in the cycle of a completion
     - Both take effect. With eight commands queued, a write is refused until
       BCAST_COMPLETED reads the new number and accepted from that cycle, because the
       completed command's place is then free.
   * - A BCAST_CMD write while BCAST_CTRL.HOLD is set
     - The command is queued and waits until HOLD is cleared.
   * - Reset with commands queued or running
     - Every command is abandoned without completion or interrupt, and BCAST_ISSUED,
       BCAST_COMPLETED and BCAST_STATUS read zero.

Each covering command can add one wait for a walker and one walk to the time a request
waits for its answer, which the answer bound below allows for. A request makes at most
one walk for each covering command that arrives while it is outstanding, plus its first
walk (and one more for a store that found D clear in a cached entry). A command that
arrives while the request waits for a walker costs it no walk.

IOMMU invalidation channel
--------------------------

The system IOMMU relays invalidations to every agent that caches translations, for
example when a device and a process share page tables or when a hypervisor unmaps a
guest page. It reaches the block through a request channel and a completion channel of
its own, in both builds, so that invalidating CPU translations needs no software on a
core. The channel is synchronous to ``i_clk``. An IOMMU on another clock is bridged
outside the block.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``i_iommu_rst_n``
     - in
     - synchronous active-low reset from the IOMMU side
   * - ``i_iommu_req_valid``, ``o_iommu_req_ready``, ``i_iommu_req``
     - in, out, in
     - one request per transfer, accepted when valid and ready are high together
   * - ``o_iommu_cpl_valid``
     - out
     - one completion, at most one per cycle, no backpressure
   * - ``o_iommu_cpl_id``
     - out
     - ID of the completed request (``IOMMU_ID_W`` = 8 bits)
   * - ``o_iommu_cpl_status``
     - out
     - ``ist_iommu_status_e`` of the completed request
   * - ``o_iommu_init``
     - out
     - the block is in reset or its slices are initializing

A request (``ist_iommu_req_t``) carries the operands of a broadcast command and an ID
that the IOMMU chooses. The block does not look at the ID, so IDs may repeat.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``form``
     - 2
     - 0 SFENCE.VMA, 1 HFENCE.VVMA, 2 HFENCE.GVMA, 3 reserved
   * - ``has_addr``, ``vpn``
     - 1, 38
     - limit the request to one page, ``vpn`` being bits 49:12 of the VA, the guest VA
       (FORM 1) or the guest physical address (FORM 2)
   * - ``has_asid``, ``asid``
     - 1, 16
     - limit the request to one ASID (FORM 0 and 1, ignored for FORM 2)
   * - ``has_vmid``, ``vmid``
     - 1, 14
     - limit the request to one VMID (FORM 1 and 2, ignored for FORM 0)
   * - ``id``
     - 8
     - returned with the completion

Requests and completions
~~~~~~~~~~~~~~~~~~~~~~~~

The block holds up to ``IOMMU_QUEUE`` requests (four) from acceptance until they
finish. ``o_iommu_req_ready`` is high exactly when ``i_rst_n`` and ``i_iommu_rst_n``
are high, ``o_iommu_init`` is low and fewer than four requests are held. It depends
neither on ``i_iommu_req_valid`` nor on the offered request. A request frees its place in
the cycle in which its completion is given, or would be given when an IOMMU reset
suppressed it. The IOMMU may change or withdraw a request that has not been accepted.

A request of FORM 0, 1 or 2 covers exactly what the APB broadcast command with the same
FORM, ADDR, ASID and VMID covers (see What a command covers), and it is carried out in
the same way: covered walks restart, every L1, slice, giant-page entry and walk cache
loses the covered translations, VMID slots are retired where the APB command retires
them, and covered misses in flight are reissued when their results are older than the
request. It counts as a broadcast in every rule above, for example in the answer bound.
In the native build FORM 1 and 2 complete with status OK and remove nothing, as APB
commands do.

From the cycle in which a completion is given, every response to any core for a
translation that the request covers equals a walk of memory whose PTE reads were all
made after the cycle in which the request was accepted. Memory stores that the IOMMU's
requester made visible before that cycle are therefore seen by every later response. A
response given before the completion may carry the old or the new translation.

Completions are given in the order of acceptance, one per cycle at most, with the
request's ID and one of these status values:

.. list-table::
   :header-rows: 1

   * - Status
     - Value
     - Given for
   * - ``IOMMU_OK``
     - 0
     - FORM 0, 1 or 2, after the invalidation has finished
   * - ``IOMMU_BAD_FORM``
     - 1
     - FORM 3, which invalidates nothing

A request of FORM 0, 1 or 2 completes in the cycle after the last port acknowledges its
phase 3, so with an idle sequencer and an empty queue a request accepted in cycle R
starts in cycle R + 2 and completes by cycle R + T_I + 3. A request with a reserved FORM
takes a place in the queue like any other and completes two cycles after its
acceptance, or in the cycle after the completion of the request ahead of it (given or
suppressed), whichever is later. It never reaches the sequencer and is counted in
IOMMU_ERRORS. The start bounds of IOMMU
commands are given under Sharing the sequencer.

Resets
~~~~~~

A reset of the block (``i_rst_n`` low) abandons every held request without a
completion, and IOMMU_STATUS, IOMMU_ACCEPTED and IOMMU_ERRORS read zero afterwards.
Because the reset also empties every L1, slice, giant-page entry, walk cache and walk,
the IOMMU may treat every request outstanding at a block reset as complete.
``o_iommu_init`` is high while ``i_rst_n`` is low and afterwards until the slices have
cleared their arrays (256 cycles), and a request presented in the first cycle after
``o_iommu_init`` falls is accepted and served.

While ``i_iommu_rst_n`` is low, ``o_iommu_req_ready`` is low, and the completion of
every request accepted before it rose is suppressed. Those requests still carry out
their invalidations to the end and keep their places in the queue (and in IOMMU_STATUS)
until then, so a completion never answers a request that was sent after an IOMMU reset.
A request presented in the first cycle after ``i_iommu_rst_n`` rises is accepted and
served unless four requests are still held. ``o_iommu_cpl_valid`` is low in every cycle
in which ``i_rst_n`` or ``i_iommu_rst_n`` is low.

Where IOMMU requests meet other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - An IOMMU command, an APB command and a local fence wait together
     - They run one after the other in turn (see Sharing the sequencer).
   * - An IOMMU command and an APB command with the same operands
     - Both run and each gives its own completion. Which runs first is free.
   * - An IOMMU command that covers a local fence at the head of its core's queue
     - The fence runs with the command and is acknowledged at its completion.
   * - A request accepted in the cycle of a completion with four requests held
     - Accepted. The completing request has left the queue in that cycle, so ready is
       high.
   * - BCAST_CTRL.HOLD set
     - IOMMU commands are not held.
   * - A CTRL write that sets GLOBAL
     - The mode flush goes ahead of waiting IOMMU commands, as ahead of APB commands.
   * - The IOMMU is reset while requests are held
     - No completion is given for them. Their invalidations finish, and a new request is
       accepted once a place is free.
   * - The IOMMU is reset in the cycle in which a completion would be given
     - The completion is not given.
   * - The block is reset while requests are held
     - They are abandoned with no completion.

Core PMP channel
----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``o_core_pmp_resync[c]``
     - out
     - the block asks the core to send all its PMP entries
   * - ``i_core_pmp_wr_valid[c]``, ``i_core_pmp_wr[c]``
     - in
     - one PMP entry per cycle: index, pmpcfg byte, pmpaddr (bits 55:2), never refused
   * - ``i_core_pmp_done[c]``
     - in
     - one pulse after the resynchronization writes

After reset ``o_core_pmp_resync`` is high. The core sends every PMP entry that it
implements (values as its CSRs hold them, after its own lock and WARL rules) and then
pulses ``i_core_pmp_done``, which ends the request. The core also sends each later
PMP CSR write on the same channel. The block checks every page-table read as an
S-mode 8-byte read against the walking core's entries: the lowest-numbered entry that
matches any byte decides, it must cover all 8 bytes, and its R bit decides (W for the
A/D updates of the full build). The L bit does not change an S-mode check. A read that
no entry matches is denied. A write takes effect for checks two cycles later. The
walking core is the core whose request started the walk, which matters only in global
mode.

AXI4 master
-----------

Page-table reads are single-beat 8-byte reads: ``arlen = 0``, ``arsize = 3``,
``arburst = INCR``, ``arlock = 0``, ``arprot = 3'b011`` (privileged, non-secure, data), ``arcache = 4'b1111`` (write-back, allocating, so a PTE that a core has just stored is seen),
and an 8-byte aligned ``araddr``. The ID is one of 16, and no ID is reused while a read
with that ID is outstanding, so at most 16 reads are in flight. Responses may arrive in
any order across IDs. ``rresp`` SLVERR or DECERR is an access fault of the request that
caused the read. ``rlast`` must be high on every beat.

The native build issues no writes. Its ``awvalid`` and ``wvalid`` are always low, and
``rready`` and ``bready`` are always high.

AtomicCompare
~~~~~~~~~~~~~

In the full build the block sets A and D bits in memory with AXI5 AtomicCompare
transactions, one for each PTE that needs an update. Each one is a single AW transfer
with two W beats, and it is answered by one R beat and one B response. The AW, W and R
fields that an AtomicCompare uses are these:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``awatop``
     - ``6'b110001`` (AtomicCompare)
   * - ``awaddr``
     - the 8-byte aligned address of the PTE
   * - ``awlen``, ``awsize``
     - 1 and 3, so two 8-byte beats
   * - ``awburst``
     - INCR when ``awaddr[3]`` is 0 and WRAP when it is 1, so the first beat always goes to
       the PTE itself
   * - ``awid``
     - one of the 16 IDs, shared with reads
   * - ``awlock``, ``awcache``, ``awprot``
     - the values of a read: 0, ``4'b1111`` and ``3'b011``
   * - first W beat
     - the compare value, which is the PTE as the walk read it, with ``wstrb = 8'hFF``
       and ``wlast`` low
   * - second W beat
     - the swap value, which is the same PTE with A, or A and D, set, with
       ``wstrb = 8'hFF`` and ``wlast`` high
   * - R beat
     - the original value of the PTE, with ``rlast`` high

The transaction is complete once both its R beat and its B response have arrived, in
either order, and its ID is not reused before then. The PTE was updated when the
original value on R equals the compare value. Otherwise another agent changed the PTE
first, and the walk starts again from the root. SLVERR or DECERR on either response is
an access fault of the request's access type, and the walk then fills nothing.

``rready`` and ``bready`` are high except for one cycle. When a B response completes an
AtomicCompare whose R beat arrived in an earlier cycle, both are low in the cycle after
that B. A B that arrives in the same cycle as its R beat, or before it, does not lower
them.

The memory is coherent with the cores: a PTE that a core writes before it issues a
fence is seen by every read that the block issues after the fence is accepted.

APB4 slave and interrupts
-------------------------

The APB4 slave has 12 address bits and 32-bit data. Every access completes with zero
wait states. ``o_apb_pslverr`` is raised for an unmapped offset, a write to a read-only
register and a write whose ``pstrb`` is not ``4'hF``, and a faulted write changes
nothing. ``pprot`` is ignored. ``o_irq_ras`` and ``o_irq_shoot`` are level interrupts,
high while an enabled status bit is set. The registers are listed below.

Errors and recovery
-------------------

Every array is protected, and every entry is a clean copy of memory, so recovery never
needs more than dropping an entry and walking again. A request never receives a wrong
translation because of an error, and each recovery costs the request that found the
error at most one walk. Software sees each detection in the error log, the counters and
the interrupts, and injects errors through the injection registers: the next word
that the chosen array instance fills has the chosen one or two codeword bits inverted.
The walk caches also take a pending injection on a scrub. The codeword of each array numbers its data bits first and then its check
bits.

.. list-table::
   :header-rows: 1

   * - Array
     - Code
     - Codeword bits
   * - ITLB, DTLB
     - SEC-DED check bits, used for detection only
     - 0 to 144 ``ist_entry_t``, 145 to 153 check bits (the valid flop is outside the
       codeword)
   * - giant array
     - SEC-DED
     - 0 to 144 ``ist_entry_t``, 145 valid, 146 to 154 check bits
   * - slice
     - SEC-DED
     - 0 to 144 the word fields of ``ist_slice_word_t`` below ``scrubbed``, 145
       ``scrubbed``, 146 valid, 147 to 155 check bits
   * - first-stage walk cache
     - SEC-DED
     - 0 to 110 the stored entry, 111 valid, 112 to 119 check bits
   * - G-stage walk cache
     - SEC-DED
     - 0 to 92 the stored entry, 93 valid, 94 to 101 check bits
   * - GPA-to-HPA cache
     - SEC-DED
     - 0 to 109 the stored entry, 110 valid, 111 to 118 check bits

The fields of the walk-cache words are listed in the microarchitecture description
(walk caches). A bit number above the top of the codeword inverts nothing.

Recovery rules
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Detection
     - What the block does
     - Counted as
   * - Uncorrectable error in a slice, giant or walk-cache word, or any error in an L1
       entry
     - The entry is dropped. The request that found it is served as if the entry had
       been absent: by another slice way that hits cleanly, by the slice, or by a walk.
     - UE, once per detection
   * - Corrected error
     - The corrected entry is used, and the word is rewritten with the corrected value
       (scrubbed). Reads of the word before the scrub lands are not counted again.
     - CE, once until its scrub lands
   * - Corrected error in a word that has been scrubbed and not filled since (a stuck
       bit)
     - The word is dropped and its location goes on the retire list of its array. When a
       lookup found it, that request still uses the corrected entry.
     - CE
   * - Error in an L1 entry that was dropped for an error and has not been found clean
       by a lookup since
     - The entry is dropped and goes on the retire list of its L1 kind.
     - UE
   * - Corrected error in a slice word whose valid bit is clear after correction
     - Nothing. The word holds no translation and its next fill rewrites it.
     - not counted
   * - CE count reaching THRESHOLD[a]
     - IRQ_STATUS.THRESHOLD[a] is set. No array is flushed or changed.
     -
   * - Walk watchdog expiry
     - The walk ends (below).
     - WD_STATUS.COUNT
   * - AXI SLVERR or DECERR on a page-table read or on either response of an
       AtomicCompare, PMP or PMA denial
     - Access fault of the request's access type.
     -

An error in a giant word is found by the slice that the lookup went to. A giant word
whose corrected value no longer matches the lookup is dropped like an uncorrectable
one and counted as UE, because its stored tag was what matched. A fence also drops
every giant and walk-cache word whose check bits show an error, whether it covers the
word or not.

Walk watchdog
~~~~~~~~~~~~~

Each walk context counts the cycles of its walk from the walk's start, and it expires at
the limit in WD_LIMIT. On expiry the walk ends at once. Every request that was merged
into it is answered with an access fault of its own access type (cause 1, 5 or 7), and
every request that was waiting for it to end goes back to its slice and is served again.
A fill that the walk offered in the cycle of the expiry or earlier may still land, and it
is a correct translation. The context and the AXI IDs of its reads stay out of use until
every read that the walk issued has returned, so a late response can never reach a later
walk, and that response is dropped when it arrives. Note that with memory stalled a new
walk may therefore wait for a context until the stalled reads of expired walks return.

A walk that a broadcast covers keeps its context and its count until its outstanding
reads have returned. If it expires before then, its requests take the access fault.
Otherwise they are counted again from the start of their next walk.

Retire lists
~~~~~~~~~~~~

A stuck bit comes back after every scrub, so the block takes the word out of use
instead of scrubbing it again and again. ist_ras keeps one retire list per array kind,
each with four entries. An entry names the instance, the index and the way of one word,
as the error log does (the slice set and way 0 to 7, or the giant-array entry with
way 0).

* A word is listed when its array reports it stuck. It takes the lowest free entry of
  its list, and a word that is already listed is not listed twice. At most one word per
  array kind is listed in a cycle. A second word reported stuck in the same cycle is
  dropped like any stuck word and is listed the next time it is found.
* A listed word is never chosen by a fill and never answers a lookup, and errors in it
  are not reported. A fill that finds every way of its set listed is not written, and
  the request is answered from its walk all the same.
* When a word is reported stuck and its list is full, RETIRE_STATUS.OVERFLOW[a] is set
  and the word is only dropped. It can be filled again, and each time its error comes
  back after a scrub it is dropped again and its next request walks.
* Software reads the lists in RETIRE[a][i] and frees an entry by writing one to its
  VALID bit. The word is then used again from its next fill. A stuck word is listed
  within four cycles of the read that found it.

In this release every array finds stuck words and honours its list. The slices mark each
scrubbed word with the ``scrubbed`` bit of the word, which every fill clears, and a
corrected error in a word with ``scrubbed`` set is a stuck bit. The giant array keeps the
mark in a flop per entry, and finds a stuck bit in the cycle after the scrub, because
every entry has its own decoder. The L1s follow the rule given below for detection-only
arrays.

A walk cache also keeps the mark in a flop per entry. A lookup that scrubs a word sets
it, and so does a fence sweep that clears a word with a corrected error, so that a stuck
bit in an empty entry is retired at the next fence instead of being counted at every
fence. Every fill clears the mark. A corrected error found by a lookup or a sweep in a
marked entry is a stuck bit, and the lookup that finds it still answers from the
corrected word. For example, a table address cached with a stuck PPN bit is used and
scrubbed by the first walk that reads it, used and reported stuck by the second, and
walked again by the third. A listed walk-cache entry holds no translation, so after it
is freed it misses until it is filled again.

An L1 only detects errors, so it has no scrub to wait for. Each entry has a suspect flop
that is set when the entry is dropped for an error and cleared when a lookup finds the
entry clean. A fill leaves the flop alone, so an entry that fails again after its refill,
before any clean lookup, is reported stuck (with ``corrected`` clear, counted as UE) and
goes on the list of its L1 kind with the port number as the instance, the entry number
as the index and way 0. A fill takes the lowest free entry, so the refill after a drop
usually goes back into the dropped entry. A retired entry is never matched and never
filled, and a retired replacement victim gives way to its tree sibling.

In a slice, the giant array or the walk cache an injected error is never taken for a
stuck bit, because injection only changes a word as it is filled (or, in a walk cache,
scrubbed, and such a scrub leaves the word unmarked) and the scrub or drop then removes
the error. In an L1, injection is how a stuck flop is modelled: two injected
words written one after the other into the same entry, with no clean lookup of that
entry between them, make a stuck report. A run of injections that each read back clean
before the next one leaves every retire list empty.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two cores miss on one page at once
     - In hart-local mode each core gets a translation walked for itself. In global
       mode the misses may share one walk when their PBMT enables of the walk's stages
       are equal. Each request is answered once.
   * - Several requests of one core miss on one page
     - They may share one walk. Each is checked against its own access type and
       privilege, so one may fault while another succeeds.
   * - A fill of a walk that started before a fence, against that fence
     - The fence's done is given only after no structure can return the old
       translation to a covered request accepted after the done.
   * - A probe of another core while a local fence sweeps the slices
     - It is answered as usual. A covered entry may still answer it until the sweep
       reaches its set, which a local fence allows because it promises only the
       issuing core, and that core's covered misses fill no L1.
   * - A local fence against a walk in flight that it covers
     - The walk still answers the requests it holds, which were all accepted before
       the fence, but fills nothing and takes no new merges. A request parked behind it
       probes again when it ends, as after any walk, and may miss. A later miss to the
       page starts its own walk. A covered miss in flight at the issuing port is answered
       and does not fill the L1.
   * - A broadcast against a walk in flight that it covers
     - See broadcast invalidation: the walk is abandoned and its requests walk again,
       once per covering command, and covered misses in flight at every port are
       reissued.
   * - A miss response and an L1 hit due in the same cycle
     - The hit is answered on time. The miss response waits in a buffer and takes the
       next free slot. After two cycles of waiting the port refuses one request, so the
       response is answered within four cycles.
   * - A full miss queue
     - The request channel is not ready until an entry frees.
   * - A request with a fifth set of root pointers while four are open
     - The request channel is not ready for it until every open request of one of
       the four sets has been answered.
   * - A load and a store of one core miss on one clean page (full build, ADUE set)
     - A load may merge into the store's walk, which sets A and D in one AtomicCompare
       and answers both. The store never merges into the load's walk. It walks beside
       it, and when both walks update the leaf the second compare fails once and restarts.
   * - Another agent writes a PTE between the walk's read and its AtomicCompare
     - The compare fails, nothing is written, and the walk restarts from the root.
   * - Two walks update the same PTE
     - Each issues its own AtomicCompare with the value it read. The second one fails
       its compare if the first changed the PTE, and its walk restarts.
   * - A PMP write against a walk in flight
     - The order is free: the read may be checked against the old or the new entry.
   * - Fences from two cores in the same cycle
     - Both are accepted when ready. They run one after the other in a free order, or
       as one operation when one covers the other.
   * - An injected error against traffic
     - The next written word of that instance carries it. The request that reads the
       word gets a correct answer.
   * - A stuck word found while a fill for its set is in the slice
     - The fill may still choose the word's way before the list entry lands. That entry
       is then ignored like any listed word, and the fill's request is answered from its
       walk.
   * - A walk-cache fill between a stuck report and its list entry
     - The fill may take the dropped entry. The entry is cleared when its list entry
       lands, and the next lookup for that table misses and walks.
   * - Software frees a retire entry while its word is in use
     - The order is free. The word is a miss until it is filled again.

Bounds
------

Absent memory stalls, every accepted request is answered within the time of two walks
plus the wait for a free walker, plus one more wait for a walker and one more walk for
each covering broadcast that arrives while it is outstanding. A broadcast covers a
request here when it covers the request's translation, or when the request's answer was
read before the broadcast and has not yet reached the port. A FORM 2 command with ADDR
covers the walk of a two-stage request only when that walk has used a G-stage
translation of the named page. Broadcasts that do not cover a request add nothing to
its bound, however fast they come and however long its walk lasts. The wait for a
walker ends once every request that was waiting before it has been given one, and a
request whose walk a broadcast covers waits again behind the requests waiting at that
time. A store that finds D clear in a cached entry (see hardware A/D updating) adds one
walk, at most once, because it never merges into a walk that does not set D for it.
Loads that keep missing on the page, for example because fences of the page fall
between them, therefore cannot hold a store off. A request merged into a walk, or
parked behind it, whose A/D update fails without needing any bit of that update, and
which the walk's leaf cannot answer (a two-stage or G-only walk), waits for a walker
once more and then walks alone. It neither merges nor parks on that walk, and a walk
updates A and D only for its own request, so stores of the page that keep failing
cannot send it back again: the failing walk and its own walk are the two walks above.
Each failed AtomicCompare adds one walk, at most two for each PTE that the walk updates
through the block's own updates, and one for each write to such a PTE by another agent.
Local fences never restart a walk. A request parked behind a walk that a local fence
marks probes again when that walk ends and, if it misses, waits for a walker again as a
new miss, so each local fence that marks the walk a request is parked behind adds the
rest of that walk and one more wait for a walker to its bound. A request can park again
behind a later walk, and each fence that marks that walk adds the same again. A walk
makes at most 4 reads in Sv48. In the full build a nested Sv48 walk over Sv48x4 makes
at most 24 reads, plus at most five for the second G-stage translation and read of the
VS leaf when the VS leaf is updated, and at most seven AtomicCompares. The testbench
treats a request that is still unanswered 20,000 cycles after acceptance, with memory
answering every read within 200 cycles, as a hang.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - L1 hit, acceptance to response
     - 2 cycles, one per cycle per port
   * - L1 miss that hits in its slice, no contention, 40-cycle memory
     - at most 9 cycles
   * - Eight cores missing every cycle on random pages resident in the slices
     - at least 5 translations per cycle over 10,000 cycles
   * - Broadcast invalidation of one address with 16 walks in flight, from the
       BCAST_CMD access phase to the first cycle in which BCAST_COMPLETED reads its
       number, with an empty queue and no local fence waiting
     - at most 60 cycles
   * - Broadcast invalidation of every ASID (FORM 0 without ADDR and ASID), measured
       the same way
     - at most 400 cycles
   * - IOMMU request of one address with 16 walks in flight, from the cycle of
       acceptance to the cycle of its completion, with an empty IOMMU queue and no local
       fence waiting
     - at most 60 cycles
   * - IOMMU request of every ASID (FORM 0 without ADDR and ASID), measured the same
       way
     - at most 400 cycles

The broadcast figures are measured with no IOMMU request held and the IOMMU figures with
no APB command queued or running.

.. include:: registers.rst
